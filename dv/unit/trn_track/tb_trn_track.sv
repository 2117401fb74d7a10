module tb_trn_track;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int LOOPS = 2;
  localparam int ROUND_LIMIT = 256;
  localparam int WINDOW_LIMIT = 200;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   mc_rst_n;
  logic                                                   mc_rst_n_q = 1'b0;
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
  fly_trn_drift_if u_drift_if ();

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
    .drift         (u_drift_if.track),
    .stat          (u_stat_if.track)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) mc_rst_n_q <= mc_rst_n;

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

  // mission traffic seen by the monitor: a write owes two data cycles after its latency
  logic [NUM_CH-1:0]                                      rd_cmd;
  logic [NUM_CH-1:0]                                      wr_cmd;
  int                                                     inflight_left [NUM_CH];
  int                                                     wr_left [NUM_CH];
  int                                                     read_pct;
  int                                                     write_pct;
  int                                                     busy_hold;
  int                                                     wr_hold;
  bit                                                     traffic_on;
  logic                                                   owner;

  assign u_mon_if.rd_cmd = rd_cmd;
  assign u_mon_if.wr_cmd = wr_cmd;
  assign u_mon_if.owner  = owner;
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mon
    assign u_mon_if.rd_inflight[c] = inflight_left[c] > 0;
    assign u_mon_if.wr_inflight[c] = wr_left[c] > 0;
  end

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (inflight_left[c] > 0) inflight_left[c]--;
      if (wr_left[c] > 0) wr_left[c]--;
      rd_cmd[c] = 1'b0;
      wr_cmd[c] = 1'b0;
      if ((busy_hold > 0 && (wr_hold == 0 || cycle % 2 == 0)) || (traffic_on && $urandom_range(99) < read_pct)) begin
        rd_cmd[c] = 1'b1;
        inflight_left[c] = inflight_left[c] > 12 ? inflight_left[c] : $urandom_range(4, 12);
      end else if (wr_hold > 0 || (traffic_on && $urandom_range(99) < write_pct)) begin
        wr_cmd[c] = 1'b1;
        wr_left[c] = wr_left[c] > 8 ? wr_left[c] : $urandom_range(3, 8);
      end
    end
    if (busy_hold > 0) busy_hold--;
    if (wr_hold > 0) wr_hold--;
  end

  // votes from the phy
  int                                                     vote_pct;
  int                                                     late_pct;
  bit                                                     votes_on;
  logic        [NUM_CH-1:0][    LANES-1:0]                vote_lanes;
  int                                                     vote_rank_only;

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      vote_rank[c] = RANK_W'(vote_rank_only >= 0 ? vote_rank_only : $urandom_range(NUM_RANKS - 1));
      for (int l = 0; l < LANES; l++) begin
        pd_valid[c][l]   = votes_on && vote_lanes[c][l] && $urandom_range(99) < vote_pct;
        gate_valid[c][l] = votes_on && vote_lanes[c][l] && $urandom_range(99) < vote_pct;
        pd_late[c][l]    = $urandom_range(99) < late_pct;
        gate_late[c][l]  = $urandom_range(99) < (100 - late_pct);
      end
    end
  end

  // code store stand-in: trained codes and offsets, writes land at the edge that takes them, clamps are
  // answered a cycle later, and every applied read step is reported as a move in the next cycle. The
  // tracked codes are registered and hold under a burst or command of their channel, as in the store.
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]                store_q;
  rank_offs_t  [NUM_CH-1:0][NUM_RANKS-1:0]                offs_q;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]                tracked;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]                tracked_d;
  logic        [SP_W-1:0]                                 active_sp;
  logic                                                   ready;
  logic                                                   clamped_q;
  int                                                     ready_pct;
  int                                                     recenter_pct;
  logic                                                   move_valid_q;
  logic        [CH_W-1:0]                                 move_ch_q;
  logic        [RANK_W-1:0]                               move_rank_q;
  logic        [LANE_W-1:0]                               move_lane_q;
  logic                                                   move_gate_q;
  int                                                     move_q;
  bit                                                     injected_q;
  bit                                                     inject_valid;
  int                                                     inject_ch;
  int                                                     inject_rank;
  int                                                     inject_lane;
  bit                                                     inject_gate;
  int                                                     inject_move;
  int                                                     inject_burst;

  function automatic int clamp_code(input int code);
    if (code < 0) return 0;
    if (code > CODE_MAX) return CODE_MAX;
    return code;
  endfunction

  function automatic int off_of(input logic [OFF_W-1:0] offset);
    return int'($signed(offset));
  endfunction

  always_comb begin
    tracked_d = store_q;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          tracked_d[c][r].rd_dqs[l] = CODE_W'(clamp_code(int'(store_q[c][r].rd_dqs[l]) + off_of(offs_q[c][r].rd_dqs[l])));
          tracked_d[c][r].gate[l]   = CODE_W'(clamp_code(int'(store_q[c][r].gate[l]) + off_of(offs_q[c][r].gate[l])));
          for (int b = 0; b < LANE_BITS; b++) begin
            tracked_d[c][r].wr_dq[l][b] = CODE_W'(clamp_code(int'(store_q[c][r].wr_dq[l][b])
                + off_of(offs_q[c][r].wr_dq[l])));
          end
        end
        if (u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c]) begin
          tracked_d[c][r].rd_dqs = tracked[c][r].rd_dqs;
          tracked_d[c][r].gate   = tracked[c][r].gate;
        end
        if (u_mon_if.wr_inflight[c] || u_mon_if.wr_cmd[c]) begin
          tracked_d[c][r].wr_dq = tracked[c][r].wr_dq;
        end
      end
    end
  end

  always @(posedge clk) tracked <= tracked_d;

  assign u_codes_if.active    = store_q;
  assign u_codes_if.offs      = offs_q;
  assign u_codes_if.tracked   = tracked;
  assign u_codes_if.drive     = tracked;
  assign u_codes_if.active_sp = active_sp;
  assign u_code_if.ready      = ready;
  assign u_code_if.clamped    = clamped_q;

  assign u_drift_if.move_valid = move_valid_q;
  assign u_drift_if.move_ch    = move_ch_q;
  assign u_drift_if.move_rank  = move_rank_q;
  assign u_drift_if.move_lane  = move_lane_q;
  assign u_drift_if.move_gate  = move_gate_q;
  assign u_drift_if.move       = MOVE_W'(move_q);

  always @(negedge clk) ready = $urandom_range(99) < ready_pct;

  // a re-centring result now and then, as a move of a read offset by several codes, or a burst of moves
  // of one lane in consecutive cycles
  always @(negedge clk) begin
    inject_valid = rst_n && !u_trk_if.fc_busy && recenter_pct > 0 && $urandom_range(999) < recenter_pct;
    inject_ch    = $urandom_range(NUM_CH - 1);
    inject_rank  = $urandom_range(NUM_RANKS - 1);
    inject_lane  = $urandom_range(LANES - 1);
    inject_gate  = 1'b0;
    inject_move  = $urandom_range(1, 12) * ($urandom_range(1) ? 1 : -1);
    if (inject_burst > 0) begin
      inject_valid = rst_n && !u_trk_if.fc_busy;
      inject_ch    = 1;
      inject_rank  = 0;
      inject_lane  = 1;
      inject_move  = (inject_burst % 3 == 0) ? -5 : 3;
      inject_burst--;
    end
  end

  always @(posedge clk) begin
    int c;
    int r;
    int l;
    int dir;
    int sum;
    bit clamp;
    clamped_q    <= 1'b0;
    move_valid_q <= 1'b0;
    injected_q   <= 1'b0;
    if (!rst_n && u_code_if.valid) fail("code write offered in reset");
    if (u_code_if.valid && ready) begin
      c = int'(u_code_if.ch);
      r = int'(u_code_if.rank);
      l = int'(u_code_if.index);
      clamp = 1'b0;
      if (u_code_if.sp != active_sp) fail($sformatf("write to set point %0d", u_code_if.sp));
      if (l >= LANES) fail($sformatf("write index %0d", l));
      else begin
        case (u_code_if.field)
          F_D0: begin
            if (u_code_if.delta) fail("reference written as delta");
            store_q[c][r].d0[l]    <= u_code_if.value;
            offs_q[c][r].wr_dq[l]  <= '0;
          end
          F_WR_OFF: begin
            if (u_code_if.delta) fail("write offset written as delta");
            offs_q[c][r].wr_dq[l] <= u_code_if.value[OFF_W-1:0];
            for (int b = 0; b < LANE_BITS; b++) begin
              sum = int'(store_q[c][r].wr_dq[l][b]) + off_of(u_code_if.value[OFF_W-1:0]);
              if (sum < 0 || sum > CODE_MAX) clamp = 1'b1;
            end
          end
          F_RD_OFF, F_GATE_OFF: begin
            if (!u_code_if.delta) fail("read step written without delta");
            dir = u_code_if.value == VALUE_W'(1) ? 1 : (u_code_if.value == '1 ? -1 : 0);
            if (dir == 0) fail($sformatf("read step of value %h", u_code_if.value));
            if (u_code_if.field == F_GATE_OFF) begin
              sum = int'(store_q[c][r].gate[l]) + off_of(offs_q[c][r].gate[l]);
              clamp = (dir > 0 && (sum >= CODE_MAX || off_of(offs_q[c][r].gate[l]) == 255))
                  || (dir < 0 && (sum <= 0 || off_of(offs_q[c][r].gate[l]) == -256));
              if (!clamp) offs_q[c][r].gate[l] <= OFF_W'(off_of(offs_q[c][r].gate[l]) + dir);
            end else begin
              sum = int'(store_q[c][r].rd_dqs[l]) + off_of(offs_q[c][r].rd_dqs[l]);
              clamp = (dir > 0 && (sum >= CODE_MAX || off_of(offs_q[c][r].rd_dqs[l]) == 255))
                  || (dir < 0 && (sum <= 0 || off_of(offs_q[c][r].rd_dqs[l]) == -256));
              if (!clamp) offs_q[c][r].rd_dqs[l] <= OFF_W'(off_of(offs_q[c][r].rd_dqs[l]) + dir);
            end
            if (!clamp) begin
              move_valid_q <= 1'b1;
              move_ch_q    <= CH_W'(c);
              move_rank_q  <= RANK_W'(r);
              move_lane_q  <= LANE_W'(l);
              move_gate_q  <= u_code_if.field == F_GATE_OFF;
              move_q       <= dir;
            end
          end
          default: fail($sformatf("write to field %s", u_code_if.field.name()));
        endcase
      end
      clamped_q <= clamp;
    end else if (inject_valid && !u_mon_if.rd_inflight[inject_ch] && !u_mon_if.rd_cmd[inject_ch]) begin
      sum = off_of(offs_q[inject_ch][inject_rank].rd_dqs[inject_lane]) + inject_move;
      if (sum >= -256 && sum <= 255) begin
        offs_q[inject_ch][inject_rank].rd_dqs[inject_lane] <= OFF_W'(sum);
        move_valid_q <= 1'b1;
        move_ch_q    <= CH_W'(inject_ch);
        move_rank_q  <= RANK_W'(inject_rank);
        move_lane_q  <= LANE_W'(inject_lane);
        move_gate_q  <= 1'b0;
        move_q       <= inject_move;
        injected_q   <= 1'b1;
      end
    end
  end

  // read codes hold across a cycle with a read burst on their channel, write dq codes across one with a
  // write burst
  for (genvar c = 0; c < NUM_CH; c++) begin : g_still
    logic [NUM_RANKS-1:0][2*LANES*CODE_W-1:0]           read_codes;
    logic [NUM_RANKS-1:0][2*LANES*CODE_W-1:0]           read_codes_q;
    logic [NUM_RANKS-1:0][LANES*LANE_BITS*CODE_W-1:0]   write_codes;
    logic [NUM_RANKS-1:0][LANES*LANE_BITS*CODE_W-1:0]   write_codes_q;
    logic                                               busy_q;
    logic                                               wr_busy_q;
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign read_codes[r]  = {tracked[c][r].rd_dqs, tracked[c][r].gate};
      assign write_codes[r] = tracked[c][r].wr_dq;
    end
    always @(posedge clk) begin
      read_codes_q  <= read_codes;
      write_codes_q <= write_codes;
      busy_q        <= rst_n && (u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c]);
      wr_busy_q     <= rst_n && (u_mon_if.wr_inflight[c] || u_mon_if.wr_cmd[c]);
    end
    a_read_code_still :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> read_codes == read_codes_q);
    a_write_code_still :
    assert property (@(posedge clk) disable iff (!rst_n) wr_busy_q |-> write_codes == write_codes_q);
  end

  // traffic that resumes in the cycle after the store takes a step or an offset, with no more votes
  bit                                                     resume_reads;
  bit                                                     resume_writes;

  always @(posedge clk) begin
    if (u_code_if.valid && ready) begin
      if (resume_reads && u_code_if.field inside {F_RD_OFF, F_GATE_OFF}) begin
        busy_hold = 100000;
        votes_on  = 1'b0;
      end
      if (resume_writes && u_code_if.field == F_WR_OFF) wr_hold = 100000;
    end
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
      if (u_code_if.valid && ready && u_code_if.field inside {F_WR_OFF, F_D0}) got_round_writes++;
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
