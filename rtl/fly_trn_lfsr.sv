module fly_trn_lfsr
  import fly_trn_pkg::*;
#(
    parameter  int WORDS  = 5,
    localparam int WORD_W = $bits(LFSR_TAPS)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          restart,
  input  logic [WORD_W-1:0]             seed,
  input  logic                          advance,
  output logic [ WORDS-1:0][WORD_W-1:0] words
);

  logic [WORD_W-1:0] state_q;
  logic [WORD_W-1:0] current;
  logic [WORDS:0][WORD_W-1:0] chain;

  function automatic logic [WORD_W-1:0] step(input logic [WORD_W-1:0] s);
    step = {1'b0, s[WORD_W-1:1]} ^ (s[0] ? LFSR_TAPS : '0);
  endfunction

  // a restart in the same cycle as an advance starts from the seed
  assign current  = restart ? seed : state_q;

  assign chain[0] = current;
  for (genvar w = 1; w <= WORDS; w++) begin : g_step
    assign chain[w] = step(chain[w-1]);
  end

  assign words = chain[WORDS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (advance) begin
      state_q <= chain[WORDS];
    end else if (restart) begin
      state_q <= seed;
    end
  end

endmodule
