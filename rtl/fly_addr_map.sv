module fly_addr_map
  import fly_pkg::*;
(
  input  cfg_t                    cfg,
  input  logic [AXI_ADDR_W-1:0]   addr,
  output logic [CH_W-1:0]         ch,
  output dram_addr_t              daddr,
  output logic                    out_of_range
);
endmodule
