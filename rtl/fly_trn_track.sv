module fly_trn_track
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              mc_rst_n,

  input  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_late,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_late,
  input  logic [NUM_CH-1:0][RANK_W-1:0]     phy_vote_rank,

  fly_trn_cfg_if.sink                       cfg,
  fly_trn_trk_if.track                      trk,
  fly_trn_res_if.sink                       res [NUM_CH],
  fly_trn_mon_if.sink                       mon,
  fly_trn_code_if.writer                    code,
  fly_trn_codes_if.sink                     codes,
  fly_trn_stat_if.track                     stat
);

  localparam int TIMER_W = INTERVAL_W + INTERVAL_UNIT_LOG2;

  logic [    NUM_CH-1:0]                                      mrr_valid;
  logic [    NUM_CH-1:0][   RANK_W-1:0]                       mrr_rank;
  logic [    NUM_CH-1:0][     MA_W-1:0]                       mrr_ma;
  logic [    NUM_CH-1:0][         15:0]                       mrr_data;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][    CNT_W-1:0]     die_base;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][      K_W-1:0]     die_k;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][APPLIED_W-1:0]     die_applied;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0]                       sr;
  logic                                                       srx;

  logic                                                       round_active;
  logic                                                       round_done;
  logic                                                       round_ev;
  logic                                                       round_wr_valid;
  logic                                                       round_valid;
  logic [      CH_W-1:0]                                      round_ch;
  logic [    RANK_W-1:0]                                      round_rank;
  logic [    LANE_W-1:0]                                      round_lane;
  logic                                                       round_base;
  logic [   VALUE_W-1:0]                                      round_value;
  logic                                                       err_count;
  logic                                                       err_limit;

  logic                                                       step_valid;
  logic                                                       step_ready;
  logic [      CH_W-1:0]                                      step_ch;
  logic [    RANK_W-1:0]                                      step_rank;
  logic [    LANE_W-1:0]                                      step_lane;
  logic                                                       step_gate;
  logic                                                       step_up;

  logic [INTERVAL_W-1:0]                                      interval;
  logic [   TIMER_W-1:0]                                      timer_q;
  logic                                                       fired_q;
  logic                                                       timer_restart;
  logic                                                       timer_fire;
  logic                                                       osc_set;
  logic                                                       osc_req_q;
  logic                                                       delta_taken_q;
  logic [   NUM_ERR-1:0]                                      err_q;
  logic [    NUM_EV-1:0]                                      ev_q;
  logic [      SP_W-1:0]                                      sp_q;
  logic                                                       vote_clear;

  // inputs per channel and die
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign mrr_valid[c] = res[c].mrr_valid;
    assign mrr_rank[c]  = res[c].mrr_rank;
    assign mrr_ma[c]    = res[c].mrr_ma;
    assign mrr_data[c]  = res[c].mrr_data;
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign die_base[c][r]    = codes.active[c][r].base;
      assign die_k[c][r]       = codes.active[c][r].k;
      assign die_applied[c][r] = codes.active[c][r].osc_applied;
    end
  end

  // rank power state
  fly_trn_track_rank u_rank (
    .clk      (clk),
    .rst_n    (rst_n),
    .mc_rst_n (mc_rst_n),
    .cmd_valid(mon.mc_cmd_valid),
    .cmd      (mon.mc_cmd),
    .cs       (mon.mc_cs),
    .sr       (sr),
    .srx      (srx)
  );

  // round interval, counted in cycles of the active set point
  assign interval = codes.active_sp < SP_W'(NUM_SP) ? cfg.cfg.sp[codes.active_sp].osc_interval : '0;
  assign timer_restart = !mc_rst_n || !cfg.cfg.osc_en || trk.switched || round_active;
  assign timer_fire    = !timer_restart && !fired_q && interval != '0
      && timer_q[TIMER_W-1:INTERVAL_UNIT_LOG2] >= interval;

  always_ff @(posedge clk) begin
    if (!rst_n || timer_restart) begin
      timer_q <= '0;
      fired_q <= 1'b0;
    end else begin
      if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
      if (timer_fire) begin
        fired_q <= 1'b1;
      end
    end
  end

  // round request, held until go, with requests during a round merged into it
  assign osc_set = cfg.cfg.osc_en && !round_active && !trk.osc_go
      && (timer_fire || cfg.osc_now || (trk.switched && cfg.cfg.trk_after_switch) || srx);

  always_ff @(posedge clk) begin
    if (!rst_n || !mc_rst_n || !cfg.cfg.osc_en) begin
      osc_req_q <= 1'b0;
    end else if (osc_set) begin
      osc_req_q <= 1'b1;
    end else if (trk.osc_go) begin
      osc_req_q <= 1'b0;
    end
  end

  // oscillator rounds
  fly_trn_track_osc u_osc (
    .clk       (clk),
    .rst_n     (rst_n),
    .mc_rst_n  (mc_rst_n),
    .byte_mode (cfg.cfg.byte_mode),
    .limit     (cfg.cfg.osc_limit),
    .threshold (cfg.cfg.osc_threshold),
    .go        (trk.osc_go),
    .base_mode (trk.osc_base),
    .ranks     (trk.osc_ranks),
    .finish    (trk.osc_end),
    .abort     (trk.osc_abort),
    .active    (round_active),
    .done      (round_done),
    .round_ev  (round_ev),
    .mrr_valid (mrr_valid),
    .mrr_rank  (mrr_rank),
    .mrr_ma    (mrr_ma),
    .mrr_data  (mrr_data),
    .base      (die_base),
    .k         (die_k),
    .applied   (die_applied),
    .wr_valid  (round_wr_valid),
    .wr_ready  (code.ready),
    .wr_ch     (round_ch),
    .wr_rank   (round_rank),
    .wr_lane   (round_lane),
    .wr_base   (round_base),
    .wr_value  (round_value),
    .err_count (err_count),
    .err_limit (err_limit),
    .count_stat(stat.trk_count)
  );

  // read loops. Votes and steps of the old set point are dropped when the active set point changes,
  // because a step still pending would land on the new set point's codes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sp_q <= '0;
    end else begin
      sp_q <= codes.active_sp;
    end
  end

  assign vote_clear = !mc_rst_n || codes.active_sp != sp_q;

  fly_trn_track_vote u_vote (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (vote_clear),
    .rd_en         (cfg.cfg.rd_en),
    .gate_en       (cfg.cfg.gate_en),
    .vote_threshold(cfg.cfg.vote_threshold),
    .gate_threshold(cfg.cfg.gate_threshold),
    .gap_timeout   (cfg.cfg.gap_timeout),
    .pd_valid      (phy_pd_valid),
    .pd_late       (phy_pd_late),
    .gate_valid    (phy_gate_valid),
    .gate_late     (phy_gate_late),
    .vote_rank     (phy_vote_rank),
    .rd_inflight   (mon.rd_inflight),
    .rd_cmd        (mon.rd_cmd),
    .owner         (mon.owner),
    .req           (trk.rd_req),
    .go            (trk.rd_go),
    .done          (trk.rd_done),
    .step_valid    (step_valid),
    .step_ready    (step_ready),
    .step_ch       (step_ch),
    .step_rank     (step_rank),
    .step_lane     (step_lane),
    .step_gate     (step_gate),
    .step_up       (step_up)
  );

  // code writes: a round result goes ahead of a read step. The store keeps its codes through this
  // reset, so no write is offered before the registers have taken their reset values.
  assign round_valid = round_wr_valid && !trk.osc_abort;
  assign step_ready  = code.ready && !round_valid;

  always_comb begin
    code.valid = rst_n && (round_valid || step_valid);
    code.sp    = codes.active_sp;
    code.delta = 1'b1;
    if (round_valid) begin
      code.ch    = round_ch;
      code.rank  = round_rank;
      code.field = round_base ? F_BASE : F_WR_DQ;
      code.index = BIT_IDX_W'(round_lane);
      code.delta = !round_base;
      code.value = round_value;
    end else begin
      code.ch    = step_ch;
      code.rank  = step_rank;
      code.field = step_gate ? F_GATE : F_RD_DQS;
      code.index = BIT_IDX_W'(step_lane);
      code.value = step_up ? VALUE_W'(1) : '1;
    end
  end

  // errors and events, one-cycle pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_taken_q <= 1'b0;
      err_q         <= '0;
      ev_q          <= '0;
    end else begin
      delta_taken_q        <= code.valid && code.ready && code.delta;
      err_q                <= '0;
      err_q[ERR_OSC_COUNT] <= err_count;
      err_q[ERR_OSC_LIMIT] <= err_limit;
      err_q[ERR_CLAMP]     <= delta_taken_q && code.clamped;
      ev_q                 <= '0;
      ev_q[EV_ROUND]       <= round_ev;
    end
  end

  assign trk.osc_req  = osc_req_q;
  assign trk.osc_done = round_done;
  assign trk.sr       = sr;
  assign stat.trk_sr  = sr;
  assign stat.trk_err = err_q;
  assign stat.trk_ev  = ev_q;

endmodule
