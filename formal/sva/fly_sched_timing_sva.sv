module fly_sched_timing_sva
  import fly_pkg::*;
  import timing_mon_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input timing_t  tim,
  input logic     derate,
  input logic     phy_cmd_valid,
  // verilator lint_off UNUSEDSIGNAL
  // column and mode-register address have no timing rule
  input phy_cmd_t phy_cmd
  // verilator lint_on UNUSEDSIGNAL
);

  // data enables, reset and calibration order are checked at the top
  localparam logic [MON_RULES-1:0] NOT_HERE = (MON_RULES'(1) << MON_WRLAT)
                                            | (MON_RULES'(1) << MON_RDDATA_EN)
                                            | (MON_RULES'(1) << MON_REFPB_ROUND)
                                            | (MON_RULES'(1) << MON_DRAM_RESET)
                                            | (MON_RULES'(1) << MON_ZQ_ORDER);

  // a set-point swap changes the meaning of every count, so the monitor starts
  // afresh with the new bank and the testbench's monitor checks across the swap
  timing_t tim_q;
  logic    mon_rst_n;

  always_ff @(posedge clk) begin
    tim_q <= tim;
  end

  assign mon_rst_n = rst_n && (tim == tim_q);

  // derating is demanded only once it has held longer than any derated
  // spacing, because the refresh unit also raises it for the length of a poll
  // and a pair of commands that straddles the rise was spaced without it
  localparam int SETTLE_W = 8;

  logic [SETTLE_W-1:0] derate_age_q;
  logic                mon_derate;

  always_ff @(posedge clk) begin
    if (!rst_n || !derate) begin
      derate_age_q <= '0;
    end else if (derate_age_q != '1) begin
      derate_age_q <= derate_age_q + 1'b1;
    end
  end

  assign mon_derate = derate && (derate_age_q == '1);

  logic [MON_RULES-1:0] rule_fail;
  // verilator lint_off UNUSEDSIGNAL
  // the assertion reads the rule vector, the count is for waveforms
  logic [31:0]          violations;
  // verilator lint_on UNUSEDSIGNAL

  timing_mon #(
    .CHECK_INIT   (1'b0),
    .CHECK_CAS_ROW(1'b1),
    .SELF_TEST    (1'b1)
  ) u_mon (
    .clk         (clk),
    .rst_n       (mon_rst_n),
    .tim         (tim),
    .derate      (mon_derate),
    .dram_reset_n(1'b1),
    .cmd_valid   (phy_cmd_valid),
    .cmd         (phy_cmd.cmd),
    .cs          (phy_cmd.cs),
    .bank        (phy_cmd.bank),
    .row         (phy_cmd.row),
    .op          (phy_cmd.op),
    .wrdata_en   (1'b0),
    .rddata_en   (1'b0),
    .rule_fail   (rule_fail),
    .violations  (violations)
  );

  a_timing_rules :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_fail & ~NOT_HERE) == '0);

endmodule
