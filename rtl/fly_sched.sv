module fly_sched
  import fly_pkg::*;
#(
  parameter int CH = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  fly_cfg_if.unit     cfg,
  fly_qs_if.sched     qs,
  fly_issue_if.sched  issue,
  fly_ref_if.sched    refr,
  fly_seq_if.sched    seq,
  output logic        phy_cmd_valid,
  output phy_cmd_t    phy_cmd
);
endmodule
