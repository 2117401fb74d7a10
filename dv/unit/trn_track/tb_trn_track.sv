module tb_trn_track;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int LOOPS = 2;
  localparam int ROUND_LIMIT = 400;
  localparam int WINDOW_LIMIT = 200;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   mc_rst_n;
  longint                                                 cycle;
  int                                                     errors;
  string                                                  test_name;

  logic        [NUM_CH-1:0][    LANES-1:0]                pd_valid;
  logic        [NUM_CH-1:0][    LANES-1:0]                pd_late;
  logic        [NUM_CH-1:0][    LANES-1:0]                gate_valid;
  logic        [NUM_CH-1:0][    LANES-1:0]                gate_late;
  logic        [NUM_CH-1:0][   RANK_W-1:0]                vote_rank;

  fly_trn_cfg_if u_cfg_if ();
  fly_trn_trk_if u_trk_if ();
  fly_trn_res_if u_res_if[NUM_CH] ();
  fly_trn_mon_if u_mon_if ();
  fly_trn_code_if u_code_if ();
  fly_trn_codes_if u_codes_if ();
  fly_trn_stat_if u_stat_if ();

  fly_trn_track u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .mc_rst_n      (mc_rst_n),
    .phy_pd_valid  (pd_valid),
    .phy_pd_late   (pd_late),
    .phy_gate_valid(gate_valid),
    .phy_gate_late (gate_late),
    .phy_vote_rank (vote_rank),
    .cfg           (u_cfg_if.sink),
    .trk           (u_trk_if.track),
    .res           (u_res_if),
    .mon           (u_mon_if.sink),
    .code          (u_code_if.writer),
    .codes         (u_codes_if.sink),
    .stat          (u_stat_if.track)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // comparator side, driven per channel
  logic [NUM_CH-1:0]                                      mrr_valid;
  logic [NUM_CH-1:0][RANK_W-1:0]                          mrr_rank;
  logic [NUM_CH-1:0][MA_W-1:0]                            mrr_ma;
  logic [NUM_CH-1:0][15:0]                                mrr_data;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_res
    assign u_res_if[c].mrr_valid   = mrr_valid[c];
    assign u_res_if[c].mrr_rank    = mrr_rank[c];
    assign u_res_if[c].mrr_ma      = mrr_ma[c];
    assign u_res_if[c].mrr_data    = mrr_data[c];
    assign u_res_if[c].res_valid   = 1'b0;
    assign u_res_if[c].res_pass    = '0;
    assign u_res_if[c].res_timeout = 1'b0;
    assign u_res_if[c].idle        = 1'b1;
  end

  // mission traffic seen by the monitor
  logic [NUM_CH-1:0]                                      rd_cmd;
  int                                                     inflight_left [NUM_CH];
  int                                                     read_pct;
  int                                                     busy_hold;
  bit                                                     traffic_on;
  logic                                                   owner;

  assign u_mon_if.rd_cmd = rd_cmd;
  assign u_mon_if.owner  = owner;
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mon
    assign u_mon_if.rd_inflight[c] = inflight_left[c] > 0;
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (inflight_left[c] > 0) inflight_left[c]--;
      rd_cmd[c] = 1'b0;
      if (busy_hold > 0 || (traffic_on && $urandom_range(99) < read_pct)) begin
        rd_cmd[c] = 1'b1;
        inflight_left[c] = inflight_left[c] > 12 ? inflight_left[c] : $urandom_range(4, 12);
      end
    end
    if (busy_hold > 0) busy_hold--;
  end

  // votes from the phy
  int                                                     vote_pct;
  int                                                     late_pct;
  bit                                                     votes_on;

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      vote_rank[c] = RANK_W'($urandom_range(NUM_RANKS - 1));
      for (int l = 0; l < LANES; l++) begin
        pd_valid[c][l]   = votes_on && $urandom_range(99) < vote_pct;
        gate_valid[c][l] = votes_on && $urandom_range(99) < vote_pct;
        pd_late[c][l]    = $urandom_range(99) < late_pct;
        gate_late[c][l]  = $urandom_range(99) < (100 - late_pct);
      end
    end
  end

  // code store stand-in: accepted writes land at once, clamps are reported a cycle later. An oscillator
  // change is added to the lane's applied sum, and a trained write of the lane clears it.
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]                store_q;
  logic        [SP_W-1:0]                                 active_sp;
  logic                                                   ready;
  logic                                                   clamped_q;
  int                                                     ready_pct;

  assign u_codes_if.active    = store_q;
  assign u_codes_if.drive     = store_q;
  assign u_codes_if.active_sp = active_sp;
  assign u_code_if.ready      = ready;
  assign u_code_if.clamped    = clamped_q;

  always @(negedge clk) ready = $urandom_range(99) < ready_pct;

  function automatic logic [CODE_W-1:0] add_code(input logic [CODE_W-1:0] code, input int change,
                                                 inout bit clamp);
    int sum;
    sum = int'(code) + change;
    if (sum < 0) begin
      clamp = 1'b1;
      return '0;
    end
    if (sum > CODE_MAX) begin
      clamp = 1'b1;
      return CODE_W'(CODE_MAX);
    end
    return CODE_W'(sum);
  endfunction

  function automatic logic [APPLIED_W-1:0] add_applied(input logic [APPLIED_W-1:0] applied, input int change);
    int sum;
    sum = int'($signed(applied)) + change;
    if (sum > 32767) return APPLIED_W'(32767);
    if (sum < -32768) return APPLIED_W'(-32768);
    return APPLIED_W'(sum);
  endfunction

  always @(posedge clk) begin
    bit clamp;
    int change;
    int c;
    int r;
    int l;
    clamped_q <= 1'b0;
    if (!rst_n && u_code_if.valid) fail("code write offered in reset");
    if (u_code_if.valid && ready) begin
      clamp  = 1'b0;
      change = int'($signed(u_code_if.value[DELTA_W-1:0]));
      c      = int'(u_code_if.ch);
      r      = int'(u_code_if.rank);
      l      = int'(u_code_if.index);
      if (u_code_if.sp != active_sp) fail($sformatf("write to set point %0d", u_code_if.sp));
      if (u_code_if.field == F_WR_DQ && !u_code_if.delta) begin
        fail("write dq code written without delta");
        store_q[c][r].wr_dq[l / LANE_BITS][l % LANE_BITS] <= u_code_if.value[CODE_W-1:0];
        store_q[c][r].osc_applied[l / LANE_BITS]          <= '0;
      end else if (l >= LANES) fail($sformatf("write index %0d", l));
      else begin
        case (u_code_if.field)
          F_WR_DQ: begin
            for (int b = 0; b < LANE_BITS; b++) begin
              store_q[c][r].wr_dq[l][b] <= add_code(store_q[c][r].wr_dq[l][b], change, clamp);
            end
            store_q[c][r].osc_applied[l] <= add_applied(store_q[c][r].osc_applied[l], change);
          end
          F_RD_DQS: begin
            if (!u_code_if.delta) fail("read dqs code written without delta");
            store_q[c][r].rd_dqs[l] <= add_code(store_q[c][r].rd_dqs[l], change, clamp);
          end
          F_GATE: begin
            if (!u_code_if.delta) fail("gate code written without delta");
            store_q[c][r].gate[l] <= add_code(store_q[c][r].gate[l], change, clamp);
          end
          F_BASE: begin
            if (u_code_if.delta) fail("base count written as delta");
            store_q[c][r].base[l]        <= u_code_if.value;
            store_q[c][r].osc_applied[l] <= '0;
          end
          default: fail($sformatf("write to field %s", u_code_if.field.name()));
        endcase
      end
      clamped_q <= u_code_if.delta && clamp;
    end
  end

  // read codes hold across a cycle with a read burst on their channel
  for (genvar c = 0; c < NUM_CH; c++) begin : g_still
    logic [NUM_RANKS-1:0][2*LANES*CODE_W-1:0] read_codes;
    logic [NUM_RANKS-1:0][2*LANES*CODE_W-1:0] read_codes_q;
    logic                                     busy_q;
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign read_codes[r] = {store_q[c][r].rd_dqs, store_q[c][r].gate};
    end
    always @(posedge clk) begin
      read_codes_q <= read_codes;
      busy_q       <= rst_n && (u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c]);
    end
    a_read_code_still :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> read_codes == read_codes_q);
  end

  // tracker results as seen on the status
  int got_err_count;
  int got_err_limit;
  int got_err_clamp;
  int got_rounds;
  int got_round_writes;

  // the unit's registers are known only after the first edge of its reset
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_stat_if.trk_err[ERR_OSC_COUNT]) got_err_count++;
      if (u_stat_if.trk_err[ERR_OSC_LIMIT]) got_err_limit++;
      if (u_stat_if.trk_err[ERR_CLAMP]) got_err_clamp++;
      if (u_stat_if.trk_ev[EV_ROUND]) got_rounds++;
      if (u_code_if.valid && ready && u_code_if.field inside {F_WR_DQ, F_BASE}) got_round_writes++;
      if (u_stat_if.trk_err & ~((NUM_ERR'(1) << ERR_OSC_COUNT) | (NUM_ERR'(1) << ERR_OSC_LIMIT)
          | (NUM_ERR'(1) << ERR_CLAMP))) begin
        fail($sformatf("tracker error bits %b", u_stat_if.trk_err));
      end
    end
  end

  `include "tb_trn_track_ref.svh"
  `include "tb_trn_track_tasks.svh"
  `include "tb_trn_track_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trk_osc_count";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    errors = 0;
    cycle  = 0;
    run_test(test_name);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #50ms;
    $error("watchdog");
    $finish;
  end

endmodule
