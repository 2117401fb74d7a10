module fly_axi_fe_wr_chk
  import fly_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic [        AW_DEPTH-1:0] ent_valid,
  input logic [        AW_DEPTH-1:0] ent_done,
  input logic [$clog2(AW_DEPTH)-1:0] aw_tail,
  input logic [$clog2(AW_DEPTH)-1:0] w_ptr,
  input logic [$clog2(AW_DEPTH)-1:0] b_ptr,
  input logic                        burst_active,
  input logic                        aw_fire,
  input logic                        w_fire,
  input logic                        step_last,
  input logic                        b_valid,
  input logic                        b_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // entries from the b head to the tail are live, in order
  a_live_span :
  assert property (ent_valid == '0 || ent_valid[b_ptr]);
  a_done_live :
  assert property ((ent_done & ~ent_valid) == '0);
  a_full_tail :
  assert property (ent_valid[aw_tail] |-> aw_tail == b_ptr);
  a_w_burst :
  assert property (burst_active |-> ent_valid[w_ptr] && !ent_done[w_ptr]);
  a_w_idle :
  assert property (!burst_active |-> w_ptr == aw_tail);
  a_b_head :
  assert property (b_valid |-> ent_done[b_ptr]);
  a_last_once :
  assert property (w_fire && step_last |-> !ent_done[w_ptr]);
  a_no_clash :
  assert property (aw_fire |-> !ent_valid[aw_tail]);
  a_b_drain :
  assert property (b_valid && b_ready |-> ent_valid[b_ptr]);

endmodule

bind fly_axi_fe_wr fly_axi_fe_wr_chk u_chk (.*);
