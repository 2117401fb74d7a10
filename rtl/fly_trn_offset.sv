module fly_trn_offset
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int TAG_W = 1
) (
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic                     in_valid,
  input  logic [TAG_W-1:0]         in_tag,
  input  logic                     in_signed,
  input  logic                     in_zero,
  input  logic [PS_W-1:0]          in_value,
  input  logic [PS_W-1:0]          in_ref,
  input  logic [SCALE_W-1:0]       in_scale,

  output logic                     out_valid,
  output logic [TAG_W-1:0]         out_tag,
  output logic [OFF_W-1:0]         out_offset
);

  localparam int DIFF_W = PS_W + 1;
  localparam int PROD_W = SCALE_W + 1 + DIFF_W;
  localparam int SHIFT = PS_FRAC + SCALE_FRAC;
  localparam int LOW_W = DIFF_W / 2;
  localparam int PART_W = SCALE_W + 1 + DIFF_W - LOW_W + 1;
  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1) <<< (SHIFT - 1);
  localparam logic signed [PROD_W-SHIFT-1:0] OFF_POS = (PROD_W - SHIFT)'((1 << (OFF_W - 1)) - 1);
  localparam logic signed [PROD_W-SHIFT-1:0] OFF_NEG = -(PROD_W - SHIFT)'(1 << (OFF_W - 1));

  logic                     s1_valid_q;
  logic [TAG_W-1:0]         s1_tag_q;
  logic                     s1_zero_q;
  logic signed [DIFF_W-1:0] s1_diff_q;
  logic [SCALE_W-1:0]       s1_scale_q;
  logic                     part_valid_q;
  logic [TAG_W-1:0]         part_tag_q;
  logic                     part_zero_q;
  logic signed [PART_W-1:0] part_low_q;
  logic signed [PART_W-1:0] part_high_q;
  logic                     s2_valid_q;
  logic [TAG_W-1:0]         s2_tag_q;
  logic                     s2_zero_q;
  logic signed [PROD_W-1:0] s2_prod_q;
  logic signed [PROD_W-1:0] rounded;
  logic signed [PROD_W-SHIFT-1:0] whole;
  logic                     out_valid_q;
  logic [TAG_W-1:0]         out_tag_q;
  logic [OFF_W-1:0]         out_offset_q;

  // the fraction bits of the rounded product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SHIFT-1:0]         unused_fraction;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 1: drift since the reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_tag_q   <= in_tag;
    s1_zero_q  <= in_zero;
    s1_scale_q <= in_scale;
    if (in_signed) begin
      s1_diff_q <= $signed({in_value[PS_W-1], in_value}) - $signed({in_ref[PS_W-1], in_ref});
    end else begin
      s1_diff_q <= $signed({1'b0, in_value}) - $signed({1'b0, in_ref});
    end
  end

  // stages 2 and 3: scale to codes. The 16 x 17 multiply does not fit one cycle at the slow corner, so the
  // partial products of the low and high halves of the drift are summed in a stage of their own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      s2_valid_q   <= 1'b0;
    end else begin
      part_valid_q <= s1_valid_q;
      s2_valid_q   <= part_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    part_tag_q  <= s1_tag_q;
    part_zero_q <= s1_zero_q;
    part_low_q  <= PART_W'($signed({1'b0, s1_scale_q}) * $signed({1'b0, s1_diff_q[LOW_W-1:0]}));
    part_high_q <= PART_W'($signed({1'b0, s1_scale_q}) * $signed(s1_diff_q[DIFF_W-1:LOW_W]));
    s2_tag_q    <= part_tag_q;
    s2_zero_q   <= part_zero_q;
    s2_prod_q   <= (PROD_W'(part_high_q) <<< LOW_W) + PROD_W'(part_low_q);
  end

  // stage 4: round half up and saturate to the offset range
  assign rounded                 = s2_prod_q + HALF;
  assign {whole, unused_fraction} = rounded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_tag_q <= s2_tag_q;
    if (s2_zero_q) begin
      out_offset_q <= '0;
    end else if (whole > OFF_POS) begin
      out_offset_q <= OFF_W'(OFF_POS);
    end else if (whole < OFF_NEG) begin
      out_offset_q <= OFF_W'(OFF_NEG);
    end else begin
      out_offset_q <= OFF_W'(whole);
    end
  end

  assign out_valid  = out_valid_q;
  assign out_tag    = out_tag_q;
  assign out_offset = out_offset_q;

endmodule
