module fly_trn_ram
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                    clk,
  input  logic                    en,
  input  logic                    we,
  input  logic [STORE_ADDR_W-1:0] addr,
  input  logic [STORE_DATA_W-1:0] wdata,
  output logic [STORE_DATA_W-1:0] rdata
);

endmodule
