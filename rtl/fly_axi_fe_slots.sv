module fly_axi_fe_slots
  import fly_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // allocation by the lanes
  input  logic [NUM_LANES-1:0]                         form,
  input  logic [NUM_LANES-1:0][  CH_W-1:0]             form_ch,
  output logic [NUM_LANES-1:0][NUM_CH-1:0]             slot_ok,
  output logic [NUM_LANES-1:0][NUM_CH-1:0][SLOT_W-1:0] slot_idx,

  // chunk fully sent on r
  input logic              done_valid,
  input logic [  CH_W-1:0] done_ch,
  input logic [SLOT_W-1:0] done_slot,

  // reorder buffer state and release
  input  logic [NUM_CH-1:0][SLOTS-1:0][1:0] half_valid,
  output logic                              release_valid,
  output logic [  CH_W-1:0]                 release_ch,
  output logic [SLOT_W-1:0]                 release_slot
);

  localparam int LANE_BE = 0;
  localparam int LANE_HP = 1;
  localparam int BE_SLOTS = SLOTS - SLOTS_HP;
  localparam int CNT_W = $clog2(SLOTS + 1);

  logic [NUM_CH-1:0][SLOTS-1:0] slot_free;
  logic [NUM_CH-1:0][SLOTS-1:0] slot_be;
  logic [NUM_CH-1:0][SLOTS-1:0] slot_done;
  logic [NUM_CH-1:0][SLOTS-1:0] slot_filled;
  logic [NUM_CH-1:0][CNT_W-1:0] be_used;

  logic [NUM_CH-1:0]            one_free;
  logic [NUM_CH-1:0][SLOTS-1:0] ready_release;
  logic [NUM_CH-1:0]            alloc_be;
  logic [NUM_CH-1:0]            release_be;

  // the high-priority lane takes the lowest free slot, best effort the highest
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      slot_idx[LANE_HP][c] = '0;
      slot_idx[LANE_BE][c] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (slot_free[c][s]) begin
          slot_idx[LANE_HP][c] = SLOT_W'(s);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_free[c][s]) begin
          slot_idx[LANE_BE][c] = SLOT_W'(s);
        end
      end
      one_free[c] = ((slot_free[c] & (slot_free[c] - 1'b1)) == '0);
      slot_ok[LANE_HP][c] = |slot_free[c];
      slot_ok[LANE_BE][c] = |slot_free[c]
          && (be_used[c] < CNT_W'(BE_SLOTS))
          && !(one_free[c] && form[LANE_HP] && (form_ch[LANE_HP] == CH_W'(c)));
    end
  end

  // a slot goes back only once both halves have landed, so a late half never hits a new owner
  always_comb begin
    release_valid = 1'b0;
    release_ch = '0;
    release_slot = '0;
    for (int c = NUM_CH - 1; c >= 0; c--) begin
      ready_release[c] = slot_done[c] & slot_filled[c];
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (ready_release[c][s]) begin
          release_valid = 1'b1;
          release_ch = CH_W'(c);
          release_slot = SLOT_W'(s);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      alloc_be[c]   = form[LANE_BE] && (form_ch[LANE_BE] == CH_W'(c));
      release_be[c] = release_valid && (release_ch == CH_W'(c)) && slot_be[c][release_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '1;
      slot_be <= '0;
      slot_done <= '0;
      slot_filled <= '0;
      be_used <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_filled[c][s] <= &half_valid[c][s];
        end
        be_used[c] <= be_used[c] + CNT_W'(alloc_be[c]) - CNT_W'(release_be[c]);
      end

      if (release_valid) begin
        slot_free[release_ch][release_slot] <= 1'b1;
        slot_done[release_ch][release_slot] <= 1'b0;
      end

      if (done_valid) begin
        slot_done[done_ch][done_slot] <= 1'b1;
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        if (form[l]) begin
          slot_free[form_ch[l]][slot_idx[l][form_ch[l]]] <= 1'b0;
          slot_be[form_ch[l]][slot_idx[l][form_ch[l]]]   <= (l == LANE_BE);
        end
      end
    end
  end

endmodule
