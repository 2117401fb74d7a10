module fly_axi_fe_ar_chk
  import fly_pkg::*;
(
  input logic                                                    clk,
  input logic                                                    rst_n,
  input logic                                                    fire,
  input logic [  $clog2(AR_ENTRIES)-1:0]                         ar_idx,
  input logic [          AR_ENTRIES-1:0]                         ent_valid,
  input logic [          AR_ENTRIES-1:0]                         ent_taken,
  input logic [          AR_ENTRIES-1:0]                         ent_hp,
  input logic [          AR_ENTRIES-1:0]                         ent_split_ok,
  input logic [          AR_ENTRIES-1:0]                         ent_mark,
  input logic [          AR_ENTRIES-1:0][            AXI_ID_W-1:0] ent_id,
  input logic [          AR_ENTRIES-1:0][          AR_ENTRIES-1:0] older,
  input logic [      2**AXI_ID_W-1:0]                            id_unmarked,
  input logic                                                    hp_unmarked,
  input logic [$clog2(AR_ENTRIES+1)-1:0]                         used,
  input logic [           NUM_LANES-1:0]                         cand_valid,
  input logic [           NUM_LANES-1:0][$clog2(AR_ENTRIES)-1:0] cand_idx,
  input logic [           NUM_LANES-1:0]                         take,
  input logic [           NUM_LANES-1:0]                         old_done,
  input logic [           NUM_LANES-1:0][$clog2(AR_ENTRIES)-1:0] done_idx,
  input logic                                                    free_valid,
  input logic [  $clog2(AR_ENTRIES)-1:0]                         free_idx
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_used :
  assert property (used == $countones(ent_valid));
  a_be_limit :
  assert property ($countones(ent_valid & ~ent_hp) <= AR_DEPTH);
  a_alloc_free :
  assert property (fire |-> !ent_valid[ar_idx]);
  a_retire_valid :
  assert property (free_valid |-> ent_valid[free_idx] && !(fire && ar_idx == free_idx));

  // a read with marks has no older read without them of its id or of the high-priority class
  logic [AR_ENTRIES-1:0] mark_ok;
  logic [2**AXI_ID_W-1:0] id_unmarked_ref;

  always_comb begin
    id_unmarked_ref = '0;
    for (int e = 0; e < AR_ENTRIES; e++) begin
      mark_ok[e] = !ent_mark[e] || ent_hp[e];
      for (int j = 0; j < AR_ENTRIES; j++) begin
        if (ent_mark[e] && older[e][j] && ent_valid[j] && !ent_mark[j]
            && (ent_hp[j] || (ent_id[j] == ent_id[e]))) begin
          mark_ok[e] = 1'b0;
        end
      end
      if (ent_valid[e] && !ent_mark[e]) begin
        id_unmarked_ref[ent_id[e]] = 1'b1;
      end
    end
  end

  a_mark_rule :
  assert property ((ent_valid & ~mark_ok) == '0);
  a_unmarked_ids :
  assert property (id_unmarked == id_unmarked_ref);
  a_unmarked_hp :
  assert property (hp_unmarked == |(ent_valid & ~ent_mark & ent_hp));

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_take :
    assert property (take[l] |-> cand_valid[l] && ent_valid[cand_idx[l]]
        && !ent_taken[cand_idx[l]]);
    a_done :
    assert property (old_done[l] |-> ent_valid[done_idx[l]] && ent_taken[done_idx[l]]
        && ent_split_ok[done_idx[l]]);
  end

endmodule

bind fly_axi_fe_ar fly_axi_fe_ar_chk u_chk (.*);
