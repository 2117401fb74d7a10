module fly_trn_track_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter int STEPS   = NUM_CH * NUM_RANKS * LANES * 2,
    parameter int ITEMS   = STEPS + NUM_CH * NUM_RANKS * LANES,
    parameter int ITEM_W  = $clog2(ITEMS),
    parameter int TIMER_W = INTERVAL_W + INTERVAL_UNIT_LOG2,
    parameter int DRIFT_W = NUM_CH * NUM_RANKS * LANES * PS_W
) (
  input logic clk,
  input logic rst_n,
  input logic mc_rst_n,
  input logic fc_busy,
  input logic fill,

  // tracker handshakes
  input logic                             osc_en,
  input logic                             osc_req,
  input logic                             osc_go,
  input logic                             osc_end,
  input logic                             osc_abort,
  input logic                             osc_done,
  input logic                             rd_req,
  input logic                             rd_go,
  input logic                             rd_done,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0] sr,
  input logic                             round_active,
  input logic                             flush_active,
  input logic                             owner,

  // code writes
  input logic                   code_valid,
  input logic                   code_ready,
  input logic   [     SP_W-1:0] code_sp,
  input logic   [     CH_W-1:0] code_ch,
  input logic   [   RANK_W-1:0] code_rank,
  input field_e                 code_field,
  input logic   [BIT_IDX_W-1:0] code_index,
  input logic                   code_delta,
  input logic   [  VALUE_W-1:0] code_value,
  input logic   [     SP_W-1:0] active_sp,
  input logic   [   NUM_CH-1:0] rd_inflight,
  input logic   [   NUM_CH-1:0] wr_inflight,

  // read steps, write offsets and counters
  input logic                                  rd_en,
  input logic                                  gate_en,
  input logic                                  step_clear,
  input logic [ ITEM_W-1:0]                    step_sel,
  input logic [  ITEMS-1:0]                    pending,
  input logic [  ITEMS-1:0]                    pending_next,
  input logic [  ITEMS-1:0]                    held,
  input logic [  ITEMS-1:0]                    item_hold,
  input logic [  ITEMS-1:0]                    step_due,
  input logic [  STEPS-1:0][       VOTE_W-1:0] vote,
  input logic [  ITEMS-1:0][GAP_TIMEOUT_W-1:0] age,
  input logic [TIMER_W-1:0]                    timer,
  input logic [          2:0]                  calc_count,

  // drift state
  input logic [DRIFT_W-1:0] delay,
  input logic [DRIFT_W-1:0] e_rd,
  input logic [DRIFT_W-1:0] e_gate
);

  localparam logic [VOTE_W-1:0] VOTE_MAX = {1'b0, {(VOTE_W - 1) {1'b1}}};
  localparam logic [VOTE_W-1:0] VOTE_MIN = {1'b1, {(VOTE_W - 1) {1'b0}}};
  localparam logic [GAP_TIMEOUT_W-1:0] AGE_MAX = '1;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;
  localparam int WRITE_W = CH_W + RANK_W + $bits(field_e) + BIT_IDX_W + 1 + VALUE_W;
  localparam int SETTLE = 4;

  logic               round_write;
  logic               step_write;
  logic               offset_write;
  logic               step_kept;
  logic [WRITE_W-1:0] write;
  logic [WRITE_W-1:0] write_q;
  logic               aborted_q;
  logic               round_active_q;
  logic               flush_active_q;
  logic [   CH_W-1:0] step_ch_q;
  logic [ ITEM_W-1:0] step_sel_q;
  logic               item_taken_q;
  logic               ref_taken_q;
  logic [ ITEM_W-1:0] ref_item_q;
  logic               step_gone_q;
  logic               owner_q;
  logic               due_q;
  logic [  STEPS-1:0][VOTE_W-1:0] vote_q;
  logic [  STEPS-1:0]             hold_q;
  logic [  STEPS-1:0]             loop_en;
  logic [ SETTLE-1:0]             busy_q;
  logic [DRIFT_W-1:0]             delay_q;
  logic [DRIFT_W-1:0]             e_rd_q;
  logic [DRIFT_W-1:0]             e_gate_q;
  logic                           fill_q;

  for (genvar e = 0; e < STEPS; e++) begin : g_loop
    assign loop_en[e] = e % 2 == 0 ? rd_en : gate_en;
  end

  assign round_write  = code_valid && code_field == F_D0;
  assign step_write   = code_valid && (code_field == F_RD_OFF || code_field == F_GATE_OFF);
  assign offset_write = code_valid && code_field == F_WR_OFF;
  assign step_kept    = pending_next[step_sel] && !step_clear;
  assign write        = {code_ch, code_rank, code_field, code_index, code_delta, code_value};

  // last cycle's values
  always_ff @(posedge clk) begin
    write_q        <= write;
    round_active_q <= round_active;
    flush_active_q <= flush_active;
    step_ch_q      <= code_ch;
    step_sel_q     <= step_sel;
    item_taken_q   <= (step_write || offset_write) && code_ready && !step_clear;
    ref_taken_q    <= round_write && code_ready && !step_clear;
    ref_item_q     <= ITEM_W'(STEPS + (int'(code_ch) * NUM_RANKS + int'(code_rank)) * LANES + int'(code_index));
    step_gone_q    <= !step_kept;
    owner_q        <= owner;
    due_q          <= |step_due;
    vote_q         <= vote;
    hold_q         <= {STEPS{rst_n && owner && !step_clear}} & loop_en;
    busy_q         <= {busy_q[SETTLE-2:0], fc_busy};
    delay_q        <= delay;
    e_rd_q         <= e_rd;
    e_gate_q       <= e_gate;
    fill_q         <= fill;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || osc_go) begin
      aborted_q <= 1'b0;
    end else if (osc_abort) begin
      aborted_q <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // requests are levels until answered, and none while the controller is in reset
  a_osc_req_held :
  assert property (osc_req && !osc_go && mc_rst_n && osc_en |=> osc_req);
  a_rd_req_held :
  assert property (step_due != '0 && !rd_go && !step_clear && !flush_active |=> rd_req);
  a_rd_req_due :
  assert property (rd_req |-> due_q);
  a_rd_req_window :
  assert property (flush_active |-> !rd_req);
  a_mc_reset_quiet :
  assert property (!mc_rst_n |=> !osc_req && !rd_req && sr == '0);
  a_osc_req_enabled :
  assert property (!osc_en |=> !osc_req);
  a_osc_done_pulse :
  assert property (osc_done |=> !osc_done);
  a_osc_done_round :
  assert property (osc_done |-> round_active_q && !round_active);
  a_rd_done_window :
  assert property (rd_done |-> flush_active_q && !flush_active && owner_q);
  a_flush_owner :
  assert property (!owner |=> !flush_active);

  // code writes
  a_code_sp :
  assert property (code_valid |-> code_sp == active_sp);
  a_code_field :
  assert property (code_valid |-> round_write || step_write || offset_write);
  a_code_fc :
  assert property (code_valid |-> !fc_busy);
  a_round_held :
  assert property (round_write && !code_ready && mc_rst_n && !fc_busy |=> osc_abort
      || (code_valid && write == write_q) || wr_inflight[step_ch_q]);
  a_round_whole :
  assert property (round_write |-> !code_delta);
  a_step_unit :
  assert property (step_write |-> code_delta && (code_value == VALUE_W'(1) || code_value == '1));
  a_step_gap :
  assert property (step_write |-> !rd_inflight[code_ch]);
  a_offset_whole :
  assert property (offset_write |-> !code_delta
      && code_value[VALUE_W-1:OFF_W-1] inside {'0, '1});
  a_offset_gap :
  assert property (offset_write || round_write |-> !wr_inflight[code_ch]);

  // a waiting step or offset is withdrawn only when a burst starts on its channel, or when it is dropped
  a_step_held :
  assert property ((step_write || offset_write) && !code_ready |=> code_valid
      || rd_inflight[step_ch_q] || wr_inflight[step_ch_q]
      || step_gone_q || step_clear);
  a_no_round_after_abort :
  assert property (aborted_q || osc_abort |-> !round_write);
  a_round_in_round :
  assert property (round_write |-> round_active);
  a_end_in_round :
  assert property (osc_end |-> round_active || osc_abort);

  // the count of offset results on their way never wraps
  a_offset_count :
  assert property (calc_count != '1);

  // a frequency change, a fill or a controller reset leaves nothing pending
  a_clear_pending :
  assert property (step_clear |=> pending == '0);
  a_clear_held :
  assert property (step_clear |=> held == '0);
  // a taken step or offset waits until its channel is free of the bursts that hold its codes
  a_held_taken :
  assert property (item_taken_q |-> held[step_sel_q]);
  // and so does a base reference, which clears the write offset of its die
  a_held_ref :
  assert property (ref_taken_q |-> held[ref_item_q]);

  // the drift state holds through a frequency change, once moves already on their way have landed. It is
  // unknown until the first fill, so the comparison is a case equality.
  a_delay_hold :
  assert property (busy_q[0] && fc_busy && !fill_q |-> delay === delay_q);
  a_sums_hold :
  assert property (busy_q == '1 && fc_busy && !fill_q |-> e_rd === e_rd_q && e_gate === e_gate_q);

  // counters saturate, and hold while the unit owns the bus
  for (genvar e = 0; e < STEPS; e++) begin : g_step
    a_vote_owner :
    assert property (hold_q[e] |-> vote[e] == vote_q[e]);
    a_vote_high :
    assert property (vote[e] == VOTE_MAX |=> vote[e] != VOTE_MIN);
    a_vote_low :
    assert property (vote[e] == VOTE_MIN |=> vote[e] != VOTE_MAX);
  end
  for (genvar s = 0; s < ITEMS; s++) begin : g_item
    a_age_max :
    assert property (age[s] == AGE_MAX |=> age[s] == AGE_MAX || age[s] == '0);
    // the store keeps a taken change through the unit's reset, so the wait goes on through it
    a_held_wait :
    assert property (disable iff (1'b0) held[s] && item_hold[s] && !step_clear |=> held[s]);
    a_held_age :
    assert property (held[s] && item_hold[s] && !step_clear && age[s] != AGE_MAX |=> age[s] == $past(age[s]) + 1'b1);
  end
  a_timer_max :
  assert property (timer == TIMER_MAX |=> timer == TIMER_MAX || timer == '0);

endmodule

bind fly_trn_track fly_trn_track_chk u_chk (
  .clk         (clk),
  .rst_n       (rst_n),
  .mc_rst_n    (mc_rst_n),
  .fc_busy     (trk.fc_busy),
  .fill        (cfg.fill),
  .osc_en      (cfg.cfg.osc_en),
  .osc_req     (trk.osc_req),
  .osc_go      (trk.osc_go),
  .osc_end     (trk.osc_end),
  .osc_abort   (trk.osc_abort),
  .osc_done    (trk.osc_done),
  .rd_req      (trk.rd_req),
  .rd_go       (trk.rd_go),
  .rd_done     (trk.rd_done),
  .sr          (trk.sr),
  .round_active(round_active),
  .flush_active(u_vote.flush_active_q),
  .owner       (mon.owner),
  .code_valid  (code.valid),
  .code_ready  (code.ready),
  .code_sp     (code.sp),
  .code_ch     (code.ch),
  .code_rank   (code.rank),
  .code_field  (code.field),
  .code_index  (code.index),
  .code_delta  (code.delta),
  .code_value  (code.value),
  .active_sp   (codes.active_sp),
  .rd_inflight (mon.rd_inflight),
  .wr_inflight (mon.wr_inflight),
  .rd_en       (cfg.cfg.rd_en),
  .gate_en     (cfg.cfg.gate_en),
  .step_clear  (vote_clear),
  .step_sel    (u_vote.sel),
  .pending     (u_vote.pending),
  .pending_next(u_vote.pending_next),
  .held        (u_vote.held_q),
  .item_hold   (u_vote.item_hold),
  .step_due    (u_vote.overdue),
  .vote        (u_vote.vote_q),
  .age         (u_vote.age_q),
  .timer       (timer_q),
  .calc_count  (u_osc.calc_count_q),
  .delay       (drift.d),
  .e_rd        (drift.e_rd),
  .e_gate      (drift.e_gate)
);
