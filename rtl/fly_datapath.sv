module fly_datapath
  import fly_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  fly_cfg_if.unit                           cfg,
  fly_wbuf_if.datapath                      wbuf [NUM_CH],
  fly_issue_if.datapath                     issue [NUM_CH],
  fly_rret_if.datapath                      rret [NUM_PORTS],
  fly_mrr_if.datapath                       mrr [NUM_CH],
  output logic [NUM_CH-1:0]                 phy_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
  output logic [NUM_CH-1:0]                 phy_rddata_en,
  input  logic [NUM_CH-1:0]                 phy_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata
);
endmodule
