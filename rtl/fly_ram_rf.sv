module fly_ram_rf #(
  parameter int DEPTH = 32,
  parameter int WIDTH = 128,
  parameter int LANES = 1,
  parameter int RD_PORTS = 1,
  localparam int ADDR_W = $clog2(DEPTH),
  localparam int LANE_W = WIDTH / LANES
) (
  input  logic                            clk,
  input  logic                            we,
  input  logic [  ADDR_W-1:0]             waddr,
  input  logic [   LANES-1:0]             wlane,
  input  logic [   WIDTH-1:0]             wdata,
  input  logic [RD_PORTS-1:0][ADDR_W-1:0] raddr,
  output logic [RD_PORTS-1:0][ WIDTH-1:0] rdata
);

  if (WIDTH % LANES != 0) begin : g_bad_lanes
    $error("fly_ram_rf: WIDTH must be a multiple of LANES");
  end

  // larger arrays go to a macro wrapper
  if (DEPTH * WIDTH > 4096) begin : g_too_large
    $error("fly_ram_rf: more than 4096 bits");
  end

  logic [LANES-1:0][LANE_W-1:0] mem[DEPTH];

  // write lanes, contents not reset
  always_ff @(posedge clk) begin
    if (we) begin
      for (int l = 0; l < LANES; l++) begin
        if (wlane[l]) begin
          mem[waddr][l] <= wdata[l*LANE_W+:LANE_W];
        end
      end
    end
  end

  // flop array, so reads are combinational
  for (genvar r = 0; r < RD_PORTS; r++) begin : g_read
    assign rdata[r] = mem[raddr[r]];
  end

endmodule
