module fly_trn_track_rank
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic mc_rst_n,

  input logic [NUM_CH-1:0]                cmd_valid,
  input cmd_e [NUM_CH-1:0]                cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0] cs,

  output logic [NUM_CH-1:0][NUM_RANKS-1:0] sr,
  output logic                             srx
);

  logic [NUM_CH-1:0][NUM_RANKS-1:0] sr_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] enter;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] leave;
  logic                             missed_q;
  logic                             srx_q;

  // self-refresh entry and exit per rank
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      enter[c] = (cmd_valid[c] && cmd[c] == CMD_SRE) ? cs[c] : '0;
      leave[c] = (cmd_valid[c] && cmd[c] == CMD_SRX) ? cs[c] : '0;
    end
  end

  // the state follows the commands through a reset of the unit, which the controller does not see
  always_ff @(posedge clk) begin
    if (!mc_rst_n) begin
      sr_q <= '0;
    end else begin
      sr_q <= (sr_q | enter) & ~leave;
    end
  end

  // an exit during the unit's reset asks for its round once the reset is over
  always_ff @(posedge clk) begin
    if (!mc_rst_n) begin
      missed_q <= 1'b0;
      srx_q    <= 1'b0;
    end else begin
      missed_q <= !rst_n && (missed_q || |leave);
      srx_q    <= rst_n && (missed_q || |leave);
    end
  end

  assign sr  = sr_q;
  assign srx = srx_q;

endmodule
