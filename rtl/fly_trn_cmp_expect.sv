module fly_trn_cmp_expect
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic [            OP_W-1:0] mr32,
  input  logic [            OP_W-1:0] mr40,
  input  logic [            OP_W-1:0] mr15,
  input  logic [            OP_W-1:0] mr20,
  input  logic [$bits(LFSR_TAPS)-1:0] seed,
  input  logic                        take,
  input  logic                        fifo,
  input  logic                        restart,
  input  logic                        second,
  output logic [      AXI_DATA_W-1:0] data,
  output logic [           DMI_W-1:0] dmi
);

  localparam int WORD_W = $bits(LFSR_TAPS);
  localparam int DATA_WORDS = AXI_DATA_W / WORD_W;
  localparam int LFSR_WORDS = DATA_WORDS + 1;
  localparam int CYCLES = 2;
  localparam int PAT_W = CYCLES * BEATS;

  logic [     PAT_W-1:0]                 pattern;
  logic [     LANES-1:0][   LANE_DQ-1:0] invert;
  logic [    CYCLES-1:0][AXI_DATA_W-1:0] cal_data;
  logic [    CYCLES-1:0][     DMI_W-1:0] cal_dmi;
  logic [LFSR_WORDS-1:0][    WORD_W-1:0] words;

  // read dq calibration, beat i of a burst carries pattern bit i
  assign pattern   = {mr40, mr32};
  assign invert[0] = mr15[LANE_DQ-1:0];
  assign invert[1] = mr20[LANE_DQ-1:0];

  always_comb begin
    for (int c = 0; c < CYCLES; c++) begin
      for (int b = 0; b < BEATS; b++) begin
        for (int l = 0; l < LANES; l++) begin
          cal_dmi[c][2*b+l] = pattern[BEATS*c+b];
          for (int j = 0; j < LANE_DQ; j++) begin
            cal_data[c][8*(2*b+l)+j] = pattern[BEATS*c+b] ^ invert[l][j];
          end
        end
      end
    end
  end

  // fifo data, the writer's sequence
  fly_trn_lfsr #(
      .WORDS(LFSR_WORDS)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(take && fifo && restart),
      .seed   (seed),
      .advance(take && fifo),
      .words  (words)
  );

  assign data = fifo ? words[DATA_WORDS-1:0] : cal_data[second];
  assign dmi  = fifo ? words[DATA_WORDS][DMI_W-1:0] : cal_dmi[second];

endmodule
