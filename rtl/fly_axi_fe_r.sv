module fly_axi_fe_r
  import fly_pkg::*;
#(
  localparam int PAGE_W = 12,
  localparam int AR_IDX_W = $clog2(AR_ENTRIES),
  localparam int IDS = 2 ** AXI_ID_W,
  localparam int CHUNK_NUM_W = PAGE_W - CHUNK_OFS_W
) (
  input logic clk,
  input logic rst_n,

  // accepted bursts in ar order
  input logic                ar_fire,
  input logic [AR_IDX_W-1:0] ar_idx,
  input logic [AXI_ID_W-1:0] ar_id,
  input logic [  PAGE_W-1:0] ar_low,
  input logic [         2:0] ar_size,
  input logic [  PAGE_W-1:0] ar_wrap_mask,

  // table contents
  input logic [AR_ENTRIES-1:0][CHUNK_NUM_W-1:0] ent_chunk,
  input logic [AR_ENTRIES-1:0][  AXI_LEN_W-1:0] ent_len,
  input logic [AR_ENTRIES-1:0][            2:0] ent_size,
  input logic [AR_ENTRIES-1:0][     PAGE_W-1:0] ent_wrap_mask,
  input logic [AR_ENTRIES-1:0]                  ent_hp,
  input logic [AR_ENTRIES-1:0][            1:0] ent_resp,

  // chunks as the lanes form them
  input logic [NUM_LANES-1:0]               form,
  input logic [NUM_LANES-1:0][AXI_ID_W-1:0] form_id,
  input logic [NUM_LANES-1:0][    CH_W-1:0] form_ch,
  input logic [NUM_LANES-1:0][  SLOT_W-1:0] form_slot,
  input logic [NUM_LANES-1:0]               form_half,

  // reorder buffer
  input  logic [    NUM_CH-1:0][SLOTS-1:0][1:0] half_valid,
  output logic [      CH_W-1:0]                 rd_ch,
  output logic [    SLOT_W-1:0]                 rd_slot,
  output logic                                  rd_half,
  input  logic [AXI_DATA_W-1:0]                 rd_data,

  // r channel
  output logic                  r_valid,
  output logic [  AXI_ID_W-1:0] r_id,
  output logic [AXI_DATA_W-1:0] r_data,
  output logic [           1:0] r_resp,
  output logic                  r_last,
  input  logic                  r_ready,

  // retire events
  output logic                free_valid,
  output logic [AR_IDX_W-1:0] free_idx,
  output logic                done_valid,
  output logic [    CH_W-1:0] done_ch,
  output logic [  SLOT_W-1:0] done_slot
);

  localparam int CS_W = CH_W + SLOT_W;
  localparam int RECS = NUM_CH * SLOTS;
  localparam int SPAN = 2 ** AR_IDX_W;

  // per-id burst list
  logic [        IDS-1:0]                  burst_busy;
  logic [        IDS-1:0][   AR_IDX_W-1:0] burst_head;
  logic [        IDS-1:0][   AR_IDX_W-1:0] burst_tail;
  logic [ AR_ENTRIES-1:0]                  burst_link;
  logic [ AR_ENTRIES-1:0][   AR_IDX_W-1:0] burst_next;
  logic [ AR_ENTRIES-1:0][     PAGE_W-1:0] ent_second;
  logic [ AR_ENTRIES-1:0][     PAGE_W-1:0] ent_third;

  // per-id chunk list over reorder slots
  logic [        IDS-1:0]                  chunk_busy;
  logic [        IDS-1:0][       CS_W-1:0] chunk_head;
  logic [        IDS-1:0]                  chunk_head_half;
  logic [        IDS-1:0][       CS_W-1:0] chunk_tail;
  logic [       RECS-1:0]                  rec_link;
  logic [       RECS-1:0][       CS_W-1:0] rec_next;
  logic [       RECS-1:0]                  rec_half;

  // first beat of the next chunk of each id, with the two beats after it worked out ahead
  // and the beat count already stepped past it
  logic [        IDS-1:0]                  head_valid;
  logic [        IDS-1:0][     PAGE_W-1:0] head_second;
  logic [        IDS-1:0][     PAGE_W-1:0] head_third;
  logic [        IDS-1:0][  AXI_LEN_W-1:0] head_rest;
  logic [        IDS-1:0]                  head_last;
  logic [        IDS-1:0]                  head_end;
  logic [        IDS-1:0][            2:0] head_size;
  logic [        IDS-1:0][     PAGE_W-1:0] head_wrap_mask;
  logic [        IDS-1:0][            1:0] head_resp;
  logic [        IDS-1:0]                  head_hp;

  // chunk being sent
  logic                                    send_active;
  logic [   AR_IDX_W-1:0]                  send_idx;
  logic [   AXI_ID_W-1:0]                  send_id;
  logic [       CS_W-1:0]                  send_cs;
  logic [     PAGE_W-1:0]                  send_cur;
  logic [     PAGE_W-1:0]                  send_nxt;
  logic [  AXI_LEN_W-1:0]                  send_left;
  logic [            2:0]                  send_size;
  logic [     PAGE_W-1:0]                  send_wrap_mask;
  logic [            1:0]                  send_resp;
  logic [   AXI_ID_W-1:0]                  rr_last;

  // the beat of the previous cycle, whose list updates run a cycle late
  logic                                    past_valid;
  logic                                    past_start;
  logic                                    past_err;
  logic                                    past_end;
  logic                                    past_last;
  logic [        IDS-1:0]                  past_oh;
  logic [   AXI_ID_W-1:0]                  past_id;
  logic [   AR_IDX_W-1:0]                  past_idx;
  logic [       CS_W-1:0]                  past_cs;
  logic [CHUNK_NUM_W-1:0]                  past_chunk;
  logic [     PAGE_W-1:0]                  past_mid;
  logic [  AXI_LEN_W-1:0]                  past_left;

  // winner of the chunk arbitration
  logic [        IDS-1:0]                  id_ready;
  logic [        IDS-1:0]                  pick_set;
  logic                                    pick_any;
  logic [        IDS-1:0]                  pick_upper;
  logic [        IDS-1:0]                  pick_from;
  logic [        IDS-1:0]                  pick_oh;
  logic [   AXI_ID_W-1:0]                  pick_id;
  logic [   AR_IDX_W-1:0]                  pick_idx;
  logic [       CS_W-1:0]                  pick_cs;
  logic                                    pick_half;
  logic [            1:0]                  pick_resp;
  logic                                    pick_last;
  logic                                    pick_end;
  logic [     PAGE_W-1:0]                  pick_second;
  logic [     PAGE_W-1:0]                  pick_third;
  logic [  AXI_LEN_W-1:0]                  pick_rest;
  logic [            2:0]                  pick_size;
  logic [     PAGE_W-1:0]                  pick_wrap_mask;

  logic [        IDS-1:0]                  beat_oh;
  logic [   AR_IDX_W-1:0]                  beat_idx;
  logic [   AXI_ID_W-1:0]                  beat_id;
  logic [       CS_W-1:0]                  beat_cs;
  logic                                    beat_half;
  logic [            1:0]                  beat_resp;
  logic                                    beat_err;
  logic                                    beat_last;
  logic                                    beat_end;
  logic                                    beat_ok;

  logic                                    load_ok;
  logic                                    take;
  logic                                    beat_held;
  logic [   AXI_ID_W-1:0]                  held_id;
  logic [       CS_W-1:0]                  held_cs;
  logic                                    held_half;
  logic [            1:0]                  held_resp;
  logic                                    held_last;
  logic                                    held_end;
  logic                                    go;
  logic                                    start;
  logic                                    send_end;
  logic                                    send_last;

  logic [     PAGE_W-1:0]                  wb_second;
  logic [     PAGE_W-1:0]                  wb_third;
  logic                                    wb_last;
  logic                                    wb_end;
  logic [  AXI_LEN_W-1:0]                  wb_left;

  logic                                    pop_burst;
  logic                                    pop_chunk;
  logic                                    retire_valid;
  logic                                    retire_reload;
  logic [   AR_IDX_W-1:0]                  retire_head;
  logic [CHUNK_NUM_W-1:0]                  retire_first;
  logic [     PAGE_W-1:0]                  retire_base;
  logic [  AXI_LEN_W-1:0]                  retire_count;
  logic                                    retire_load;
  logic [     PAGE_W-1:0]                  retire_step;
  logic [     PAGE_W-1:0]                  mid_step;
  logic                                    retire_last;
  logic                                    retire_end;

  logic [     PAGE_W-1:0]                  entry_second;
  logic [     PAGE_W-1:0]                  entry_third;
  logic                                    push_load;
  logic [   AXI_ID_W-1:0]                  push_id;
  logic [   AR_IDX_W-1:0]                  push_idx;
  logic [     PAGE_W-1:0]                  push_third;
  logic                                    push_last;
  logic                                    push_end;

  // indexed reads see the table padded to the index range with zeros
  logic [       SPAN-1:0][CHUNK_NUM_W-1:0] chunk_at;
  logic [       SPAN-1:0][     PAGE_W-1:0] second_at;
  logic [       SPAN-1:0][     PAGE_W-1:0] third_at;
  logic [       SPAN-1:0][  AXI_LEN_W-1:0] len_at;
  logic [       SPAN-1:0][            2:0] size_at;
  logic [       SPAN-1:0][     PAGE_W-1:0] wrap_at;
  logic [       SPAN-1:0][            1:0] resp_at;
  logic [       SPAN-1:0]                  hp_at;
  logic [       SPAN-1:0]                  link_at;
  logic [       SPAN-1:0][   AR_IDX_W-1:0] next_at;

  assign chunk_at  = (SPAN * CHUNK_NUM_W)'(ent_chunk);
  assign second_at = (SPAN * PAGE_W)'(ent_second);
  assign third_at  = (SPAN * PAGE_W)'(ent_third);
  assign len_at    = (SPAN * AXI_LEN_W)'(ent_len);
  assign size_at   = (SPAN * 3)'(ent_size);
  assign wrap_at   = (SPAN * PAGE_W)'(ent_wrap_mask);
  assign resp_at   = (SPAN * 2)'(ent_resp);
  assign hp_at     = SPAN'(ent_hp);
  assign link_at   = SPAN'(burst_link);
  assign next_at   = (SPAN * AR_IDX_W)'(burst_next);

  // ids whose next chunk can start, high priority first, round robin after the last winner
  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      id_ready[i] = head_valid[i] && ((head_resp[i] != 2'b00) || (chunk_busy[i]
          && half_valid[chunk_head[i][CS_W-1:SLOT_W]][chunk_head[i][SLOT_W-1:0]][chunk_head_half[i]]));
    end
    pick_set = (|(id_ready & head_hp)) ? (id_ready & head_hp) : id_ready;
    pick_any = |pick_set;
    pick_upper = pick_set & ~((IDS'(2) << rr_last) - 1'b1);
    pick_from = (|pick_upper) ? pick_upper : pick_set;
    pick_oh = pick_from & (~pick_from + 1'b1);
  end

  // winner state by and-or select, as the pick is one-hot
  always_comb begin
    pick_id = '0;
    pick_idx = '0;
    pick_cs = '0;
    pick_half = 1'b0;
    pick_resp = '0;
    pick_last = 1'b0;
    pick_end = 1'b0;
    pick_second = '0;
    pick_third = '0;
    pick_rest = '0;
    pick_size = '0;
    pick_wrap_mask = '0;
    for (int i = 0; i < IDS; i++) begin
      pick_id |= AXI_ID_W'(i) & {AXI_ID_W{pick_oh[i]}};
      pick_idx |= burst_head[i] & {AR_IDX_W{pick_oh[i]}};
      pick_cs |= chunk_head[i] & {CS_W{pick_oh[i]}};
      pick_half |= chunk_head_half[i] & pick_oh[i];
      pick_resp |= head_resp[i] & {2{pick_oh[i]}};
      pick_last |= head_last[i] & pick_oh[i];
      pick_end |= head_end[i] & pick_oh[i];
      pick_second |= head_second[i] & {PAGE_W{pick_oh[i]}};
      pick_third |= head_third[i] & {PAGE_W{pick_oh[i]}};
      pick_rest |= head_rest[i] & {AXI_LEN_W{pick_oh[i]}};
      pick_size |= head_size[i] & {3{pick_oh[i]}};
      pick_wrap_mask |= head_wrap_mask[i] & {PAGE_W{pick_oh[i]}};
    end
  end

  // next beat, from the open chunk or the start of a new one
  assign send_last = (send_left == '0);
  assign send_end = send_last || (send_nxt[PAGE_W-1:CHUNK_OFS_W] != send_cur[PAGE_W-1:CHUNK_OFS_W]);

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      beat_oh[i] = send_active ? (send_id == AXI_ID_W'(i)) : pick_oh[i];
    end
    if (send_active) begin
      beat_idx  = send_idx;
      beat_id   = send_id;
      beat_cs   = send_cs;
      beat_half = send_cur[CHUNK_OFS_W-1];
      beat_resp = send_resp;
      beat_last = send_last;
      beat_end  = send_end;
    end else begin
      beat_idx  = pick_idx;
      beat_id   = pick_id;
      beat_cs   = pick_cs;
      beat_half = pick_half;
      beat_resp = pick_resp;
      beat_last = pick_last;
      beat_end  = pick_end;
    end
    beat_err = (beat_resp != 2'b00);
    beat_ok = send_active
        ? (beat_err || half_valid[send_cs[CS_W-1:SLOT_W]][send_cs[SLOT_W-1:0]][beat_half])
        : pick_any;
  end

  // the beat is chosen a cycle ahead of the r register, so the buffer read starts from flops
  assign load_ok = !r_valid || r_ready;
  assign take = beat_held && load_ok;
  assign go = (!beat_held || take) && beat_ok;
  assign start = go && !send_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_held <= 1'b0;
    end else if (go) begin
      beat_held <= 1'b1;
    end else if (take) begin
      beat_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      held_id   <= beat_id;
      held_cs   <= beat_cs;
      held_half <= beat_half;
      held_resp <= beat_resp;
      held_last <= beat_last;
      held_end  <= beat_end;
    end
  end

  assign rd_ch = held_cs[CS_W-1:SLOT_W];
  assign rd_slot = held_cs[SLOT_W-1:0];
  assign rd_half = held_half;

  // the slot goes back once its last beat is in the r register
  assign done_valid = take && held_end && (held_resp == 2'b00);
  assign done_ch = held_cs[CS_W-1:SLOT_W];
  assign done_slot = held_cs[SLOT_W-1:0];

  // r register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else if (take) begin
      r_valid <= 1'b1;
    end else if (r_ready) begin
      r_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      r_id   <= held_id;
      r_data <= (held_resp != 2'b00) ? '0 : rd_data;
      r_resp <= held_resp;
      r_last <= held_last;
    end
  end

  // open chunk
  fly_axi_fe_head u_send_head (
    .low      (send_nxt),
    .size     (send_size),
    .wrap_mask(send_wrap_mask),
    .left     (wb_left),
    .second   (wb_second),
    .third    (wb_third),
    .last     (wb_last),
    .chunk_end(wb_end)
  );

  assign wb_left = send_left - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_active <= 1'b0;
      rr_last <= '0;
    end else begin
      if (go) begin
        send_active <= !beat_end;
      end
      if (start) begin
        rr_last <= pick_id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      send_idx <= pick_idx;
      send_id <= pick_id;
      send_cs <= pick_cs;
      send_cur <= pick_second;
      send_nxt <= pick_third;
      send_left <= pick_rest;
      send_size <= pick_size;
      send_wrap_mask <= pick_wrap_mask;
      send_resp <= pick_resp;
    end else if (go) begin
      send_cur  <= send_nxt;
      send_nxt  <= wb_second;
      send_left <= wb_left;
    end
  end

  // the lists and a head that a first beat used up are updated a cycle late, off the pick path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= go;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      past_start <= start;
      past_err <= beat_err;
      past_end <= beat_end;
      past_last <= beat_last;
      past_oh <= beat_oh;
      past_id <= beat_id;
      past_idx <= beat_idx;
      past_cs <= beat_cs;
      past_chunk <= pick_second[PAGE_W-1:CHUNK_OFS_W];
      past_mid <= pick_third;
      past_left <= pick_rest;
    end
  end

  assign pop_burst = past_valid && past_last;
  assign pop_chunk = past_valid && past_start && !past_err;

  assign free_valid = pop_burst;
  assign free_idx = past_idx;

  // a new head: the next burst of the id on a burst end, or the following beat after a chunk
  // that ended on its first beat
  assign retire_valid = past_valid && (past_last || (past_start && past_end));
  assign retire_reload = past_last;
  assign retire_head = next_at[past_idx];
  assign retire_first = retire_reload ? chunk_at[retire_head] : past_chunk;
  assign retire_base = retire_reload ? second_at[retire_head] : past_mid;
  assign retire_count = retire_reload ? len_at[retire_head] : past_left;
  assign retire_load = retire_valid && (!retire_reload || link_at[past_idx]);
  assign retire_step = retire_reload ? third_at[retire_head] : mid_step;

  fly_axi_fe_beat u_mid_step (
    .low      (past_mid),
    .size     (head_size[past_id]),
    .wrap_mask(head_wrap_mask[past_id]),
    .next_low (mid_step)
  );

  assign retire_last = (retire_count == '0);
  assign retire_end  = retire_last || (retire_base[PAGE_W-1:CHUNK_OFS_W] != retire_first);

  // A burst that becomes the head of an idle id loads it a cycle later, from the table. The
  // table keeps its second and third beat, which keeps the beat steps off the retire path.
  fly_axi_fe_beat u_entry_step (
    .low      (ar_low),
    .size     (ar_size),
    .wrap_mask(ar_wrap_mask),
    .next_low (entry_second)
  );

  fly_axi_fe_beat #(
    .STEPS(2)
  ) u_entry_third (
    .low      (ar_low),
    .size     (ar_size),
    .wrap_mask(ar_wrap_mask),
    .next_low (entry_third)
  );

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ent_second[ar_idx] <= entry_second;
      ent_third[ar_idx]  <= entry_third;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_load <= 1'b0;
    end else begin
      push_load <= ar_fire && (!burst_busy[ar_id]
          || (pop_burst && past_oh[ar_id] && !link_at[past_idx]));
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      push_id  <= ar_id;
      push_idx <= ar_idx;
    end
  end

  assign push_third = third_at[push_idx];
  assign push_last = (len_at[push_idx] == '0);
  assign push_end = push_last || (second_at[push_idx][PAGE_W-1:CHUNK_OFS_W] != chunk_at[push_idx]);

  // per-id head state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
    end else begin
      if (start) begin
        head_valid <= head_valid & ~pick_oh;
      end
      if (go && send_active && send_end && !send_last) begin
        head_valid[send_id] <= 1'b1;
      end
      if (retire_load) begin
        head_valid[past_id] <= 1'b1;
      end
      if (push_load) begin
        head_valid[push_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_second <= '0;
      head_third <= '0;
      head_rest <= '0;
      head_last <= '0;
      head_end <= '0;
      head_size <= '0;
      head_wrap_mask <= '0;
      head_resp <= '0;
      head_hp <= '0;
    end else begin
      if (go && send_active && send_end && !send_last) begin
        head_second[send_id] <= wb_second;
        head_third[send_id] <= wb_third;
        head_rest[send_id] <= wb_left - 1'b1;
        head_last[send_id] <= wb_last;
        head_end[send_id] <= wb_end;
      end
      if (retire_load) begin
        head_second[past_id] <= retire_base;
        head_third[past_id] <= retire_step;
        head_rest[past_id] <= retire_count - 1'b1;
        head_last[past_id] <= retire_last;
        head_end[past_id] <= retire_end;
        if (retire_reload) begin
          head_size[past_id] <= size_at[retire_head];
          head_wrap_mask[past_id] <= wrap_at[retire_head];
          head_resp[past_id] <= resp_at[retire_head];
          head_hp[past_id] <= hp_at[retire_head];
        end
      end
      if (push_load) begin
        head_second[push_id] <= second_at[push_idx];
        head_third[push_id] <= push_third;
        head_rest[push_id] <= len_at[push_idx] - 1'b1;
        head_last[push_id] <= push_last;
        head_end[push_id] <= push_end;
        head_size[push_id] <= size_at[push_idx];
        head_wrap_mask[push_id] <= wrap_at[push_idx];
        head_resp[push_id] <= resp_at[push_idx];
        head_hp[push_id] <= hp_at[push_idx];
      end
    end
  end

  // burst lists, where a link written into a burst leaving in this cycle is never read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_busy <= '0;
      burst_head <= '0;
      burst_tail <= '0;
      burst_link <= '0;
      burst_next <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (pop_burst && past_oh[i]) begin
          if (link_at[past_idx]) begin
            burst_head[i] <= next_at[past_idx];
          end else begin
            burst_busy[i] <= 1'b0;
          end
        end
        if (ar_fire && (ar_id == AXI_ID_W'(i))) begin
          if (!burst_busy[i] || (pop_burst && past_oh[i] && !link_at[past_idx])) begin
            burst_head[i] <= ar_idx;
          end
          burst_tail[i] <= ar_idx;
          burst_busy[i] <= 1'b1;
        end
      end
      if (ar_fire && burst_busy[ar_id]) begin
        burst_next[burst_tail[ar_id]] <= ar_idx;
        burst_link[burst_tail[ar_id]] <= 1'b1;
      end
      if (ar_fire) begin
        burst_link[ar_idx] <= 1'b0;
      end
    end
  end

  // chunk lists, which the split order keeps to one lane per id in a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_busy <= '0;
      chunk_head <= '0;
      chunk_head_half <= '0;
      chunk_tail <= '0;
      rec_link <= '0;
      rec_next <= '0;
      rec_half <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (pop_chunk && past_oh[i]) begin
          if (rec_link[past_cs]) begin
            chunk_head[i] <= rec_next[past_cs];
            chunk_head_half[i] <= rec_half[rec_next[past_cs]];
          end else begin
            chunk_busy[i] <= 1'b0;
          end
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (form[l] && (form_id[l] == AXI_ID_W'(i))) begin
            if (!chunk_busy[i] || (pop_chunk && past_oh[i] && !rec_link[past_cs])) begin
              chunk_head[i] <= {form_ch[l], form_slot[l]};
              chunk_head_half[i] <= form_half[l];
            end
            chunk_tail[i] <= {form_ch[l], form_slot[l]};
            chunk_busy[i] <= 1'b1;
          end
        end
      end
      // one tail per lane, as the two lanes never form for one id in a cycle
      for (int l = 0; l < NUM_LANES; l++) begin
        if (form[l] && chunk_busy[form_id[l]]) begin
          rec_next[chunk_tail[form_id[l]]] <= {form_ch[l], form_slot[l]};
          rec_link[chunk_tail[form_id[l]]] <= 1'b1;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (form[l]) begin
          rec_link[{form_ch[l], form_slot[l]}] <= 1'b0;
          rec_half[{form_ch[l], form_slot[l]}] <= form_half[l];
        end
      end
    end
  end

endmodule
