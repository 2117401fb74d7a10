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

  // new write offsets and drops from the rounds
  input logic                                      off_valid,
  input logic [$clog2(NUM_CH*NUM_RANKS*LANES)-1:0] off_die,
  input logic                                      off_keep,
  input logic [                         OFF_W-1:0] off_value,

  // reference write of a base round, which clears the die's write offset
  input logic                                      ref_wait,
  input logic                                      ref_taken,
  input logic [$clog2(NUM_CH*NUM_RANKS*LANES)-1:0] ref_die,

  // reads and writes on the phy side, and the bus owner
  input logic [NUM_CH-1:0] rd_cmd,
  input logic [NUM_CH-1:0] rd_inflight,
  input logic [NUM_CH-1:0] wr_cmd,
  input logic [NUM_CH-1:0] wr_inflight,
  input logic              owner,

  // short window
  output logic req,
  input  logic go,
  output logic done,

  // step or write offset
  output logic               step_valid,
  input  logic               step_ready,
  output logic [   CH_W-1:0] step_ch,
  output logic [ RANK_W-1:0] step_rank,
  output logic [ LANE_W-1:0] step_lane,
  output field_e             step_field,
  output logic [VALUE_W-1:0] step_value
);

  localparam int LOOPS = 2;
  localparam int LOOP_DATA = 0;
  localparam int LOOP_GATE = 1;
  localparam int ENTRIES = NUM_CH * NUM_RANKS * LANES * LOOPS;
  localparam int DIES = NUM_CH * NUM_RANKS * LANES;
  localparam int ITEMS = ENTRIES + DIES;
  localparam int ITEM_W = $clog2(ITEMS);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DIE_W = $clog2(DIES);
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
  logic  [ NUM_CH-1:0]                    rd_gap;
  logic  [ NUM_CH-1:0]                    wr_gap;
  logic  [ NUM_CH-1:0]                    rd_hold;
  logic  [ NUM_CH-1:0]                    wr_hold;

  // item s is a read step {ch, rank, lane, loop} below ENTRIES, and a die's write offset above
  logic  [  ITEMS-1:0][         CH_W-1:0] item_ch;
  logic  [  ITEMS-1:0][       RANK_W-1:0] item_rank;
  logic  [  ITEMS-1:0][       LANE_W-1:0] item_lane;
  logic  [  ITEMS-1:0]                    pending;
  logic  [  ITEMS-1:0]                    pending_next;
  logic  [  ITEMS-1:0]                    ref_pending;
  logic  [  ITEMS-1:0]                    ref_done;
  logic  [  ITEMS-1:0]                    item_hold;
  logic  [  ITEMS-1:0]                    held_q;
  logic  [  ITEMS-1:0]                    held_next;
  logic  [  ITEMS-1:0]                    waiting;
  logic  [  ITEMS-1:0]                    waiting_next;
  logic  [  ITEMS-1:0][GAP_TIMEOUT_W-1:0] age_q;
  logic  [  ITEMS-1:0]                    candidate;
  logic  [  ITEMS-1:0]                    timed_out;
  logic  [  ITEMS-1:0]                    ref_late;
  logic  [  ITEMS-1:0]                    held_late;
  logic  [  ITEMS-1:0]                    overdue;
  logic  [  ITEMS-1:0]                    taken;
  logic  [  ITEMS-1:0]                    flush_q;

  logic  [ENTRIES-1:0]                    entry_gate;
  logic  [ENTRIES-1:0][       VOTE_W-1:0] vote_q;
  pend_e [ENTRIES-1:0]                    pend_q;
  pend_e [ENTRIES-1:0]                    pend_next;
  logic  [   DIES-1:0]                    wr_pend_q;
  logic  [   DIES-1:0][        OFF_W-1:0] offset_q;

  logic                                   flush_active_q;
  logic                                   done_q;
  logic                                   req_q;
  logic  [ ITEM_W-1:0]                    sel;
  logic  [ ITEM_W-1:0]                    last_q;
  logic                                   found;
  logic  [  DIE_W-1:0]                    sel_die;

  assign loop_en[LOOP_DATA]        = rd_en;
  assign loop_en[LOOP_GATE]        = gate_en;
  assign loop_threshold[LOOP_DATA] = vote_threshold;
  assign loop_threshold[LOOP_GATE] = gate_threshold;

  // A read step goes only while no read burst is in flight on its channel, a write offset likewise. A
  // command in the same cycle is left out of the test to keep it off the controller's command path, and
  // the store holds its outputs under that command by itself.
  assign rd_gap                    = ~rd_inflight;
  assign wr_gap                    = ~wr_inflight;

  // the store holds its tracked codes under these, as seen in the cycle after it takes an item
  assign rd_hold                   = rd_inflight | rd_cmd;
  assign wr_hold                   = wr_inflight | wr_cmd;

  // read loops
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

    assign item_ch[e]   = CH_W'(C);
    assign item_rank[e] = RANK_W'(R);
    assign item_lane[e] = LANE_W'(L);
    assign item_hold[e] = rd_hold[C];
    assign ref_pending[e] = 1'b0;
    assign ref_done[e]    = 1'b0;
    assign entry_gate[e] = P == LOOP_GATE;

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
      end else begin
        vote_q[e] <= reached ? '0 : vote_next;
        pend_q[e] <= pend_next[e];
      end
    end

    assign pending[e]      = pend_q[e] != PEND_NONE;
    assign pending_next[e] = pend_next[e] != PEND_NONE && loop_en[P];
    assign candidate[e]    = pending[e] && rd_gap[C];
  end

  // write offsets, one per die. A new offset replaces a pending one and keeps its age.
  for (genvar d = 0; d < DIES; d++) begin : g_die
    localparam int C = d / (NUM_RANKS * LANES);
    localparam int R = (d / LANES) % NUM_RANKS;
    localparam int L = d % LANES;
    localparam int S = ENTRIES + d;

    logic hit;
    logic set;

    assign item_ch[S]   = CH_W'(C);
    assign item_rank[S] = RANK_W'(R);
    assign item_lane[S] = LANE_W'(L);
    assign item_hold[S] = wr_hold[C];

    // The base round writes the reference itself, but the write waits and is held as an offset is.
    assign ref_pending[S] = ref_wait && ref_die == $bits(ref_die)'(d);
    assign ref_done[S]    = ref_taken && ref_die == $bits(ref_die)'(d);

    assign hit = off_valid && off_die == $bits(off_die)'(d);
    assign set = hit && off_keep;
    assign pending[S]      = wr_pend_q[d];
    assign pending_next[S] = set || (wr_pend_q[d] && !taken[S] && !hit);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        wr_pend_q[d] <= 1'b0;
      end else begin
        wr_pend_q[d] <= pending_next[S];
      end
    end

    always_ff @(posedge clk) begin
      if (set) begin
        offset_q[d] <= off_value;
      end
    end

    assign candidate[S] = pending[S] && wr_gap[C];
  end

  // An item that the store has taken still waits until a cycle without a burst or command of its kind
  // on its channel, because the store holds the tracked codes until then. Unbroken bursts after the gap
  // that took it would otherwise keep it off the outputs with nothing left to ask for a window. The
  // store keeps the taken value through the unit's reset, so the held flags do too.
  for (genvar s = 0; s < ITEMS; s++) begin : g_held
    assign held_next[s]    = taken[s] || ref_done[s] || (held_q[s] && item_hold[s]);
    assign waiting[s]      = pending[s] || ref_pending[s] || held_q[s];
    assign waiting_next[s] = pending_next[s] || (ref_pending[s] && !ref_done[s]) || held_next[s];

    always_ff @(posedge clk) begin
      if (clear) begin
        held_q[s] <= 1'b0;
      end else begin
        held_q[s] <= held_next[s];
      end
    end
  end

  // time waited for the outputs, from the cycle the item became pending
  for (genvar s = 0; s < ITEMS; s++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n || clear || !waiting_next[s] || !waiting[s]) begin
        age_q[s] <= '0;
      end else if (age_q[s] != AGE_MAX) begin
        age_q[s] <= age_q[s] + 1'b1;
      end
    end

    assign timed_out[s] = pending[s] && gap_timeout != '0 && age_q[s] >= gap_timeout;
    assign ref_late[s]  = ref_pending[s] && gap_timeout != '0 && age_q[s] >= gap_timeout;
    assign held_late[s] = held_q[s] && item_hold[s] && gap_timeout != '0 && age_q[s] >= gap_timeout;
    assign overdue[s]   = timed_out[s] || ref_late[s] || held_late[s];
    assign taken[s]     = rst_n && step_valid && step_ready && sel == ITEM_W'(s);
  end

  // round robin from the item after the last one taken, because a busy read loop would otherwise keep the
  // write offsets and the other channel's steps waiting
  always_comb begin
    sel   = '0;
    found = 1'b0;
    for (int k = 0; k < 2 * ITEMS; k++) begin
      if (!found && candidate[k%ITEMS] && (k >= ITEMS || ITEM_W'(k) > last_q)) begin
        sel   = ITEM_W'(k % ITEMS);
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= ITEM_W'(ITEMS - 1);
    end else if (step_valid && step_ready) begin
      last_q <= sel;
    end
  end

  assign sel_die = DIE_W'(sel - ITEM_W'(ENTRIES));

  always_comb begin
    step_valid = |candidate && !clear;
    step_ch    = item_ch[sel];
    step_rank  = item_rank[sel];
    step_lane  = item_lane[sel];
    if (sel >= ITEM_W'(ENTRIES)) begin
      step_field = F_WR_OFF;
      step_value = VALUE_W'($signed(offset_q[sel_die]));
    end else begin
      step_field = entry_gate[sel[ENTRY_W-1:0]] ? F_GATE_OFF : F_RD_OFF;
      step_value = pend_q[sel[ENTRY_W-1:0]] == PEND_UP ? VALUE_W'(1) : '1;
    end
  end

  // step window. Everything waiting at go is on the outputs before done. A window that is cut ends when the
  // owner returns to the controller, with no done, because the sequencer no longer waits for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q        <= '0;
      flush_active_q <= 1'b0;
      done_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (!owner) begin
        flush_q <= '0;
      end else if (go) begin
        flush_q <= waiting;
      end else begin
        flush_q <= flush_q & waiting_next & {ITEMS{!clear}};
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

  // the request lasts while something is overdue, so a gap that applies it withdraws the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= !clear && !go && !flush_active_q && |overdue;
    end
  end

  assign req  = req_q;
  assign done = done_q;

endmodule
