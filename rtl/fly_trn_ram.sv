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

`ifdef FLY_MACROS
  if (STORE_DEPTH != 128 || STORE_DATA_W != 64) begin : g_bad_shape
    $error("fly_trn_ram: no macro for this shape");
  end

  fakeram7_128x64 u_macro (
    .clk    (clk),
    .ce_in  (en),
    .we_in  (we),
    .addr_in(addr),
    .wd_in  (wdata),
    .rd_out (rdata)
  );
`else
  logic [STORE_DATA_W-1:0] mem [STORE_DEPTH];

  // one access a cycle, read data a cycle later, contents not reset
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif

endmodule
