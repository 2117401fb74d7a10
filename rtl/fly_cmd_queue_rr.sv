module fly_cmd_queue_rr #(
  parameter int N = 3
) (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [N-1:0] req,
  input  logic         take,
  output logic [N-1:0] grant
);

  logic [N-1:0] last_q;
  logic [N-1:0] after_last;
  logic [N-1:0] req_after;

  // requesters after the last winner come first, then the lowest index
  always_comb begin
    for (int i = 0; i < N; i++) begin
      after_last[i] = 1'b0;
      for (int j = 0; j < i; j++) begin
        after_last[i] = after_last[i] | last_q[j];
      end
    end
  end

  assign req_after = req & after_last;

  always_comb begin
    grant = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_after != '0 ? req_after[i] : req[i]) begin
        grant    = '0;
        grant[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= N'(1) << (N - 1);
    end else if (take && req != '0) begin
      last_q <= grant;
    end
  end

endmodule
