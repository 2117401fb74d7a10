module tb_trn_models;
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import trn_phy_pkg::*;

  localparam real PERIOD_NS[NUM_SP] = '{1.875, 3.75, 7.5};
  localparam int CH = NUM_CH;
  localparam int RANKS = NUM_RANKS;
  localparam int SETTLE = 24;

  typedef struct {
    logic [CHUNK_W-1:0]      data;
    logic [CHUNK_STRB_W-1:0] dmi;
  } chunk_t;

  typedef struct {
    longint unsigned       at;
    logic [AXI_DATA_W-1:0] data;
    logic [DMI_W-1:0]      dmi;
  } beat_t;

  typedef struct {
    logic [LANES-1:0]  pd_valid;
    logic [LANES-1:0]  pd_late;
    logic [LANES-1:0]  gate_valid;
    logic [LANES-1:0]  gate_late;
    logic [RANK_W-1:0] rank;
  } vote_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dram_reset_n = 1'b0;
  logic byte_mode = 1'b1;
  timing_t tim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][1:0][7:0] mr4 = '0;
  logic [NUM_SP-1:0][7:0] sp_wrlat = {8'd3, 8'd4, 8'd6};
  logic [NUM_SP-1:0][7:0] sp_rddata_en = {8'd4, 8'd6, 8'd8};
  logic [NUM_SP-1:0][7:0] sp_rdlat = {8'd3, 8'd4, 8'd5};

  logic [NUM_CH-1:0] phy_cmd_valid = '0;
  logic [NUM_CH-1:0][3:0] phy_cmd = '0;
  logic [NUM_CH-1:0][2:0] phy_prim = '0;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] phy_cs = '0;
  logic [NUM_CH-1:0][BANK_W-1:0] phy_bank = '0;
  logic [NUM_CH-1:0][ROW_W-1:0] phy_row = '0;
  logic [NUM_CH-1:0][COL_W-1:0] phy_col = '0;
  logic [NUM_CH-1:0][MA_W-1:0] phy_ma = '0;
  logic [NUM_CH-1:0][OP_W-1:0] phy_op = '0;
  logic [NUM_CH-1:0] phy_wrdata_en = '0;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata = '0;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask = '0;
  logic [NUM_CH-1:0] phy_rddata_en = '0;
  logic [NUM_CH-1:0] phy_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata;
  logic [NUM_CH-1:0][DMI_W-1:0] phy_rddata_dmi;
  logic [NUM_CH-1:0] phy_sample_valid;
  logic [NUM_CH-1:0][15:0] phy_sample;
  logic [NUM_CH-1:0][LANES-1:0] phy_pd_valid;
  logic [NUM_CH-1:0][LANES-1:0] phy_pd_late;
  logic [NUM_CH-1:0][LANES-1:0] phy_gate_valid;
  logic [NUM_CH-1:0][LANES-1:0] phy_gate_late;
  logic [NUM_CH-1:0][RANK_W-1:0] phy_vote_rank;
  logic pll_req = 1'b0;
  logic [SP_W-1:0] pll_freq = '0;
  logic pll_ack;
  logic mc_rst_n = 1'b1;
  logic mc_phyupd_req = 1'b0;
  logic mc_phyupd_ack = 1'b0;

  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0] ca_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0] cs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] wr_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] gate_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] rd_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] rd_vref_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] rd_dq_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] wr_dq_code;

  logic [SP_W-1:0] sp;
  logic [SP_W-1:0] clock_sp;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] fsp_op;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] fsp_wr;
  int unsigned violations;

  trn_phy_env #(
      .SEED     (7),
      .SELF_TEST(1'b1)
  ) u_env (
      .clk             (clk),
      .rst_n           (rst_n),
      .dram_reset_n    (dram_reset_n),
      .mc_rst_n        (mc_rst_n),
      .mc_phyupd_req   (mc_phyupd_req),
      .mc_phyupd_ack   (mc_phyupd_ack),
      .byte_mode       (byte_mode),
      .ref_per_bank    (1'b0),
      .tim             (tim),
      .tck_ns          (PERIOD_NS[0]),
      .mr4             (mr4),
      .sp_wrlat        (sp_wrlat),
      .sp_rddata_en    (sp_rddata_en),
      .sp_rdlat        (sp_rdlat),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd         (phy_cmd),
      .phy_prim        (phy_prim),
      .phy_cs          (phy_cs),
      .phy_bank        (phy_bank),
      .phy_row         (phy_row),
      .phy_col         (phy_col),
      .phy_ma          (phy_ma),
      .phy_op          (phy_op),
      .phy_wrdata_en   (phy_wrdata_en),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_mask (phy_wrdata_mask),
      .phy_rddata_en   (phy_rddata_en),
      .phy_rddata_valid(phy_rddata_valid),
      .phy_rddata      (phy_rddata),
      .phy_rddata_dmi  (phy_rddata_dmi),
      .phy_sample_valid(phy_sample_valid),
      .phy_sample      (phy_sample),
      .phy_pd_valid    (phy_pd_valid),
      .phy_pd_late     (phy_pd_late),
      .phy_gate_valid  (phy_gate_valid),
      .phy_gate_late   (phy_gate_late),
      .phy_vote_rank   (phy_vote_rank),
      .pll_req         (pll_req),
      .pll_freq        (pll_freq),
      .pll_ack         (pll_ack),
      .phy_ca_code     (ca_code),
      .phy_cs_code     (cs_code),
      .phy_wr_dqs_code (wr_dqs_code),
      .phy_gate_code   (gate_code),
      .phy_rd_dqs_code (rd_dqs_code),
      .phy_rd_vref_code(rd_vref_code),
      .phy_rd_dq_code  (rd_dq_code),
      .phy_wr_dq_code  (wr_dq_code),
      .sp              (sp),
      .clock_sp        (clock_sp),
      .fsp_op          (fsp_op),
      .fsp_wr          (fsp_wr),
      .violations      (violations)
  );

  // clock of the pll's set point
  initial begin
    forever begin
      #(PERIOD_NS[$isunknown(clock_sp)?0 : clock_sp] / 2.0 * 1ns);
      clk = ~clk;
    end
  end

  longint unsigned        cyc;
  longint unsigned        read_at;
  realtime                command_time;
  beat_t                  beats        [NUM_CH][$];
  logic            [15:0] samples      [NUM_CH][$];
  vote_t                  votes        [NUM_CH][$];
  int                     passed;
  int                     failed;
  string                  test;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    for (int c = 0; c < NUM_CH; c++) begin
      if (phy_rddata_valid[c] === 1'b1)
        beats[c].push_back('{cyc, phy_rddata[c], phy_rddata_dmi[c]});
      if (phy_sample_valid[c] === 1'b1) samples[c].push_back(phy_sample[c]);
      if (|phy_pd_valid[c] || |phy_gate_valid[c])
        votes[c].push_back('{phy_pd_valid[c], phy_pd_late[c], phy_gate_valid[c], phy_gate_late[c],
                           phy_vote_rank[c]});
    end
  end

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic int modulo(int value, int period);
    return ((value % period) + period) % period;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", test, what);
    end
  endfunction

  // stimulus

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send(int c, logic [3:0] cmd, int r, int ma = 0, int op = 0,
                      logic [2:0] prim = 3'd0, int bank = 0, int row = 0, int col = 0,
                      logic [NUM_RANKS-1:0] cs = '0);
    @(negedge clk);
    phy_cmd_valid[c] = 1'b1;
    phy_cmd[c] = prim != 3'd0 ? 4'd0 : cmd;
    phy_prim[c] = prim;
    phy_cs[c] = cs != '0 ? cs : NUM_RANKS'(1 << r);
    phy_bank[c] = BANK_W'(bank);
    phy_row[c] = ROW_W'(row);
    phy_col[c] = COL_W'(col);
    phy_ma[c] = MA_W'(ma);
    phy_op[c] = OP_W'(op);
    @(posedge clk);
    command_time = $realtime;
    @(negedge clk);
    phy_cmd_valid[c] = 1'b0;
    phy_prim[c] = 3'd0;
  endtask

  task automatic read_enables(int c);
    fork
      begin
        repeat (int'(sp_rddata_en[sp]) - 1) @(negedge clk);
        phy_rddata_en[c] = 1'b1;
        @(negedge clk);
        @(negedge clk);
        phy_rddata_en[c] = 1'b0;
      end
    join_none
  endtask

  task automatic write_beats(int c, chunk_t chunk);
    fork
      begin
        repeat (int'(sp_wrlat[sp]) - 1) @(negedge clk);
        phy_wrdata_en[c] = 1'b1;
        phy_wrdata[c] = chunk.data[AXI_DATA_W-1:0];
        phy_wrdata_mask[c] = chunk.dmi[AXI_STRB_W-1:0];
        @(negedge clk);
        phy_wrdata[c] = chunk.data[CHUNK_W-1:AXI_DATA_W];
        phy_wrdata_mask[c] = chunk.dmi[CHUNK_STRB_W-1:AXI_STRB_W];
        @(negedge clk);
        phy_wrdata_en[c] = 1'b0;
        phy_wrdata[c] = '0;
        phy_wrdata_mask[c] = '0;
      end
    join_none
  endtask

  // two beats of one read, or none within the wait
  task automatic take_read(int c, output chunk_t chunk, output bit got, input int wait_max = 40);
    got = 1'b0;
    for (int i = 0; i < wait_max && beats[c].size() < 2; i++) @(negedge clk);
    if (beats[c].size() < 2) return;
    chunk.data = {beats[c][1].data, beats[c][0].data};
    chunk.dmi = {beats[c][1].dmi, beats[c][0].dmi};
    read_at = beats[c][0].at;
    void'(beats[c].pop_front());
    void'(beats[c].pop_front());
    got = 1'b1;
  endtask

  task automatic take_sample(int c, output logic [15:0] value, output bit got);
    got = 1'b0;
    for (int i = 0; i < 40 && samples[c].size() == 0; i++) @(negedge clk);
    if (samples[c].size() == 0) return;
    value = samples[c].pop_front();
    got   = 1'b1;
  endtask

  task automatic mrw(int c, int r, int ma, int op);
    send(c, CMD_MRW, r, ma, op);
    wait_cycles(SETTLE);
  endtask

  task automatic mrr(int c, int r, int ma, output logic [7:0] byte0, output logic [7:0] byte1);
    chunk_t chunk;
    bit got;
    send(c, CMD_MRR, r, ma);
    read_enables(c);
    take_read(c, chunk, got);
    check(got, $sformatf("MRR of MR%0d returned no data", ma));
    byte0 = chunk.data[7:0];
    byte1 = chunk.data[15:8];
    wait_cycles(SETTLE);
  endtask

  task automatic dqcal(int c, int r, output chunk_t chunk, output bit got);
    send(c, CMD_MPC, r, 0, MPC_RD_DQCAL);
    read_enables(c);
    take_read(c, chunk, got);
    wait_cycles(SETTLE);
  endtask

  task automatic fifo_write(int c, int r, chunk_t chunk);
    send(c, CMD_MPC, r, 0, MPC_WR_FIFO);
    write_beats(c, chunk);
    wait_cycles(SETTLE);
  endtask

  task automatic fifo_read(int c, int r, output chunk_t chunk, output bit got);
    send(c, CMD_MPC, r, 0, MPC_RD_FIFO);
    read_enables(c);
    take_read(c, chunk, got);
    wait_cycles(SETTLE);
  endtask

  // independent expectations

  function automatic chunk_t dqcal_expected(logic [7:0] mr32, logic [7:0] mr40, logic [7:0] mr15,
                                            logic [7:0] mr20);
    chunk_t chunk;
    logic   pattern_bit;
    for (int i = 0; i < 16; i++) begin
      pattern_bit = i < 8 ? mr32[i] : mr40[i-8];
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < LANE_DQ; j++)
        chunk.data[8*(2*i+l)+j] = pattern_bit ^ (l == 0 ? mr15[j] : mr20[j]);
        chunk.dmi[2*i+l] = pattern_bit;
      end
    end
    return chunk;
  endfunction

  // a bit passes when all sixteen beats match
  function automatic bit bit_ok(chunk_t got, chunk_t want, int l, int b);
    for (int i = 0; i < 16; i++) begin
      if (b == LANE_DQ) begin
        if (got.dmi[2*i+l] !== want.dmi[2*i+l]) return 1'b0;
      end else if (got.data[8*(2*i+l)+b] !== want.data[8*(2*i+l)+b]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit inside_eye(int code, real centre, real width);
    return width > 0.0 && real'(code) >= centre - width / 2.0 && real'(code) < centre + width / 2.0;
  endfunction

  function automatic chunk_t random_chunk();
    chunk_t chunk;
    for (int k = 0; k < CHUNK_W / 32; k++) chunk.data[32*k+:32] = $urandom();
    chunk.dmi = $urandom();
    return chunk;
  endfunction

  // codes at the centre of every eye of set point s
  task automatic centre_codes(int s);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        ca_code[c][r] = CODE_W'(int'(u_env.ca_centre(s, c, r)));
        cs_code[c][r] = CODE_W'(int'(u_env.cs_centre(s, c, r)));
        for (int l = 0; l < LANES; l++) begin
          wr_dqs_code[c][r][l] = '0;
          gate_code[c][r][l] = CODE_W'(u_env.gate_edge(s, c, r, l));
          rd_dqs_code[c][r][l] = '0;
          rd_vref_code[c][r][l] = CODE_W'(u_env.best_rd_vref(s, c, r, l));
          for (int b = 0; b < LANE_BITS; b++) begin
            rd_dq_code[c][r][l][b] = CODE_W'(int'($floor(u_env.rd_centre(s, c, r, l, b))));
            wr_dq_code[c][r][l][b] = CODE_W'(int'($floor(u_env.wr_centre(s, c, r, l, b))));
          end
        end
      end
    end
  endtask

  task automatic start();
    tim = '0;
    tim.rcd = 8'd4;
    tim.rp_pb = 8'd4;
    tim.rp_ab = 8'd6;
    tim.ras = 8'd8;
    tim.rc = 8'd12;
    tim.rrd = 8'd2;
    tim.faw = 8'd8;
    tim.rtp = 8'd2;
    tim.wtp = 8'd8;
    tim.wtr = 8'd4;
    tim.rtw = 8'd4;
    tim.ccd = 8'd2;
    tim.ccdmw = 8'd8;
    tim.rtrs = 8'd2;
    tim.xp = 8'd4;
    tim.cke = 8'd4;
    tim.mrr = 8'd4;
    tim.mrw = 8'd6;
    tim.rfc_ab = 10'd60;
    tim.rfc_pb = 10'd30;
    tim.xsr = 10'd64;
    tim.zqcal = 10'd20;
    tim.zqlat = 8'd8;
    tim.refi = 16'hffff;
    tim.refi_pb = 16'hffff;
    wait_cycles(1);
    u_env.set_seed($urandom());
    centre_codes(0);
    wait_cycles(4);
    rst_n = 1'b1;
    dram_reset_n = 1'b1;
    wait_cycles(4);
    for (int c = 0; c < NUM_CH; c++) begin
      send(c, CMD_MPC, 0, 0, MPC_ZQCAL_START, 3'd0, 0, 0, 0, 2'b11);
      wait_cycles(int'(tim.zqcal) + 2);
      send(c, CMD_MPC, 0, 0, MPC_ZQCAL_LATCH, 3'd0, 0, 0, 0, 2'b11);
      wait_cycles(SETTLE);
    end
  endtask

  task automatic program_dqcal(int c, int r, logic [7:0] mr32, logic [7:0] mr40, logic [7:0] mr15,
                               logic [7:0] mr20);
    mrw(c, r, 32, mr32);
    mrw(c, r, 40, mr40);
    mrw(c, r, 15, mr15);
    mrw(c, r, 20, mr20);
  endtask

  // tests

  task automatic test_read_eye();
    chunk_t got;
    chunk_t want;
    bit ok;
    int c;
    int r;
    int vref;
    int passes[LANES][LANE_BITS];
    real width;
    c = 1;
    r = 1;
    program_dqcal(c, r, 8'h5a, 8'h3c, 8'h0f, 8'ha5);
    want = dqcal_expected(8'h5a, 8'h3c, 8'h0f, 8'ha5);
    for (int pass_index = 0; pass_index < 2; pass_index++) begin
      // the second sweep runs 12 vref codes off the best, where the eye is narrower
      for (int l = 0; l < LANES; l++) begin
        rd_dqs_code[c][r][l]  = '0;
        rd_vref_code[c][r][l] = CODE_W'(u_env.best_rd_vref(0, c, r, l) + 12 * pass_index);
        for (int b = 0; b < LANE_BITS; b++) passes[l][b] = 0;
      end
      for (int code = 40; code < 230; code++) begin
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < LANE_BITS; b++) rd_dq_code[c][r][l][b] = CODE_W'(code);
        end
        dqcal(c, r, got, ok);
        check(ok, $sformatf("read calibration at code %0d returned no data", code));
        for (int l = 0; l < LANES; l++) begin
          vref = int'(rd_vref_code[c][r][l]);
          for (int b = 0; b < LANE_BITS; b++) begin
            ok = inside_eye(code, u_env.rd_centre(0, c, r, l, b),
                            u_env.rd_width(0, c, r, l, b, vref));
            check(bit_ok(got, want, l, b) == ok, $sformatf(
                  "read code %0d lane %0d bit %0d: pass %0d, eye %0d",
                  code,
                  l,
                  b,
                  bit_ok(
                      got, want, l, b
                  ),
                  ok
                  ));
            passes[l][b] += bit_ok(got, want, l, b);
          end
        end
      end
      for (int l = 0; l < LANES; l++) begin
        vref = int'(rd_vref_code[c][r][l]);
        for (int b = 0; b < LANE_BITS; b++) begin
          width = u_env.rd_width(0, c, r, l, b, vref);
          check(passes[l][b] == int'(width), $sformatf(
                "lane %0d bit %0d passed at %0d codes, width %0.1f", l, b, passes[l][b], width));
        end
      end
      if (pass_index == 1) begin
        check(u_env.rd_width(0, c, r, 0, 0, vref) < u_env.rd_width(
              0, c, r, 0, 0, u_env.best_rd_vref(0, c, r, 0)),
              "eye not narrower away from the best vref");
      end
    end
    centre_codes(0);
  endtask

  task automatic test_write_eye();
    chunk_t data;
    chunk_t got;
    bit ok;
    int c;
    int r;
    int vref;
    int passes;
    c = 0;
    r = 1;
    vref = u_env.best_vref_dq(0, c, r) - 8;
    mrw(c, r, 14, vref);
    check(u_env.mr_value(c, r, 0, 14) == 8'(vref), "MR14 of FSP 0 not written");
    passes = 0;
    for (int code = 60; code < 200; code++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++) wr_dq_code[c][r][l][b] = CODE_W'(code);
      end
      data = random_chunk();
      fifo_write(c, r, data);
      fifo_read(c, r, got, ok);
      check(ok, $sformatf("read FIFO at code %0d returned no data", code));
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          ok =
              inside_eye(code, u_env.wr_centre(0, c, r, l, b), u_env.wr_width(0, c, r, l, b, vref));
          check(bit_ok(got, data, l, b) == ok, $sformatf(
                "write code %0d lane %0d bit %0d: pass %0d, eye %0d",
                code,
                l,
                b,
                bit_ok(
                    got, data, l, b
                ),
                ok
                ));
          if (l == 1 && b == 3) passes += bit_ok(got, data, l, b);
        end
      end
    end
    check(passes == int'(u_env.wr_width(0, c, r, 1, 3, vref)), $sformatf(
          "write bit passed at %0d codes, width %0.1f", passes, u_env.wr_width(0, c, r, 1, 3, vref)
          ));
    centre_codes(0);
  endtask

  // count of one die from MR18 and MR19
  task automatic read_count(int c, int r, output int count0, output int count1);
    logic [7:0] low0;
    logic [7:0] low1;
    logic [7:0] high0;
    logic [7:0] high1;
    mrr(c, r, 18, low0, low1);
    mrr(c, r, 19, high0, high1);
    count0 = int'({high0, low0});
    count1 = int'({high1, low1});
  endtask

  task automatic test_oscillator();
    realtime start_time;
    realtime period;
    real run_ns;
    real t0;
    real t1;
    real t_set;
    real t_stop;
    real moved;
    int count0;
    int count1;
    int base;
    int scale;
    int change;
    longint delay0;
    longint delay1;
    int c;
    int r;
    c = 1;
    r = 0;
    t_stop = 0.0;
    u_env.set_dqs2dq(c, r, 0, 300.0);
    u_env.set_dqs2dq(c, r, 1, 600.0);

    // stopped by mpc
    mrw(c, r, 23, 0);
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    start_time = command_time;
    wait_cycles(512);
    send(c, CMD_MPC, r, 0, MPC_OSC_STOP);
    period = (command_time - start_time) / 514.0;
    run_ns = (command_time - start_time) / 1ns;
    wait_cycles(SETTLE);
    read_count(c, r, count0, count1);
    check(count0 == int'($floor(run_ns * 1000.0 / 600.0)), $sformatf(
          "die 0 count %0d after %0.3f ns at 300 ps", count0, run_ns));
    check(count1 == int'($floor(run_ns * 1000.0 / 1200.0)), $sformatf(
          "die 1 count %0d after %0.3f ns at 600 ps", count1, run_ns));

    // a stop of the idle oscillator
    begin
      int earlier;
      int again0;
      int again1;
      wait_cycles(SETTLE);
      earlier = u_env.count_of("osc_state");
      send(c, CMD_MPC, r, 0, MPC_OSC_STOP);
      wait_cycles(SETTLE);
      read_count(c, r, again0, again1);
      check(u_env.count_of("osc_state") == earlier, "a stop of the idle oscillator was reported");
      check(again0 == count0 && again1 == count1, "a stop of the idle oscillator changed the counts");
    end

    // stopped by the mr23 timer, 40 x 16 dram clocks of a quarter controller cycle
    mrw(c, r, 23, 40);
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    wait_cycles(200);
    read_count(c, r, count0, count1);
    run_ns = 40.0 * 16.0 * (period / 1ns) / 4.0;
    check(count0 == int'($floor(run_ns * 1000.0 / 600.0)), $sformatf(
          "timed die 0 count %0d after %0.3f ns", count0, run_ns));
    check(count1 == int'($floor(run_ns * 1000.0 / 1200.0)), $sformatf(
          "timed die 1 count %0d after %0.3f ns", count1, run_ns));
    base = count0;

    // drift of 5 ps per us on die 0 only
    delay0 = longint'($floor(run_ns * 8000.0 / real'(base)));
    check(u_env.expected_delay(c, r, 0, run_ns) == int'(delay0), $sformatf(
          "measured delay %0d for 300 ps, expected %0d", u_env.expected_delay(c, r, 0, run_ns), delay0));
    t0 = u_env.wr_centre(0, c, r, 0, 2);
    t1 = u_env.wr_centre(0, c, r, 1, 2);
    t_set = $realtime / 1.0us;
    u_env.set_dqs2dq_drift(c, r, 0, 5.0);
    wait_cycles(1000);
    t_stop = $realtime / 1.0us;
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    wait_cycles(200);
    read_count(c, r, count0, count1);
    moved = $realtime / 1.0us;
    check(count0 < base, "count did not fall as tDQS2DQ grew");
    check(count0 <= int'($floor(run_ns * 1000.0 / (2.0 * (300.0 + 5.0 * (t_stop - t_set)))
          )) && count0 >= int'($floor(run_ns * 1000.0 / (2.0 * (300.0 + 5.0 * (moved - t_set))))),
          $sformatf("drifted count %0d", count0));
    check(count1 == int'($floor(run_ns * 1000.0 / 1200.0)), "die 1 count moved without drift");
    u_env.set_dqs2dq_drift(c, r, 0, 0.0);
    moved = u_env.wr_centre(0, c, r, 0, 2) - t0;
    check(absolute(
          moved - u_env.dqs2dq_ps(c, r, 0) / u_env.code_delay_ps(0) + 300.0 / u_env.code_delay_ps(0)
          ) < 0.001, $sformatf("write eye moved %0.2f codes", moved));
    check(u_env.wr_centre(0, c, r, 1, 2) == t1, "lane 1 write eye moved with die 0");

    // the unit's offset from the two measured delays lands on the moved eye
    moved  = u_env.wr_centre(0, c, r, 0, 2) - t0;
    delay1 = longint'($floor(run_ns * 8000.0 / real'(count0)));
    scale  = int'(4096.0 / u_env.code_delay_ps(0) + 0.5);
    change = int'((longint'(scale) * (delay1 - delay0) + 64'sd32768) >>> 16);
    check(absolute(real'(change) - moved) <= 1.5, $sformatf(
          "offset %0d codes for delays %0d and %0d (1/16 ps), eye moved %0.2f",
          change,
          delay0,
          delay1,
          moved
          ));
    check(u_env.expected_count(c, r, 1, run_ns) == count1,
          "expected_count disagrees with MR18/MR19");

    // a step of tDQS2DQ moves the write eye as drift does
    t1 = u_env.wr_centre(0, c, r, 1, 2);
    u_env.set_dqs2dq(c, r, 1, 611.0);
    check(absolute(u_env.wr_centre(0, c, r, 1, 2) - t1 - 11.0 / u_env.code_delay_ps(0)) < 0.001,
          "a step of tDQS2DQ did not move the write eye");

    // x16 dies carry one count, and lane 1 follows die 0
    byte_mode = 1'b0;
    t1 = u_env.wr_centre(0, c, r, 1, 2);
    u_env.set_dqs2dq_drift(c, r, 0, 100.0);
    wait_cycles(300);
    check(u_env.wr_centre(0, c, r, 1, 2) > t1 + 1.0, "x16 lane 1 did not follow die 0");
    u_env.set_dqs2dq_drift(c, r, 0, 0.0);
    byte_mode = 1'b1;
    mrw(c, r, 23, 0);
    centre_codes(0);
  endtask

  task automatic test_edges();
    logic [15:0] value;
    bit got;
    bit level;
    int c;
    int r;
    int first_rise[LANES];
    int zeros[LANES];
    c = 0;
    r = 0;
    u_env.set_wl(0, c, r, 0, 45, 50);
    u_env.set_wl(0, c, r, 1, 40, 64);

    // write leveling: a square wave over the dqs code, rising at the edge
    mrw(c, r, 2, 8'h80);
    for (int l = 0; l < LANES; l++) begin
      first_rise[l] = -1;
      zeros[l] = 0;
    end
    wait_cycles(40);
    for (int code = 0; code < 256; code++) begin
      for (int l = 0; l < LANES; l++) wr_dqs_code[c][r][l] = CODE_W'(code);
      send(c, 4'd0, r, 0, 0, PRIM_WL_PULSE);
      take_sample(c, value, got);
      check(got, $sformatf("no write-leveling sample at code %0d", code));
      for (int l = 0; l < LANES; l++) begin
        level = l == 0 ? modulo(code - 45, 50) < 25 : modulo(code - 40, 64) < 32;
        check(value[8*l+:8] == {8{level}}, $sformatf(
              "lane %0d code %0d sampled 'h%02h", l, code, value[8*l+:8]));
        if (!value[8*l]) zeros[l]++;
        else if (first_rise[l] < 0 && zeros[l] >= 16) first_rise[l] = code;
        if (value[8*l]) zeros[l] = 0;
      end
      wait_cycles(12);
    end
    check(first_rise[0] == 45 && first_rise[1] == 40, $sformatf(
          "first rising edges %0d and %0d", first_rise[0], first_rise[1]));
    check(u_env.wl_edge(0, c, r, 0) == 45 && u_env.wl_period(0, c, r, 1) == 64,
          "truth of the edge");
    check(u_env.wl_first_edge(0, c, r, 0, 0, 16) == 45 && u_env.wl_first_edge(0, c, r, 1, 0, 16
          ) == 40, "first edge after 16 zeros");
    check(u_env.wl_first_edge(0, c, r, 0, 50, 16) == 95, "first edge of a sweep from code 50");
    mrw(c, r, 2, 8'h00);

    // gate: 0 before the strobe arrives, 1 after
    u_env.set_gate_arrival(0, c, r, 0, 100.3);
    u_env.set_gate_arrival(0, c, r, 1, 131.0);
    check(u_env.gate_edge(0, c, r, 0) == 101 && u_env.gate_edge(0, c, r, 1) == 131,
          "gate edge truth");
    for (int code = 80; code < 160; code++) begin
      for (int l = 0; l < LANES; l++) gate_code[c][r][l] = CODE_W'(code);
      send(c, 4'd0, r, 0, 0, PRIM_GATE);
      take_sample(c, value, got);
      check(got, $sformatf("no gate sample at code %0d", code));
      check(value[7:0] == {8{code >= 101}} && value[15:8] == {8{code >= 131}}, $sformatf(
            "gate code %0d sampled 'h%04h", code, value));
      wait_cycles(12);
    end
    centre_codes(0);
  endtask

  task automatic test_cbt();
    logic [15:0] value;
    logic [5:0] pattern;
    bit got;
    bit ok;
    int c;
    int r;
    int vref;
    int passes;
    c = 1;
    r = 0;
    mrw(c, r, 13, 8'h01);
    send(c, 4'd0, r, 0, 0, PRIM_CBT_ENTER);
    wait_cycles(150);
    vref = u_env.best_vref_ca(0, c, r) + 10;
    send(c, 4'd0, r, 0, vref, PRIM_CBT_VREF);
    wait_cycles(SETTLE);
    check(u_env.mr_value(c, r, 0, 12) == 8'(vref), $sformatf(
          "CBT_VREF wrote MR12 'h%02h", u_env.mr_value(c, r, 0, 12)));
    passes = 0;
    for (int code = 0; code < 256; code++) begin
      ca_code[c][r] = CODE_W'(code);
      pattern = code % 2 == 0 ? 6'h2a : 6'h15;
      send(c, 4'd0, r, 0, pattern, PRIM_CBT_PAT);
      take_sample(c, value, got);
      check(got, $sformatf("no echo at code %0d", code));
      ok = inside_eye(code, u_env.ca_centre(0, c, r), u_env.ca_width(0, c, r, vref));
      check((value == {10'd0, pattern}) == ok, $sformatf(
            "ca code %0d echoed 'h%02h for 'h%02h, eye %0d", code, value, pattern, ok));
      check(value[5:0] == pattern || value[5:0] == ~pattern,
            "echo neither the pattern nor its inverse");
      passes += value == {10'd0, pattern};
      wait_cycles(4);
    end
    check(passes == int'(u_env.ca_width(0, c, r, vref)), $sformatf(
          "ca passed at %0d codes, width %0.1f", passes, u_env.ca_width(0, c, r, vref)));

    // a cs code outside its eye fails every pattern
    ca_code[c][r] = CODE_W'(int'(u_env.ca_centre(0, c, r)));
    cs_code[c][r] = 8'd0;
    send(c, 4'd0, r, 0, 6'h2a, PRIM_CBT_PAT);
    take_sample(c, value, got);
    check(got && value[5:0] == 6'h15, "cs outside its eye still echoed the pattern");
    centre_codes(0);
    wait_cycles(4);
    send(c, 4'd0, r, 0, 0, PRIM_CBT_EXIT);
    wait_cycles(SETTLE);
    mrw(c, r, 13, 8'h00);
  endtask

  task automatic test_mission();
    chunk_t data;
    chunk_t got;
    vote_t vote;
    bit ok;
    int c;
    int r;
    c = 0;
    r = 1;

    // write and read back with centred codes
    send(c, CMD_ACT, r, 0, 0, 3'd0, 2, 100, 0);
    wait_cycles(8);
    data = random_chunk();
    data.dmi = '0;
    send(c, CMD_WR, r, 0, 0, 3'd0, 2, 100, 5);
    write_beats(c, data);
    wait_cycles(SETTLE);
    votes[c].delete();
    send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 5);
    read_enables(c);
    take_read(c, got, ok);
    check(ok && got.data == data.data, "mission read back differs with centred codes");
    wait_cycles(SETTLE);
    check(votes[c].size() == 1, $sformatf("%0d votes for one mission read", votes[c].size()));

    // sampling before every centre votes late, after votes early
    for (int side = 0; side < 2; side++) begin
      votes[c].delete();
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++)
        rd_dq_code[c][r][l][b] =
            CODE_W'(int'($floor(u_env.rd_centre(0, c, r, l, b))) + (side == 0 ? -3 : 3));
        gate_code[c][r][l] = CODE_W'(u_env.gate_edge(0, c, r, l) + (side == 0 ? -2 : 2));
      end
      send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 5);
      read_enables(c);
      take_read(c, got, ok);
      check(ok && got.data == data.data, "mission read inside the eye differs");
      wait_cycles(SETTLE);
      check(votes[c].size() == 1, "no vote for a mission read");
      if (votes[c].size() == 1) begin
        vote = votes[c][0];
        check(vote.pd_valid == 2'b11 && vote.pd_late == (side == 0 ? 2'b11 : 2'b00), $sformatf(
              "phase votes valid %b late %b", vote.pd_valid, vote.pd_late));
        check(vote.gate_valid == 2'b11 && vote.gate_late == (side == 0 ? 2'b11 : 2'b00), $sformatf(
              "gate votes valid %b late %b", vote.gate_valid, vote.gate_late));
        check(vote.rank == RANK_W'(r), "vote rank");
      end
    end
    centre_codes(0);

    // a read bit outside the eye comes back flipped in alternate beats
    rd_dq_code[c][r][1][4] = CODE_W'(int'(u_env.rd_centre(0, c, r, 1, 4) + u_env.rd_width(
                                          0, c, r, 1, 4, int'(rd_vref_code[c][r][1]))));
    send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 5);
    read_enables(c);
    take_read(c, got, ok);
    for (int i = 0; i < 16; i++) begin
      check(got.data[8*(2*i+1)+4] == (data.data[8*(2*i+1)+4] ^ ((i + 4) % 2 == 0)),
            $sformatf("read bit outside the eye wrong in beat %0d", i));
      got.data[8*(2*i+1)+4] = data.data[8*(2*i+1)+4];
    end
    check(got.data == data.data, "other bits corrupted by one failing read bit");
    centre_codes(0);
    wait_cycles(SETTLE);

    // a write bit outside the eye is stored inverted
    wr_dq_code[c][r][0][6] = '0;
    send(c, CMD_WR, r, 0, 0, 3'd0, 2, 100, 6);
    write_beats(c, data);
    wait_cycles(SETTLE);
    send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 6);
    read_enables(c);
    take_read(c, got, ok);
    for (int i = 0; i < 16; i++) begin
      check(got.data[8*(2*i)+6] == ~data.data[8*(2*i)+6], "write bit outside the eye not inverted");
    end

    // the same bit outside its read eye as well must not come back restored
    rd_dq_code[c][r][0][6] = CODE_W'(int'(u_env.rd_centre(0, c, r, 0, 6) + u_env.rd_width(
                                          0, c, r, 0, 6, int'(rd_vref_code[c][r][0]))));
    send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 6);
    read_enables(c);
    take_read(c, got, ok);
    for (int i = 0; i < 16; i++) begin
      check(got.data[8*(2*i)+6] == (data.data[8*(2*i)+6] ^ ((i + 6) % 2 != 0)),
            $sformatf("bit outside its write and read eyes wrong in beat %0d", i));
    end
    centre_codes(0);
    wait_cycles(SETTLE);

    // unit reads vote nothing
    votes[c].delete();
    dqcal(c, r, got, ok);
    check(ok && votes[c].size() == 0, "a read calibration voted");
    send(c, CMD_PREAB, r);
    wait_cycles(SETTLE);
  endtask

  task automatic test_dqsck();
    real read0;
    real arrival0;
    real arrival1;
    real step;
    int  c;
    int  r;
    c = 1;
    r = 1;
    read0 = u_env.rd_centre(0, c, r, 0, 0);
    arrival0 = u_env.gate_arrival(0, c, r, 1);
    arrival1 = u_env.gate_arrival(1, c, r, 1);
    u_env.set_dqsck_drift(c, r, 50.0);
    wait_cycles(2000);
    u_env.set_dqsck_drift(c, r, 0.0);
    step = u_env.dqsck_ps(c, r) / u_env.code_delay_ps(0);
    check(step > 10.0, $sformatf("tDQSCK drift moved %0.2f codes", step));
    check(u_env.rd_centre(0, c, r, 0, 0) == read0, "read eye moved with tDQSCK by default");
    check(absolute(u_env.gate_arrival(0, c, r, 1) - arrival0 - step) < 0.001,
          "gate did not follow tDQSCK");
    check(absolute(
          u_env.gate_arrival(1, c, r, 1) - arrival1 - u_env.dqsck_ps(c, r) / u_env.code_delay_ps(1)
          ) < 0.001, "gate of set point 1 did not follow tDQSCK in its own codes");
    u_env.set_dqsck_moves_rd_eye(1'b1);
    check(absolute(u_env.rd_centre(0, c, r, 0, 0) - read0 - step) < 0.001,
          "read eye did not follow tDQSCK with the knob on");
    u_env.set_dqsck_moves_rd_eye(1'b0);
  endtask

  task automatic test_pll();
    realtime edge_a;
    realtime edge_b;
    chunk_t got;
    bit ok;
    longint unsigned command_cycle;
    u_env.set_pll_cycles(30);
    @(negedge clk);
    pll_freq = 2'd1;
    pll_req  = 1'b1;
    wait_cycles(2);
    check(clock_sp == 2'd1 && !pll_ack, "pll did not start the move");
    for (int i = 0; i < 60 && !pll_ack; i++) @(negedge clk);
    check(pll_ack && sp == 2'd1, "pll did not acknowledge");
    @(posedge clk);
    edge_a = $realtime;
    @(posedge clk);
    edge_b = $realtime;
    check(edge_b - edge_a == PERIOD_NS[1] * 1ns, "clock period of set point 1");
    @(negedge clk);
    pll_req = 1'b0;
    wait_cycles(2);
    check(!pll_ack, "pll_ack did not fall");

    // latency of set point 1
    centre_codes(1);
    wait_cycles(2);
    send(0, CMD_MPC, 0, 0, MPC_RD_DQCAL);
    command_cycle = cyc - 1;
    read_enables(0);
    take_read(0, got, ok);
    check(ok && read_at == command_cycle + sp_rddata_en[1] + sp_rdlat[1], $sformatf(
          "read data at set point 1 after %0d cycles", read_at - command_cycle));
    wait_cycles(SETTLE);

    // a request for the current set point is acknowledged at once
    @(negedge clk);
    pll_req = 1'b1;
    wait_cycles(2);
    check(pll_ack, "request for the current set point not acknowledged at once");
    pll_req = 1'b0;
    wait_cycles(2);

    // a stuck pll never acknowledges
    u_env.fault_pll_stuck(1'b1);
    pll_freq = 2'd0;
    pll_req  = 1'b1;
    wait_cycles(200);
    check(!pll_ack, "a stuck pll acknowledged");
    u_env.fault_pll_stuck(1'b0);
    for (int i = 0; i < 60 && !pll_ack; i++) @(negedge clk);
    check(pll_ack && sp == 2'd0, "pll did not return to set point 0");
    pll_req = 1'b0;
    wait_cycles(4);
    centre_codes(0);
  endtask

  task automatic test_faults();
    chunk_t got;
    chunk_t want;
    logic [15:0] value;
    bit ok;
    int count0;
    int count1;
    int c;
    int r;
    c = 0;
    r = 0;
    program_dqcal(c, r, 8'hc3, 8'h69, 8'h00, 8'hff);
    want = dqcal_expected(8'hc3, 8'h69, 8'h00, 8'hff);

    // a closed eye fails at its own centre
    u_env.fault_closed_eye(PATH_RD, 0, c, r, 0, 5);
    dqcal(c, r, got, ok);
    check(ok && !bit_ok(got, want, 0, 5) && bit_ok(got, want, 0, 4), "closed eye passed");

    // two reads without data, then data again
    u_env.fault_drop_reads(c, 2);
    dqcal(c, r, got, ok);
    check(!ok, "first dropped read returned data");
    dqcal(c, r, got, ok);
    check(!ok, "second dropped read returned data");
    dqcal(c, r, got, ok);
    check(ok, "read after the dropped ones returned no data");

    // a sample that never comes
    u_env.fault_drop_samples(c, 1);
    send(c, 4'd0, r, 0, 0, PRIM_GATE);
    take_sample(c, value, ok);
    check(!ok, "dropped sample returned");
    wait_cycles(SETTLE);

    // no gate edge
    u_env.fault_no_edge(EDGE_GATE, c, r, 1);
    gate_code[c][r][1] = 8'd255;
    send(c, 4'd0, r, 0, 0, PRIM_GATE);
    take_sample(c, value, ok);
    check(ok && value[15:8] == 8'h00, "gate edge without an edge");
    wait_cycles(SETTLE);

    // forced counts
    u_env.clear_faults();
    centre_codes(0);
    u_env.fault_osc_count(c, r, 0, OSC_ZERO);
    u_env.fault_osc_count(c, r, 1, OSC_SATURATED);
    mrw(c, r, 23, 0);
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    wait_cycles(100);
    send(c, CMD_MPC, r, 0, MPC_OSC_STOP);
    wait_cycles(SETTLE);
    read_count(c, r, count0, count1);
    check(count0 == 0 && count1 == 16'hffff, $sformatf("forced counts %0d and %0d", count0, count1
          ));
    u_env.fault_osc_count(c, r, 0, OSC_NORMAL);
    u_env.fault_osc_count(c, r, 1, OSC_NORMAL);
    centre_codes(0);
  endtask

  // each planted fault breaks exactly one rule
  task automatic plant(string rule, int earlier);
    check(u_env.count_of(rule) == earlier + 1, $sformatf(
          "rule %s counted %0d, expected %0d", rule, u_env.count_of(rule), earlier + 1));
  endtask

  task automatic open_window();
    @(negedge clk);
    mc_phyupd_req = 1'b1;
    wait_cycles(2);
    mc_phyupd_ack = 1'b1;
    wait_cycles(2);
  endtask

  // a read of the rank in flight, with the acknowledge falling and its gate code moving in the same cycle
  task automatic read_at_withdrawal(int c, int r, logic [3:0] cmd, bit second_enable = 1'b1,
                                    bit controller_reset = 1'b0);
    chunk_t got;
    bit ok;
    beats[c].delete();
    if (cmd == CMD_RD) send(c, CMD_RD, r, 0, 0, 3'd0, 2, 100, 5);
    else send(c, CMD_MPC, r, 0, MPC_RD_DQCAL);
    fork
      begin
        repeat (int'(sp_rddata_en[sp]) - 1) @(negedge clk);
        phy_rddata_en[c] = 1'b1;
        @(negedge clk);
        phy_rddata_en[c] = second_enable;
        @(negedge clk);
        phy_rddata_en[c] = 1'b0;
      end
    join_none
    if (controller_reset) begin
      mc_rst_n = 1'b0;
      mc_phyupd_req = 1'b0;
      @(negedge clk);
    end
    mc_phyupd_ack = 1'b0;
    gate_code[c][r][0] = gate_code[c][r][0] + 8'd1;
    if (second_enable) begin
      take_read(c, got, ok);
      check(ok, "a read in flight at a withdrawal returned no data");
    end
    wait_cycles(SETTLE);
    beats[c].delete();
    mc_rst_n = 1'b1;
    mc_phyupd_req = 1'b0;
    centre_codes(0);
    wait_cycles(2);
  endtask

  task automatic move_gate_in_flight(int c, int r);
    chunk_t got;
    bit ok;
    read_enables(c);
    gate_code[c][r][0] = gate_code[c][r][0] + 8'd1;
    take_read(c, got, ok);
    wait_cycles(SETTLE);
    centre_codes(0);
  endtask

  // the unit's reads in flight at a withdrawal may see their codes change, but keep their enables
  task automatic withdrawals(int c, int r);
    int in_flight;
    int missing;
    chunk_t got;
    bit ok;
    in_flight = u_env.count_of("code_in_flight");
    missing = u_env.count_of("rddata_en_missing");

    // released reads, also after a controller reset that took the request down first
    open_window();
    read_at_withdrawal(c, r, CMD_MPC);
    check(u_env.count_of("code_in_flight") == in_flight, "code change of a unit read at a withdrawal counted");
    open_window();
    read_at_withdrawal(c, r, CMD_MPC, 1'b1, 1'b1);
    check(u_env.count_of("code_in_flight") == in_flight,
          "code change of a unit read at a controller reset counted");
    check(u_env.count_of("rddata_en_missing") == missing, "rddata_en_missing counted for a complete read");

    // issued in the first cycle with the acknowledge low
    open_window();
    fork
      send(c, CMD_MPC, r, 0, MPC_RD_DQCAL);
      begin
        @(negedge clk);
        mc_phyupd_ack = 1'b0;
      end
    join
    move_gate_in_flight(c, r);
    mc_phyupd_req = 1'b0;
    wait_cycles(2);
    check(u_env.count_of("code_in_flight") == in_flight,
          "code change of a unit read issued in the first cycle of a withdrawal counted");

    // a dropped enable
    open_window();
    read_at_withdrawal(c, r, CMD_MPC, 1'b0);
    plant("rddata_en_missing", missing);

    // a controller read keeps its check
    send(c, CMD_ACT, r, 0, 0, 3'd0, 2, 100, 0);
    wait_cycles(8);
    open_window();
    read_at_withdrawal(c, r, CMD_RD);
    plant("code_in_flight", in_flight);
    send(c, CMD_PREAB, r);
    wait_cycles(SETTLE);

    // issued in the second cycle with the acknowledge low
    open_window();
    @(negedge clk);
    mc_phyupd_ack = 1'b0;
    send(c, CMD_MPC, r, 0, MPC_RD_DQCAL);
    move_gate_in_flight(c, r);
    plant("code_in_flight", in_flight + 1);
    mc_phyupd_req = 1'b0;
    wait_cycles(SETTLE);

    // a unit read still in flight at the normal end of a window
    open_window();
    send(c, CMD_MPC, r, 0, MPC_RD_DQCAL);
    read_enables(c);
    @(negedge clk);
    mc_phyupd_req = 1'b0;
    @(negedge clk);
    mc_phyupd_ack = 1'b0;
    gate_code[c][r][0] = gate_code[c][r][0] + 8'd1;
    take_read(c, got, ok);
    wait_cycles(SETTLE);
    centre_codes(0);
    plant("code_in_flight", in_flight + 2);
  endtask

  // only the change inside the burst counts, and a write of the unit cut by its reset is exempt
  task automatic write_code_moves(int c, int r);
    chunk_t data;
    int earlier;
    earlier = u_env.count_of("wr_code_in_flight");
    data = random_chunk();
    data.dmi = '0;
    send(c, CMD_ACT, r, 0, 0, 3'd0, 2, 100, 0);
    wait_cycles(8);
    send(c, CMD_WR, r, 0, 0, 3'd0, 2, 100, 7);
    write_beats(c, data);
    @(negedge clk);
    wr_dq_code[c][r][1][2] = wr_dq_code[c][r][1][2] + 8'd1;
    wait_cycles(SETTLE);
    plant("wr_code_in_flight", earlier);
    centre_codes(0);
    wait_cycles(2);

    send(c, CMD_WR, r, 0, 0, 3'd0, 2, 100, 8);
    write_beats(c, data);
    wait_cycles(int'(sp_wrlat[sp]) + 1);
    wr_dq_code[c][r][1][2] = wr_dq_code[c][r][1][2] + 8'd1;
    wait_cycles(SETTLE);
    check(u_env.count_of("wr_code_in_flight") == earlier + 1, "a code change after the last write data counted");
    centre_codes(0);
    send(c, CMD_PREAB, r);
    wait_cycles(SETTLE);

    send(c, CMD_MPC, r, 0, MPC_WR_FIFO);
    write_beats(c, data);
    u_env.unit_reset();
    wr_dq_code[c][r][0][0] = wr_dq_code[c][r][0][0] + 8'd1;
    wait_cycles(SETTLE);
    check(u_env.count_of("wr_code_in_flight") == earlier + 1, "a code change under a write cut by a reset counted");
    centre_codes(0);
    wait_cycles(2);
  endtask

  task automatic test_timing();
    chunk_t got;
    logic [7:0] byte0;
    logic [7:0] byte1;
    bit ok;
    int earlier;
    int total;
    int c;
    int r;
    c = 0;
    r = 1;
    total = violations;

    // mpc inside tRFCab and tRPab
    earlier = u_env.count_of("rfc_ab");
    send(c, CMD_REFAB, r);
    wait_cycles(20);
    dqcal(c, r, got, ok);
    plant("rfc_ab", earlier);
    wait_cycles(80);
    earlier = u_env.count_of("rp_ab");
    send(c, CMD_PREAB, r);
    wait_cycles(1);
    send(c, CMD_MRW, r, 32, 8'h55);
    plant("rp_ab", earlier);
    wait_cycles(SETTLE);

    // training command inside tMRD of an mrw
    earlier = u_env.count_of("mrd");
    send(c, CMD_MRW, r, 40, 8'h33);
    wait_cycles(int'(tim.mrw) - 2);
    dqcal(c, r, got, ok);
    plant("mrd", earlier);

    // mr18 before tOSCO
    mrw(c, r, 23, 0);
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    wait_cycles(50);
    send(c, CMD_MPC, r, 0, MPC_OSC_STOP);
    wait_cycles(int'(tim.mrw));
    earlier = u_env.count_of("osco");
    mrr(c, r, 18, byte0, byte1);
    plant("osco", earlier);

    // mr19 while the oscillator runs
    send(c, CMD_MPC, r, 0, MPC_OSC_START);
    wait_cycles(20);
    earlier = u_env.count_of("osc_state");
    mrr(c, r, 19, byte0, byte1);
    plant("osc_state", earlier);
    send(c, CMD_MPC, r, 0, MPC_OSC_STOP);
    wait_cycles(SETTLE);

    // write-leveling pulse too soon after entry, and a read while leveling
    send(c, CMD_MRW, r, 2, 8'h80);
    wait_cycles(2);
    earlier = u_env.count_of("wl_entry");
    send(c, 4'd0, r, 0, 0, PRIM_WL_PULSE);
    plant("wl_entry", earlier);
    wait_cycles(SETTLE);
    samples[c].delete();
    earlier = u_env.count_of("wl_state");
    dqcal(c, r, got, ok);
    plant("wl_state", earlier);
    mrw(c, r, 2, 8'h00);

    // pattern too soon after CBT entry, then a clean exit
    mrw(c, r, 13, 8'h01);
    send(c, 4'd0, r, 0, 0, PRIM_CBT_ENTER);
    wait_cycles(20);
    earlier = u_env.count_of("cbt_entry");
    send(c, 4'd0, r, 0, 6'h3f, PRIM_CBT_PAT);
    plant("cbt_entry", earlier);
    wait_cycles(SETTLE);
    samples[c].delete();
    send(c, 4'd0, r, 0, 0, PRIM_CBT_EXIT);
    wait_cycles(SETTLE);
    mrw(c, r, 13, 8'h00);

    // read FIFO before any write FIFO of the rank
    earlier = u_env.count_of("fifo_state");
    fifo_read(1, 1, got, ok);
    plant("fifo_state", earlier);

    // write code moved under a write burst, then right after its last data cycle
    write_code_moves(c, r);

    // withdrawn acknowledges
    withdrawals(c, r);

    check(violations == total + 14, $sformatf("%0d violations, 14 planted", violations - total));
    u_env.clear_counts();
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "trn_model_all";
    start();
    case (test)
      "trn_model_read_eye": test_read_eye();
      "trn_model_write_eye": test_write_eye();
      "trn_model_osc": test_oscillator();
      "trn_model_edges": test_edges();
      "trn_model_cbt": test_cbt();
      "trn_model_mission": test_mission();
      "trn_model_drift": test_dqsck();
      "trn_model_pll": test_pll();
      "trn_model_faults": test_faults();
      "trn_model_timing": test_timing();
      default: begin
        test_read_eye();
        test_write_eye();
        test_oscillator();
        test_edges();
        test_cbt();
        test_mission();
        test_dqsck();
        test_pll();
        test_faults();
        u_env.clear_faults();
        check(violations == 0, $sformatf("%0d model violations before the planted ones", violations
              ));
        test_timing();
      end
    endcase
    wait_cycles(40);
    if (test != "trn_model_timing" && test != "trn_model_all")
      check(violations == 0, $sformatf("%0d model violations", violations));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST %s PASSED", test);
    else $error("TEST %s FAILED", test);
    $finish;
  end

endmodule
