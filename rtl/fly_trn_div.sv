module fly_trn_div #(
  parameter int DIVIDEND_W = 27,
  parameter int DIVISOR_W  = 16,
  parameter int QUOTIENT_W = 16
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  hold,

  input  logic                  start,
  input  logic [DIVIDEND_W-1:0] dividend,
  input  logic [ DIVISOR_W-1:0] divisor,

  output logic                  busy,
  output logic                  done,
  output logic [QUOTIENT_W-1:0] quotient
);

  localparam int UPPER_W = DIVIDEND_W - QUOTIENT_W;
  localparam int CMP_W = UPPER_W > DIVISOR_W ? UPPER_W : DIVISOR_W;
  localparam int COUNT_W = $clog2(QUOTIENT_W + 1);

  logic                  busy_q;
  logic                  done_q;
  logic [   COUNT_W-1:0] left_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [QUOTIENT_W-1:0] low_q;
  logic [QUOTIENT_W-1:0] quotient_q;

  logic [   UPPER_W-1:0] upper;
  logic                  overflow;
  logic [   DIVISOR_W:0] trial;
  logic                  fits;
  logic [ DIVISOR_W-1:0] remainder_next;

  // a quotient that needs more than QUOTIENT_W bits saturates, and so does a zero divisor
  assign upper    = dividend[DIVIDEND_W-1:QUOTIENT_W];
  assign overflow = CMP_W'(upper) >= CMP_W'(divisor);

  // one restoring step
  assign trial = {remainder_q, low_q[QUOTIENT_W-1]};
  assign fits  = trial >= {1'b0, divisor_q};

  always_comb begin
    remainder_next = trial[DIVISOR_W-1:0];
    if (fits) begin
      remainder_next = DIVISOR_W'(trial - {1'b0, divisor_q});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      left_q <= '0;
    end else if (!hold) begin
      done_q <= 1'b0;
      if (start && !busy_q) begin
        busy_q <= !overflow;
        done_q <= overflow;
        left_q <= COUNT_W'(QUOTIENT_W);
      end else if (busy_q) begin
        left_q <= left_q - 1'b1;
        if (left_q == COUNT_W'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!hold) begin
      if (start && !busy_q) begin
        divisor_q   <= divisor;
        remainder_q <= DIVISOR_W'(upper);
        low_q       <= dividend[QUOTIENT_W-1:0];
        quotient_q  <= overflow ? '1 : '0;
      end else if (busy_q) begin
        remainder_q <= remainder_next;
        low_q       <= low_q << 1;
        quotient_q  <= {quotient_q[QUOTIENT_W-2:0], fits};
      end
    end
  end

  assign busy     = busy_q;
  assign done     = done_q;
  assign quotient = quotient_q;

endmodule
