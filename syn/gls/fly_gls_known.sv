module fly_gls_known
  import fly_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic [NUM_PORTS-1:0] s_axi_awready,
  input logic [NUM_PORTS-1:0] s_axi_wready,
  input logic [NUM_PORTS-1:0] s_axi_bvalid,
  input logic [NUM_PORTS-1:0] s_axi_arready,
  input logic [NUM_PORTS-1:0] s_axi_rvalid,
  input logic                 pready,
  input logic                 pslverr,
  input logic                 fc_req_ready,
  input logic                 fc_rsp_valid,
  input logic                 irq,
  input logic [NUM_CH-1:0]    phy_cmd_valid,
  input logic [NUM_CH-1:0]    phy_wrdata_en,
  input logic [NUM_CH-1:0]    phy_rddata_en,
  input logic                 phy_init_start,
  input logic                 phy_ctrlupd_req,
  input logic                 phy_phyupd_ack,
  input logic                 dram_reset_n
);

  logic out_of_reset = 1'b0;
  int   known_cycles = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      out_of_reset <= 1'b1;
    end
  end

  // from the first edge after reset, every handshake, enable and request output is known
  always @(negedge clk) begin
    if (out_of_reset) begin
      if ($isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
                      pready, pslverr, fc_req_ready, fc_rsp_valid, irq,
                      phy_cmd_valid, phy_wrdata_en, phy_rddata_en,
                      phy_init_start, phy_ctrlupd_req, phy_phyupd_ack, dram_reset_n})) begin
        $error("control output unknown after reset");
      end else begin
        known_cycles++;
      end
    end
  end

  final begin
    $display("control outputs known for %0d cycles after reset", known_cycles);
    if (known_cycles == 0) begin
      $error("reset never ended");
    end
  end

endmodule
