module fv_trn_div #(
  parameter int DIVIDEND_W = 9,
  parameter int DIVISOR_W  = 4,
  parameter int QUOTIENT_W = 4
) (
  input logic                  clk,
  input logic                  rst_in,
  input logic                  hold,
  input logic                  start,
  input logic [DIVIDEND_W-1:0] dividend,
  input logic [ DIVISOR_W-1:0] divisor
);

  localparam logic [QUOTIENT_W-1:0] QUOTIENT_MAX = '1;

  logic                  past_valid = 1'b0;
  logic                  rst_n;
  logic                  busy;
  logic                  done;
  logic [QUOTIENT_W-1:0] quotient;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid && rst_in;

  fly_trn_div #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (DIVISOR_W),
    .QUOTIENT_W(QUOTIENT_W)
  ) u_div (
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

  // reference quotient of the accepted operands, saturated, and a zero divisor saturates
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [DIVIDEND_W-1:0] exact;
  logic [QUOTIENT_W-1:0] expected;
  logic                  owed_q;

  always_ff @(posedge clk) begin
    if (start && !busy && !hold) begin
      dividend_q <= dividend;
      divisor_q  <= divisor;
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

  assign exact = divisor_q == '0 ? '1 : dividend_q / DIVIDEND_W'(divisor_q);
  assign expected = exact > DIVIDEND_W'(QUOTIENT_MAX) ? QUOTIENT_MAX : QUOTIENT_W'(exact);

  always_comb begin
    if (rst_n && done) begin
      assert (owed_q);
      assert (quotient == expected);
    end
    if (rst_n && busy) begin
      assert (owed_q);
    end
  end

  always_comb begin
    if (rst_n && done) begin
      cover (quotient != QUOTIENT_MAX && quotient != '0);
      cover (quotient == QUOTIENT_MAX && divisor_q != '0);
    end
  end

endmodule
