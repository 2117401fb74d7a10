module fly_trn_cmd_line
  import fly_trn_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  input  logic             insert,
  input  logic             cancel,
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
  logic           en_q;

  // the insert of the cycle before, which cancel takes back
  logic             insert_q;
  logic [LAT_W-1:0] delay_q;
  logic [  LEN-1:0] kill;
  logic             kill_now;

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

  // at a delay of 0 the taken-back pair has already started, and no other pair shares its cycles
  assign kill_now = cancel && insert_q && delay_q == '0;

  always_comb begin
    kill = '0;
    if (cancel && insert_q && delay_q != '0) begin
      kill[delay_q-1'b1] = 1'b1;
    end
  end

  assign start     = line_q[0] || (insert && delay == '0);
  assign fire_next = (start && !kill[0]) || (second_q && !kill_now);
  assign pending   = (line_q != '0) || second_q;
  assign en        = en_q && !kill_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q   <= '0;
      second_q <= 1'b0;
      en_q     <= 1'b0;
      insert_q <= 1'b0;
      delay_q  <= '0;
    end else begin
      line_q   <= ((line_q & ~kill) >> 1) | line_add;
      second_q <= start && !kill[0];
      en_q     <= fire_next;
      insert_q <= insert;
      delay_q  <= delay;
    end
  end

endmodule
