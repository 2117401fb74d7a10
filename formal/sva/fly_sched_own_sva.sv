module fly_sched_own_sva
  import fly_pkg::*;
#(
  parameter int GRANT_LIMIT = 64
) (
  input logic     clk,
  input logic     rst_n,
  input logic     quiesce_req,
  input logic     quiesce_gnt,
  input logic     seq_valid,
  input phy_cmd_t seq_cmd,
  input logic     seq_issued,
  input logic     rd_issue,
  input logic     wr_issue,
  input logic     ref_ack,
  input logic     phy_cmd_valid,
  input phy_cmd_t phy_cmd
);

  // only the sequencer's command reaches the phy of an owned bus
  a_owned_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt && phy_cmd_valid |-> $past(seq_issued) && (phy_cmd == $past(seq_cmd)));

  a_owned_no_traffic :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt |-> !rd_issue && !wr_issue && !ref_ack);

  a_seq_on_owned_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_issued |-> quiesce_gnt && seq_valid);

  // the grant follows the request and holds while it is requested
  a_grant_after_req :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt |-> $past(quiesce_req));

  a_grant_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiesce_gnt && quiesce_req ##1 quiesce_req |-> quiesce_gnt);

  // the grant comes within the limit
  a_grant_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(quiesce_req) |-> ##[0:GRANT_LIMIT] (quiesce_gnt || !quiesce_req));

endmodule
