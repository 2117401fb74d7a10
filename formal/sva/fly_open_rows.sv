module fly_open_rows
  import fly_pkg::*;
(
  input  logic                                           clk,
  input  logic                                           rst_n,
  input  logic                                           phy_cmd_valid,
  // verilator lint_off UNUSEDSIGNAL
  input  phy_cmd_t                                       phy_cmd,
  // verilator lint_on UNUSEDSIGNAL
  output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            open_now,
  output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_now
);

  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            open_q;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_q;

  // the command of this cycle applied
  always_comb begin
    open_now = open_q;
    row_now  = row_q;
    if (phy_cmd_valid) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (phy_cmd.cs[r] && (phy_cmd.bank == BANK_W'(b)) && (phy_cmd.cmd == CMD_ACT)) begin
            open_now[r][b] = 1'b1;
            row_now[r][b]  = phy_cmd.row;
          end
          if (phy_cmd.cs[r] && (((phy_cmd.bank == BANK_W'(b)) && (phy_cmd.cmd == CMD_PRE))
                                || (phy_cmd.cmd == CMD_PREAB))) begin
            open_now[r][b] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      row_q  <= '0;
    end else begin
      open_q <= open_now;
      row_q  <= row_now;
    end
  end

endmodule
