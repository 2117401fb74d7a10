module fly_trn_gls_known
  import fly_pkg::*;
(
  input logic              clk,
  input logic              trn_rst_n,
  input logic [NUM_CH-1:0] mc_rddata_valid,
  input logic              mc_init_complete,
  input logic              mc_phyupd_req,
  input logic [NUM_CH-1:0] phy_cmd_valid,
  input logic [NUM_CH-1:0] phy_wrdata_en,
  input logic [NUM_CH-1:0] phy_rddata_en,
  input logic              pll_req,
  input logic              pready,
  input logic              pslverr,
  input logic              irq
);

  logic out_of_reset = 1'b0;
  int   known_cycles = 0;

  always @(posedge clk) begin
    if (trn_rst_n === 1'b1) begin
      out_of_reset <= 1'b1;
    end
  end

  // from the first edge after the unit's reset, every handshake, enable and request output is known
  always @(negedge clk) begin
    if (out_of_reset) begin
      if ($isunknown({mc_rddata_valid, mc_init_complete, mc_phyupd_req, phy_cmd_valid, phy_wrdata_en,
                      phy_rddata_en, pll_req, pready, pslverr, irq})) begin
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

// the testbench has no bind module of its own, so the checker is bound here
bind fly_trn_top fly_trn_gls_known u_known (.*);
