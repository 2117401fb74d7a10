module fly_trn_ctl_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                             clk,
  input logic                             rst_n,
  input logic                             mc_rst_n,

  // controller
  input logic                             mc_init_start,
  input logic                             mc_init_complete,
  input logic                             mc_phyupd_req,
  input logic                             mc_phyupd_ack,

  // pll
  input logic                             pll_req,
  input logic [SP_W-1:0]                  pll_freq,
  input logic                             pll_ack,

  // mux
  input logic                             own_take,
  input logic                             own_owner,
  input logic                             quiet,
  input logic                             fc_busy,

  // engines
  input logic [NUM_CH-1:0]                op_valid,
  input logic [NUM_CH-1:0]                op_ready,
  input logic [NUM_CH-1:0]                op_done,
  input logic [NUM_CH-1:0]                op_waiting,
  input logic                             op_halt,
  input op_e                              op_kind,
  input logic [SP_W-1:0]                  op_sp,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0] op_cs,
  input logic [MA_W-1:0]                  op_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]      op_operand,
  input prim_e                            op_prim,

  // store
  input logic                             ld_req,
  input logic                             ld_writeback,
  input logic [SP_W-1:0]                  ld_sp,
  input logic                             ld_done,
  input logic                             trial_valid,
  input logic                             trial_vref_valid,
  input logic                             trial_ca_hold,

  // eye finder
  input logic                             eye_live,
  input logic                             eye_closing,
  input logic                             job_ending,
  input logic                             job_done,
  input logic                             busy,
  input logic                             eye_start,
  input logic                             eye_abort,
  input eye_mode_e                        eye_mode,
  input field_e                           eye_field,
  input field_e                           eye_vref_field,
  input logic [SP_W-1:0]                  eye_sp,
  input logic [RANK_W-1:0]                eye_rank,
  input logic [NUM_CH-1:0]                eye_chs,
  input logic                             eye_recenter,
  input logic                             eye_final,
  input logic                             eye_widen_lo,
  input logic                             eye_widen_hi,
  input logic                             eye_done,
  input logic                             pt_valid,

  // tracker
  input logic                             osc_live,
  input logic                             osc_go,
  input logic                             osc_end,
  input logic                             osc_abort,
  input logic                             rd_go,
  input logic                             fc_busy_trk
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // phy-update request and acknowledge
  a_take_in_window :
  assert property (own_take |-> mc_phyupd_req && mc_phyupd_ack);
  a_req_after_ack_low :
  assert property (past_valid && $rose(mc_phyupd_req) |-> !mc_phyupd_ack);
  a_req_after_owner :
  assert property (past_valid && $fell(mc_phyupd_req) && mc_rst_n |-> !own_owner);
  a_take_dropped_at_rest :
  assert property (past_valid && $fell(own_take) && mc_phyupd_ack && mc_rst_n |-> $past(quiet));
  a_req_not_in_switch :
  assert property (past_valid && $rose(mc_phyupd_req) |-> !$past(fc_busy));

  // operations only inside the window, held until taken
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_op_owned :
    assert property (op_valid[c] |-> own_owner && mc_phyupd_ack);
    a_op_held :
    assert property (op_valid[c] && !op_ready[c]
        |=> !op_valid[c] || ($stable(op_kind) && $stable(op_sp) && $stable(op_cs[c])
        && $stable(op_ma) && $stable(op_operand[c]) && $stable(op_prim)));
    a_done_expected :
    assert property (op_done[c] |-> op_waiting[c]);
  end

  // the engines are halted only in the cycle after the first cycle of a withdrawal
  a_halt_withdrawn :
  assert property (past_valid && op_halt |-> !own_take && (op_valid == '0)
      && !$past(mc_phyupd_ack && mc_rst_n));

  // frequency change: complete is low only between start and completion
  a_complete_fall :
  assert property (past_valid && $fell(mc_init_complete) |-> $past(mc_init_start));
  a_complete_busy :
  assert property (!mc_init_complete |-> fc_busy);

  // pll four-phase
  a_pll_rise :
  assert property (past_valid && $rose(pll_req) |-> !pll_ack);
  a_pll_hold :
  assert property (pll_req && !pll_ack |=> pll_req && $stable(pll_freq));
  a_pll_drop :
  assert property (pll_req && pll_ack |=> !pll_req);

  // store load and write-back
  a_ld_hold :
  assert property (ld_req && !ld_done |=> ld_req && $stable(ld_writeback) && $stable(ld_sp));
  a_ld_done :
  assert property (ld_done |-> ld_req);
  a_trial_owned :
  assert property (trial_valid || trial_vref_valid || trial_ca_hold |-> own_owner);

  // eye finder
  a_eye_setup :
  assert property (eye_live && $past(eye_live) |-> $stable(eye_mode) && $stable(eye_field)
      && $stable(eye_vref_field) && $stable(eye_sp) && $stable(eye_rank) && $stable(eye_chs)
      && $stable(eye_recenter) && $stable(eye_final));
  a_eye_start :
  assert property (eye_start |-> !$past(eye_live) || $past(eye_abort));
  a_pt_live :
  assert property (pt_valid |-> eye_live);

  // re-centring: only a first sweep asks for a wider one, and never with the field of another step
  a_widen_first :
  assert property (eye_done && (eye_widen_lo || eye_widen_hi) |-> eye_recenter && !eye_final);
  a_closing_stopped :
  assert property (eye_closing |-> !eye_live && !eye_start && !pt_valid);
  a_ending_busy :
  assert property (job_ending |-> busy);
  a_done_written :
  assert property (job_done |-> !eye_closing);
  a_recenter_read :
  assert property (eye_live && eye_recenter |-> (eye_field == F_RD_DQ) && (eye_vref_field == F_NONE)
      && (eye_mode == MODE_EYE));

  // tracker
  a_osc_go_held :
  assert property (osc_go |-> mc_phyupd_req);
  a_rd_go_held :
  assert property (rd_go |-> mc_phyupd_req);
  a_osc_end :
  assert property (osc_end |-> $past(osc_live));
  a_osc_abort :
  assert property (osc_abort |-> !osc_end);
  a_fc_busy_trk :
  assert property (fc_busy_trk == fc_busy);

endmodule

bind fly_trn_ctl fly_trn_ctl_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_init_start   (mc_init_start),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .own_take        (own.take),
    .own_owner       (own.owner),
    .quiet           (win_quiet),
    .fc_busy         (fc_busy),
    .op_valid        (op_valid),
    .op_ready        (op_ready),
    .op_done         (op_done),
    .op_waiting      (u_issue.waiting),
    .op_halt         (op_halt),
    .op_kind         (op_kind),
    .op_sp           (op_sp),
    .op_cs           (op_cs),
    .op_ma           (op_ma),
    .op_operand      (op_operand),
    .op_prim         (op_prim),
    .ld_req          (ld.req),
    .ld_writeback    (ld.writeback),
    .ld_sp           (ld.sp),
    .ld_done         (ld.done),
    .trial_valid     (trial.valid),
    .trial_vref_valid(trial.vref_valid),
    .trial_ca_hold   (trial.ca_hold),
    .eye_live        (u_sweep.eye_live_q),
    .eye_closing     (sw_closing),
    .job_ending      (u_job.ending_train_q),
    .job_done        (u_job.ev_done),
    .busy            (stat.busy),
    .eye_start       (eye.start),
    .eye_abort       (eye.abort),
    .eye_mode        (eye.mode),
    .eye_field       (eye.field),
    .eye_vref_field  (eye.vref_field),
    .eye_sp          (eye.sp),
    .eye_rank        (eye.rank),
    .eye_chs         (eye.chs),
    .eye_recenter    (eye.recenter),
    .eye_final       (eye.final_sweep),
    .eye_widen_lo    (eye.widen_lo),
    .eye_widen_hi    (eye.widen_hi),
    .eye_done        (eye.done),
    .pt_valid        (eye.pt_valid),
    .osc_live        (u_osc.live_q),
    .osc_go          (trk.osc_go),
    .osc_end         (trk.osc_end),
    .osc_abort       (trk.osc_abort),
    .rd_go           (trk.rd_go),
    .fc_busy_trk     (trk.fc_busy)
);
