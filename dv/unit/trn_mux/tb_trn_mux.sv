module tb_trn_mux;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int SLOTS = 64;
  localparam int RDEN = 4;
  localparam int WRL = 3;
  localparam int QUIET = RDEN + 4;
  localparam int RDLAT_MAX = 30;

  // tags of the read enables, in the order their beats return
  typedef enum logic {
    TAG_MC   = 1'b0,
    TAG_UNIT = 1'b1
  } tag_e;

  logic   clk;
  logic   rst_n;
  logic   mc_rst_n;
  int     errors;
  int     checks;
  string  test_name;
  int     latency;
  int     cycles;
  longint now;

  logic [NUM_CH-1:0]                 mc_cmd_valid;
  logic [NUM_CH-1:0][3:0]            mc_cmd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  mc_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]     mc_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]      mc_row;
  logic [NUM_CH-1:0][COL_W-1:0]      mc_col;
  logic [NUM_CH-1:0][MA_W-1:0]       mc_ma;
  logic [NUM_CH-1:0][OP_W-1:0]       mc_op;
  logic [NUM_CH-1:0]                 mc_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] mc_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] mc_wrdata_mask;
  logic [NUM_CH-1:0]                 mc_rddata_en;
  logic [NUM_CH-1:0]                 mc_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] mc_rddata;
  logic [NUM_CH-1:0]                 phy_cmd_valid;
  logic [NUM_CH-1:0][3:0]            phy_cmd;
  logic [NUM_CH-1:0][2:0]            phy_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  phy_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]     phy_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]      phy_row;
  logic [NUM_CH-1:0][COL_W-1:0]      phy_col;
  logic [NUM_CH-1:0][MA_W-1:0]       phy_ma;
  logic [NUM_CH-1:0][OP_W-1:0]       phy_op;
  logic [NUM_CH-1:0]                 phy_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask;
  logic [NUM_CH-1:0]                 phy_rddata_en;
  logic [NUM_CH-1:0]                 phy_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata;
  logic [NUM_CH-1:0][DMI_W-1:0]      phy_rddata_dmi;
  logic [NUM_CH-1:0]                 phy_sample_valid;
  logic [NUM_CH-1:0][15:0]           phy_sample;

  fly_trn_own_if u_own ();
  fly_trn_bus_if u_bus [NUM_CH] ();
  fly_trn_rd_if  u_rd [NUM_CH] ();
  fly_trn_mon_if u_mon ();

  fly_trn_mux u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_cmd_valid    (mc_cmd_valid),
    .mc_cmd          (mc_cmd),
    .mc_cs           (mc_cs),
    .mc_bank         (mc_bank),
    .mc_row          (mc_row),
    .mc_col          (mc_col),
    .mc_ma           (mc_ma),
    .mc_op           (mc_op),
    .mc_wrdata_en    (mc_wrdata_en),
    .mc_wrdata       (mc_wrdata),
    .mc_wrdata_mask  (mc_wrdata_mask),
    .mc_rddata_en    (mc_rddata_en),
    .mc_rddata_valid (mc_rddata_valid),
    .mc_rddata       (mc_rddata),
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
    .own             (u_own.mux),
    .bus             (u_bus),
    .rd              (u_rd),
    .mon             (u_mon.mux)
  );

  bind fly_trn_mux fly_trn_mux_sva #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .take            (own.take),
    .owner           (owner_q),
    .mc_rest         (mc_rest),
    .unit_rest       (unit_rest),
    .mc_cmd_valid    (mc_cmd_valid),
    .unit_cmd_valid  (unit_cmd_valid),
    .phy_cmd_valid   (phy_cmd_valid),
    .mc_group        (mc_group),
    .unit_group      (unit_group),
    .phy_group       (phy_group),
    .unit_prim       (unit_prim),
    .phy_prim        (phy_prim),
    .mc_wrdata_en    (mc_wrdata_en),
    .unit_wrdata_en  (unit_wrdata_en),
    .mc_rddata_en    (mc_rddata_en),
    .unit_rddata_en  (unit_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .unit_beat_valid (unit_beat),
    .mc_rddata_valid (mc_rddata_valid),
    .rd_cmd          (rd_type),
    .wr_cmd          (wr_type)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // unit side in flat form
  logic [NUM_CH-1:0]                 unit_cmd_valid;
  cmd_e [NUM_CH-1:0]                 unit_cmd;
  prim_e [NUM_CH-1:0]                unit_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  unit_cs;
  logic [NUM_CH-1:0][OP_W-1:0]       unit_op;
  logic [NUM_CH-1:0][ROW_W-1:0]      unit_row;
  logic [NUM_CH-1:0]                 unit_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] unit_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] unit_wrdata_mask;
  logic [NUM_CH-1:0]                 unit_rddata_en;
  logic                              take;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_bus
    assign u_bus[c].cmd_valid   = unit_cmd_valid[c];
    assign u_bus[c].cmd         = unit_cmd[c];
    assign u_bus[c].prim        = unit_prim[c];
    assign u_bus[c].cs          = unit_cs[c];
    assign u_bus[c].bank        = BANK_W'(c + 1);
    assign u_bus[c].row         = unit_row[c];
    assign u_bus[c].col         = '0;
    assign u_bus[c].ma          = MA_W'(c);
    assign u_bus[c].op          = unit_op[c];
    assign u_bus[c].wrdata_en   = unit_wrdata_en[c];
    assign u_bus[c].wrdata      = unit_wrdata[c];
    assign u_bus[c].wrdata_mask = unit_wrdata_mask[c];
    assign u_bus[c].rddata_en   = unit_rddata_en[c];
  end
  assign u_own.take = take;

  logic [NUM_CH-1:0]                 rd_beat_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] rd_beat;
  logic [NUM_CH-1:0][DMI_W-1:0]      rd_beat_dmi;
  logic [NUM_CH-1:0]                 rd_sample_valid;
  logic [NUM_CH-1:0][15:0]           rd_sample;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_rd
    assign rd_beat_valid[c]   = u_rd[c].beat_valid;
    assign rd_beat[c]         = u_rd[c].beat;
    assign rd_beat_dmi[c]     = u_rd[c].beat_dmi;
    assign rd_sample_valid[c] = u_rd[c].sample_valid;
    assign rd_sample[c]       = u_rd[c].sample;
  end

  // schedules of read enables and write data, shared by both sides as a controller and the engines
  // would keep them apart; each slot holds its side
  bit   rden_busy[NUM_CH][SLOTS];
  tag_e rden_tag[NUM_CH][SLOTS];
  bit   wren_busy[NUM_CH][SLOTS];
  tag_e wren_tag[NUM_CH][SLOTS];

  // phy: a beat per read enable after a fixed latency
  bit   beat_due[NUM_CH][SLOTS];
  tag_e beat_side[NUM_CH][SLOTS];
  tag_e beat_owner[NUM_CH];
  tag_e order[NUM_CH][$];
  int   rd_owed[NUM_CH];
  int   wr_owed[NUM_CH];
  int   unit_beats;
  int   mc_beats;
  int   mc_enables;
  int   unit_enables;
  int   stray_beats;
  int   withdrawals;
  int   switches;

  // reference owner
  bit   owner_ref;
  int   mc_quiet;

  // directed traffic: a read wherever the schedule has room
  bit   mc_dense;
  bit   unit_dense;

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  function automatic bit mc_at_rest();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < order[c].size(); i++) if (order[c][i] == TAG_MC) return 0;
      if (mc_wrdata_en[c] || mc_rddata_en[c]) return 0;
    end
    return 1;
  endfunction

  function automatic bit unit_at_rest();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < order[c].size(); i++) if (order[c][i] == TAG_UNIT) return 0;
      if (unit_wrdata_en[c]) return 0;
    end
    return 1;
  endfunction

  function automatic bit schedule_free(int c, int offset);
    int slot;
    slot = int'((now + offset) % SLOTS);
    return !rden_busy[c][slot] && !rden_busy[c][(slot + 1) % SLOTS]
        && !wren_busy[c][slot] && !wren_busy[c][(slot + 1) % SLOTS];
  endfunction

  function automatic bit schedule_idle(tag_e side);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (rden_busy[c][s] && rden_tag[c][s] == side) return 0;
        if (wren_busy[c][s] && wren_tag[c][s] == side) return 0;
      end
    end
    return 1;
  endfunction

  // a reset of one side cancels the enables that it still owed
  function automatic void cancel(tag_e side);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (rden_busy[c][s] && rden_tag[c][s] == side) rden_busy[c][s] = 0;
        if (wren_busy[c][s] && wren_tag[c][s] == side) wren_busy[c][s] = 0;
      end
    end
  endfunction

  function automatic void book(int c, bit write, int offset, tag_e side);
    for (int b = 0; b < 2; b++) begin
      if (write) begin
        wren_busy[c][(now + offset + b) % SLOTS] = 1;
        wren_tag[c][(now + offset + b) % SLOTS]  = side;
      end else begin
        rden_busy[c][(now + offset + b) % SLOTS] = 1;
        rden_tag[c][(now + offset + b) % SLOTS]  = side;
      end
    end
  endfunction

  // drive one cycle of both sides
  task automatic drive_cycle(bit mc_may, bit unit_may);
    for (int c = 0; c < NUM_CH; c++) begin
      int  slot;
      bit  mc_rd;
      bit  mc_wr;
      slot = int'(now % SLOTS);

      // enables owed at the start of the cycle, before this cycle's commands book theirs
      rd_owed[c] = 0;
      wr_owed[c] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        rd_owed[c] += rden_busy[c][s];
        wr_owed[c] += wren_busy[c][s];
      end

      // data groups due now
      mc_rddata_en[c]   = rden_busy[c][slot] && rden_tag[c][slot] == TAG_MC;
      unit_rddata_en[c] = rden_busy[c][slot] && rden_tag[c][slot] == TAG_UNIT;
      mc_wrdata_en[c]   = wren_busy[c][slot] && wren_tag[c][slot] == TAG_MC;
      unit_wrdata_en[c] = wren_busy[c][slot] && wren_tag[c][slot] == TAG_UNIT;
      rden_busy[c][slot] = 0;
      wren_busy[c][slot] = 0;
      mc_wrdata[c]       = {$urandom, $urandom, $urandom, $urandom};
      mc_wrdata_mask[c]  = $urandom;
      unit_wrdata[c]      = {$urandom, $urandom, $urandom, $urandom};
      unit_wrdata_mask[c] = $urandom;

      // controller command
      mc_cmd_valid[c] = 1'b0;
      mc_cmd[c] = $urandom;
      mc_cs[c] = $urandom;
      mc_bank[c] = $urandom;
      mc_row[c] = $urandom;
      mc_col[c] = $urandom;
      mc_ma[c] = $urandom;
      case ($urandom_range(0, 3))
        0, 1: mc_op[c] = MPC_RD_FIFO;
        2: mc_op[c] = MPC_WR_FIFO;
        default: mc_op[c] = OP_W'($urandom);
      endcase
      if (mc_dense) begin
        mc_cmd[c] = CMD_RD;
      end
      if (mc_may && (mc_dense || $urandom_range(0, 2) == 0)) begin
        mc_cmd_valid[c] = 1'b1;
        mc_rd = mc_cmd[c] inside {CMD_RD, CMD_MRR}
            || (mc_cmd[c] == CMD_MPC && mc_op[c] inside {MPC_RD_FIFO, MPC_RD_DQCAL});
        mc_wr = mc_cmd[c] inside {CMD_WR, CMD_MWR} || (mc_cmd[c] == CMD_MPC && mc_op[c] == MPC_WR_FIFO);
        if (mc_rd || mc_wr) begin
          if (!schedule_free(c, mc_wr ? WRL : RDEN)) mc_cmd_valid[c] = 1'b0;
          else book(c, mc_wr, mc_wr ? WRL : RDEN, TAG_MC);
        end
      end

      // unit command: a read, a write fifo, or a primitive
      unit_cmd_valid[c] = 1'b0;
      unit_cmd[c] = cmd_e'($urandom);
      unit_prim[c] = PRIM_NONE;
      unit_cs[c] = $urandom;
      unit_row[c] = $urandom;
      unit_op[c] = $urandom;
      if (unit_may && (unit_dense || $urandom_range(0, 2) == 0)) begin
        case (unit_dense ? 0 : $urandom_range(0, 3))
          0: begin
            unit_cmd[c] = CMD_MPC;
            unit_op[c]  = MPC_RD_DQCAL;
          end
          1: begin
            unit_cmd[c] = CMD_MPC;
            unit_op[c]  = MPC_WR_FIFO;
          end
          2: begin
            unit_cmd[c] = CMD_MRR;
          end
          default: begin
            unit_cmd[c]  = CMD_NOP;
            unit_prim[c] = prim_e'($urandom_range(1, 6));
          end
        endcase
        if (unit_prim[c] != PRIM_NONE) begin
          unit_cmd_valid[c] = 1'b1;
        end else if (schedule_free(c, (unit_op[c] == MPC_WR_FIFO && unit_cmd[c] == CMD_MPC) ? WRL : RDEN)) begin
          unit_cmd_valid[c] = 1'b1;
          if (unit_cmd[c] == CMD_MPC && unit_op[c] == MPC_WR_FIFO) book(c, 1, WRL, TAG_UNIT);
          else book(c, 0, RDEN, TAG_UNIT);
        end
      end

      // returning beats and samples
      phy_rddata_valid[c] = beat_due[c][slot];
      beat_owner[c]       = beat_side[c][slot];
      beat_due[c][slot]   = 0;
      phy_rddata[c]       = {$urandom, $urandom, $urandom, $urandom};
      phy_rddata_dmi[c]   = $urandom;
      phy_sample_valid[c] = $urandom_range(0, 1);
      phy_sample[c]       = $urandom;
    end
  endtask

  // checks of one cycle, between the edges
  task automatic check_cycle();
    bit owner_next;

    // the owner of the next cycle, from the beats outstanding at the start of this one
    owner_next = owner_ref;
    if (!rst_n) begin
      owner_next = 0;
    end else if (!owner_ref && take && mc_at_rest() && unit_at_rest()) begin
      owner_next = 1;
      switches++;
    end else if (owner_ref && !take) begin
      owner_next = 0;
    end

    for (int c = 0; c < NUM_CH; c++) begin
      bit   rd_type;
      bit   wr_type;
      tag_e tag;
      int   due;
      due = order[c].size();
      checks++;

      // owner and command group
      if (u_own.owner !== owner_ref) fail($sformatf("owner %b, expected %b", u_own.owner, owner_ref));
      if (owner_ref) begin
        if (phy_cmd_valid[c] !== unit_cmd_valid[c] || phy_cmd[c] !== unit_cmd[c] || phy_prim[c] !== unit_prim[c]
            || phy_cs[c] !== unit_cs[c] || phy_op[c] !== unit_op[c] || phy_row[c] !== unit_row[c]
            || phy_bank[c] !== BANK_W'(c + 1) || phy_ma[c] !== MA_W'(c)) begin
          fail($sformatf("ch%0d command group not the unit's", c));
        end
      end else begin
        if (phy_cmd_valid[c] !== mc_cmd_valid[c] || phy_cmd[c] !== mc_cmd[c] || phy_prim[c] !== 3'd0
            || phy_cs[c] !== mc_cs[c] || phy_op[c] !== mc_op[c] || phy_row[c] !== mc_row[c]
            || phy_bank[c] !== mc_bank[c] || phy_col[c] !== mc_col[c] || phy_ma[c] !== mc_ma[c]) begin
          fail($sformatf("ch%0d command group not the controller's", c));
        end
      end

      // write data and read enables
      if (phy_wrdata_en[c] !== (mc_wrdata_en[c] || unit_wrdata_en[c])) fail("phy_wrdata_en wrong");
      if (unit_wrdata_en[c] && (phy_wrdata[c] !== unit_wrdata[c] || phy_wrdata_mask[c] !== unit_wrdata_mask[c])) begin
        fail("unit write data not passed");
      end
      if (!unit_wrdata_en[c] && (phy_wrdata[c] !== mc_wrdata[c] || phy_wrdata_mask[c] !== mc_wrdata_mask[c])) begin
        fail("controller write data not passed");
      end
      if (phy_rddata_en[c] !== (mc_rddata_en[c] || unit_rddata_en[c])) fail("phy_rddata_en wrong");

      // read beats to the owner at the head of the queue, to the controller when it is empty
      if (phy_rddata_valid[c]) begin
        if (order[c].size() == 0) begin
          stray_beats++;
          if (rd_beat_valid[c] !== 1'b0 || mc_rddata_valid[c] !== 1'b1) fail($sformatf("ch%0d beat with the queue empty routed wrong", c));
        end else begin
          tag = order[c].pop_front();
          if (tag != beat_owner[c]) fail($sformatf("ch%0d beat of the %s found the %s at the head of the queue", c,
                                                   beat_owner[c].name(), tag.name()));
          if (tag == TAG_UNIT) unit_beats++;
          else mc_beats++;
          if (rd_beat_valid[c] !== (tag == TAG_UNIT) || mc_rddata_valid[c] !== (tag == TAG_MC)) begin
            fail($sformatf("ch%0d beat of the %s routed wrong", c, tag.name()));
          end
        end
      end else if (rd_beat_valid[c] !== 1'b0 || mc_rddata_valid[c] !== 1'b0) begin
        fail("beat valid without a phy beat");
      end
      if (mc_rddata[c] !== phy_rddata[c] || rd_beat[c] !== phy_rddata[c] || rd_beat_dmi[c] !== phy_rddata_dmi[c]) begin
        fail("read data not passed");
      end
      if (rd_sample_valid[c] !== phy_sample_valid[c] || rd_sample[c] !== phy_sample[c]) fail("sample not passed");

      // monitor: controller commands as they arrive, bursts in flight on the phy side
      if (u_mon.mc_cmd_valid[c] !== mc_cmd_valid[c] || u_mon.mc_cmd[c] !== mc_cmd[c] || u_mon.mc_cs[c] !== mc_cs[c]) begin
        fail("monitor of controller commands wrong");
      end
      rd_type = phy_cmd_valid[c] && phy_prim[c] == 0 && (phy_cmd[c] inside {CMD_RD, CMD_MRR}
          || (phy_cmd[c] == CMD_MPC && phy_op[c] inside {MPC_RD_FIFO, MPC_RD_DQCAL}));
      wr_type = phy_cmd_valid[c] && phy_prim[c] == 0 && (phy_cmd[c] inside {CMD_WR, CMD_MWR}
          || (phy_cmd[c] == CMD_MPC && phy_op[c] == MPC_WR_FIFO));
      if (u_mon.rd_cmd[c] !== rd_type) fail("monitor read command wrong");
      if (u_mon.wr_cmd[c] !== wr_type) fail("monitor write command wrong");
      if (rst_n && mc_rst_n) begin
        if (u_mon.rd_inflight[c] !== (rd_owed[c] != 0 || due != 0)) begin
          fail($sformatf("ch%0d monitor reads in flight %b, %0d enables owed, %0d beats due", c,
                         u_mon.rd_inflight[c], rd_owed[c], due));
        end
        if (u_mon.wr_inflight[c] !== (wr_owed[c] != 0)) begin
          fail($sformatf("ch%0d monitor writes in flight %b, %0d enables owed", c, u_mon.wr_inflight[c],
                         wr_owed[c]));
        end
      end

      // the read enable of this cycle returns after the latency, and the controller's reset empties
      // the queue at the end of its first cycle
      if (phy_rddata_en[c]) begin
        beat_due[c][(now + latency) % SLOTS]  = 1;
        beat_side[c][(now + latency) % SLOTS] = unit_rddata_en[c] ? TAG_UNIT : TAG_MC;
      end
      if (!mc_rst_n) begin
        order[c].delete();
      end else if (phy_rddata_en[c]) begin
        order[c].push_back(unit_rddata_en[c] ? TAG_UNIT : TAG_MC);
        if (unit_rddata_en[c]) unit_enables++;
        else mc_enables++;
      end
    end

    owner_ref = owner_next;
  endtask

  // one clock cycle of stimulus and checks
  task automatic step(bit mc_may, bit unit_may);
    drive_cycle(mc_may, unit_may);
    mc_quiet = (mc_cmd_valid != '0) ? 0 : mc_quiet + 1;
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    #1;
    now++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(0, 0);
  endtask

  // the sequencer takes the bus once the controller has been quiet
  task automatic take_bus();
    take = 1'b1;
    while (!owner_ref) step(0, 0);
  endtask

  function automatic int queued(tag_e side);
    int n = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < order[c].size(); i++) n += (order[c][i] == side);
    end
    return n;
  endfunction

  // windows: the controller goes quiet, take rises, the unit works, then take falls at rest or
  // at once as a withdrawn acknowledge would drop it
  task automatic run_random();
    int  phase_left;
    bit  withdraw;
    latency = $urandom_range(3, 20);
    phase_left = $urandom_range(20, 200);
    repeat (20000) begin
      bit mc_may;
      bit unit_may;
      if (!take) begin
        if (phase_left > 0) phase_left--;
        mc_may = (phase_left > QUIET);
        if (phase_left == 0 && mc_quiet >= QUIET) begin
          take = 1'b1;
          phase_left = $urandom_range(10, 150);
          withdraw = ($urandom_range(0, 3) == 0);
        end
      end else begin
        mc_may = 0;
        if (phase_left > 0 && owner_ref) phase_left--;
        if (phase_left == 0 && (withdraw || unit_at_rest() && schedule_idle(TAG_UNIT))) begin
          take = 1'b0;
          withdrawals += withdraw;
          phase_left = $urandom_range(20, 200);
        end
      end
      unit_may = take && owner_ref && phase_left > RDEN + 4;
      step(mc_may, unit_may);
    end
    $display("latency %0d, switches %0d, withdrawals %0d, unit beats %0d, controller beats %0d, checks %0d",
             latency, switches, withdrawals, unit_beats, mc_beats, checks);
    if (switches <= 10 || unit_beats == 0 || mc_beats == 0) fail("random traffic too thin");
  endtask

  // a reset of the unit with its reads in flight at the longest read latency, and controller reads
  // from the first cycle after it
  task automatic run_unit_reset();
    latency = RDLAT_MAX;
    for (int round = 0; round < 6; round++) begin
      int mc_enables_before;
      int unit_beats_before;
      int cut;

      // controller traffic, then a window whose reads fill the queue
      repeat ($urandom_range(20, 60)) step(1, 0);
      idle(QUIET + latency + 2);
      take_bus();
      unit_dense = 1;
      cut = $urandom_range(latency - 8, latency + 4);
      repeat (cut) step(0, 1);
      unit_dense = 0;
      if (queued(TAG_UNIT) == 0) fail("no read of the unit in flight at its reset");

      // the unit's reset: its owed enables are cancelled, its beats still return
      mc_enables_before = mc_enables;
      unit_beats_before = unit_beats;
      rst_n = 1'b0;
      take  = 1'b0;
      cancel(TAG_UNIT);
      repeat ($urandom_range(1, 3)) step(0, 0);
      rst_n = 1'b1;

      // controller reads from the first cycle after the reset
      mc_dense = 1;
      repeat ($urandom_range(40, 80)) step(1, 0);
      mc_dense = 0;
      idle(latency + RDEN + 4);

      if (order[0].size() != 0 || order[1].size() != 0) fail("beats still due after the drain");
      if (mc_beats != mc_enables || unit_beats != unit_enables) begin
        fail($sformatf("controller got %0d beats for %0d read enables, unit %0d for %0d", mc_beats, mc_enables,
                       unit_beats, unit_enables));
      end
      if (unit_beats == unit_beats_before) fail("no beat of the unit returned after its reset");
      if (mc_enables == mc_enables_before) fail("no controller read after the reset");
    end
    if (stray_beats != 0) fail($sformatf("%0d beats found the queue empty", stray_beats));
    $display("unit reset: latency %0d, unit beats %0d, controller beats %0d, checks %0d", latency, unit_beats,
             mc_beats, checks);
  endtask

  // the controller's reset empties the queue: beats still due then go to the controller, the unit's
  // among them, and traffic after it is routed from an empty queue
  task automatic run_mc_reset();
    latency = $urandom_range(8, RDLAT_MAX);
    for (int round = 0; round < 6; round++) begin
      int strays_before;
      int mc_enables_before;
      int mc_beats_before;
      bit unit_side;

      unit_side = round[0];
      strays_before = stray_beats;
      if (unit_side) begin
        // the unit's reads, all enables raised and beats still due
        idle(QUIET + latency + 2);
        take_bus();
        unit_dense = 1;
        repeat (8) step(0, 1);
        unit_dense = 0;
        while (!schedule_idle(TAG_UNIT)) step(0, 0);
        if (queued(TAG_UNIT) == 0) fail("no beat of the unit due at the controller's reset");
      end else begin
        // the controller's reads with enables still owed
        mc_dense = 1;
        repeat (RDEN + 6) step(1, 0);
        mc_dense = 0;
        if (queued(TAG_MC) == 0) fail("no beat of the controller due at its reset");
      end

      // the acknowledge falls with the controller's reset, which withdraws the window
      mc_rst_n = 1'b0;
      take     = 1'b0;
      cancel(TAG_MC);
      repeat ($urandom_range(1, 4)) step(0, 0);
      mc_rst_n = 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (u_dut.queue_count_q[c] != '0) fail($sformatf("ch%0d queue not empty after the controller's reset", c));
      end
      idle(latency + 2);
      if (stray_beats == strays_before) fail("no beat due at the controller's reset went to the controller");
      for (int c = 0; c < NUM_CH; c++) begin
        if (u_mon.rd_inflight[c] !== 1'b0) fail($sformatf("ch%0d reads in flight after the controller's reset", c));
      end

      // traffic after the reset
      mc_enables_before = mc_enables;
      mc_beats_before   = mc_beats;
      repeat ($urandom_range(30, 60)) step(1, 0);
      idle(latency + RDEN + 4);
      if (mc_beats - mc_beats_before != mc_enables - mc_enables_before) begin
        fail("controller beats lost after its reset");
      end
    end
    $display("controller reset: latency %0d, beats to an empty queue %0d, checks %0d", latency, stray_beats,
             checks);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    now = 0;
    owner_ref = 0;
    take = 1'b0;
    mc_dense = 0;
    unit_dense = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trn_mux_random";
    latency = 8;
    rst_n = 1'b0;
    mc_rst_n = 1'b0;
    drive_cycle(0, 0);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    mc_rst_n = 1'b1;
    mc_quiet = 0;
    case (test_name)
      "trn_mux_unit_reset": run_unit_reset();
      "trn_mux_mc_reset":   run_mc_reset();
      default:              run_random();
    endcase
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
