module fly_trn_track_vote
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic clear,

  input logic                     rd_en,
  input logic                     gate_en,
  input logic [       VOTE_W-1:0] vote_threshold,
  input logic [       VOTE_W-1:0] gate_threshold,
  input logic [GAP_TIMEOUT_W-1:0] gap_timeout,

  // votes
  input logic [NUM_CH-1:0][ LANES-1:0] pd_valid,
  input logic [NUM_CH-1:0][ LANES-1:0] pd_late,
  input logic [NUM_CH-1:0][ LANES-1:0] gate_valid,
  input logic [NUM_CH-1:0][ LANES-1:0] gate_late,
  input logic [NUM_CH-1:0][RANK_W-1:0] vote_rank,

  // reads on the phy side, and the bus owner
  input logic [NUM_CH-1:0] rd_inflight,
  input logic [NUM_CH-1:0] rd_cmd,
  input logic              owner,

  // short window
  output logic req,
  input  logic go,
  output logic done,

  // step write
  output logic              step_valid,
  input  logic              step_ready,
  output logic [  CH_W-1:0] step_ch,
  output logic [RANK_W-1:0] step_rank,
  output logic [LANE_W-1:0] step_lane,
  output logic              step_gate,
  output logic              step_up
);

  localparam int LOOPS = 2;
  localparam int LOOP_DATA = 0;
  localparam int LOOP_GATE = 1;
  localparam int ENTRIES = NUM_CH * NUM_RANKS * LANES * LOOPS;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam logic signed [VOTE_W-1:0] VOTE_MAX = {1'b0, {(VOTE_W - 1) {1'b1}}};
  localparam logic signed [VOTE_W-1:0] VOTE_MIN = {1'b1, {(VOTE_W - 1) {1'b0}}};
  localparam logic [GAP_TIMEOUT_W-1:0] AGE_MAX = '1;

  typedef enum logic [1:0] {
    PEND_NONE = 2'd0,
    PEND_UP   = 2'd1,
    PEND_DOWN = 2'd2
  } pend_e;

  logic  [  LOOPS-1:0]                    loop_en;
  logic  [  LOOPS-1:0][       VOTE_W-1:0] loop_threshold;
  logic  [ NUM_CH-1:0]                    gap;

  // entry e is {ch, rank, lane, loop}
  logic  [ENTRIES-1:0][         CH_W-1:0] entry_ch;
  logic  [ENTRIES-1:0][       RANK_W-1:0] entry_rank;
  logic  [ENTRIES-1:0][       LANE_W-1:0] entry_lane;
  logic  [ENTRIES-1:0]                    entry_gate;
  logic  [ENTRIES-1:0]                    entry_en;
  logic  [ENTRIES-1:0][       VOTE_W-1:0] vote_q;
  pend_e [ENTRIES-1:0]                    pend_q;
  pend_e [ENTRIES-1:0]                    pend_next;
  logic  [ENTRIES-1:0][GAP_TIMEOUT_W-1:0] age_q;
  logic  [ENTRIES-1:0]                    candidate;
  logic  [ENTRIES-1:0]                    timed_out;
  logic  [ENTRIES-1:0]                    taken;
  logic  [ENTRIES-1:0]                    flush_q;
  logic                                   flush_active_q;
  logic                                   done_q;
  logic                                   req_q;
  logic  [ENTRY_W-1:0]                    sel;

  assign loop_en[LOOP_DATA]        = rd_en;
  assign loop_en[LOOP_GATE]        = gate_en;
  assign loop_threshold[LOOP_DATA] = vote_threshold;
  assign loop_threshold[LOOP_GATE] = gate_threshold;

  // a step is presented only while no read burst is in flight on its channel
  assign gap                       = ~rd_inflight & ~rd_cmd;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int C = e / (NUM_RANKS * LANES * LOOPS);
    localparam int R = (e / (LANES * LOOPS)) % NUM_RANKS;
    localparam int L = (e / LOOPS) % LANES;
    localparam int P = e % LOOPS;

    logic                     hit;
    logic                     late;
    logic signed [VOTE_W-1:0] vote;
    logic signed [VOTE_W-1:0] vote_next;
    logic signed [  VOTE_W:0] wide;
    logic signed [  VOTE_W:0] level;
    logic signed [  VOTE_W:0] bound;
    logic                     reached;
    pend_e                    kept;
    pend_e                    dir;

    assign entry_ch[e] = CH_W'(C);
    assign entry_rank[e] = RANK_W'(R);
    assign entry_lane[e] = LANE_W'(L);
    assign entry_gate[e] = P == LOOP_GATE;
    assign entry_en[e] = loop_en[P];

    // votes of the unit's own reads are not counted
    assign hit  = loop_en[P] && !owner && (P == LOOP_GATE ? gate_valid[C][L] : pd_valid[C][L])
        && vote_rank[C] == RANK_W'(R);
    assign late = P == LOOP_GATE ? gate_late[C][L] : pd_late[C][L];
    assign vote = $signed(vote_q[e]);

    // saturating count, +1 late and -1 early
    always_comb begin
      vote_next = vote;
      if (hit && late && vote != VOTE_MAX) begin
        vote_next = vote + 1'b1;
      end else if (hit && !late && vote != VOTE_MIN) begin
        vote_next = vote - 1'b1;
      end
    end

    assign wide = $signed({vote_next[VOTE_W-1], vote_next});
    assign level = late ? wide : -wide;
    assign bound = $signed({1'b0, loop_threshold[P]});
    assign reached = hit && loop_threshold[P] != '0 && level >= bound;
    assign dir = late ? PEND_UP : PEND_DOWN;
    assign kept = taken[e] ? PEND_NONE : pend_q[e];

    // a step against a pending one cancels it
    always_comb begin
      pend_next[e] = kept;
      if (reached) begin
        pend_next[e] = (kept != PEND_NONE && kept != dir) ? PEND_NONE : dir;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || clear || !loop_en[P]) begin
        vote_q[e] <= '0;
        pend_q[e] <= PEND_NONE;
        age_q[e]  <= '0;
      end else begin
        vote_q[e] <= reached ? '0 : vote_next;
        pend_q[e] <= pend_next[e];
        if (pend_next[e] == PEND_NONE || kept == PEND_NONE) begin
          age_q[e] <= '0;
        end else if (age_q[e] != AGE_MAX) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end

    assign candidate[e] = pend_q[e] != PEND_NONE && gap[C] && !clear;
    assign timed_out[e] = pend_q[e] != PEND_NONE && gap_timeout != '0 && age_q[e] >= gap_timeout;
    assign taken[e]     = step_valid && step_ready && sel == ENTRY_W'(e);
  end

  // lowest entry first
  always_comb begin
    sel = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (candidate[e]) begin
        sel = ENTRY_W'(e);
      end
    end
  end

  assign step_valid = |candidate;
  assign step_ch    = entry_ch[sel];
  assign step_rank  = entry_rank[sel];
  assign step_lane  = entry_lane[sel];
  assign step_gate  = entry_gate[sel];
  assign step_up    = pend_q[sel] == PEND_UP;

  // short window: every step pending at go is applied before done. A window that is cut ends when
  // the owner returns to the controller, with no done, because the sequencer no longer waits for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q        <= '0;
      flush_active_q <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (!owner) begin
          flush_q[e] <= 1'b0;
        end else if (go) begin
          flush_q[e] <= pend_q[e] != PEND_NONE;
        end else begin
          flush_q[e] <= flush_q[e] && pend_next[e] != PEND_NONE && !clear && entry_en[e];
        end
      end
      if (!owner) begin
        flush_active_q <= 1'b0;
      end else if (go) begin
        flush_active_q <= 1'b1;
      end else if (flush_active_q && flush_q == '0) begin
        flush_active_q <= 1'b0;
        done_q         <= 1'b1;
      end
    end
  end

  // the request lasts while a step is overdue, so a gap that applies the step withdraws it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= !clear && !go && !flush_active_q && |timed_out;
    end
  end

  assign req  = req_q;
  assign done = done_q;

endmodule
