module fly_seq_chk
  import fly_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  ref_hold,
  input logic                  quiesce_req,
  input logic     [NUM_CH-1:0] quiesce_gnt,
  input logic     [NUM_CH-1:0] rfc_busy,
  input logic     [NUM_CH-1:0] cmd_valid,
  input logic     [NUM_CH-1:0] cmd_issued,
  input phy_cmd_t              cmd_out,
  input logic                  owns_bus,
  input logic                  swap_valid,
  input logic                  core_idle,
  input logic                  fetch_en,
  input logic                  load_ok,
  input logic                  phy_init_start,
  input logic     [  SP_W-1:0] phy_init_freq,
  input logic                  phy_ctrlupd_req,
  input logic                  phy_phyupd_ack,
  input logic                  phy_phyupd_req,
  input logic                  fc_req_ready,
  input logic                  fc_rsp_valid,
  input logic                  fc_rsp_abort,
  input logic                  fc_rsp_fault,
  input logic                  dram_reset_n,
  input logic                  init_complete_q,
  input logic                  ctrlupd_ack_q,
  input logic     [NUM_CH-1:0] switch_ok,
  input logic                  switch_wait,
  input logic                  disp_valid,
  input seq_event_e            disp_kind
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // bus ownership
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_cmd_owned :
    assert property (cmd_valid[c] |-> owns_bus)
    else $error("sequencer command on ch%0d without the bus", c);

    a_cmd_held :
    assert property (cmd_valid[c] && !cmd_issued[c] |=> cmd_valid[c] && $stable(cmd_out))
    else $error("sequencer command on ch%0d dropped before issue", c);

    a_issue_valid :
    assert property (cmd_issued[c] |-> cmd_valid[c])
    else $error("cmd_issued on ch%0d without a sequencer command", c);
  end

  a_quiesce_held :
  assert property (quiesce_req && !(&quiesce_gnt) |=> quiesce_req)
  else $error("quiesce_req dropped before both grants");

  a_quiesce_rfc :
  assert property ($rose(quiesce_req) |-> $past(!(|rfc_busy)))
  else $error("quiesce_req raised while a tRFC or tXSR was running");

  a_quiesce_hold :
  assert property (quiesce_req |-> ref_hold)
  else $error("quiesce_req without ref_hold");

  a_swap_issue :
  assert property (swap_valid |-> |(cmd_valid & cmd_issued))
  else $error("swap without an issued command");

  a_swap_last :
  assert property (swap_valid |-> !(|(cmd_valid & ~cmd_issued)))
  else $error("swap before the last channel issued");

  // microcode ram port
  a_ram_port :
  assert property (!(fetch_en && load_ok))
  else $error("microcode fetch and load port in one cycle");

  a_load_idle :
  assert property (load_ok |-> core_idle)
  else $error("microcode load port used while a script runs");

  // phy handshakes, one at a time
  a_one_handshake :
  assert property ($onehot0({phy_init_start, phy_ctrlupd_req, phy_phyupd_ack}))
  else $error("two phy handshakes open at once");

  a_freq_stable :
  assert property (phy_init_start && $past(phy_init_start) |-> $stable(phy_init_freq))
  else $error("phy_init_freq changed during a frequency change");

  a_rest_before_start :
  assert property ($rose(phy_init_start) || $rose(phy_ctrlupd_req) |-> $past(init_complete_q && !ctrlupd_ack_q))
  else $error("phy handshake started with the phy not at rest");

  a_phyupd_ack :
  assert property ($rose(phy_phyupd_ack) |-> $past(phy_phyupd_req))
  else $error("phy_phyupd_ack raised without a request");

  // switch dispatch and response
  a_switch_ok :
  assert property (disp_valid && (disp_kind == EV_FC) |-> &switch_ok)
  else $error("switch dispatched while a refresh unit held it off");

  a_switch_wait :
  assert property (disp_valid && (disp_kind == EV_FC) |-> switch_wait)
  else $error("switch dispatched without switch_wait");

  a_rsp_qualifiers :
  assert property (!fc_rsp_valid |-> !fc_rsp_abort && !fc_rsp_fault)
  else $error("fc_rsp_abort or fc_rsp_fault without fc_rsp_valid");

  a_rsp_fault_abort :
  assert property (fc_rsp_fault |-> fc_rsp_abort)
  else $error("fault response without abort");

  // reset values
  a_reset_outputs :
  assert property (
    @(posedge clk) disable iff (1'b0) !rst_n |-> !phy_init_start && !phy_ctrlupd_req && !phy_phyupd_ack &&
                              !fc_req_ready && !fc_rsp_valid && !dram_reset_n && (phy_init_freq == '0)
  )
  else $error("sequencer output active in reset");

endmodule

bind fly_seq fly_seq_chk u_seq_chk (
  .clk            (clk),
  .rst_n          (rst_n),
  .ref_hold       (ref_hold),
  .quiesce_req    (quiesce_req),
  .quiesce_gnt    (quiesce_gnt),
  .rfc_busy       (rfc_busy),
  .cmd_valid      (cmd_valid),
  .cmd_issued     (cmd_issued),
  .cmd_out        (cmd_out),
  .owns_bus       (owns_bus),
  .swap_valid     (swap_valid),
  .core_idle      (core_idle),
  .fetch_en       (fetch_en),
  .load_ok        (load_ok),
  .phy_init_start (phy_init_start),
  .phy_init_freq  (phy_init_freq),
  .phy_ctrlupd_req(phy_ctrlupd_req),
  .phy_phyupd_ack (phy_phyupd_ack),
  .phy_phyupd_req (phy_phyupd_req),
  .fc_req_ready   (fc_req_ready),
  .fc_rsp_valid   (fc_rsp_valid),
  .fc_rsp_abort   (fc_rsp_abort),
  .fc_rsp_fault   (fc_rsp_fault),
  .dram_reset_n   (dram_reset_n),
  .init_complete_q(init_complete_q),
  .ctrlupd_ack_q  (ctrlupd_ack_q),
  .switch_ok      (switch_ok_ch),
  .switch_wait    (switch_wait),
  .disp_valid     (disp_valid),
  .disp_kind      (disp_kind)
);
