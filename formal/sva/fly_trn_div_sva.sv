module fly_trn_div_sva #(
  parameter int DIVIDEND_W = 27,
  parameter int DIVISOR_W  = 16,
  parameter int QUOTIENT_W = 16
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  hold,
  input logic                  start,
  input logic [DIVIDEND_W-1:0] dividend,
  input logic [ DIVISOR_W-1:0] divisor,
  input logic                  busy,
  input logic                  done,
  input logic [QUOTIENT_W-1:0] quotient
);

  localparam logic [QUOTIENT_W-1:0] QUOTIENT_MAX = '1;

  logic                  taken;
  logic                  owed_q;
  logic [QUOTIENT_W-1:0] expected_q;

  assign taken = start && !busy && !hold;

  // reference quotient of the operands taken, saturated, with a zero divisor saturating
  always_ff @(posedge clk) begin
    if (taken) begin
      if (divisor == '0 || dividend / DIVIDEND_W'(divisor) > DIVIDEND_W'(QUOTIENT_MAX)) begin
        expected_q <= QUOTIENT_MAX;
      end else begin
        expected_q <= QUOTIENT_W'(dividend / DIVIDEND_W'(divisor));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else if (!hold) begin
      if (start && !busy) begin
        owed_q <= 1'b1;
      end else if (done) begin
        owed_q <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_quotient :
  assert property (done |-> owed_q && quotient == expected_q);
  a_busy_owed :
  assert property (busy |-> owed_q);

  // one quotient bit a cycle, plus the cycle that takes the operands
  a_latency :
  assert property (taken ##1 (!done && !hold) [* QUOTIENT_W] |=> done || hold);

  c_quotient :
  cover property (done && quotient != QUOTIENT_MAX);

endmodule

bind fly_trn_div fly_trn_div_sva #(
  .DIVIDEND_W(DIVIDEND_W),
  .DIVISOR_W (DIVISOR_W),
  .QUOTIENT_W(QUOTIENT_W)
) u_div_sva (
  .clk     (clk),
  .rst_n   (rst_n),
  .hold    (hold),
  .start   (start),
  .dividend(dividend),
  .divisor (divisor),
  .busy    (busy),
  .done    (done),
  .quotient(quotient)
);
