module fv_trn_track
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    // 0: a store model that applies each accepted write at the edge that takes it, 1: the code store
    parameter bit REAL_STORE = 1'b0
) (
  input logic clk,
  input logic rst_in,
  input logic mc_rst_n,

  // phy votes
  input logic [NUM_CH-1:0][ LANES-1:0] phy_pd_valid,
  input logic [NUM_CH-1:0][ LANES-1:0] phy_pd_late,
  input logic [NUM_CH-1:0][ LANES-1:0] phy_gate_valid,
  input logic [NUM_CH-1:0][ LANES-1:0] phy_gate_late,
  input logic [NUM_CH-1:0][RANK_W-1:0] phy_vote_rank,

  // registers, free each cycle
  input trn_cfg_t cfg_in,
  input logic     osc_now,

  // sequencer, free each cycle
  input logic                             osc_go,
  input logic                             osc_base,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0] osc_ranks,
  input logic                             osc_end,
  input logic                             osc_abort,
  input logic                             rd_go,
  input logic                             switched,
  input logic                             fc_busy,

  // mode-register reads
  input logic [NUM_CH-1:0]             mrr_valid,
  input logic [NUM_CH-1:0][RANK_W-1:0] mrr_rank,
  input logic [NUM_CH-1:0][  MA_W-1:0] mrr_ma,
  input logic [NUM_CH-1:0][      15:0] mrr_data,

  // controller commands, reads in flight and the bus owner
  input logic [NUM_CH-1:0]                mc_cmd_valid,
  input cmd_e [NUM_CH-1:0]                mc_cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0] mc_cs,
  input logic [NUM_CH-1:0]                rd_cmd,
  input logic [NUM_CH-1:0]                rd_inflight,
  input logic [NUM_CH-1:0]                wr_cmd,
  input logic [NUM_CH-1:0]                wr_inflight,
  input logic                             owner,

  // offset moves that the store reports
  input logic              move_valid,
  input logic [  CH_W-1:0] move_ch,
  input logic [RANK_W-1:0] move_rank,
  input logic [LANE_W-1:0] move_lane,
  input logic              move_gate,
  input logic [MOVE_W-1:0] move,

  // store model side
  input logic                                                  model_ready,
  input logic                                                  model_clamped,
  input logic [SP_W-1:0]                                       model_sp,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] model_d0
);

  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid && rst_in;

  fly_trn_cfg_if u_cfg_if ();
  fly_trn_trk_if u_trk_if ();
  fly_trn_res_if u_res_if[NUM_CH] ();
  fly_trn_mon_if u_mon_if ();
  fly_trn_code_if u_code_if ();
  fly_trn_codes_if u_codes_if ();
  fly_trn_stat_if u_stat_if ();
  fly_trn_drift_if u_drift_if ();

  assign u_cfg_if.cfg       = cfg_in;
  assign u_cfg_if.start     = 1'b0;
  assign u_cfg_if.abort     = 1'b0;
  assign u_cfg_if.fill      = 1'b0;
  assign u_cfg_if.recenter  = 1'b0;
  assign u_cfg_if.osc_now   = osc_now;

  assign u_trk_if.osc_go    = osc_go;
  assign u_trk_if.osc_base  = osc_base;
  assign u_trk_if.osc_ranks = osc_ranks;
  assign u_trk_if.osc_end   = osc_end;
  assign u_trk_if.osc_abort = osc_abort;
  assign u_trk_if.rd_go     = rd_go;
  assign u_trk_if.switched  = switched;
  assign u_trk_if.fc_busy   = fc_busy;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_res
    assign u_res_if[c].res_valid   = 1'b0;
    assign u_res_if[c].res_pass    = '0;
    assign u_res_if[c].res_timeout = 1'b0;
    assign u_res_if[c].mrr_valid   = mrr_valid[c];
    assign u_res_if[c].mrr_rank    = mrr_rank[c];
    assign u_res_if[c].mrr_ma      = mrr_ma[c];
    assign u_res_if[c].mrr_data    = mrr_data[c];
    assign u_res_if[c].idle        = 1'b1;
  end

  assign u_mon_if.mc_cmd_valid = mc_cmd_valid;
  assign u_mon_if.mc_cmd       = mc_cmd;
  assign u_mon_if.mc_cs        = mc_cs;
  assign u_mon_if.rd_cmd       = rd_cmd;
  assign u_mon_if.rd_inflight  = rd_inflight;
  assign u_mon_if.wr_cmd       = wr_cmd;
  assign u_mon_if.wr_inflight  = wr_inflight;
  assign u_mon_if.owner        = owner;

  fly_trn_track u_track (
    .clk           (clk),
    .rst_n         (rst_n),
    .mc_rst_n      (mc_rst_n),
    .phy_pd_valid  (phy_pd_valid),
    .phy_pd_late   (phy_pd_late),
    .phy_gate_valid(phy_gate_valid),
    .phy_gate_late (phy_gate_late),
    .phy_vote_rank (phy_vote_rank),
    .cfg           (u_cfg_if.sink),
    .trk           (u_trk_if.track),
    .res           (u_res_if),
    .mon           (u_mon_if.sink),
    .code          (u_code_if.writer),
    .codes         (u_codes_if.sink),
    .drift         (u_drift_if.track),
    .stat          (u_stat_if.track)
  );

  // read codes and write dq codes of every rank as the phy sees them
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                rd_dqs;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                gate;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] wr_dq;

  if (REAL_STORE) begin : g_store
    fly_trn_code_if u_eye_code_if ();
    fly_trn_win_if u_win_if ();
    fly_trn_trial_if u_trial_if ();
    fly_trn_ld_if u_ld_if ();
    fly_trn_stat_if u_store_stat_if ();

    // the tracker is the only writer
    assign u_eye_code_if.valid   = 1'b0;
    assign u_eye_code_if.sp      = '0;
    assign u_eye_code_if.ch      = '0;
    assign u_eye_code_if.rank    = '0;
    assign u_eye_code_if.field   = F_NONE;
    assign u_eye_code_if.index   = '0;
    assign u_eye_code_if.delta   = 1'b0;
    assign u_eye_code_if.value   = '0;
    assign u_win_if.req          = 1'b0;
    assign u_win_if.write        = 1'b0;
    assign u_win_if.addr         = '0;
    assign u_win_if.wdata        = '0;
    assign u_trial_if.valid      = 1'b0;
    assign u_trial_if.rank       = '0;
    assign u_trial_if.field      = F_NONE;
    assign u_trial_if.code       = '0;
    assign u_trial_if.vref_valid = 1'b0;
    assign u_trial_if.vref       = '0;
    assign u_trial_if.ca_hold    = 1'b0;
    assign u_trial_if.ca_code    = '0;
    assign u_ld_if.req           = 1'b0;
    assign u_ld_if.writeback     = 1'b0;
    assign u_ld_if.sp            = '0;

    fly_trn_store u_store (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (u_cfg_if.sink),
      .eye_code(u_eye_code_if.store),
      .trk_code(u_code_if.store),
      .win     (u_win_if.store),
      .trial   (u_trial_if.store),
      .ld      (u_ld_if.store),
      .drift   (u_drift_if.store),
      .mon     (u_mon_if.sink),
      .codes   (u_codes_if.store),
      .stat    (u_store_stat_if.store)
    );

    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
        assign rd_dqs[c][r] = u_codes_if.tracked[c][r].rd_dqs;
        assign gate[c][r]   = u_codes_if.tracked[c][r].gate;
        assign wr_dq[c][r]  = u_codes_if.tracked[c][r].wr_dq;
      end
    end
  end else begin : g_model
    logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][OFF_W-1:0] rd_off_q;
    logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][OFF_W-1:0] gate_off_q;
    logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][OFF_W-1:0] wr_off_q;
    rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]                tracked_q;
    logic                                                   step_up;
    logic [LANE_W-1:0]                                      lane;

    // assumption on the store: an accepted write lands at the edge that takes it, and the model's step
    // always moves the offset, where the store refuses one at a clamp. The codes are registered from the
    // offsets and hold under a burst or command of their channel, as in the store.
    assign step_up              = !u_code_if.value[VALUE_W-1];
    assign lane                 = u_code_if.index[LANE_W-1:0];
    assign u_code_if.ready      = model_ready;
    assign u_code_if.clamped    = model_clamped;
    assign u_codes_if.active_sp = model_sp;
    assign u_codes_if.drive     = u_codes_if.tracked;
    assign u_drift_if.move_valid = move_valid;
    assign u_drift_if.move_ch    = move_ch;
    assign u_drift_if.move_rank  = move_rank;
    assign u_drift_if.move_lane  = move_lane;
    assign u_drift_if.move_gate  = move_gate;
    assign u_drift_if.move       = move;

    assign u_codes_if.tracked = tracked_q;

    always_comb begin
      u_codes_if.active  = '0;
      u_codes_if.offs    = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          u_codes_if.active[c][r].d0  = model_d0[c][r];
          u_codes_if.offs[c][r].rd_dqs = rd_off_q[c][r];
          u_codes_if.offs[c][r].gate   = gate_off_q[c][r];
          u_codes_if.offs[c][r].wr_dq  = wr_off_q[c][r];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            if (!rd_inflight[c] && !rd_cmd[c]) begin
              tracked_q[c][r].rd_dqs[l] <= rd_off_q[c][r][l][CODE_W-1:0];
              tracked_q[c][r].gate[l]   <= gate_off_q[c][r][l][CODE_W-1:0];
            end
            if (!wr_inflight[c] && !wr_cmd[c]) begin
              for (int b = 0; b < LANE_BITS; b++) begin
                tracked_q[c][r].wr_dq[l][b] <= wr_off_q[c][r][l][CODE_W-1:0];
              end
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (u_code_if.valid && u_code_if.ready) begin
        if (u_code_if.field == F_RD_OFF) begin
          rd_off_q[u_code_if.ch][u_code_if.rank][lane] <=
              rd_off_q[u_code_if.ch][u_code_if.rank][lane] + (step_up ? 1'b1 : '1);
        end
        if (u_code_if.field == F_GATE_OFF) begin
          gate_off_q[u_code_if.ch][u_code_if.rank][lane] <=
              gate_off_q[u_code_if.ch][u_code_if.rank][lane] + (step_up ? 1'b1 : '1);
        end
        if (u_code_if.field == F_WR_OFF) begin
          wr_off_q[u_code_if.ch][u_code_if.rank][lane] <= u_code_if.value[OFF_W-1:0];
        end
        if (u_code_if.field == F_D0) begin
          wr_off_q[u_code_if.ch][u_code_if.rank][lane] <= '0;
        end
      end
    end

    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
        assign rd_dqs[c][r] = u_codes_if.tracked[c][r].rd_dqs;
        assign gate[c][r]   = u_codes_if.tracked[c][r].gate;
        assign wr_dq[c][r]  = u_codes_if.tracked[c][r].wr_dq;
      end
    end
  end

  // last cycle's read codes and reads
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] rd_dqs_q1;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] gate_q1;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] wr_dq_q1;
  logic [NUM_CH-1:0]                                       busy_q1;
  logic [NUM_CH-1:0]                                       wr_busy_q1;
  logic                                                    checked_q1;

  always_ff @(posedge clk) begin
    rd_dqs_q1  <= rd_dqs;
    gate_q1    <= gate;
    wr_dq_q1   <= wr_dq;
    busy_q1    <= rd_inflight | rd_cmd;
    wr_busy_q1 <= wr_inflight | wr_cmd;
    checked_q1 <= rst_n;
  end

  // a read step is presented only in a cycle with no read burst in flight on its channel
  always_comb begin
    if (rst_n && u_code_if.valid && (u_code_if.field == F_RD_OFF || u_code_if.field == F_GATE_OFF)) begin
      assert (!rd_inflight[u_code_if.ch]);
    end
  end

  // and a write offset or a base reference only in a cycle with no write burst in flight on its channel
  always_comb begin
    if (rst_n && u_code_if.valid && (u_code_if.field == F_WR_OFF || u_code_if.field == F_D0)) begin
      assert (!wr_inflight[u_code_if.ch]);
    end
  end

  // no read code changes across a cycle with a read burst on its channel, no write dq code across one
  // with a write burst
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (checked_q1 && rst_n && busy_q1[c]) begin
        assert (rd_dqs[c] == rd_dqs_q1[c]);
        assert (gate[c] == gate_q1[c]);
      end
      if (checked_q1 && rst_n && wr_busy_q1[c]) begin
        assert (wr_dq[c] == wr_dq_q1[c]);
      end
    end
  end

  // a read-step window runs from rd_go while the unit owns the bus, until its done or the owner falls
  logic rd_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !owner) begin
      rd_window_q <= 1'b0;
    end else if (rd_go) begin
      rd_window_q <= 1'b1;
    end else if (u_trk_if.rd_done) begin
      rd_window_q <= 1'b0;
    end
  end

  // exactly one done for a window that runs to its end, and none for a cut one. The second assertion
  // is the invariant that lets induction prove the first.
  always_comb begin
    if (rst_n && u_trk_if.rd_done) begin
      assert (rd_window_q);
    end
    if (rst_n && u_track.u_vote.flush_active_q) begin
      assert (rd_window_q);
    end
  end

  // the codes do move, so the proof is not vacuous
  always_comb begin
    if (checked_q1 && rst_n) begin
      cover (rd_dqs != rd_dqs_q1);
      cover (gate != gate_q1);
      cover (wr_dq != wr_dq_q1);
      cover (u_trk_if.rd_done);
    end
  end

endmodule
