module fly_trn_eye_wr
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // set-up of the step
  input eye_mode_e              mode,
  input field_e                 field,
  input field_e                 vref_field,
  input logic      [  SP_W-1:0] sp,
  input logic      [RANK_W-1:0] rank,
  input logic      [NUM_CH-1:0] chs,
  input logic                   recenter,

  // results at the chosen vref
  input logic                                       clear,
  input logic                                       abort,
  input logic                                       load,
  input logic [NUM_CH-1:0][CH_BITS-1:0]             bit_en,
  input logic [NUM_CH-1:0][CH_BITS-1:0]             bit_ok,
  input logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] bit_code,
  input logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W:0]   bit_move,
  input logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] vref,

  // results kept from the step's first sweep, written ahead of this sweep's
  input field_e                          kept_field,
  input field_e                          kept_vref_field,
  input logic   [NUM_CH-1:0]             kept_ok,
  input logic   [NUM_CH-1:0][CODE_W-1:0] kept_code,
  input logic   [NUM_CH-1:0]             kept_vref_on,
  input logic   [NUM_CH-1:0][CODE_W-1:0] kept_vref,

  output logic empty,

  fly_trn_code_if.writer code
);

  // one slot per kept code and vref, lane code, bit code and vref, in write order
  localparam int KEPT_SLOTS = 2 * NUM_CH;
  localparam int LANE_SLOTS = 1 + LANE_BITS;
  localparam int CODE_SLOTS = NUM_CH * LANES * LANE_SLOTS;
  localparam int VREF_SLOTS = NUM_CH * LANES;
  localparam int ALL_SLOTS = KEPT_SLOTS + CODE_SLOTS + VREF_SLOTS;

  logic split;
  logic vref_on;

  assign split   = (mode == MODE_EYE) && (field == F_RD_DQ) && !recenter;
  assign vref_on = (mode == MODE_EYE) && (vref_field != F_NONE) && !recenter;

  // lowest centre of each lane's passing bits, or lowest centre less deskew when re-centring,
  // as a tree of pairs
  localparam int TREE = 1 << $clog2(LANE_BITS);
  localparam int KEY_W = CODE_W + 1;
  localparam logic [KEY_W-1:0] KEY_MAX = KEY_W'(CODE_MAX);

  logic [NUM_CH-1:0][LANES-1:0][TREE-1:0][KEY_W-1:0] low_tree;
  logic [NUM_CH-1:0][LANES-1:0][KEY_W-1:0]           low_code;
  logic [NUM_CH-1:0][LANES-1:0]                      low_any;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        low_any[c][l] = 1'b0;
        for (int t = 0; t < TREE; t++) begin
          low_tree[c][l][t] = KEY_MAX;
          if ((t < LANE_BITS) && bit_en[c][l*LANE_BITS+t] && bit_ok[c][l*LANE_BITS+t]) begin
            low_tree[c][l][t] = recenter ? bit_move[c][l*LANE_BITS+t]
                                         : {1'b0, bit_code[c][l*LANE_BITS+t]};
            low_any[c][l]     = 1'b1;
          end
        end
        for (int span = 1; span < TREE; span = span * 2) begin
          for (int t = 0; t + span < TREE; t = t + 2 * span) begin
            if ($signed(low_tree[c][l][t+span]) < $signed(low_tree[c][l][t])) begin
              low_tree[c][l][t] = low_tree[c][l][t+span];
            end
          end
        end
        low_code[c][l] = low_tree[c][l][0];
      end
    end
  end

  // slots that have a write, and their contents
  logic   [ALL_SLOTS-1:0]                            pend;
  logic   [ALL_SLOTS-1:0]                            need;
  logic   [   NUM_CH-1:0][    LANES-1:0][ KEY_W-1:0] base;
  logic   [   NUM_CH-1:0][    LANES-1:0][CODE_W-1:0] lane_code;
  field_e [ALL_SLOTS-1:0]                            slot_field;
  logic   [ALL_SLOTS-1:0][BIT_IDX_W-1:0]             slot_index;
  logic   [ALL_SLOTS-1:0][     CH_W-1:0]             slot_ch;
  logic   [ALL_SLOTS-1:0][   CODE_W-1:0]             slot_value;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_kept
    assign need[c]       = kept_ok[c];
    assign slot_field[c] = kept_field;
    assign slot_index[c] = '0;
    assign slot_ch[c]    = CH_W'(c);
    assign slot_value[c] = kept_code[c];

    assign need[NUM_CH+c]       = kept_vref_on[c];
    assign slot_field[NUM_CH+c] = kept_vref_field;
    assign slot_index[NUM_CH+c] = '0;
    assign slot_ch[NUM_CH+c]    = CH_W'(c);
    assign slot_value[NUM_CH+c] = kept_vref[c];
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int S = KEPT_SLOTS + (c * LANES + l) * LANE_SLOTS;
      localparam int V = KEPT_SLOTS + CODE_SLOTS + c * LANES + l;
      localparam int B0 = l * LANE_BITS;

      // a read position below code 0 is driven as 0 anyway, so the move stops there
      assign lane_code[c][l] = base[c][l][KEY_W-1] ? '0 : base[c][l][CODE_W-1:0];

      // lane code: the read dqs of the split, the read move of a re-centring, or the edge
      assign need[S] = (mode == MODE_EDGE) ? bit_en[c][B0] && bit_ok[c][B0]
                                           : (split || recenter) && low_any[c][l];
      assign slot_field[S] = (mode == MODE_EDGE) ? field : recenter ? F_RD_MOVE : F_RD_DQS;
      assign slot_index[S] = BIT_IDX_W'(l);
      assign slot_ch[S] = CH_W'(c);
      assign slot_value[S] = (mode == MODE_EDGE) ? bit_code[c][B0] : lane_code[c][l];

      for (genvar b = 0; b < LANE_BITS; b++) begin : g_bit
        assign need[S+1+b] = (mode == MODE_EYE) && !recenter && bit_en[c][B0+b] && bit_ok[c][B0+b];
        assign slot_field[S+1+b] = field;
        assign slot_index[S+1+b] = BIT_IDX_W'(B0 + b);
        assign slot_ch[S+1+b] = CH_W'(c);
        assign slot_value[S+1+b] = split ? bit_code[c][B0+b] - lane_code[c][l] : bit_code[c][B0+b];
      end

      // vref per lane, or per channel in the lane 0 slot
      assign need[V] = vref_on && chs[c] && ((vref_field == F_RD_VREF) || (l == 0));
      assign slot_field[V] = vref_field;
      assign slot_index[V] = BIT_IDX_W'(l);
      assign slot_ch[V] = CH_W'(c);
      assign slot_value[V] = vref[c][l];
    end
  end

  // lowest pending slot
  logic                   valid_q;
  logic   [ALL_SLOTS-1:0] first;
  logic                   take;
  field_e                 pick_field;
  logic   [BIT_IDX_W-1:0] pick_index;
  logic   [     CH_W-1:0] pick_ch;
  logic   [   CODE_W-1:0] pick_value;

  assign first = pend & (~pend + 1'b1);
  assign take  = (pend != '0) && (!valid_q || code.ready);

  always_comb begin
    pick_field = field_e'('0);
    pick_index = '0;
    pick_ch    = '0;
    pick_value = '0;
    for (int s = 0; s < ALL_SLOTS; s++) begin
      if (first[s]) begin
        pick_field = field_e'(pick_field | slot_field[s]);
        pick_index = pick_index | slot_index[s];
        pick_ch    = pick_ch | slot_ch[s];
        pick_value = pick_value | slot_value[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || abort) begin
      pend    <= '0;
      base    <= '0;
      valid_q <= 1'b0;
    end else if (load) begin
      pend <= need;
      base <= low_code;
    end else begin
      if (take) begin
        pend    <= pend & ~first;
        valid_q <= 1'b1;
      end else if (code.ready) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code.field <= F_NONE;
      code.index <= '0;
      code.ch    <= '0;
      code.value <= '0;
    end else if (take) begin
      code.field <= pick_field;
      code.index <= pick_index;
      code.ch    <= pick_ch;
      code.value <= VALUE_W'(pick_value);
    end
  end

  // an abort withdraws a waiting write in its own cycle
  assign code.valid = valid_q && !abort;
  assign code.sp    = sp;
  assign code.rank  = rank;
  assign code.delta = 1'b0;

  assign empty = (pend == '0) && !valid_q;

endmodule
