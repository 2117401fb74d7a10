module tb_model_chain;
  timeunit 1ns; timeprecision 1ps;

  import fly_pkg::*;
  import timing_mon_pkg::*;

  localparam int CHANNELS = NUM_CH;
  localparam int RANKS = NUM_RANKS;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   dram_reset_n;

  logic        [CHANNELS-1:0]                             phy_cmd_valid;
  logic        [CHANNELS-1:0][             3:0]           phy_cmd;
  logic        [CHANNELS-1:0][       RANKS-1:0]           phy_cs;
  logic        [CHANNELS-1:0][      BANK_W-1:0]           phy_bank;
  logic        [CHANNELS-1:0][       ROW_W-1:0]           phy_row;
  logic        [CHANNELS-1:0][       COL_W-1:0]           phy_col;
  logic        [CHANNELS-1:0][        MA_W-1:0]           phy_ma;
  logic        [CHANNELS-1:0][        OP_W-1:0]           phy_op;
  logic        [CHANNELS-1:0]                             phy_wrdata_en;
  logic        [CHANNELS-1:0][  AXI_DATA_W-1:0]           phy_wrdata;
  logic        [CHANNELS-1:0][  AXI_STRB_W-1:0]           phy_wrdata_mask;
  logic        [CHANNELS-1:0]                             phy_rddata_en;
  logic        [CHANNELS-1:0]                             phy_rddata_valid;
  logic        [CHANNELS-1:0][  AXI_DATA_W-1:0]           phy_rddata;
  logic                                                   phy_init_start;
  logic        [    SP_W-1:0]                             phy_init_freq;
  logic                                                   phy_init_complete;
  logic                                                   phy_ctrlupd_req;
  logic                                                   phy_ctrlupd_ack;
  logic                                                   phy_phyupd_req;
  logic                                                   phy_phyupd_ack;

  logic        [CHANNELS-1:0]                             dev_cmd_valid;
  logic        [CHANNELS-1:0][             3:0]           dev_cmd;
  logic        [CHANNELS-1:0][       RANKS-1:0]           dev_cs;
  logic        [CHANNELS-1:0][      BANK_W-1:0]           dev_bank;
  logic        [CHANNELS-1:0][       ROW_W-1:0]           dev_row;
  logic        [CHANNELS-1:0][       COL_W-1:0]           dev_col;
  logic        [CHANNELS-1:0][        MA_W-1:0]           dev_ma;
  logic        [CHANNELS-1:0][        OP_W-1:0]           dev_op;
  logic        [CHANNELS-1:0]                             dev_wr_valid;
  logic        [CHANNELS-1:0][     CHUNK_W-1:0]           dev_wr_data;
  logic        [CHANNELS-1:0][CHUNK_STRB_W-1:0]           dev_wr_mask;
  logic        [CHANNELS-1:0]                             dev_rd_valid;
  logic        [CHANNELS-1:0][     CHUNK_W-1:0]           dev_rd_data;

  logic        [    SP_W-1:0]                             phy_sp;
  logic        [    SP_W-1:0]                             clock_sp;
  int unsigned                                            phy_violations;
  int unsigned                                            dev_violations    [CHANNELS];
  logic        [        31:0]                             mon_violations    [CHANNELS];
  logic        [CHANNELS-1:0][       RANKS-1:0][1:0][7:0] mr4;

  timing_t                                                tim               [  NUM_SP];
  timing_t                                                active_tim;
  int                                                     active_sp;

  phy_model u_phy (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_rst_n       (rst_n),
      .sp_wrlat         ({tim[2].wrlat, tim[1].wrlat, tim[0].wrlat}),
      .sp_rddata_en     ({tim[2].rddata_en, tim[1].rddata_en, tim[0].rddata_en}),
      .sp_rdlat         ({tim[2].rdlat, tim[1].rdlat, tim[0].rdlat}),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd          (phy_cmd),
      .phy_cs           (phy_cs),
      .phy_bank         (phy_bank),
      .phy_row          (phy_row),
      .phy_col          (phy_col),
      .phy_ma           (phy_ma),
      .phy_op           (phy_op),
      .phy_wrdata_en    (phy_wrdata_en),
      .phy_wrdata       (phy_wrdata),
      .phy_wrdata_mask  (phy_wrdata_mask),
      .phy_rddata_en    (phy_rddata_en),
      .phy_rddata_valid (phy_rddata_valid),
      .phy_rddata       (phy_rddata),
      .phy_init_start   (phy_init_start),
      .phy_init_freq    (phy_init_freq),
      .phy_init_complete(phy_init_complete),
      .phy_ctrlupd_req  (phy_ctrlupd_req),
      .phy_ctrlupd_ack  (phy_ctrlupd_ack),
      .phy_phyupd_req   (phy_phyupd_req),
      .phy_phyupd_ack   (phy_phyupd_ack),
      .dev_cmd_valid    (dev_cmd_valid),
      .dev_cmd          (dev_cmd),
      .dev_cs           (dev_cs),
      .dev_bank         (dev_bank),
      .dev_row          (dev_row),
      .dev_col          (dev_col),
      .dev_ma           (dev_ma),
      .dev_op           (dev_op),
      .dev_wr_valid     (dev_wr_valid),
      .dev_wr_data      (dev_wr_data),
      .dev_wr_mask      (dev_wr_mask),
      .dev_rd_valid     (dev_rd_valid),
      .dev_rd_data      (dev_rd_data),
      .sp               (phy_sp),
      .clock_sp         (clock_sp),
      .init_cycles      (16'd20),
      .init_no_answer   (1'b0),
      .init_no_finish   (1'b0),
      .ctrlupd_cycles   (16'd2),
      .ctrlupd_no_answer(1'b0),
      .phyupd_request   (1'b0),
      .phyupd_cycles    (16'd4),
      .phyupd_stuck     (1'b0),
      .violations       (phy_violations)
  );

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    lpddr4_dev #(
        .CHANNEL(ch),
        .RANKS  (RANKS)
    ) u_dev (
        .clk         (clk),
        .dram_reset_n(dram_reset_n),
        .byte_mode   (1'b0),
        .ref_per_bank(1'b0),
        .tim         (tim[0]),
        .tck_ns      (1.875),
        .mr4         (mr4[ch]),
        .cmd_valid   (dev_cmd_valid[ch]),
        .cmd         (dev_cmd[ch]),
        .cs          (dev_cs[ch]),
        .bank        (dev_bank[ch]),
        .row         (dev_row[ch]),
        .col         (dev_col[ch]),
        .ma          (dev_ma[ch]),
        .op          (dev_op[ch]),
        .wr_valid    (dev_wr_valid[ch]),
        .wr_data     (dev_wr_data[ch]),
        .wr_mask     (dev_wr_mask[ch]),
        .rd_valid    (dev_rd_valid[ch]),
        .rd_data     (dev_rd_data[ch]),
        .rd_dmi      (),
        .prim_valid  (1'b0),
        .prim        (3'd0),
        .dqs2dq_fs   ('0),
        .echo_valid  (),
        .echo        (),
        .cbt_mode    (),
        .wl_mode     (),
        .vref_ca     (),
        .vref_dq     (),
        .fsp_op      (),
        .fsp_wr      (),
        .violations  (dev_violations[ch])
    );

    timing_mon #(
        .RANKS(RANKS)
    ) u_mon (
        .clk         (clk),
        .rst_n       (rst_n),
        .tim         (active_tim),
        .derate      (1'b0),
        .dram_reset_n(dram_reset_n),
        .cmd_valid   (phy_cmd_valid[ch]),
        .cmd         (phy_cmd[ch]),
        .cs          (phy_cs[ch]),
        .bank        (phy_bank[ch]),
        .row         (phy_row[ch]),
        .op          (phy_op[ch]),
        .wrdata_en   (phy_wrdata_en[ch]),
        .rddata_en   (phy_rddata_en[ch]),
        .rule_fail   (),
        .violations  (mon_violations[ch])
    );
  end

  // clock of the set point the phy runs
  real half_period[NUM_SP] = '{0.9375, 1.875, 3.75};

  initial begin
    clk = 1'b0;
    forever begin
      #(half_period[clock_sp==='x?0 : clock_sp]) clk = 1'b1;
      #(half_period[clock_sp==='x?0 : clock_sp]) clk = 1'b0;
    end
  end

  function automatic timing_t profile(int set_point);
    int values[NUM_SP][30] = '{
        '{
            10,
            10,
            12,
            23,
            33,
            4,
            22,
            4,
            16,
            14,
            10,
            2,
            8,
            3,
            48,
            4,
            4,
            4,
            4,
            5,
            150,
            75,
            154,
            534,
            16,
            8,
            5,
            4,
            2082,
            260
        },
        '{
            5,
            5,
            6,
            12,
            17,
            2,
            11,
            2,
            8,
            7,
            5,
            2,
            8,
            2,
            24,
            2,
            2,
            2,
            2,
            3,
            75,
            38,
            77,
            267,
            8,
            4,
            3,
            3,
            1041,
            130
        },
        '{
            3,
            3,
            3,
            6,
            9,
            1,
            6,
            1,
            4,
            4,
            3,
            2,
            8,
            1,
            12,
            1,
            1,
            1,
            1,
            2,
            38,
            19,
            39,
            134,
            4,
            2,
            2,
            2,
            520,
            65
        }
    };
    timing_t t;
    int v[30];
    v = values[set_point];
    t = '{
        rcd: 8'(v[0]),
        rp_pb: 8'(v[1]),
        rp_ab: 8'(v[2]),
        ras: 8'(v[3]),
        rc: 8'(v[4]),
        rrd: 8'(v[5]),
        faw: 8'(v[6]),
        rtp: 8'(v[7]),
        wtp: 8'(v[8]),
        wtr: 8'(v[9]),
        rtw: 8'(v[10]),
        ccd: 8'(v[11]),
        ccdmw: 8'(v[12]),
        rtrs: 8'(v[13]),
        pbr2pbr: 8'(v[14]),
        pbr2act: 8'(v[15]),
        xp: 8'(v[16]),
        cke: 8'(v[17]),
        mrr: 8'(v[18]),
        mrw: 8'(v[19]),
        rfc_ab: 10'(v[20]),
        rfc_pb: 10'(v[21]),
        xsr: 10'(v[22]),
        zqcal: 10'(v[23]),
        zqlat: 8'(v[24]),
        rddata_en: 8'(v[25]),
        wrlat: 8'(v[26]),
        rdlat: 8'(v[27]),
        refi: 16'(v[28]),
        refi_pb: 16'(v[29]),
        d_rcd: 4'd1,
        d_ras: 4'd1,
        d_rp: 4'd1,
        d_rc: 4'd1,
        d_rrd: 4'd1
    };
    return t;
  endfunction

  // controller stand-in: data enables and write data of the active set point
  bit   [          63:0] rd_slots  [CHANNELS];
  bit   [          63:0] wr_slots  [CHANNELS];
  logic [   CHUNK_W-1:0] wr_chunk  [CHANNELS] [$];
  logic [   CHUNK_W-1:0] wr_current[CHANNELS];
  int                    wr_beat   [CHANNELS];
  logic [   CHUNK_W-1:0] rd_chunk  [CHANNELS] [$];
  logic [AXI_DATA_W-1:0] rd_low    [CHANNELS];
  int                    rd_beat   [CHANNELS];

  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      rd_slots[c] = rd_slots[c] >> 1;
      wr_slots[c] = wr_slots[c] >> 1;
      if (phy_cmd_valid[c] && (phy_cmd[c] == CMD_RD || phy_cmd[c] == CMD_MRR)) begin
        rd_slots[c][int'(active_tim.rddata_en)-1] = 1'b1;
        rd_slots[c][int'(active_tim.rddata_en)]   = 1'b1;
      end
      if (phy_cmd_valid[c] && (phy_cmd[c] == CMD_WR || phy_cmd[c] == CMD_MWR)) begin
        wr_slots[c][int'(active_tim.wrlat)-1] = 1'b1;
        wr_slots[c][int'(active_tim.wrlat)]   = 1'b1;
      end
      phy_rddata_en[c] <= rd_slots[c][0];
      phy_wrdata_en[c] <= wr_slots[c][0];
      if (wr_slots[c][0]) begin
        if (wr_beat[c] == 0) wr_current[c] = wr_chunk[c].pop_front();
        phy_wrdata[c] <= wr_current[c][AXI_DATA_W*wr_beat[c]+:AXI_DATA_W];
        phy_wrdata_mask[c] <= '0;
        wr_beat[c] = 1 - wr_beat[c];
      end
      if (phy_rddata_valid[c]) begin
        if (rd_beat[c] == 0) rd_low[c] = phy_rddata[c];
        else rd_chunk[c].push_back({phy_rddata[c], rd_low[c]});
        rd_beat[c] = 1 - rd_beat[c];
      end
    end
  end

  longint cycle;
  longint last_cycle;

  task automatic tick();
    @(negedge clk);
    cycle++;
    phy_cmd_valid = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  // same command on both channels
  task automatic send(int gap, logic [3:0] code, logic [RANKS-1:0] rank_mask, int bank_index = 0,
                      int row_index = 0, int col_index = 0, int address = 0,
                      logic [7:0] operand = '0, int swap_to = -1);
    while (cycle < last_cycle + longint'(gap)) tick();
    for (int c = 0; c < CHANNELS; c++) begin
      phy_cmd_valid[c] = 1'b1;
      phy_cmd[c] = code;
      phy_cs[c] = rank_mask;
      phy_bank[c] = BANK_W'(bank_index);
      phy_row[c] = ROW_W'(row_index);
      phy_col[c] = COL_W'(col_index + c);
      phy_ma[c] = MA_W'(address);
      phy_op[c] = operand;
    end
    last_cycle = cycle;
    tick();
    // the marked command switches the active bank for the cycles after it
    if (swap_to >= 0) begin
      active_sp  = swap_to;
      active_tim = tim[swap_to];
    end
  endtask

  function automatic logic [CHUNK_W-1:0] chunk_pattern(int seed);
    logic [CHUNK_W-1:0] value;
    for (int i = 0; i < CHUNK_BYTES; i++) value[8*i+:8] = 8'(seed * 29 + i * 3);
    return value;
  endfunction

  int passed;
  int failed;

  function automatic void verdict(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // write a chunk on each channel and read it back
  task automatic write_read(int row_index, int seed);
    timing_t t;
    t = active_tim;
    for (int c = 0; c < CHANNELS; c++) wr_chunk[c].push_back(chunk_pattern(seed + c));
    send(1, CMD_ACT, 2'b01, 3, row_index);
    send(int'(t.rcd), CMD_WR, 2'b01, 3, row_index, 5);
    send(int'(t.wtr), CMD_RD, 2'b01, 3, row_index, 5);
    send(int'(t.ras), CMD_PRE, 2'b01, 3);
    wait_cycles(int'(t.rddata_en) + int'(t.rdlat) + 4);
    for (int c = 0; c < CHANNELS; c++) begin
      verdict(rd_chunk[c].size() == 1 && rd_chunk[c][0] == chunk_pattern(seed + c), $sformatf(
              "ch%0d read back at set point %0d", c, active_sp));
      rd_chunk[c].delete();
    end
    verdict(g_channel[0].u_dev.peek(0, 3, ROW_W'(row_index), COL_W'(5)) == chunk_pattern(seed),
            $sformatf("ch0 stored at set point %0d", active_sp));
    last_cycle = cycle + longint'(t.rp_pb) - 1;
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "model_chain";
    for (int s = 0; s < NUM_SP; s++) tim[s] = profile(s);
    active_sp = 0;
    active_tim = tim[0];
    mr4 = {CHANNELS * RANKS * 2{8'h03}};
    phy_cmd_valid = '0;
    phy_cmd = '0;
    phy_cs = '0;
    phy_bank = '0;
    phy_row = '0;
    phy_col = '0;
    phy_ma = '0;
    phy_op = '0;
    phy_wrdata = '0;
    phy_wrdata_mask = '0;
    phy_init_start = 1'b0;
    phy_init_freq = '0;
    phy_ctrlupd_req = 1'b0;
    phy_phyupd_ack = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      rd_slots[c] = '0;
      wr_slots[c] = '0;
      wr_beat[c]  = 0;
      rd_beat[c]  = 0;
    end
    cycle = 0;
    last_cycle = 0;
    rst_n = 1'b0;
    dram_reset_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    // initialization at set point 0
    dram_reset_n = 1'b1;
    wait_cycles(2);
    send(1, CMD_MRW, 2'b11, 0, 0, 0, 13, 8'h40);
    send(int'(active_tim.mrw), CMD_MRW, 2'b11, 0, 0, 0, 2, 8'h36);
    send(int'(active_tim.mrw), CMD_MPC, 2'b11, 0, 0, 0, 0, MPC_ZQCAL_START);
    send(int'(active_tim.zqcal), CMD_MPC, 2'b11, 0, 0, 0, 0, MPC_ZQCAL_LATCH);
    last_cycle = last_cycle + longint'(active_tim.zqlat) - 1;
    write_read(100, 1);

    // switch to set point 2: the MR13 write is the marked command
    send(1, CMD_PREAB, 2'b11);
    send(int'(active_tim.rp_ab), CMD_MRW, 2'b11, 0, 0, 0, 13, 8'h80, 2);
    wait_cycles(int'(tim[0].mrw));
    phy_init_freq  = 2'd2;
    phy_init_start = 1'b1;
    wait (phy_init_complete == 1'b0);
    wait (phy_init_complete == 1'b1);
    tick();
    phy_init_start = 1'b0;
    tick();
    verdict(phy_sp == 2'd2 && clock_sp == 2'd2, "phy and clock at set point 2");
    verdict(g_channel[1].u_dev.fsp_op == 2'b11, "both ranks on FSP 1");
    write_read(200, 7);

    // and back to set point 0
    send(1, CMD_MRW, 2'b11, 0, 0, 0, 13, 8'h40, 0);
    wait_cycles(int'(tim[2].mrw));
    phy_init_freq  = 2'd0;
    phy_init_start = 1'b1;
    wait (phy_init_complete == 1'b0);
    wait (phy_init_complete == 1'b1);
    tick();
    phy_init_start = 1'b0;
    tick();
    write_read(300, 13);
    send(1, CMD_REFAB, 2'b11);
    wait_cycles(int'(active_tim.rfc_ab));

    verdict(phy_violations == 0, $sformatf("phy model: %0d violations", phy_violations));
    for (int c = 0; c < CHANNELS; c++) begin
      verdict(dev_violations[c] == 0, $sformatf("device ch%0d: %0d violations", c, dev_violations[c]
              ));
      verdict(mon_violations[c] == 0, $sformatf(
              "monitor ch%0d: %0d violations", c, mon_violations[c]));
    end
    $display("model_chain: %0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED", test_name);
    $finish;
  end

endmodule
