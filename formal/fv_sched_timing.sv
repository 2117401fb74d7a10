module fv_sched_timing
  import fly_pkg::*;
  import timing_mon_pkg::*;
(
  input logic     clk,
  input logic     rst_n,
  input timing_t  tim,
  input logic     derate,
  input logic     phy_cmd_valid,
  input phy_cmd_t phy_cmd
);

  logic [MON_RULES-1:0] rule_fail;
  logic [31:0]          violations;

  // data enables, reset and calibration order belong to other units
  timing_mon #(
    .CHECK_INIT   (1'b0),
    .CHECK_CAS_ROW(1'b1),
    .SELF_TEST    (1'b1)
  ) u_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .tim         (tim),
    .derate      (derate),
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

  always_comb begin
    if (rst_n) begin
      assert (!rule_fail[MON_RCD]);
      assert (!rule_fail[MON_RP_PB]);
      assert (!rule_fail[MON_RP_AB]);
      assert (!rule_fail[MON_RAS]);
      assert (!rule_fail[MON_RC]);
      assert (!rule_fail[MON_RRD]);
      assert (!rule_fail[MON_FAW]);
      assert (!rule_fail[MON_RTP]);
      assert (!rule_fail[MON_WTP]);
      assert (!rule_fail[MON_WTR]);
      assert (!rule_fail[MON_RTW]);
      assert (!rule_fail[MON_CCD]);
      assert (!rule_fail[MON_CCDMW]);
      assert (!rule_fail[MON_RTRS]);
      assert (!rule_fail[MON_PBR2PBR]);
      assert (!rule_fail[MON_PBR2ACT]);
      assert (!rule_fail[MON_RFC_AB]);
      assert (!rule_fail[MON_RFC_PB]);
      assert (!rule_fail[MON_XP]);
      assert (!rule_fail[MON_CKE]);
      assert (!rule_fail[MON_MRR]);
      assert (!rule_fail[MON_MRW]);
      assert (!rule_fail[MON_XSR]);
      assert (!rule_fail[MON_ZQCAL]);
      assert (!rule_fail[MON_ZQLAT]);
      assert (!rule_fail[MON_ACT_OPEN]);
      assert (!rule_fail[MON_CAS_CLOSED]);
      assert (!rule_fail[MON_CAS_ROW]);
      assert (!rule_fail[MON_REFPB_OPEN]);
      assert (!rule_fail[MON_REFAB_OPEN]);
      assert (!rule_fail[MON_SRE_OPEN]);
      assert (!rule_fail[MON_POWER_DOWN]);
      assert (!rule_fail[MON_SELF_REFRESH]);
      assert (!rule_fail[MON_PDX_STATE]);
      assert (!rule_fail[MON_SRX_STATE]);
      assert (!rule_fail[MON_BAD_COMMAND]);
    end
  end

endmodule
