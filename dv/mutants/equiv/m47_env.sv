module fv_env
  import fly_pkg::*;
(
    input logic                                            clk,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0]             \gold_u_timing.bank_open_q ,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0]  \gold_u_timing.bank_row_q ,
    input logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0]  \gate_u_timing.bank_row_q
);

  // An open bank holds one row in both copies. The lemma is asserted at every
  // cycle and assumed only for the cycles before, which is sound because a
  // first failure would still be seen.
  logic holds;
  logic held = 1'b1;

  always_comb begin
    holds = 1'b1;
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (\gold_u_timing.bank_open_q [r][b] &&
            (\gold_u_timing.bank_row_q [r][b] != \gate_u_timing.bank_row_q [r][b])) begin
          holds = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) held <= holds;

  always_comb begin
    assume (held);
    assert (holds);
  end

endmodule
