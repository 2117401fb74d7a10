module fly_trn_cmd_line
  import fly_trn_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  input  logic             insert,
  input  logic [LAT_W-1:0] delay,
  output logic             fire_next,
  output logic             en,
  output logic             pending,
  output logic             clash
);

  localparam int LEN = 1 << LAT_W;

  // bit i set: a pair of enable cycles starts i + 1 cycles from now
  logic [LEN-1:0] line_q;
  logic [LEN-1:0] line_add;
  logic           start;
  logic           second_q;

  // an insert in cycle d puts the first enable cycle at d + 1 + delay
  always_comb begin
    line_add = '0;
    if (insert && delay != '0) begin
      line_add[delay-1'b1] = 1'b1;
    end
  end

  // a pair inserted now must neither share a cycle with one already due nor overtake it, because
  // the data returns in enable order
  always_comb begin
    clash = second_q && delay == '0;
    for (int i = 0; i < LEN; i++) begin
      if (line_q[i] && i + 1 >= int'(delay)) begin
        clash = 1'b1;
      end
    end
  end

  assign start     = line_q[0] || (insert && delay == '0);
  assign fire_next = start || second_q;
  assign pending   = (line_q != '0) || second_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q   <= '0;
      second_q <= 1'b0;
      en       <= 1'b0;
    end else begin
      line_q   <= (line_q >> 1) | line_add;
      second_q <= start;
      en       <= fire_next;
    end
  end

endmodule
