module fly_refresh
  import fly_pkg::*;
#(
  parameter int CH = 0
) (
  input  logic          clk,
  input  logic          rst_n,
  fly_cfg_if.unit       cfg,
  fly_ref_if.refresh    refr,
  fly_mrr_if.sink       mrr,
  fly_status_if.refresh status
);
endmodule
