module fly_axi_fe_head
  import fly_pkg::*;
#(
  localparam int PAGE_W = 12
) (
  input  logic [   PAGE_W-1:0] low,
  input  logic [          2:0] size,
  input  logic [   PAGE_W-1:0] wrap_mask,
  input  logic [AXI_LEN_W-1:0] left,
  output logic [   PAGE_W-1:0] second,
  output logic [   PAGE_W-1:0] third,
  output logic                 last,
  output logic                 chunk_end
);

  fly_axi_fe_beat u_second (
    .low      (low),
    .size     (size),
    .wrap_mask(wrap_mask),
    .next_low (second)
  );

  fly_axi_fe_beat u_third (
    .low      (second),
    .size     (size),
    .wrap_mask(wrap_mask),
    .next_low (third)
  );

  assign last = (left == '0);
  assign chunk_end = last || (second[PAGE_W-1:CHUNK_OFS_W] != low[PAGE_W-1:CHUNK_OFS_W]);

endmodule
