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
  fly_trn_drift_if.track                    drift,
  fly_trn_stat_if.track                     stat
);

  localparam int TIMER_W = INTERVAL_W + INTERVAL_UNIT_LOG2;
  localparam int DIE_W = $clog2(NUM_CH * NUM_RANKS * LANES);
  localparam int PRODUCT_W = MOVE_W + PS_W + 1;
  localparam int NEAR_W = PS_W + 1;
  localparam int SUM_W = NEAR_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'((1 << (PS_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_W'(1 << (PS_W - 1));

  logic [    NUM_CH-1:0]                                      mrr_valid;
  logic [    NUM_CH-1:0][   RANK_W-1:0]                       mrr_rank;
  logic [    NUM_CH-1:0][     MA_W-1:0]                       mrr_ma;
  logic [    NUM_CH-1:0][         15:0]                       mrr_data;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][ PS_W-1:0]     die_d0;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][OFF_W-1:0]     die_wr_off;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0]                       sr;
  logic                                                       srx;

  logic                                                       round_active;
  logic                                                       round_done;
  logic                                                       round_ev;
  logic                                                       round_wr_wait;
  logic                                                       round_wr_valid;
  logic                                                       round_taken;
  logic [     DIE_W-1:0]                                      round_die;
  logic                                                       round_valid;
  logic [      CH_W-1:0]                                      round_ch;
  logic [    RANK_W-1:0]                                      round_rank;
  logic [    LANE_W-1:0]                                      round_lane;
  logic [      PS_W-1:0]                                      round_value;
  logic                                                       round_confirm;
  logic                                                       off_valid;
  logic [     DIE_W-1:0]                                      off_die;
  logic                                                       off_keep;
  logic [     OFF_W-1:0]                                      off_value;
  logic                                                       err_count;
  logic                                                       err_limit;

  logic                                                       step_valid;
  logic                                                       step_ready;
  logic [      CH_W-1:0]                                      step_ch;
  logic [    RANK_W-1:0]                                      step_rank;
  logic [    LANE_W-1:0]                                      step_lane;
  field_e                                                     step_field;
  logic [   VALUE_W-1:0]                                      step_value;

  logic [INTERVAL_W-1:0]                                      interval;
  logic [   TIMER_W-1:0]                                      timer_q;
  logic                                                       fired_q;
  logic                                                       timer_restart;
  logic                                                       timer_fire;
  logic                                                       osc_set;
  logic                                                       osc_req_q;
  logic                                                       confirm_q;
  logic                                                       offset_taken_q;
  logic [   NUM_ERR-1:0]                                      err_q;
  logic [    NUM_EV-1:0]                                      ev_q;
  logic [      SP_W-1:0]                                      sp_q;
  logic                                                       vote_clear;
  logic [ RUN_PS_W-1:0]                                       osc_ps;
  logic [  SCALE_W-1:0]                                       code_scale;
  logic [     PS_W-1:0]                                       code_ps;

  // drift sums, the multiply in a stage of its own
  logic                                                       move_valid_q;
  logic [      CH_W-1:0]                                      move_ch_q;
  logic [    RANK_W-1:0]                                      move_rank_q;
  logic [    LANE_W-1:0]                                      move_lane_q;
  logic                                                       move_gate_q;
  logic [    MOVE_W-1:0]                                      move_q;
  logic [      PS_W-1:0]                                      move_ps_q;
  logic                                                       product_valid_q;
  logic [      CH_W-1:0]                                      product_ch_q;
  logic [    RANK_W-1:0]                                      product_rank_q;
  logic [    LANE_W-1:0]                                      product_lane_q;
  logic                                                       product_gate_q;
  logic signed [PRODUCT_W-1:0]                                product_q;
  logic [      PS_W-1:0]                                      sum_read;
  logic                                                       sum_forward;
  logic [      PS_W-1:0]                                      sum_before_q;
  logic                                                       product_near;
  logic signed [ SUM_W-1:0]                                   sum;
  logic [      PS_W-1:0]                                      sum_sat;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0]  e_rd_q;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0]  e_gate_q;

  // inputs per channel and die
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign mrr_valid[c] = res[c].mrr_valid;
    assign mrr_rank[c]  = res[c].mrr_rank;
    assign mrr_ma[c]    = res[c].mrr_ma;
    assign mrr_data[c]  = res[c].mrr_data;
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign die_d0[c][r]     = codes.active[c][r].d0;
      assign die_wr_off[c][r] = codes.offs[c][r].wr_dq;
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

  // set-point words of the active set point
  always_comb begin
    interval   = '0;
    osc_ps     = '0;
    code_scale = '0;
    code_ps    = '0;
    if (codes.active_sp < SP_W'(NUM_SP)) begin
      interval   = cfg.cfg.sp[codes.active_sp].osc_interval;
      osc_ps     = cfg.cfg.sp[codes.active_sp].osc_ps;
      code_scale = cfg.cfg.sp[codes.active_sp].code_scale;
      code_ps    = cfg.cfg.sp[codes.active_sp].code_ps;
    end
  end

  // round interval, counted in cycles of the active set point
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

  // a confirming round is asked for once the round that made the candidate has ended
  always_ff @(posedge clk) begin
    if (!rst_n || !mc_rst_n || !cfg.cfg.osc_en) begin
      confirm_q <= 1'b0;
    end else if (round_confirm) begin
      confirm_q <= 1'b1;
    end else if (osc_set) begin
      confirm_q <= 1'b0;
    end
  end

  // round request, held until go, with requests during a round merged into it
  assign osc_set = cfg.cfg.osc_en && !round_active && !trk.osc_go
      && (timer_fire || cfg.osc_now || (trk.switched && cfg.cfg.trk_after_switch) || srx
      || confirm_q);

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
    .hold      (trk.fc_busy),
    .fill      (cfg.fill),
    .byte_mode (cfg.cfg.byte_mode),
    .limit     (cfg.cfg.osc_limit),
    .threshold (cfg.cfg.osc_threshold),
    .osc_ps    (osc_ps),
    .code_scale(code_scale),
    .wr_gap    (~mon.wr_inflight),
    .go        (trk.osc_go),
    .base_mode (trk.osc_base),
    .ranks     (trk.osc_ranks),
    .finish    (trk.osc_end),
    .abort     (trk.osc_abort),
    .active    (round_active),
    .done      (round_done),
    .round_ev  (round_ev),
    .confirm   (round_confirm),
    .mrr_valid (mrr_valid),
    .mrr_rank  (mrr_rank),
    .mrr_ma    (mrr_ma),
    .mrr_data  (mrr_data),
    .d0        (die_d0),
    .wr_off    (die_wr_off),
    .delay     (drift.d),
    .wr_wait   (round_wr_wait),
    .wr_valid  (round_wr_valid),
    .wr_ready  (code.ready),
    .wr_ch     (round_ch),
    .wr_rank   (round_rank),
    .wr_lane   (round_lane),
    .wr_value  (round_value),
    .off_valid (off_valid),
    .off_die   (off_die),
    .off_keep  (off_keep),
    .off_value (off_value),
    .err_count (err_count),
    .err_limit (err_limit),
    .count_stat(stat.trk_count)
  );

  // read loops and write offsets. Votes, steps and offsets of the old set point are dropped when a
  // frequency change starts or the active set point changes, because they belong to its codes. The set
  // point is followed through the unit's reset, as the store keeps it, so the end of a reset is no change.
  always_ff @(posedge clk) begin
    sp_q <= codes.active_sp;
  end

  assign round_die   = DIE_W'((int'(round_ch) * NUM_RANKS + int'(round_rank)) * LANES + int'(round_lane));
  assign round_taken = rst_n && round_valid && code.ready;

  assign vote_clear = !mc_rst_n || trk.fc_busy || cfg.fill || codes.active_sp != sp_q;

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
    .off_valid     (off_valid),
    .off_die       (off_die),
    .off_keep      (off_keep),
    .off_value     (off_value),
    .ref_wait      (round_wr_wait && !trk.osc_abort),
    .ref_taken     (round_taken),
    .ref_die       (round_die),
    .rd_cmd        (mon.rd_cmd),
    .rd_inflight   (mon.rd_inflight),
    .wr_cmd        (mon.wr_cmd),
    .wr_inflight   (mon.wr_inflight),
    .owner         (mon.owner),
    .req           (trk.rd_req),
    .go            (trk.rd_go),
    .done          (trk.rd_done),
    .step_valid    (step_valid),
    .step_ready    (step_ready),
    .step_ch       (step_ch),
    .step_rank     (step_rank),
    .step_lane     (step_lane),
    .step_field    (step_field),
    .step_value    (step_value)
  );

  // code writes, a base reference ahead of steps and write offsets. The store keeps its codes
  // through this reset, so no write is offered before the registers have taken their reset values.
  assign round_valid = round_wr_valid && !trk.osc_abort;
  assign step_ready  = code.ready && !round_valid;

  always_comb begin
    code.valid = rst_n && (round_valid || step_valid);
    code.sp    = codes.active_sp;
    if (round_valid) begin
      code.ch    = round_ch;
      code.rank  = round_rank;
      code.field = F_D0;
      code.index = BIT_IDX_W'(round_lane);
      code.delta = 1'b0;
      code.value = VALUE_W'(round_value);
    end else begin
      code.ch    = step_ch;
      code.rank  = step_rank;
      code.field = step_field;
      code.index = BIT_IDX_W'(step_lane);
      code.delta = step_field != F_WR_OFF;
      code.value = step_value;
    end
  end

  // drift sums, kept through the unit's reset and cleared by a fill
  // the sums run through the unit's reset, because a move that the store reports then has already
  // changed its offset
  always_ff @(posedge clk) begin
    move_valid_q    <= drift.move_valid && !cfg.fill;
    product_valid_q <= move_valid_q && !cfg.fill;
  end

  // The old sum is read beside the multiply, so the add and the indexed write have a cycle of their
  // own. A sum written in the same cycle is forwarded, because back-to-back moves can hit one lane.
  assign sum_read = move_gate_q ? e_gate_q[move_ch_q][move_rank_q][move_lane_q]
      : e_rd_q[move_ch_q][move_rank_q][move_lane_q];
  assign sum_forward = product_valid_q && product_ch_q == move_ch_q && product_rank_q == move_rank_q
      && product_lane_q == move_lane_q && product_gate_q == move_gate_q;

  always_ff @(posedge clk) begin
    move_ch_q      <= drift.move_ch;
    move_rank_q    <= drift.move_rank;
    move_lane_q    <= drift.move_lane;
    move_gate_q    <= drift.move_gate;
    move_q         <= drift.move;
    move_ps_q      <= code_ps;
    product_ch_q   <= move_ch_q;
    product_rank_q <= move_rank_q;
    product_lane_q <= move_lane_q;
    product_gate_q <= move_gate_q;
    product_q      <= $signed(move_q) * $signed({1'b0, move_ps_q});
    sum_before_q   <= sum_forward ? sum_sat : sum_read;
  end

  // A product outside the signed NEAR_W range saturates the sum whatever the old sum is, so the add is
  // only NEAR_W + 1 bits wide and the wide product decides the clamp beside it.
  assign product_near = product_q[PRODUCT_W-1:NEAR_W-1] == '0 || product_q[PRODUCT_W-1:NEAR_W-1] == '1;
  assign sum = $signed({{(SUM_W - PS_W) {sum_before_q[PS_W-1]}}, sum_before_q})
      + $signed({product_q[NEAR_W-1], product_q[NEAR_W-1:0]});

  always_comb begin
    if (!product_near) begin
      sum_sat = product_q[PRODUCT_W-1] ? PS_W'(SUM_MIN) : PS_W'(SUM_MAX);
    end else if (sum > SUM_MAX) begin
      sum_sat = PS_W'(SUM_MAX);
    end else if (sum < SUM_MIN) begin
      sum_sat = PS_W'(SUM_MIN);
    end else begin
      sum_sat = PS_W'(sum);
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.fill) begin
      e_rd_q   <= '0;
      e_gate_q <= '0;
    end else if (product_valid_q) begin
      if (product_gate_q) begin
        e_gate_q[product_ch_q][product_rank_q][product_lane_q] <= sum_sat;
      end else begin
        e_rd_q[product_ch_q][product_rank_q][product_lane_q] <= sum_sat;
      end
    end
  end

  assign drift.e_rd   = e_rd_q;
  assign drift.e_gate = e_gate_q;

  // errors and events, one-cycle pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_taken_q <= 1'b0;
      err_q         <= '0;
      ev_q          <= '0;
    end else begin
      offset_taken_q       <= code.valid && code.ready
          && code.field inside {F_WR_OFF, F_RD_OFF, F_GATE_OFF};
      err_q                <= '0;
      err_q[ERR_OSC_COUNT] <= err_count;
      err_q[ERR_OSC_LIMIT] <= err_limit;
      err_q[ERR_CLAMP]     <= offset_taken_q && code.clamped;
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
