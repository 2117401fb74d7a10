module fly_axi_fe_slots_chk
  import fly_pkg::*;
(
  input logic                                                  clk,
  input logic                                                  rst_n,
  input logic [NUM_LANES-1:0]                                  form,
  input logic [NUM_LANES-1:0][           CH_W-1:0]             form_ch,
  input logic [NUM_LANES-1:0][         NUM_CH-1:0][SLOT_W-1:0] slot_idx,
  input logic                                                  done_valid,
  input logic [     CH_W-1:0]                                  done_ch,
  input logic [   SLOT_W-1:0]                                  done_slot,
  input logic                                                  release_valid,
  input logic [     CH_W-1:0]                                  release_ch,
  input logic [   SLOT_W-1:0]                                  release_slot,
  input logic [   NUM_CH-1:0][          SLOTS-1:0]             slot_free,
  input logic [   NUM_CH-1:0][          SLOTS-1:0]             slot_be,
  input logic [   NUM_CH-1:0][          SLOTS-1:0]             slot_done,
  input logic [   NUM_CH-1:0][$clog2(SLOTS+1)-1:0]             be_used
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_be_count :
    assert property (be_used[c] == $countones(slot_be[c] & ~slot_free[c]));
    a_be_limit :
    assert property (32'(be_used[c]) <= SLOTS - SLOTS_HP);
    a_done_held :
    assert property ((slot_done[c] & slot_free[c]) == '0);
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_alloc_free :
    assert property (form[l] |-> slot_free[form_ch[l]][slot_idx[l][form_ch[l]]]);
  end

  a_alloc_apart :
  assert property (form[0] && form[1] && (form_ch[0] == form_ch[1])
      |-> slot_idx[0][form_ch[0]] != slot_idx[1][form_ch[1]]);
  a_done_once :
  assert property (done_valid |-> !slot_free[done_ch][done_slot] && !slot_done[done_ch][done_slot]);
  a_release_held :
  assert property (release_valid |-> !slot_free[release_ch][release_slot]);

endmodule

bind fly_axi_fe_slots fly_axi_fe_slots_chk u_chk (.*);
