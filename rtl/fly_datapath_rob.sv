module fly_datapath_rob
  import fly_pkg::*;
#(
  parameter int PORT = 0
) (
  input logic clk,
  input logic rst_n,

  // read return of every channel
  input logic [NUM_CH-1:0]                      ret_write,
  input logic [NUM_CH-1:0][    PORT_W-1:0]      ret_port,
  input logic [NUM_CH-1:0][    SLOT_W-1:0]      ret_slot,
  input logic [NUM_CH-1:0]                      ret_half,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]      ret_data,
  input logic [NUM_CH-1:0][     SLOTS-1:0][1:0] ret_spot,

  fly_rret_if.datapath rret
);

  logic [NUM_CH-1:0]                      bank_we;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]      bank_rdata;
  logic [NUM_CH-1:0][     SLOTS-1:0][1:0] written;
  logic [NUM_CH-1:0][     SLOTS-1:0]      released;
  logic [NUM_CH-1:0][     SLOTS-1:0][1:0] half_valid_q;
  logic                                   read_bypass;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_bank
    assign bank_we[c] = ret_write[c] && ret_port[c] == PORT_W'(PORT);

    // one bank per channel, written only by that channel's return
    fly_ram_rf #(
      .DEPTH   (SLOTS * 2),
      .WIDTH   (AXI_DATA_W),
      .LANES   (1),
      .RD_PORTS(1)
    ) u_bank_ram (
      .clk  (clk),
      .we   (bank_we[c]),
      .waddr({ret_slot[c], ret_half[c]}),
      .wlane(1'b1),
      .wdata(ret_data[c]),
      .raddr({rret.rd_slot, rret.rd_half}),
      .rdata(bank_rdata[c])
    );

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign released[c][s] = rret.release_valid && rret.release_ch == CH_W'(c)
                              && rret.release_slot == SLOT_W'(s);

      for (genvar h = 0; h < 2; h++) begin : g_half
        assign written[c][s][h] = ret_spot[c][s][h];

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            half_valid_q[c][s][h] <= 1'b0;
          end else if (written[c][s][h]) begin
            half_valid_q[c][s][h] <= 1'b1;
          end else if (released[c][s]) begin
            half_valid_q[c][s][h] <= 1'b0;
          end
        end
      end
    end
  end

  // halves written this cycle count as valid already
  assign rret.half_valid = half_valid_q | written;

  assign read_bypass = bank_we[rret.rd_ch] && ret_slot[rret.rd_ch] == rret.rd_slot
                       && ret_half[rret.rd_ch] == rret.rd_half;
  assign rret.rd_data = read_bypass ? ret_data[rret.rd_ch] : bank_rdata[rret.rd_ch];

endmodule
