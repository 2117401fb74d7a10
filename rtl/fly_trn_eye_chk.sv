module fly_trn_eye_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // sequencer side
  input logic                   start,
  input logic                   abort,
  input eye_mode_e              mode,
  input field_e                 field,
  input field_e                 vref_field,
  input logic      [  SP_W-1:0] sp,
  input logic      [RANK_W-1:0] rank,
  input logic      [NUM_CH-1:0] chs,
  input logic      [CODE_W-1:0] code_step,
  input logic      [CODE_W-1:0] min_width,
  input logic      [CODE_W-1:0] edge_zeros,
  input logic      [CODE_W-1:0] edge_offset,
  input logic                   recenter,
  input logic                   final_sweep,
  input logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] rd_dq,
  input logic                   keep,
  input logic                   add_kept,
  input logic                   pt_valid,
  input logic                   pt_last,
  input logic                   busy,
  input logic                   done,
  input logic                   writing,

  // results held from one done to the next
  input logic [NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] vref_best,
  input logic [NUM_CH-1:0][CODE_W-1:0]             result,
  input logic [NUM_CH-1:0]                         result_ok,
  input logic                                      widen_lo,
  input logic                                      widen_hi,

  // status
  input logic [NUM_ERR-1:0]                        stat_err,
  input logic [ NUM_CH-1:0][ LANES-1:0]            stat_lane,
  input logic [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] stat_width,
  input logic [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] stat_vref,

  // code writes
  input logic                   code_valid,
  input logic                   code_ready,
  input logic   [     SP_W-1:0] code_sp,
  input logic   [     CH_W-1:0] code_ch,
  input logic   [   RANK_W-1:0] code_rank,
  input field_e                 code_field,
  input logic   [BIT_IDX_W-1:0] code_index,
  input logic                   code_delta,
  input logic   [  VALUE_W-1:0] code_value
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // step phases seen at the ports
  logic sweeping;
  logic swept;
  logic aborted;
  logic cut;

  // an abort once the results go out is ignored
  assign cut = abort && !writing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b0;
      swept    <= 1'b0;
      aborted  <= 1'b0;
    end else if (cut) begin
      sweeping <= 1'b0;
      swept    <= 1'b0;
      aborted  <= 1'b1;
    end else if (start) begin
      sweeping <= 1'b1;
      swept    <= 1'b0;
      aborted  <= 1'b0;
    end else if (pt_valid && pt_last) begin
      sweeping <= 1'b0;
      swept    <= 1'b1;
    end else if (done) begin
      swept <= 1'b0;
    end
  end

  // sequencer contract
  a_start_idle :
  assert property (start |-> !busy);
  a_point_in_step :
  assert property (pt_valid |-> sweeping && !start && !abort);
  a_point_gap :
  assert property (pt_valid |=> !pt_valid);
  a_setup_held :
  assert property (busy && !writing && !abort |-> $stable(
      {mode, field, vref_field, sp, rank, chs, code_step, min_width, edge_zeros, edge_offset,
       recenter, final_sweep, keep, add_kept}
  ));

  // the read eye of training rewrites the deskew codes while its results go out
  a_deskew_held :
  assert property (busy && !writing && !abort && recenter |-> $stable(rd_dq));

  // write handshake
  a_valid_held :
  assert property (code_valid && !code_ready |=> code_valid);
  a_write_stable :
  assert property (code_valid && !code_ready |=> $stable(
      {code_sp, code_ch, code_rank, code_field, code_index, code_delta, code_value}
  ));
  a_write_after_last :
  assert property (code_valid |-> swept && busy);
  a_write_step :
  assert property (code_valid |-> !code_delta && (code_sp == sp) && (code_rank == rank)
      && chs[code_ch]);
  a_no_write_aborted :
  assert property (code_valid |-> !cut && !aborted);

  // results that have begun to go out are all written
  a_write_whole :
  assert property (writing && !done |=> writing);

  // only a channel group can be kept, as one code and one vref per channel
  a_keep_group :
  assert property (start && keep |-> (mode == MODE_EYE) && !recenter && !add_kept
      && (field != F_RD_DQ) && (field != F_WR_DQ));
  a_keep_silent :
  assert property (code_valid |-> !keep);

  // kept results reach the store only in the sweep that adds them, after an unbroken keep
  logic kept;

  always_ff @(posedge clk) begin
    if (!rst_n || cut || (start && !add_kept)) begin
      kept <= 1'b0;
    end else if (done && keep) begin
      kept <= 1'b1;
    end
  end

  a_kept_write :
  assert property (code_valid && (code_field != field) && (code_field != vref_field)
      && (code_field != F_RD_DQS) && (code_field != F_RD_MOVE) |-> add_kept && kept);

  // a kept sweep reports with the sweep that adds it
  a_keep_quiet :
  assert property (busy && keep |-> (stat_err == '0) && $stable({stat_lane, stat_width, stat_vref}));

  // re-centring writes one read move per lane, and a sweep to be repeated wider writes nothing
  a_recenter_write :
  assert property (code_valid && recenter |-> (code_field == F_RD_MOVE)
      && (code_index < BIT_IDX_W'(LANES)) && (code_value[VALUE_W-1:CODE_W] == '0));
  a_move_recenter :
  assert property (code_valid && (code_field == F_RD_MOVE) |-> recenter);
  a_widen_silent :
  assert property (code_valid |-> !widen_lo && !widen_hi);
  a_widen_first :
  assert property (busy && (widen_lo || widen_hi) |-> recenter && !final_sweep);

  // busy and done
  a_done_busy :
  assert property (done |-> busy && swept && !aborted);
  a_done_pulse :
  assert property (done |=> !done);
  a_busy_rise :
  assert property ($rose(busy) |-> $past(start));
  a_busy_fall :
  assert property ($fell(busy) |-> $past(done) || $past(cut));
  a_results_held :
  assert property (!done |-> $stable({vref_best, result, result_ok}));
  a_abort_idle :
  assert property (cut |=> !busy);
  a_writing_busy :
  assert property (writing |-> busy && swept && !aborted);

endmodule

bind fly_trn_eye fly_trn_eye_chk u_chk (
  .clk        (clk),
  .rst_n      (rst_n),
  .start      (eye.start),
  .abort      (eye.abort),
  .mode       (eye.mode),
  .field      (eye.field),
  .vref_field (eye.vref_field),
  .sp         (eye.sp),
  .rank       (eye.rank),
  .chs        (eye.chs),
  .code_step  (eye.code_step),
  .min_width  (eye.min_width),
  .edge_zeros (eye.edge_zeros),
  .edge_offset(eye.edge_offset),
  .recenter   (eye.recenter),
  .final_sweep(eye.final_sweep),
  .rd_dq      (eye.rd_dq),
  .keep       (eye.keep),
  .add_kept   (eye.add_kept),
  .pt_valid   (eye.pt_valid),
  .pt_last    (eye.pt_last),
  .busy       (eye.busy),
  .done       (eye.done),
  .writing    (writing),
  .vref_best  (eye.vref_best),
  .result     (eye.result),
  .result_ok  (eye.result_ok),
  .widen_lo   (eye.widen_lo),
  .widen_hi   (eye.widen_hi),
  .stat_err   (stat.eye_err),
  .stat_lane  (stat.eye_err_lane),
  .stat_width (stat.eye_width),
  .stat_vref  (stat.eye_vref),
  .code_valid (code.valid),
  .code_ready (code.ready),
  .code_sp    (code.sp),
  .code_ch    (code.ch),
  .code_rank  (code.rank),
  .code_field (code.field),
  .code_index (code.index),
  .code_delta (code.delta),
  .code_value (code.value)
);
