module fv_trn_ctl
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  // what the neighbours are assumed to guarantee
  parameter int DEADLINE_MAX = 16,
  parameter int GUARD_MAX = 1,
  parameter int OP_MAX = 2,
  parameter int RES_MAX = 2,
  parameter int EYE_MAX = 2,
  parameter int LD_MAX = 2,
  parameter int TRK_MAX = 2,
  parameter int PLL_MAX = 2,
  parameter int PLL_FALL_MAX = 1,
  parameter int ACK_FALL_MAX = 3,
  // 0: the controller may withdraw its acknowledge at any time
  parameter bit NO_WITHDRAW = 0,
  parameter bit BOUNDS = 0,
  // claimed: cycles from the cut to the fall of the request
  parameter int DRAIN_MAX = 2 * (PLL_MAX + PLL_FALL_MAX + 4) + 8
) (
  input logic                                     clk,

  // registers, held after reset
  input trn_cfg_t                                 cfg_in,
  input logic                                     start,
  input logic                                     abort,
  input logic                                     recenter,
  input logic                                     osc_now,
  input logic [SP_W-1:0]                          active_sp,

  // controller
  input logic                                     mc_rst_n,
  input logic                                     mc_init_start,
  input logic [SP_W-1:0]                          mc_init_freq,
  input logic                                     mc_phyupd_ack,

  // pll
  input logic                                     pll_ack,

  // mux
  input logic                                     mc_rest,

  // engines and comparators
  input logic [NUM_CH-1:0]                        eng_done,
  input logic [NUM_CH-1:0]                        cmp_valid,
  input logic [NUM_CH-1:0]                        cmp_timeout,

  // eye finder, store and tracker
  input logic                                     eye_done,
  input logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] vref_best,
  input logic [NUM_CH-1:0][CODE_W-1:0]            eye_result,
  input logic [NUM_CH-1:0]                        eye_result_ok,
  input logic                                     eye_widen_lo,
  input logic                                     eye_widen_hi,
  input logic                                     ld_done,
  input logic                                     osc_req,
  input logic                                     rd_req,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]         sr,
  input logic                                     osc_done,
  input logic                                     rd_done
);

  localparam int AGE_W = 8;

  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  fly_trn_cfg_if   u_cfg_if ();
  fly_trn_stat_if  u_stat_if ();
  fly_trn_own_if   u_own_if ();
  fly_trn_eye_if   u_eye_if ();
  fly_trn_trial_if u_trial_if ();
  fly_trn_codes_if u_codes_if ();
  fly_trn_ld_if    u_ld_if ();
  fly_trn_trk_if   u_trk_if ();
  fly_trn_op_if    u_op_if [NUM_CH] ();
  fly_trn_res_if   u_res_if [NUM_CH] ();

  logic            mc_init_complete;
  logic            mc_phyupd_req;
  logic            pll_req;
  logic [SP_W-1:0] pll_freq;

  fly_trn_ctl u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_init_start   (mc_init_start),
    .mc_init_freq    (mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .cfg             (u_cfg_if.sink),
    .stat            (u_stat_if.ctl),
    .own             (u_own_if.ctl),
    .op              (u_op_if),
    .res             (u_res_if),
    .eye             (u_eye_if.ctl),
    .trial           (u_trial_if.ctl),
    .codes           (u_codes_if.sink),
    .ld              (u_ld_if.ctl),
    .trk             (u_trk_if.ctl)
  );

  // registers
  assign u_cfg_if.cfg      = cfg_in;
  assign u_cfg_if.start    = start;
  assign u_cfg_if.abort    = abort;
  assign u_cfg_if.fill     = 1'b0;
  assign u_cfg_if.recenter = recenter;
  assign u_cfg_if.osc_now  = osc_now;

  // store: the codes are free, the active set point is a set point
  assign u_codes_if.active    = '0;
  assign u_codes_if.offs      = '0;
  assign u_codes_if.tracked   = '0;
  assign u_codes_if.drive     = '0;
  assign u_codes_if.active_sp = active_sp;
  assign u_ld_if.done         = ld_done;

  // a load cut off before the reset, with an open start value, cleared by the next load
  logic partial_q;

  assign u_ld_if.partial = partial_q;

  always_ff @(posedge clk) begin
    if (ld_done) begin
      partial_q <= 1'b0;
    end
  end

  // owner select of the mux
  logic owner_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= 1'b0;
    end else if (!u_own_if.take) begin
      owner_q <= 1'b0;
    end else if (mc_rest) begin
      owner_q <= 1'b1;
    end
  end

  assign u_own_if.owner     = owner_q;
  assign u_own_if.mc_rest   = mc_rest;
  assign u_own_if.unit_rest = 1'b1;

  // engines and comparators
  logic [NUM_CH-1:0]            eng_busy_q;
  logic [NUM_CH-1:0][AGE_W-1:0] eng_age_q;
  logic [NUM_CH-1:0][1:0]       cmp_count_q;
  logic [NUM_CH-1:0][AGE_W-1:0] cmp_age_q;
  logic [NUM_CH-1:0]            accept;
  logic [NUM_CH-1:0]            expect_data;
  logic [NUM_CH-1:0]            retire;
  logic [NUM_CH-1:0]            op_valid;
  logic [NUM_CH-1:0]            op_ready;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign u_op_if[c].ready = !eng_busy_q[c];
    assign u_op_if[c].done  = eng_done[c];
    assign op_valid[c]      = u_op_if[c].valid;
    assign op_ready[c]      = u_op_if[c].ready;
    assign accept[c]        = u_op_if[c].valid && u_op_if[c].ready;
    assign expect_data[c]   = accept[c]
                           && ((u_op_if[c].op == OP_POINT) || (u_op_if[c].op == OP_MRR));
    assign retire[c]        = cmp_valid[c] || cmp_timeout[c];

    assign u_res_if[c].res_valid   = cmp_valid[c];
    assign u_res_if[c].res_pass    = '0;
    assign u_res_if[c].res_timeout = cmp_timeout[c];
    assign u_res_if[c].mrr_valid   = 1'b0;
    assign u_res_if[c].mrr_rank    = '0;
    assign u_res_if[c].mrr_ma      = '0;
    assign u_res_if[c].mrr_data    = '0;
    assign u_res_if[c].idle        = (cmp_count_q[c] == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        eng_busy_q[c]  <= 1'b0;
        eng_age_q[c]   <= '0;
        cmp_count_q[c] <= '0;
        cmp_age_q[c]   <= '0;
      end else begin
        if (accept[c]) begin
          eng_busy_q[c] <= 1'b1;
          eng_age_q[c]  <= '0;
        end else if (eng_done[c]) begin
          eng_busy_q[c] <= 1'b0;
        end else if (eng_busy_q[c]) begin
          eng_age_q[c] <= eng_age_q[c] + 1'b1;
        end
        cmp_count_q[c] <= cmp_count_q[c] + 2'(expect_data[c]) - 2'(retire[c]);
        if (retire[c] || (cmp_count_q[c] == '0)) begin
          cmp_age_q[c] <= '0;
        end else begin
          cmp_age_q[c] <= cmp_age_q[c] + 1'b1;
        end
      end
    end
  end

  // eye finder: done some cycles after the last point
  logic               eye_run_q;
  logic               eye_last_q;
  logic [AGE_W-1:0]   eye_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eye_run_q  <= 1'b0;
      eye_last_q <= 1'b0;
      eye_age_q  <= '0;
    end else begin
      if (u_eye_if.start) begin
        eye_run_q  <= 1'b1;
        eye_last_q <= 1'b0;
      end else if (u_eye_if.abort || eye_done) begin
        eye_run_q  <= 1'b0;
        eye_last_q <= 1'b0;
      end else if (u_eye_if.pt_valid && u_eye_if.pt_last) begin
        eye_last_q <= 1'b1;
        eye_age_q  <= '0;
      end else if (eye_last_q) begin
        eye_age_q <= eye_age_q + 1'b1;
      end
    end
  end

  assign u_eye_if.busy      = eye_run_q;
  assign u_eye_if.done      = eye_done;
  assign u_eye_if.vref_best = vref_best;
  assign u_eye_if.result    = eye_result;
  assign u_eye_if.result_ok = eye_result_ok;
  assign u_eye_if.widen_lo  = eye_widen_lo;
  assign u_eye_if.widen_hi  = eye_widen_hi;

  // tracker
  logic             osc_wait_q;
  logic             rd_wait_q;
  logic [AGE_W-1:0] trk_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      osc_wait_q <= 1'b0;
      rd_wait_q  <= 1'b0;
      trk_age_q  <= '0;
    end else begin
      trk_age_q <= trk_age_q + 1'b1;
      if (u_trk_if.osc_end || u_trk_if.rd_go) begin
        trk_age_q <= '0;
      end
      if (u_trk_if.osc_end) begin
        osc_wait_q <= 1'b1;
      end else if (osc_done || u_trk_if.osc_abort) begin
        osc_wait_q <= 1'b0;
      end
      if (u_trk_if.rd_go) begin
        rd_wait_q <= 1'b1;
      end else if (rd_done) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  assign u_trk_if.osc_req  = osc_req;
  assign u_trk_if.rd_req   = rd_req;
  assign u_trk_if.sr       = sr;
  assign u_trk_if.osc_done = osc_done;
  assign u_trk_if.rd_done  = rd_done;

  // store load and write-back, pll and controller
  logic             ld_req_q;
  logic [AGE_W-1:0] ld_age_q;
  logic [AGE_W-1:0] pll_age_q;
  logic [AGE_W-1:0] pll_fall_q;
  logic             past_pll_req;
  logic             past_pll_ack;
  logic             past_phyupd_req;
  logic             past_phyupd_ack;
  logic             past_init_complete;
  logic             past_init_start;
  logic [AGE_W-1:0] ack_fall_q;
  trn_cfg_t         past_cfg;
  logic [SP_W-1:0]  past_active_sp;

  always_ff @(posedge clk) begin
    ld_req_q           <= rst_n && u_ld_if.req && !ld_done;
    past_pll_req       <= pll_req;
    past_pll_ack       <= pll_ack;
    past_phyupd_req    <= mc_phyupd_req;
    past_phyupd_ack    <= mc_phyupd_ack;
    past_init_complete <= mc_init_complete;
    past_init_start    <= mc_init_start;
    past_cfg           <= cfg_in;
    past_active_sp     <= active_sp;
    if (!rst_n || !u_ld_if.req || ld_done) begin
      ld_age_q <= '0;
    end else begin
      ld_age_q <= ld_age_q + 1'b1;
    end
    if (!rst_n || !pll_req || pll_ack) begin
      pll_age_q <= '0;
    end else begin
      pll_age_q <= pll_age_q + 1'b1;
    end
    if (!rst_n || pll_req || !pll_ack) begin
      pll_fall_q <= '0;
    end else begin
      pll_fall_q <= pll_fall_q + 1'b1;
    end
    if (!rst_n || mc_phyupd_req || !mc_phyupd_ack) begin
      ack_fall_q <= '0;
    end else begin
      ack_fall_q <= ack_fall_q + 1'b1;
    end
  end

  always_comb begin
    // configuration: small times, a set point that exists, held after reset
    assume (cfg_in.trn_deadline <= DEADLINE_W'(DEADLINE_MAX));
    assume (cfg_in.trk_deadline <= TRK_DEADLINE_W'(DEADLINE_MAX));
    for (int s = 0; s < NUM_SP; s++) begin
      assume (cfg_in.sp[s].guard <= GUARD_W'(GUARD_MAX));
    end
    assume (active_sp < SP_W'(NUM_SP));
    assume (mc_init_freq < SP_W'(NUM_SP));
    if (past_valid) begin
      assume (cfg_in == past_cfg);
    end

    // the active set point changes only by a load
    if (past_valid && !ld_done) begin
      assume (active_sp == past_active_sp);
    end

    if (rst_n) begin
      // engines finish an operation within OP_MAX cycles
      for (int c = 0; c < NUM_CH; c++) begin
        if (eng_done[c]) begin
          assume (eng_busy_q[c] && !accept[c]);
        end
        if (eng_busy_q[c] && (eng_age_q[c] >= AGE_W'(OP_MAX))) begin
          assume (eng_done[c]);
        end

        // comparators report each transfer, or time out, within RES_MAX cycles
        assume (!(cmp_valid[c] && cmp_timeout[c]));
        if (retire[c]) begin
          assume (cmp_count_q[c] != '0);
        end
        if ((cmp_count_q[c] != '0) && (cmp_age_q[c] >= AGE_W'(RES_MAX))) begin
          assume (retire[c]);
        end
      end

      // eye finder
      if (eye_done) begin
        assume (eye_last_q);
      end
      if (eye_last_q && (eye_age_q >= AGE_W'(EYE_MAX))) begin
        assume (eye_done);
      end

      // tracker
      if (osc_done) begin
        assume (osc_wait_q);
      end
      if (rd_done) begin
        assume (rd_wait_q);
      end
      if (osc_wait_q && (trk_age_q >= AGE_W'(TRK_MAX))) begin
        assume (osc_done);
      end
      if (rd_wait_q && (trk_age_q >= AGE_W'(TRK_MAX))) begin
        assume (rd_done);
      end

      // store
      if (ld_done) begin
        assume (ld_req_q && u_ld_if.req);
      end
      if (ld_age_q >= AGE_W'(LD_MAX)) begin
        assume (ld_done);
      end

      // pll: four-phase, answered within its bounds
      if (pll_ack && !past_pll_ack) begin
        assume (past_pll_req);
      end
      if (past_pll_ack && past_pll_req) begin
        assume (pll_ack);
      end
      if (pll_age_q >= AGE_W'(PLL_MAX)) begin
        assume (pll_ack);
      end
      if (pll_fall_q >= AGE_W'(PLL_FALL_MAX)) begin
        assume (!pll_ack);
      end

      // controller: acknowledges only a request, drops it after the request
      if (mc_phyupd_ack && !past_phyupd_ack) begin
        assume (past_phyupd_req);
      end
      if (NO_WITHDRAW && past_phyupd_ack && past_phyupd_req) begin
        assume (mc_phyupd_ack);
      end
      if (ack_fall_q >= AGE_W'(ACK_FALL_MAX)) begin
        assume (!mc_phyupd_ack);
      end
      if (NO_WITHDRAW) begin
        assume (mc_rst_n);
      end

      // the controller starts a switch only when complete and outside a window
      if (mc_init_start && !past_init_start) begin
        assume (past_init_complete && !past_phyupd_ack && !mc_phyupd_ack);
      end
      if (mc_phyupd_ack && !past_phyupd_ack) begin
        assume (!past_init_start && past_init_complete && !mc_init_start);
      end
    end
  end

  // the bounds are reached by windows that end every way
  always_comb begin
    if (rst_n) begin
      cover (u_stat_if.ctl_err[ERR_DEADLINE]);
      cover (u_stat_if.ctl_err[ERR_WITHDRAW]);
      cover (u_stat_if.ctl_ev[EV_SWITCH]);
      cover (u_stat_if.ctl_ev[EV_DONE]);
      cover (u_trk_if.osc_end);
      cover (pll_req && owner_q);
      cover (u_dut.win_cut && u_dut.u_run.moved_q);
      cover (u_dut.run_done);
    end
  end

  logic [NUM_CH-1:0] op_owned;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_owned
    assign op_owned[c] = u_op_if[c].valid;
  end

  fv_trn_ctl_window #(
    .BOUNDS   (BOUNDS),
    .DRAIN_MAX(DRAIN_MAX),
    .FC_MAX   (4 * (LD_MAX + 2) + 2 * (PLL_MAX + PLL_FALL_MAX + 4) + PLL_FALL_MAX + 8)
  ) u_prop (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .deadline        ((cfg_in.trn_deadline > DEADLINE_W'(cfg_in.trk_deadline))
                          ? cfg_in.trn_deadline : DEADLINE_W'(cfg_in.trk_deadline)),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .own_take        (u_own_if.take),
    .own_owner       (owner_q),
    .op_valid        (op_owned),
    .mc_init_complete(mc_init_complete),
    .pll_req         (pll_req),
    .pll_ack         (pll_ack)
  );

endmodule
