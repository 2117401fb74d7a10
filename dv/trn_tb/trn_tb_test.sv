module trn_tb_test;
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import fly_tb_pkg::profile;
  import trn_tb_pkg::*;

  string    test_name;
  int       errors = 0;
  int       checks = 0;
  tb_cfg_t cfg;
  longint   t0;
  bit       pll_moves_expected = 0;

  // device counts at the fall of each window request, and those of the last round whose ROUND event was seen
  logic [15:0] window_count[NUM_CH][NUM_RANKS][2];
  logic [15:0] round_count[NUM_CH][NUM_RANKS][2];

  always @(negedge tb_trn_top.mc_phyupd_req) begin
    for (int c = 0; c < NUM_CH; c++)
      for (int r = 0; r < NUM_RANKS; r++)
        for (int d = 0; d < 2; d++) window_count[c][r][d] = tb_trn_top.u_phy.osc_value(c, r, d);
  end

  // write bursts in flight, from the write-type command through the second wrdata_en cycle
  int wr_owed[NUM_CH];
  bit wr_busy[NUM_CH];

  always @(posedge tb_trn_top.clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      bit write_cmd;
      write_cmd = tb_trn_top.phy_cmd_valid[c] === 1'b1 && tb_trn_top.phy_prim[c] == '0
                  && (tb_trn_top.phy_cmd[c] inside {CMD_WR, CMD_MWR}
                      || (tb_trn_top.phy_cmd[c] == CMD_MPC && tb_trn_top.phy_op[c] == MPC_WR_FIFO));
      if (tb_trn_top.mc_rst_n !== 1'b1) wr_owed[c] = 0;
      wr_busy[c] = write_cmd || wr_owed[c] > 0;
      if (write_cmd) wr_owed[c] += 2;
      if (tb_trn_top.phy_wrdata_en[c] === 1'b1 && wr_owed[c] > 0) wr_owed[c]--;
    end
  end

  `include "trn_tb_truth.svh"

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge tb_trn_top.clk);
  endtask

  // register access
  task automatic reg_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, bit exp_err = 0);
    logic [31:0] unused;
    bit err;
    tb_trn_top.u_apb.access(1, addr, data, unused, err);
    if (err != exp_err) fail($sformatf("apb write %h <- %h: pslverr %0d, expected %0d", addr, data, err, exp_err));
  endtask

  task automatic reg_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    tb_trn_top.u_apb.access(0, addr, '0, data, err);
    if (err != exp_err) fail($sformatf("apb read %h: pslverr %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic program_cfg(tb_cfg_t c);
    logic [2:0][31:0] sw;
    logic [SP_WORDS-1:0][31:0] spw;
    reg_write(R_TRAIN, train_word(c));
    reg_write(R_DEV, {27'd0, c.byte_mode, 2'd0, 2'(c.ranks)});
    reg_write(R_TRK_CTRL, {16'd0, c.recenter_span, 2'd0, c.recenter_after_switch, c.trk_after_switch, c.gate_en,
                           c.rd_en, c.osc_timer, c.osc_en});
    reg_write(R_TRN_DEADLINE, c.trn_deadline);
    reg_write(R_TRK_DEADLINE, {8'd0, c.timeout, c.trk_deadline});
    reg_write(R_OSC_LIMIT, {4'd0, c.osc_limit, 4'd0, c.osc_threshold});
    reg_write(R_VOTE, {c.gap_timeout, c.gate_threshold, c.vote_threshold});
    reg_write(R_MR_A, {c.mr32, c.mr20, c.mr15, c.mr13});
    reg_write(R_MR_B, {10'd0, c.cbt_pat1, 2'd0, c.cbt_pat0, c.mr40});
    reg_write(R_LFSR_SEED, c.lfsr_seed);
    reg_write(R_DEF0, {c.def_gate, c.def_wr_dqs, c.def_cs, c.def_ca});
    reg_write(R_DEF1, {c.def_vref_dq, c.def_rd_vref, c.def_dq, c.def_rd_dqs});
    reg_write(R_DEF2, {24'd0, c.def_vref_ca});
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      sw = sweep_words(c.sweep[s]);
      for (int w = 0; w < 3; w++) reg_write(R_SWEEP + 12'(16 * s + 4 * w), sw[w]);
    end
    for (int p = 0; p < NUM_SP; p++) begin
      spw = sp_words(c.sp[p]);
      for (int w = 0; w < SP_WORDS; w++) reg_write(R_SP + 12'(32 * p + 4 * w), spw[w]);
    end
  endtask

  task automatic command(int bit_index);
    reg_write(R_CMD, 32'(1) << bit_index);
  endtask

  task automatic wait_status_low(int bit_index, int limit, string what);
    logic [31:0] st;
    int n;
    n = 0;
    do begin
      reg_read(R_STATUS, st);
      n++;
    end while (st[bit_index] && n < limit);
    if (st[bit_index]) fail($sformatf("%s still running after %0d status polls", what, limit));
  endtask

  task automatic irq_status(output logic [31:0] st);
    reg_read(R_IRQ_STATUS, st);
  endtask

  task automatic irq_clear();
    reg_write(R_IRQ_STATUS, 32'hffff_ffff);
    reg_write(R_LANE_ERR, 32'hffff_ffff);
  endtask

  // errors raised since the last clear against the expected set
  task automatic expect_errors(logic [NUM_ERR-1:0] expected, string what);
    logic [31:0] st;
    irq_status(st);
    checks++;
    if (tb_trn_top.irq !== (st[18:0] != '0)) fail($sformatf("%s: irq %b with IRQ_STATUS %h, every cause enabled", what,
                                                          tb_trn_top.irq, st));
    if (st[NUM_ERR-1:0] !== expected) begin
      fail($sformatf("%s: error bits %b, expected %b", what, st[NUM_ERR-1:0], expected));
    end
  endtask

  // code window
  task automatic win_read(int sp, int ch, int rank, int word, output logic [63:0] data);
    logic [31:0] lo;
    logic [31:0] hi;
    wait_status_low(ST_WIN_BUSY, 400, "window access");
    reg_write(R_WIN_ADDR, {25'd0, 2'(sp), 1'(ch), 1'(rank), 3'(word)});
    reg_write(R_WIN_CMD, 32'h1);
    wait_status_low(ST_WIN_BUSY, 400, "window read");
    reg_read(R_WIN_DATA_LO, lo);
    reg_read(R_WIN_DATA_HI, hi);
    data = {hi, lo};
  endtask

  task automatic win_write(int sp, int ch, int rank, int word, logic [63:0] data, bit exp_err = 0);
    wait_status_low(ST_WIN_BUSY, 400, "window access");
    reg_write(R_WIN_ADDR, {25'd0, 2'(sp), 1'(ch), 1'(rank), 3'(word)});
    reg_write(R_WIN_DATA_LO, data[31:0]);
    reg_write(R_WIN_DATA_HI, data[63:32]);
    reg_write(R_WIN_CMD, 32'h2, exp_err);
    wait_status_low(ST_WIN_BUSY, 400, "window write");
  endtask

  function automatic tb_codes_t unpack_words(logic [7:0][63:0] w);
    tb_codes_t r;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_DQ; b++) begin
        r.rd_dq[l][b] = w[CW_RD_DQ0+l][8*b+:8];
        r.wr_dq[l][b] = w[CW_WR_DQ0+l][8*b+:8];
      end
      r.rd_dq[l][8] = w[CW_DMI_DQS][8*l+:8];
      r.wr_dq[l][8] = w[CW_DMI_DQS][8*(2+l)+:8];
      r.wr_dqs[l] = w[CW_DMI_DQS][8*(4+l)+:8];
      r.gate[l] = w[CW_DMI_DQS][8*(6+l)+:8];
      r.rd_dqs[l] = w[CW_READ][8*l+:8];
      r.rd_vref[l] = w[CW_READ][8*(2+l)+:8];
      r.d0[l] = w[CW_REF][16*l+:16];
      r.e0_rd[l] = w[CW_REF][32+16*l+:16];
      r.e0_gate[l] = w[CW_CA][24+16*l+:16];
    end
    r.vref_dq = w[CW_READ][39:32];
    r.ca = w[CW_CA][7:0];
    r.cs = w[CW_CA][15:8];
    r.vref_ca = w[CW_CA][23:16];
    return r;
  endfunction

  task automatic read_rank(int sp, int ch, int rank, output tb_codes_t r);
    logic [7:0][63:0] w;
    for (int i = 0; i < CODE_WORDS; i++) win_read(sp, ch, rank, i, w[i]);
    r = unpack_words(w);
  endtask

  // codes at the phy ports of one rank
  function automatic tb_codes_t port_codes(int ch, int rank);
    tb_codes_t r;
    r = '0;
    r.ca = tb_trn_top.phy_ca_code[ch][rank];
    r.cs = tb_trn_top.phy_cs_code[ch][rank];
    r.wr_dqs = tb_trn_top.phy_wr_dqs_code[ch][rank];
    r.gate = tb_trn_top.phy_gate_code[ch][rank];
    r.rd_dqs = tb_trn_top.phy_rd_dqs_code[ch][rank];
    r.rd_vref = tb_trn_top.phy_rd_vref_code[ch][rank];
    r.rd_dq = tb_trn_top.phy_rd_dq_code[ch][rank];
    r.wr_dq = tb_trn_top.phy_wr_dq_code[ch][rank];
    return r;
  endfunction

  function automatic tb_codes_t default_codes(tb_cfg_t c);
    tb_codes_t r;
    r.ca = c.def_ca;
    r.cs = c.def_cs;
    r.vref_ca = c.def_vref_ca;
    r.vref_dq = c.def_vref_dq;
    for (int l = 0; l < LANES; l++) begin
      r.wr_dqs[l] = c.def_wr_dqs;
      r.gate[l] = c.def_gate;
      r.rd_dqs[l] = c.def_rd_dqs;
      r.rd_vref[l] = c.def_rd_vref;
      r.d0[l] = 0;
      r.e0_rd[l] = 0;
      r.e0_gate[l] = 0;
      for (int b = 0; b < LANE_BITS; b++) begin
        r.rd_dq[l][b] = c.def_dq;
        r.wr_dq[l][b] = c.def_dq;
      end
    end
    return r;
  endfunction

  // fields the phy sees
  function automatic tb_codes_t port_view(tb_codes_t r);
    r.vref_ca = '0;
    r.vref_dq = '0;
    r.d0 = '0;
    r.e0_rd = '0;
    r.e0_gate = '0;
    return r;
  endfunction

  `include "trn_tb_flow.svh"
  `include "trn_tb_tests.svh"
  `include "trn_tb_drift.svh"
  `include "trn_tb_races.svh"
  `include "trn_tb_cut_status.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bringup";
    cfg = reset_cfg();
    run_test(test_name);
    cycles(20);
    errors += tb_trn_top.u_mc.errors + tb_trn_top.u_apb.errors + tb_trn_top.mission_mismatch + model_errors()
              + tb_trn_top.reset_faults + tb_trn_top.apb_faults
              + tb_trn_top.fsp_faults + tb_trn_top.osc_order_faults;
    $display("summary: %0d checks, %0d writes and %0d reads checked, %0d windows, %0d model violations",
             checks, tb_trn_top.u_mc.writes_done, tb_trn_top.u_mc.reads_checked, tb_trn_top.u_mc.windows,
             model_errors());
    $display("mission path: %0d cycles compared, %0d differ, added cycles %0d on commands and %0d on read data",
             tb_trn_top.mission_cycles, tb_trn_top.mission_mismatch, tb_trn_top.mission_lag_max,
             tb_trn_top.u_mc.max_read_lag);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  // hang guard
  initial begin
    longint limit;
    if (!$value$plusargs("TIMEOUT_US=%d", limit)) limit = 20000;
    #(limit * 1us);
    $error("test %s timed out", test_name);
    $finish;
  end

endmodule
