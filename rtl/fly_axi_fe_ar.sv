module fly_axi_fe_ar
  import fly_pkg::*;
#(
  localparam int PAGE_W = 12,
  localparam int AR_IDX_W = $clog2(AR_ENTRIES),
  localparam int IDS = 2 ** AXI_ID_W
) (
  input logic clk,
  input logic rst_n,

  // new read burst
  input  logic                  ar_valid,
  input  logic                  ar_hp,
  input  logic [  AXI_ID_W-1:0] ar_id,
  input  logic [AXI_ADDR_W-1:0] ar_addr,
  input  logic [ AXI_LEN_W-1:0] ar_len,
  input  logic [           2:0] ar_size,
  input  logic [    PAGE_W-1:0] ar_wrap_mask,
  input  logic [           1:0] ar_resp,
  output logic                  ar_ready,
  output logic [  AR_IDX_W-1:0] ar_idx,
  output logic                  ar_split_free,
  output logic                  ar_mark,
  output logic                  hp_unmarked,

  // r stalled in the previous cycle
  input logic r_stall,

  // table contents
  output logic [AR_ENTRIES-1:0][  AXI_ID_W-1:0] ent_id,
  output logic [AR_ENTRIES-1:0][AXI_ADDR_W-1:0] ent_addr,
  output logic [AR_ENTRIES-1:0][ AXI_LEN_W-1:0] ent_len,
  output logic [AR_ENTRIES-1:0][           2:0] ent_size,
  output logic [AR_ENTRIES-1:0][    PAGE_W-1:0] ent_wrap_mask,
  output logic [AR_ENTRIES-1:0]                 ent_hp,
  output logic [AR_ENTRIES-1:0][           1:0] ent_resp,
  output logic [AR_ENTRIES-1:0]                 ent_split_ok,
  output logic [AR_ENTRIES-1:0]                 ent_keep,

  // splitter lanes
  output logic [NUM_LANES-1:0]                 cand_valid,
  output logic [NUM_LANES-1:0][  AR_IDX_W-1:0] cand_idx,
  output logic [NUM_LANES-1:0][AR_ENTRIES-1:0] cand_pick,
  input  logic [NUM_LANES-1:0]                 take,
  input  logic [NUM_LANES-1:0]                 take_new,
  input  logic [NUM_LANES-1:0]                 done,
  input  logic [NUM_LANES-1:0][  AR_IDX_W-1:0] done_idx,

  // entry retired by the read return
  input logic                free_valid,
  input logic [AR_IDX_W-1:0] free_idx
);

  localparam int CNT_W = $clog2(AR_ENTRIES + 1);
  localparam int SPAN = 2 ** AR_IDX_W;
  localparam int LANE_BE = 0;
  localparam int LANE_HP = 1;

  logic [AR_ENTRIES-1:0]                 ent_valid;
  logic [AR_ENTRIES-1:0]                 ent_taken;
  logic [AR_ENTRIES-1:0]                 ent_link;
  logic [AR_ENTRIES-1:0][  AR_IDX_W-1:0] ent_next;
  logic [AR_ENTRIES-1:0][AR_ENTRIES-1:0] older;
  logic [     CNT_W-1:0]                 used;
  logic [     CNT_W-1:0]                 used_next;
  logic                                  be_room;
  logic                                  alloc_valid;
  logic [  AR_IDX_W-1:0]                 alloc_idx;
  logic [AR_ENTRIES-1:0]                 in_use;
  logic [  AR_IDX_W-1:0]                 idle_idx;
  logic [  AR_IDX_W-1:0]                 after_idx;

  logic [       IDS-1:0]                 split_busy;
  logic [       IDS-1:0][  AR_IDX_W-1:0] split_tail;

  logic                                  fire;
  logic                                  new_dram;
  logic [ NUM_LANES-1:0]                 new_done;
  logic                                  append;
  logic                                  tail_done;
  logic [ NUM_LANES-1:0]                 old_done;
  logic [ NUM_LANES-1:0][  AXI_ID_W-1:0] done_id;

  logic [AR_ENTRIES-1:0]                 ent_mark;
  logic [AR_ENTRIES-1:0]                 ent_stalled;
  logic [AR_ENTRIES-1:0]                 free_hot;
  logic [AR_ENTRIES-1:0]                 unmarked;
  logic [       IDS-1:0]                 id_unmarked;

  logic [      SPAN-1:0][  AXI_ID_W-1:0] id_at;
  logic [      SPAN-1:0]                 link_at;
  logic [      SPAN-1:0][  AR_IDX_W-1:0] next_at;

  logic [AR_ENTRIES-1:0]                 ent_dram;
  logic [ NUM_LANES-1:0][AR_ENTRIES-1:0] cand;

  // admission, best effort up to AR_DEPTH entries and high priority into any free one
  assign ar_ready = alloc_valid && (ar_hp || be_room);
  assign fire = ar_valid && ar_ready;
  assign ar_idx = alloc_idx;

  // the next free entry is worked out a cycle ahead, with and without this cycle's
  // allocation, and an entry freed meanwhile waits one cycle more
  always_comb begin
    in_use = ent_valid;
    in_use[alloc_idx] = 1'b1;
    idle_idx = '0;
    after_idx = '0;
    for (int e = AR_ENTRIES - 1; e >= 0; e--) begin
      if (!ent_valid[e]) begin
        idle_idx = AR_IDX_W'(e);
      end
      if (!in_use[e]) begin
        after_idx = AR_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_valid <= 1'b1;
      alloc_idx   <= '0;
    end else begin
      alloc_valid <= fire ? !(&in_use) : !(&ent_valid);
      alloc_idx   <= fire ? after_idx : idle_idx;
    end
  end

  assign used_next = used + CNT_W'(fire) - CNT_W'(free_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      be_room <= 1'b1;
    end else begin
      be_room <= (used_next < CNT_W'(AR_DEPTH));
    end
  end

  // indexed reads see the table padded to the index range with zeros
  assign id_at = (SPAN * AXI_ID_W)'(ent_id);
  assign link_at = SPAN'(ent_link);
  assign next_at = (SPAN * AR_IDX_W)'(ent_next);

  // per-id split order
  assign ar_split_free = !split_busy[ar_id];
  assign new_dram = (ar_resp == 2'b00);

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      new_done[l] = done[l] && fire && (done_idx[l] == ar_idx);
      old_done[l] = done[l] && !new_done[l];
      done_id[l]  = id_at[done_idx[l]];
    end
  end

  assign append = fire && new_dram && !(|new_done);
  assign tail_done = split_busy[ar_id]
      && ((old_done[0] && (done_idx[0] == split_tail[ar_id]))
      || (old_done[1] && (done_idx[1] == split_tail[ar_id])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_busy <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (old_done[l] && !link_at[done_idx[l]]) begin
          split_busy[done_id[l]] <= 1'b0;
        end
      end
      if (append) begin
        split_busy[ar_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_tail <= '0;
    end else if (append) begin
      split_tail[ar_id] <= ar_idx;
    end
  end

  // burst marks
  // A high-priority read that could wait for a read without marks, by its id's order on r or
  // for reorder slots that an older high-priority read holds, gets none, as they could hold what
  // it waits for. The summaries are registered from the table's next state, which keeps the
  // id compare off the AR decision.
  assign ar_mark  = ar_hp && !id_unmarked[ar_id] && !hp_unmarked;
  assign ent_keep = ent_mark & ~ent_stalled;

  always_comb begin
    free_hot = '0;
    free_hot[free_idx] = free_valid;
  end

  assign unmarked = ent_valid & ~free_hot & ~ent_mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_unmarked <= '0;
      hp_unmarked <= 1'b0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        logic hit;
        hit = 1'b0;
        for (int e = 0; e < AR_ENTRIES; e++) begin
          hit |= unmarked[e] && (ent_id[e] == AXI_ID_W'(i));
        end
        id_unmarked[i] <= hit || (fire && (ar_id == AXI_ID_W'(i)) && !ar_mark);
      end
      hp_unmarked <= |(unmarked & ent_hp) || (fire && ar_hp && !ar_mark);
    end
  end

  // entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid <= '0;
      ent_taken <= '0;
      ent_link <= '0;
      ent_split_ok <= '0;
      used <= '0;
    end else begin
      used <= used_next;

      if (free_valid) begin
        ent_valid[free_idx] <= 1'b0;
      end

      // the one-hot pick marks the taken entry without an encode and decode on the way
      ent_taken <= ent_taken | (cand_pick[LANE_BE] & {AR_ENTRIES{take[LANE_BE]}})
          | (cand_pick[LANE_HP] & {AR_ENTRIES{take[LANE_HP]}});

      for (int l = 0; l < NUM_LANES; l++) begin
        if (old_done[l] && link_at[done_idx[l]]) begin
          ent_split_ok[next_at[done_idx[l]]] <= 1'b1;
        end
      end

      if (append && split_busy[ar_id] && !tail_done) begin
        ent_link[split_tail[ar_id]] <= 1'b1;
      end

      if (fire) begin
        ent_valid[ar_idx] <= 1'b1;
        ent_taken[ar_idx] <= |take_new;
        ent_link[ar_idx] <= 1'b0;
        ent_split_ok[ar_idx] <= append && (!split_busy[ar_id] || tail_done);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_next <= '0;
    end else if (append && split_busy[ar_id] && !tail_done) begin
      ent_next[split_tail[ar_id]] <= ar_idx;
    end
  end

  // The mark flags are read only for valid entries and are set at allocation, so they take no
  // reset, which keeps the late reset input's fanout as it was.
  always_ff @(posedge clk) begin
    ent_stalled <= ent_stalled | {AR_ENTRIES{r_stall}};
    if (fire) begin
      ent_mark[ar_idx]    <= ar_mark;
      ent_stalled[ar_idx] <= 1'b0;
    end
  end

  // payload
  always_ff @(posedge clk) begin
    if (fire) begin
      ent_id[ar_idx] <= ar_id;
      ent_addr[ar_idx] <= ar_addr;
      ent_len[ar_idx] <= ar_len;
      ent_size[ar_idx] <= ar_size;
      ent_wrap_mask[ar_idx] <= ar_wrap_mask;
      ent_hp[ar_idx] <= ar_hp;
      ent_resp[ar_idx] <= ar_resp;
    end
  end

  // age matrix, older[e][j] set when j arrived before e
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (fire) begin
      for (int e = 0; e < AR_ENTRIES; e++) begin
        older[e][ar_idx] <= 1'b0;
      end
      older[ar_idx] <= ent_valid;
    end
  end

  // oldest waiting burst per lane
  always_comb begin
    for (int e = 0; e < AR_ENTRIES; e++) begin
      ent_dram[e] = (ent_resp[e] == 2'b00);
      cand[LANE_BE][e] = ent_valid[e] && !ent_taken[e] && ent_dram[e] && !ent_hp[e];
      cand[LANE_HP][e] = ent_valid[e] && !ent_taken[e] && ent_dram[e] && ent_hp[e]
          && ent_split_ok[e];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      cand_valid[l] = |cand[l];
      cand_idx[l]   = '0;
      for (int e = 0; e < AR_ENTRIES; e++) begin
        cand_pick[l][e] = cand[l][e] && !(|(cand[l] & older[e]));
        if (cand_pick[l][e]) begin
          cand_idx[l] = AR_IDX_W'(e);
        end
      end
    end
  end

endmodule
