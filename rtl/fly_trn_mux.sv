module fly_trn_mux
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  input  logic [NUM_CH-1:0]                    mc_cmd_valid,
  input  logic [NUM_CH-1:0][3:0]               mc_cmd,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]     mc_cs,
  input  logic [NUM_CH-1:0][BANK_W-1:0]        mc_bank,
  input  logic [NUM_CH-1:0][ROW_W-1:0]         mc_row,
  input  logic [NUM_CH-1:0][COL_W-1:0]         mc_col,
  input  logic [NUM_CH-1:0][MA_W-1:0]          mc_ma,
  input  logic [NUM_CH-1:0][OP_W-1:0]          mc_op,
  input  logic [NUM_CH-1:0]                    mc_wrdata_en,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    mc_wrdata,
  input  logic [NUM_CH-1:0][AXI_STRB_W-1:0]    mc_wrdata_mask,
  input  logic [NUM_CH-1:0]                    mc_rddata_en,
  output logic [NUM_CH-1:0]                    mc_rddata_valid,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]    mc_rddata,

  output logic [NUM_CH-1:0]                    phy_cmd_valid,
  output logic [NUM_CH-1:0][3:0]               phy_cmd,
  output logic [NUM_CH-1:0][2:0]               phy_prim,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]     phy_cs,
  output logic [NUM_CH-1:0][BANK_W-1:0]        phy_bank,
  output logic [NUM_CH-1:0][ROW_W-1:0]         phy_row,
  output logic [NUM_CH-1:0][COL_W-1:0]         phy_col,
  output logic [NUM_CH-1:0][MA_W-1:0]          phy_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]          phy_op,
  output logic [NUM_CH-1:0]                    phy_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0]    phy_wrdata_mask,
  output logic [NUM_CH-1:0]                    phy_rddata_en,
  input  logic [NUM_CH-1:0]                    phy_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,
  input  logic [NUM_CH-1:0][DMI_W-1:0]         phy_rddata_dmi,
  input  logic [NUM_CH-1:0]                    phy_sample_valid,
  input  logic [NUM_CH-1:0][15:0]              phy_sample,

  fly_trn_own_if.mux                           own,
  fly_trn_bus_if.mux                           bus [NUM_CH],
  fly_trn_rd_if.mux                            rd  [NUM_CH],
  fly_trn_mon_if.mux                           mon
);

endmodule
