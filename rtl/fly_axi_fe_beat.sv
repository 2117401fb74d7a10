module fly_axi_fe_beat
  import fly_pkg::*;
#(
  parameter int STEPS = 1,
  localparam int PAGE_W = 12
) (
  input  logic [PAGE_W-1:0] low,
  input  logic [       2:0] size,
  input  logic [PAGE_W-1:0] wrap_mask,
  output logic [PAGE_W-1:0] next_low
);

  logic [PAGE_W-1:0] size_mask;
  logic [PAGE_W-1:0] stepped;

  assign size_mask = ~({PAGE_W{1'b1}} << size);
  assign stepped   = (low & ~size_mask) + (PAGE_W'(STEPS) << size);
  assign next_low  = (low & ~wrap_mask) | (stepped & wrap_mask);

endmodule
