module fly_trn_ctl
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  logic            mc_rst_n,

  input  logic            mc_init_start,
  input  logic [SP_W-1:0] mc_init_freq,
  output logic            mc_init_complete,
  output logic            mc_phyupd_req,
  input  logic            mc_phyupd_ack,

  output logic            pll_req,
  output logic [SP_W-1:0] pll_freq,
  input  logic            pll_ack,

  fly_trn_cfg_if.sink     cfg,
  fly_trn_stat_if.ctl     stat,
  fly_trn_own_if.ctl      own,
  fly_trn_op_if.ctl       op    [NUM_CH],
  fly_trn_res_if.sink     res   [NUM_CH],
  fly_trn_eye_if.ctl      eye,
  fly_trn_trial_if.ctl    trial,
  fly_trn_codes_if.sink   codes,
  fly_trn_ld_if.ctl       ld,
  fly_trn_trk_if.ctl      trk
);

  // frequency-change agent and pll
  logic            fc_busy;
  logic            fc_switched;
  logic            fc_pll_go;
  logic [SP_W-1:0] fc_pll_sp;
  logic            fc_pll_done;
  logic            cbt_pll_go;
  logic [SP_W-1:0] cbt_pll_sp;
  logic            cbt_pll_done;
  logic            pll_settled;

  // window
  // the whole set-point record is selected, and only some of its fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  sp_cfg_t         active_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            win_want;
  logic            win_trk;
  logic            win_quiet;
  logic            win_granted;
  logic            win_open;
  logic            win_cut;
  logic            win_halt;
  logic            win_idle;
  logic            err_deadline;
  logic            err_withdraw;

  // jobs and tasks
  logic                             run_go;
  logic                             run_cut;
  step_e                            task_step;
  logic                             task_rd;
  logic                             task_recenter;
  logic                             task_base;
  logic                             task_skip_mr;
  logic [RANK_W-1:0]                task_rank;
  logic [NUM_CH-1:0]                task_chs;
  logic [SP_W-1:0]                  task_sp;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] task_ranks;
  logic                             run_done;
  logic                             run_fail;
  logic                             err_timeout;
  logic                             err_start;
  logic                             err_sr_skip;
  logic                             ev_done;

  // operations
  logic                             iss_go;
  logic [NUM_CH-1:0]                iss_mask;
  op_e                              iss_kind;
  step_e                            iss_step;
  logic [SP_W-1:0]                  iss_sp;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] iss_cs;
  logic [MA_W-1:0]                  iss_ma;
  logic [NUM_CH-1:0][OP_W-1:0]      iss_operand;
  prim_e                            iss_prim;
  logic                             iss_flush;
  logic                             iss_busy;
  logic                             iss_taken;
  logic                             iss_done;
  logic [NUM_CH-1:0]                iss_accept;

  // oscillator round
  logic                             osc_start;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] osc_ranks;
  logic                             osc_ready;
  logic                             osc_busy;
  logic                             osc_finished;
  logic                             osc_iss_go;
  logic [NUM_CH-1:0]                osc_iss_mask;
  op_e                              osc_iss_kind;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] osc_iss_cs;
  logic [MA_W-1:0]                  osc_iss_ma;
  logic [OP_W-1:0]                  osc_iss_operand;
  logic [NUM_CH-1:0]                op_valid;
  op_e                              op_kind;
  step_e                            op_step;
  logic [SP_W-1:0]                  op_sp;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] op_cs;
  logic [MA_W-1:0]                  op_ma;
  logic [NUM_CH-1:0][OP_W-1:0]      op_operand;
  prim_e                            op_prim;
  logic                             op_halt;
  logic [NUM_CH-1:0]                op_ready;
  logic [NUM_CH-1:0]                op_done;
  logic [NUM_CH-1:0]                engine_idle;

  // sweep
  logic                             sw_go;
  logic                             sw_stop;
  eye_mode_e                        sw_mode;
  field_e                           sw_field;
  field_e                           sw_vref_field;
  logic [SP_W-1:0]                  sw_sp;
  sweep_t                           sw_range;
  logic [GAP_W-1:0]                 sw_t_vref;
  logic                             sw_recenter;
  logic                             sw_final;
  logic                             sw_keep;
  logic                             sw_add_kept;
  logic                             sw_busy;
  logic                             sw_closing;
  logic                             sw_done;
  logic                             sw_timeout;
  logic                             sw_iss_go;
  op_e                              sw_iss_kind;
  logic [MA_W-1:0]                  sw_iss_ma;
  logic [OP_W-1:0]                  sw_iss_operand;
  prim_e                            sw_iss_prim;
  logic                             trial_valid;
  logic                             trial_vref_valid;
  logic                             ca_hold;
  logic [NUM_CH-1:0][CODE_W-1:0]    active_ca;
  logic [RANK_W-1:0]                range_rank;
  logic [CODE_W-1:0]                range_lo;
  logic [CODE_W-1:0]                range_hi;

  // comparators
  logic [NUM_CH-1:0]                res_valid;
  logic [NUM_CH-1:0]                res_timeout;
  logic [NUM_CH-1:0]                res_idle;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign op[c].valid   = op_valid[c];
    assign op[c].op      = op_kind;
    assign op[c].step    = op_step;
    assign op[c].sp      = op_sp;
    assign op[c].cs      = op_cs[c];
    assign op[c].ma      = op_ma;
    assign op[c].operand = op_operand[c];
    assign op[c].prim    = op_prim;
    assign op[c].halt    = op_halt;
    assign op_ready[c]   = op[c].ready;
    assign op_done[c]    = op[c].done;

    assign res_valid[c]   = res[c].res_valid;
    assign res_timeout[c] = res[c].res_timeout;
    assign res_idle[c]    = res[c].idle;
  end

  fly_trn_ctl_pll u_pll (
    .clk     (clk),
    .rst_n   (rst_n),
    .fc_req  (fc_pll_go),
    .fc_freq (fc_pll_sp),
    .fc_done (fc_pll_done),
    .cbt_req (cbt_pll_go),
    .cbt_freq(cbt_pll_sp),
    .cbt_done(cbt_pll_done),
    .settled (pll_settled),
    .pll_req (pll_req),
    .pll_freq(pll_freq),
    .pll_ack (pll_ack)
  );

  fly_trn_ctl_fc u_fc (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_init_start   (mc_init_start),
    .mc_init_freq    (mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .active_sp       (codes.active_sp),
    .ld_req          (ld.req),
    .ld_writeback    (ld.writeback),
    .ld_sp           (ld.sp),
    .ld_done         (ld.done),
    .ld_partial      (ld.partial),
    .pll_go          (fc_pll_go),
    .pll_sp          (fc_pll_sp),
    .pll_done        (fc_pll_done),
    .pll_settled     (pll_settled),
    .busy            (fc_busy),
    .switched        (fc_switched)
  );

  // set-point fields of the active set point, with no read past the three set points
  always_comb begin
    active_cfg = cfg.cfg.sp[0];
    for (int s = 1; s < NUM_SP; s++) begin
      if (codes.active_sp == SP_W'(s)) begin
        active_cfg = cfg.cfg.sp[s];
      end
    end
  end

  assign win_quiet = (engine_idle == '1) && (res_idle == '1) && own.unit_rest;

  fly_trn_ctl_win u_win (
    .clk          (clk),
    .rst_n        (rst_n),
    .mc_rst_n     (mc_rst_n),
    .mc_phyupd_req(mc_phyupd_req),
    .mc_phyupd_ack(mc_phyupd_ack),
    .own_take     (own.take),
    .own_owner    (own.owner),
    .fc_busy      (fc_busy),
    .guard        (active_cfg.guard),
    .trn_deadline (cfg.cfg.trn_deadline),
    .trk_deadline (cfg.cfg.trk_deadline),
    .want         (win_want),
    .want_trk     (win_trk),
    .quiet        (win_quiet),
    .granted      (win_granted),
    .open         (win_open),
    .cut          (win_cut),
    .halt         (win_halt),
    .idle         (win_idle),
    .err_deadline (err_deadline),
    .err_withdraw (err_withdraw)
  );

  fly_trn_ctl_job u_job (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (cfg.cfg),
    .start        (cfg.start),
    .abort        (cfg.abort),
    .recenter     (cfg.recenter),
    .active_sp    (codes.active_sp),
    .fc_busy      (fc_busy),
    .switched     (fc_switched),
    .osc_req      (trk.osc_req),
    .rd_req       (trk.rd_req),
    .sr           (trk.sr),
    .win_want     (win_want),
    .win_trk      (win_trk),
    .win_granted  (win_granted),
    .win_open     (win_open),
    .win_cut      (win_cut),
    .win_idle     (win_idle),
    .run_go       (run_go),
    .run_cut      (run_cut),
    .task_step    (task_step),
    .task_rd      (task_rd),
    .task_recenter(task_recenter),
    .task_base    (task_base),
    .task_skip_mr (task_skip_mr),
    .task_rank    (task_rank),
    .task_chs     (task_chs),
    .task_sp      (task_sp),
    .task_ranks   (task_ranks),
    .run_done     (run_done),
    .run_fail     (run_fail),
    .run_closing  (sw_closing),
    .busy         (stat.busy),
    .trk_busy     (stat.trk_busy),
    .train_step   (stat.step),
    .train_rank   (stat.rank),
    .err_start    (err_start),
    .err_sr_skip  (err_sr_skip),
    .ev_done      (ev_done)
  );

  fly_trn_ctl_run u_run (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg.cfg),
    .active_sp     (codes.active_sp),
    .go            (run_go),
    .task_step     (task_step),
    .task_rd       (task_rd),
    .task_recenter (task_recenter),
    .task_base     (task_base),
    .task_skip_mr  (task_skip_mr),
    .task_rank     (task_rank),
    .task_chs      (task_chs),
    .task_sp       (task_sp),
    .task_ranks    (task_ranks),
    .cut           (run_cut),
    .done          (run_done),
    .fail          (run_fail),
    .err_timeout   (err_timeout),
    .iss_go        (iss_go),
    .iss_mask      (iss_mask),
    .iss_kind      (iss_kind),
    .iss_step      (iss_step),
    .iss_sp        (iss_sp),
    .iss_cs        (iss_cs),
    .iss_ma        (iss_ma),
    .iss_operand   (iss_operand),
    .iss_prim      (iss_prim),
    .iss_flush     (iss_flush),
    .iss_done      (iss_done),
    .sw_go         (sw_go),
    .sw_stop       (sw_stop),
    .sw_mode       (sw_mode),
    .sw_field      (sw_field),
    .sw_vref_field (sw_vref_field),
    .sw_sp         (sw_sp),
    .sw_range      (sw_range),
    .sw_t_vref     (sw_t_vref),
    .sw_recenter   (sw_recenter),
    .sw_final      (sw_final),
    .sw_keep       (sw_keep),
    .sw_add_kept   (sw_add_kept),
    .sw_busy       (sw_busy),
    .sw_done       (sw_done),
    .sw_timeout    (sw_timeout),
    .sw_iss_go     (sw_iss_go),
    .sw_iss_kind   (sw_iss_kind),
    .sw_iss_ma     (sw_iss_ma),
    .sw_iss_operand(sw_iss_operand),
    .sw_iss_prim   (sw_iss_prim),
    .range_rank    (range_rank),
    .range_lo      (range_lo),
    .range_hi      (range_hi),
    .pll_go        (cbt_pll_go),
    .pll_sp        (cbt_pll_sp),
    .pll_done      (cbt_pll_done),
    .vref_best     (eye.vref_best),
    .eye_result    (eye.result),
    .eye_result_ok (eye.result_ok),
    .eye_widen_lo  (eye.widen_lo),
    .eye_widen_hi  (eye.widen_hi),
    .active_ca     (active_ca),
    .ca_hold       (ca_hold),
    .ca_code       (trial.ca_code),
    .res_timeout   (res_timeout),
    .osc_start     (osc_start),
    .osc_base      (trk.osc_base),
    .osc_ranks     (osc_ranks),
    .osc_ready     (osc_ready),
    .osc_busy      (osc_busy),
    .osc_finished  (osc_finished),
    .osc_iss_go    (osc_iss_go),
    .osc_iss_mask  (osc_iss_mask),
    .osc_iss_kind  (osc_iss_kind),
    .osc_iss_cs    (osc_iss_cs),
    .osc_iss_ma    (osc_iss_ma),
    .osc_iss_operand(osc_iss_operand),
    .rd_go         (trk.rd_go),
    .rd_done       (trk.rd_done)
  );

  fly_trn_ctl_osc u_osc (
    .clk        (clk),
    .rst_n      (rst_n),
    .osc_run    (active_cfg.osc_run),
    .t_osco     (active_cfg.t_osco),
    .osc_timer  (cfg.cfg.osc_timer),
    .go         (osc_start),
    .stop       (sw_stop),
    .ranks      (osc_ranks),
    .ready      (osc_ready),
    .busy       (osc_busy),
    .done       (osc_finished),
    .iss_go     (osc_iss_go),
    .iss_mask   (osc_iss_mask),
    .iss_kind   (osc_iss_kind),
    .iss_cs     (osc_iss_cs),
    .iss_ma     (osc_iss_ma),
    .iss_operand(osc_iss_operand),
    .iss_busy   (iss_busy),
    .iss_taken  (iss_taken),
    .iss_accept (iss_accept),
    .res_idle   (res_idle),
    .osc_go     (trk.osc_go),
    .osc_end    (trk.osc_end),
    .osc_abort  (trk.osc_abort),
    .osc_done   (trk.osc_done)
  );

  assign trk.osc_ranks = osc_ranks;

  fly_trn_ctl_issue u_issue (
    .clk        (clk),
    .rst_n      (rst_n),
    .allow      (win_open),
    .flush      (iss_flush),
    .halt       (win_halt),
    .go         (iss_go),
    .mask       (iss_mask),
    .kind       (iss_kind),
    .step       (iss_step),
    .sp         (iss_sp),
    .cs         (iss_cs),
    .ma         (iss_ma),
    .operand    (iss_operand),
    .prim       (iss_prim),
    .busy       (iss_busy),
    .taken      (iss_taken),
    .done       (iss_done),
    .accepted   (iss_accept),
    .op_valid   (op_valid),
    .op_kind    (op_kind),
    .op_step    (op_step),
    .op_sp      (op_sp),
    .op_cs      (op_cs),
    .op_ma      (op_ma),
    .op_operand (op_operand),
    .op_prim    (op_prim),
    .op_halt    (op_halt),
    .op_ready   (op_ready),
    .op_done    (op_done),
    .engine_idle(engine_idle)
  );

  fly_trn_ctl_sweep u_sweep (
    .clk             (clk),
    .rst_n           (rst_n),
    .go              (sw_go),
    .stop            (sw_stop),
    .quiet           (win_quiet),
    .mode            (sw_mode),
    .field           (sw_field),
    .vref_field      (sw_vref_field),
    .sp              (sw_sp),
    .rank            (task_rank),
    .chs             (task_chs),
    .range           (sw_range),
    .t_vref          (sw_t_vref),
    .busy            (sw_busy),
    .done            (sw_done),
    .timeout         (sw_timeout),
    .iss_go          (sw_iss_go),
    .iss_kind        (sw_iss_kind),
    .iss_ma          (sw_iss_ma),
    .iss_operand     (sw_iss_operand),
    .iss_prim        (sw_iss_prim),
    .iss_done        (iss_done),
    .res_valid       (res_valid),
    .res_timeout     (res_timeout),
    .eye_start       (eye.start),
    .eye_abort       (eye.abort),
    .eye_mode        (eye.mode),
    .eye_field       (eye.field),
    .eye_vref_field  (eye.vref_field),
    .eye_sp          (eye.sp),
    .eye_rank        (eye.rank),
    .eye_chs         (eye.chs),
    .eye_code_step   (eye.code_step),
    .eye_min_width   (eye.min_width),
    .eye_edge_zeros  (eye.edge_zeros),
    .eye_edge_offset (eye.edge_offset),
    .pt_valid        (eye.pt_valid),
    .pt_code         (eye.pt_code),
    .pt_vref         (eye.pt_vref),
    .pt_sweep_last   (eye.pt_sweep_last),
    .pt_last         (eye.pt_last),
    .eye_busy        (eye.busy),
    .eye_done        (eye.done),
    .eye_closing     (sw_closing),
    .trial_valid     (trial_valid),
    .trial_rank      (trial.rank),
    .trial_field     (trial.field),
    .trial_code      (trial.code),
    .trial_vref_valid(trial_vref_valid),
    .trial_vref      (trial.vref)
  );

  // trial codes leave the phy with the bus, even with the unit's own reads still in flight,
  // because the controller may read the rank in the next cycle
  assign trial.valid      = trial_valid && own.owner;
  assign trial.vref_valid = trial_vref_valid && own.owner;
  assign trial.ca_hold    = ca_hold && own.owner;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ca
    assign active_ca[c] = codes.active[c][task_rank].ca;
  end

  // re-centring: the sweep range from the tracked codes, the moves from the trained deskew
  assign eye.recenter    = sw_recenter;
  assign eye.final_sweep = sw_final;

  // cbt: the ca sweep's results wait for the cs sweep
  assign eye.keep     = sw_keep;
  assign eye.add_kept = sw_add_kept;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_rd_dq
    assign eye.rd_dq[c] = codes.active[c][task_rank].rd_dq;
  end

  fly_trn_ctl_range u_range (
    .clk    (clk),
    .rst_n  (rst_n),
    .tracked(codes.tracked),
    .rank   (range_rank),
    .span   (cfg.cfg.recenter_span),
    .lo     (range_lo),
    .hi     (range_hi)
  );

  assign trk.switched = fc_switched;
  assign trk.fc_busy  = fc_busy;

  // the mux switches the owner on its own rest signal, and the sequencer waits for the owner
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rest;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rest = own.mc_rest;

  // status
  always_comb begin
    stat.ctl_err               = '0;
    stat.ctl_err[ERR_TIMEOUT]  = err_timeout;
    stat.ctl_err[ERR_DEADLINE] = err_deadline;
    stat.ctl_err[ERR_WITHDRAW] = err_withdraw;
    stat.ctl_err[ERR_START]    = err_start;
    stat.ctl_err[ERR_SR_SKIP]  = err_sr_skip;
    stat.ctl_ev                = '0;
    stat.ctl_ev[EV_DONE]       = ev_done;
    stat.ctl_ev[EV_SWITCH]     = fc_switched;
  end

  assign stat.window  = mc_phyupd_req;
  assign stat.fc_busy = fc_busy;

endmodule
