module fly_axi_fe_r_chk
  import fly_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [2**AXI_ID_W-1:0]               burst_busy,
  input logic [2**AXI_ID_W-1:0]               chunk_busy,
  input logic [2**AXI_ID_W-1:0]               head_valid,
  input logic                                 send_active,
  input logic [   AXI_ID_W-1:0]               send_id,
  input logic                                 past_valid,
  input logic [   AXI_ID_W-1:0]               past_id,
  input logic                                 retire_valid,
  input logic                                 go,
  input logic                                 start,
  input logic                                 beat_err,
  input logic [   AXI_ID_W-1:0]               beat_id,
  input logic [   AXI_ID_W-1:0]               pick_id,
  input logic [2**AXI_ID_W-1:0]               pick_oh,
  input logic                                 beat_last,
  input logic                                 beat_end,
  input logic [  NUM_LANES-1:0]               form,
  input logic [  NUM_LANES-1:0][AXI_ID_W-1:0] form_id,
  input logic                                 beat_held,
  input logic                                 take,
  input logic                                 r_valid,
  input logic                                 r_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // an id has head state only while it has a burst, and never while its chunk is out
  a_head_owner :
  assert property ((head_valid & ~burst_busy) == '0);
  a_head_taken :
  assert property (send_active |-> !head_valid[send_id] && burst_busy[send_id]);
  a_retire_taken :
  assert property (retire_valid |-> !head_valid[past_id]);
  a_pick_one :
  assert property ($onehot0(pick_oh));
  a_start_head :
  assert property (start |-> head_valid[pick_id]);
  a_chunk_owner :
  assert property (start && !beat_err |-> chunk_busy[pick_id]);
  a_beat_owner :
  assert property (go |-> burst_busy[beat_id]);
  a_last_ends_chunk :
  assert property (go && beat_last |-> beat_end);
  a_one_beat :
  assert property (take |-> !r_valid || r_ready);
  a_one_held :
  assert property (go |-> !beat_held || take);
  a_one_push :
  assert property (form[0] && form[1] |-> form_id[0] != form_id[1]);
  a_past_busy :
  assert property (past_valid |-> burst_busy[past_id]);

endmodule

bind fly_axi_fe_r fly_axi_fe_r_chk u_chk (.*);
