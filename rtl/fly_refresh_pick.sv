module fly_refresh_pick #(
    parameter  int WIDTH   = 8,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input  logic [  WIDTH-1:0] request,
    output logic [INDEX_W-1:0] index
);

  // lowest set bit wins
  always_comb begin
    index = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (request[i]) begin
        index = INDEX_W'(i);
      end
    end
  end

endmodule
