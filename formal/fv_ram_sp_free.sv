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

  // every read returns a free word, so the proof covers any script
  logic [WIDTH-1:0] any_word;
  logic             unused;

  assign rdata  = any_word;
  assign unused = ^{clk, en, we, addr, wdata};

endmodule
