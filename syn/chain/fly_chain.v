module fly_chain (
  clk,
  rst_n,
  trn_rst_n,
  phy_cmd_valid,
  phy_cmd,
  phy_prim,
  phy_cs,
  phy_bank,
  phy_row,
  phy_col,
  phy_ma,
  phy_op,
  phy_wrdata_en,
  phy_wrdata,
  phy_wrdata_mask,
  phy_rddata_en,
  phy_rddata_valid,
  phy_rddata,
  phy_rddata_dmi
);

  input clk;
  input rst_n;
  input trn_rst_n;
  output [1:0] phy_cmd_valid;
  output [7:0] phy_cmd;
  output [5:0] phy_prim;
  output [3:0] phy_cs;
  output [5:0] phy_bank;
  output [35:0] phy_row;
  output [11:0] phy_col;
  output [11:0] phy_ma;
  output [15:0] phy_op;
  output [1:0] phy_wrdata_en;
  output [255:0] phy_wrdata;
  output [31:0] phy_wrdata_mask;
  output [1:0] phy_rddata_en;
  input [1:0] phy_rddata_valid;
  input [255:0] phy_rddata;
  input [31:0] phy_rddata_dmi;

  wire [1:0] mc_cmd_valid;
  wire [7:0] mc_cmd;
  wire [3:0] mc_cs;
  wire [5:0] mc_bank;
  wire [35:0] mc_row;
  wire [11:0] mc_col;
  wire [11:0] mc_ma;
  wire [15:0] mc_op;
  wire [1:0] mc_wrdata_en;
  wire [255:0] mc_wrdata;
  wire [31:0] mc_wrdata_mask;
  wire [1:0] mc_rddata_en;
  wire [1:0] mc_rddata_valid;
  wire [255:0] mc_rddata;
  wire mc_init_start;
  wire [1:0] mc_init_freq;
  wire mc_init_complete;
  wire mc_phyupd_req;
  wire mc_phyupd_ack;

  fly_top u_controller (
    .clk(clk),
    .rst_n(rst_n),
    .phy_cmd_valid(mc_cmd_valid),
    .phy_cmd(mc_cmd),
    .phy_cs(mc_cs),
    .phy_bank(mc_bank),
    .phy_row(mc_row),
    .phy_col(mc_col),
    .phy_ma(mc_ma),
    .phy_op(mc_op),
    .phy_wrdata_en(mc_wrdata_en),
    .phy_wrdata(mc_wrdata),
    .phy_wrdata_mask(mc_wrdata_mask),
    .phy_rddata_en(mc_rddata_en),
    .phy_rddata_valid(mc_rddata_valid),
    .phy_rddata(mc_rddata),
    .phy_init_start(mc_init_start),
    .phy_init_freq(mc_init_freq),
    .phy_init_complete(mc_init_complete),
    .phy_phyupd_req(mc_phyupd_req),
    .phy_phyupd_ack(mc_phyupd_ack)
  );

  fly_trn_top u_unit (
    .clk(clk),
    .trn_rst_n(trn_rst_n),
    .mc_rst_n(rst_n),
    .mc_cmd_valid(mc_cmd_valid),
    .mc_cmd(mc_cmd),
    .mc_cs(mc_cs),
    .mc_bank(mc_bank),
    .mc_row(mc_row),
    .mc_col(mc_col),
    .mc_ma(mc_ma),
    .mc_op(mc_op),
    .mc_wrdata_en(mc_wrdata_en),
    .mc_wrdata(mc_wrdata),
    .mc_wrdata_mask(mc_wrdata_mask),
    .mc_rddata_en(mc_rddata_en),
    .mc_rddata_valid(mc_rddata_valid),
    .mc_rddata(mc_rddata),
    .mc_init_start(mc_init_start),
    .mc_init_freq(mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req(mc_phyupd_req),
    .mc_phyupd_ack(mc_phyupd_ack),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd(phy_cmd),
    .phy_prim(phy_prim),
    .phy_cs(phy_cs),
    .phy_bank(phy_bank),
    .phy_row(phy_row),
    .phy_col(phy_col),
    .phy_ma(phy_ma),
    .phy_op(phy_op),
    .phy_wrdata_en(phy_wrdata_en),
    .phy_wrdata(phy_wrdata),
    .phy_wrdata_mask(phy_wrdata_mask),
    .phy_rddata_en(phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata(phy_rddata),
    .phy_rddata_dmi(phy_rddata_dmi)
  );

endmodule
