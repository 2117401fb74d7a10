module fly_ram_sp #(
  parameter int DEPTH = 1024,
  parameter int WIDTH = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

`ifdef FLY_MACROS
  // 256 x 32 macros, one per 256 words
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int MACROS = DEPTH / MACRO_DEPTH;
  localparam int SEL_W = (MACROS > 1) ? $clog2(MACROS) : 1;

  logic [MACROS-1:0][WIDTH-1:0] macro_rdata;
  logic [SEL_W-1:0]             sel_q;

  if (WIDTH != 32 || DEPTH % MACRO_DEPTH != 0) begin : g_bad_shape
    $error("fly_ram_sp: no macro for this shape");
  end

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    fakeram7_256x32 u_macro (
      .clk    (clk),
      .ce_in  (en && (addr[ADDR_W-1:MACRO_ADDR_W] == m)),
      .we_in  (we),
      .addr_in(addr[MACRO_ADDR_W-1:0]),
      .wd_in  (wdata),
      .rd_out (macro_rdata[m])
    );
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      sel_q <= addr[ADDR_W-1:MACRO_ADDR_W];
    end
  end

  assign rdata = macro_rdata[sel_q];
`else
  logic [WIDTH-1:0] mem [DEPTH];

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
