module fly_cmd_queue
  import fly_pkg::*;
#(
  parameter int CH = 0
) (
  input logic               clk,
  input logic               rst_n,
        fly_cfg_if.unit     cfg,
        fly_chunk_if.queue  chunk [NUM_PORTS],
        fly_grant_if.queue  grant,
        fly_wbuf_if.queue   wbuf,
        fly_qs_if.queue     qs,
        fly_status_if.queue status
);

  localparam int AGE_W = 10;
  localparam int LANE_BE = 0;
  localparam int LANE_HP = 1;
  localparam int RDQ_BE_LIMIT = RDQ_DEPTH - RDQ_HP_RSV;
  localparam int HALF_STRB_W = CHUNK_STRB_W / 2;

  // port requests
  logic [NUM_PORTS-1:0][NUM_LANES-1:0] rd_req;
  rd_chunk_t [NUM_PORTS-1:0][NUM_LANES-1:0] rd_cand;
  logic [NUM_PORTS-1:0] hp_last;
  logic [NUM_PORTS-1:0] hp_hold;
  logic [NUM_PORTS-1:0] wr_ask;
  logic [NUM_PORTS-1:0] wr_req;
  wr_beat_t [NUM_PORTS-1:0] beat;

  // read entries
  logic [RDQ_DEPTH-1:0] rd_valid;
  dram_addr_t [RDQ_DEPTH-1:0] rd_addr;
  logic [RDQ_DEPTH-1:0] rd_fwd;
  logic [WRQ_DEPTH-1:0] rd_fwd_users;
  logic [WRQ_DEPTH-1:0] rd_hp_waiters;
  logic [RDQ_IDX_W:0] rd_used;
  logic [RDQ_IDX_W:0] rd_be_used;

  // write entries
  logic [WRQ_DEPTH-1:0] wr_busy;
  logic [WRQ_DEPTH-1:0] wr_live;
  logic [WRQ_DEPTH-1:0] wr_latest;
  logic [WRQ_DEPTH-1:0] wr_full;
  dram_addr_t [WRQ_DEPTH-1:0] wr_addr;
  logic [RDQ_DEPTH-1:0] wr_hp_waiters;
  logic [WRQ_IDX_W:0] wr_busy_count;

  // issue events
  logic [RDQ_DEPTH-1:0] rd_issue_hot;
  logic [WRQ_DEPTH-1:0] wr_issue_hot;

  // age stamps
  logic [AGE_W-1:0] now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_comb begin
    rd_issue_hot = '0;
    wr_issue_hot = '0;
    if (qs.rd_issue) begin
      rd_issue_hot[qs.rd_issue_idx] = 1'b1;
    end
    if (qs.wr_issue) begin
      wr_issue_hot[qs.wr_issue_idx] = 1'b1;
    end
  end

  // requests leave the reset out, which keeps the late reset input off the arbitration
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign rd_cand[p] = chunk[p].rd_chunk;
    assign beat[p]    = chunk[p].wr_beat;
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      assign rd_req[p][l] = chunk[p].rd_valid[l] && (chunk[p].rd_chunk[l].ch == CH_W'(CH));
    end
    assign hp_last[p] = chunk[p].rd_valid[LANE_HP] && chunk[p].rd_chunk[LANE_HP].last;
    assign hp_hold[p] = chunk[p].rd_hold;
    assign wr_ask[p] = chunk[p].wr_valid && (chunk[p].wr_beat.ch == CH_W'(CH));
    assign wr_req[p] = wr_ask[p] && (!chunk[p].wr_beat.first || !(&wr_busy));
  end

  // read insert arbitration
  logic rd_room_hp;
  logic rd_room_be;
  logic [NUM_PORTS-1:0] rd_req_hp;
  logic [NUM_PORTS-1:0] rd_req_be;
  logic [NUM_PORTS-1:0] rd_gnt_hp;
  logic [NUM_PORTS-1:0] rd_gnt_be;
  logic rd_pick_hp;
  logic rd_go;
  logic [NUM_PORTS-1:0][NUM_LANES-1:0] rd_gnt;

  assign rd_room_hp = rd_used < (RDQ_IDX_W + 1)'(RDQ_DEPTH);
  assign rd_room_be = rd_room_hp && (rd_be_used < (RDQ_IDX_W + 1)'(RDQ_BE_LIMIT));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd_req
    assign rd_req_hp[p] = rd_req[p][LANE_HP] && rd_room_hp;
    assign rd_req_be[p] = rd_req[p][LANE_BE] && rd_room_be;
  end

  assign rd_pick_hp = |rd_req_hp;
  assign rd_go      = |rd_req_hp || |rd_req_be;

  fly_cmd_queue_rr #(
    .N(NUM_PORTS)
  ) u_rr_hp (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (rd_req_hp),
    .take (1'b1),
    .grant(rd_gnt_hp)
  );

  fly_cmd_queue_rr #(
    .N(NUM_PORTS)
  ) u_rr_be (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (rd_req_be),
    .take (!rd_pick_hp),
    .grant(rd_gnt_be)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd_gnt
    assign rd_gnt[p][LANE_HP] = rd_gnt_hp[p];
    assign rd_gnt[p][LANE_BE] = rd_gnt_be[p] && !rd_pick_hp;
  end

  // a grant in reset changes only state that the reset clears, and the front ends see none
  assign grant.rd_grant = rd_gnt & {(NUM_PORTS * NUM_LANES){rst_n}};

  // granted chunk
  logic [PORT_W-1:0] ins_port;
  dram_addr_t ins_addr;
  logic [SLOT_W-1:0] ins_slot;
  logic [RDQ_IDX_W-1:0] ins_idx;

  always_comb begin
    ins_port = '0;
    ins_addr = '0;
    ins_slot = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (rd_gnt[p][l]) begin
          ins_port = ins_port | PORT_W'(p);
          ins_addr = ins_addr | rd_cand[p][l].addr;
          ins_slot = ins_slot | rd_cand[p][l].slot;
        end
      end
    end
  end

  // banks of high-priority bursts
  // A long burst enters in groups as its reorder slots free, so between groups none of
  // its entries may be queued. Each port marks the banks its burst has entered here until
  // the burst's last chunk enters a queue, which keeps the scheduler's holds on the row.
  // The front end lowers the hold for a burst that may wait on what the marks hold, and
  // the marks go at once.
  logic [NUM_PORTS-1:0][NUM_RANKS-1:0][NUM_BANKS-1:0] hp_keep_q;
  logic [NUM_PORTS-1:0] hp_keep_end;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_keep
    assign hp_keep_end[p] = hp_last[p] && (rd_gnt[p][LANE_HP] || (rd_cand[p][LANE_HP].ch != CH_W'(CH)));

    always_ff @(posedge clk) begin
      if (!rst_n || hp_keep_end[p] || !hp_hold[p]) begin
        hp_keep_q[p] <= '0;
      end else if (rd_gnt[p][LANE_HP]) begin
        hp_keep_q[p][rd_cand[p][LANE_HP].addr.rank][rd_cand[p][LANE_HP].addr.bank] <= 1'b1;
      end
    end
  end

  always_comb begin
    qs.rd_hp_keep = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      qs.rd_hp_keep = qs.rd_hp_keep | hp_keep_q[p];
    end
  end

  // lowest free read entry
  always_comb begin
    ins_idx = '0;
    for (int i = RDQ_DEPTH - 1; i >= 0; i--) begin
      if (!rd_valid[i]) begin
        ins_idx = RDQ_IDX_W'(i);
      end
    end
  end

  // w beat arbitration
  logic [NUM_PORTS-1:0] wr_gnt;
  logic wr_go;
  dram_addr_t wr_sel_addr;
  logic wr_sel_half;
  logic wr_sel_first;
  logic wr_sel_last;
  logic [AXI_DATA_W-1:0] wr_sel_data;
  logic [AXI_STRB_W-1:0] wr_sel_strb;
  logic [WRQ_IDX_W-1:0] wr_alloc_idx;
  logic [WRQ_IDX_W-1:0] wr_beat_idx;
  logic [CHUNK_STRB_W-1:0] wr_strb_placed;
  logic [CHUNK_STRB_W-1:0] wr_strb_sum;
  logic [WRQ_DEPTH-1:0] wr_enter_hot;
  logic wr_enter;

  // per-port open entry and its strobes so far
  logic [NUM_PORTS-1:0][WRQ_IDX_W-1:0] open_idx_q;
  logic [NUM_PORTS-1:0][CHUNK_STRB_W-1:0] open_strb_q;
  logic [WRQ_IDX_W-1:0] wr_open_idx;
  logic [CHUNK_STRB_W-1:0] wr_open_strb;

  fly_cmd_queue_rr #(
    .N(NUM_PORTS)
  ) u_rr_wr (
    .clk  (clk),
    .rst_n(rst_n),
    .req  (wr_req),
    .take (1'b1),
    .grant(wr_gnt)
  );

  assign grant.wr_grant = wr_gnt & {NUM_PORTS{rst_n}};
  assign wr_go          = |wr_req;
  assign wr_enter       = wr_go && wr_sel_last;

  // granted beat
  always_comb begin
    wr_sel_addr  = '0;
    wr_sel_half  = 1'b0;
    wr_sel_first = 1'b0;
    wr_sel_last  = 1'b0;
    wr_sel_data  = '0;
    wr_sel_strb  = '0;
    wr_open_idx  = '0;
    wr_open_strb = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_gnt[p]) begin
        wr_sel_addr  = wr_sel_addr | beat[p].addr;
        wr_sel_half  = wr_sel_half | beat[p].half;
        wr_sel_first = wr_sel_first | beat[p].first;
        wr_sel_last  = wr_sel_last | beat[p].last;
        wr_sel_data  = wr_sel_data | beat[p].data;
        wr_sel_strb  = wr_sel_strb | beat[p].strb;
        wr_open_idx  = wr_open_idx | open_idx_q[p];
        wr_open_strb = wr_open_strb | open_strb_q[p];
      end
    end
  end

  always_comb begin
    wr_alloc_idx = '0;
    for (int k = WRQ_DEPTH - 1; k >= 0; k--) begin
      if (!wr_busy[k]) begin
        wr_alloc_idx = WRQ_IDX_W'(k);
      end
    end
  end

  assign wr_beat_idx = wr_sel_first ? wr_alloc_idx : wr_open_idx;
  assign wr_strb_placed = wr_sel_half ? {wr_sel_strb, HALF_STRB_W'(0)}
                                      : {HALF_STRB_W'(0), wr_sel_strb};
  assign wr_strb_sum = wr_strb_placed | (wr_sel_first ? '0 : wr_open_strb);

  always_comb begin
    wr_enter_hot = '0;
    wr_enter_hot[wr_beat_idx] = wr_enter;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wr_gnt[p]) begin
        open_idx_q[p]  <= wr_beat_idx;
        open_strb_q[p] <= wr_strb_sum;
      end
    end
  end

  // beat into the write buffer
  assign wbuf.wr_valid = wr_go;
  assign wbuf.wr_idx   = wr_beat_idx;
  assign wbuf.wr_half  = wr_sel_half;
  assign wbuf.wr_first = wr_sel_first;
  assign wbuf.wr_data  = wr_sel_data;
  assign wbuf.wr_strb  = wr_sel_strb;

  // raw check of every read candidate, in parallel with arbitration
  logic [NUM_PORTS-1:0][NUM_LANES-1:0][WRQ_DEPTH-1:0] cand_fwd;
  logic [NUM_PORTS-1:0][NUM_LANES-1:0][WRQ_DEPTH-1:0] cand_dep;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cand_port
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_cand_lane
      logic [WRQ_DEPTH-1:0] queued_hit;
      logic [NUM_PORTS-1:0] beat_hit;
      logic entering_hit;
      logic [WRQ_DEPTH-1:0] target;
      logic target_full;

      for (genvar k = 0; k < WRQ_DEPTH; k++) begin : g_wr
        assign queued_hit[k] = wr_latest[k] && (rd_cand[p][l].addr == wr_addr[k]);
      end
      for (genvar q = 0; q < NUM_PORTS; q++) begin : g_beat
        assign beat_hit[q] = rd_cand[p][l].addr == beat[q].addr;
      end

      // a write entering at the same edge is ordered first
      assign entering_hit   = wr_enter && |(beat_hit & wr_gnt);
      assign target         = entering_hit ? wr_enter_hot : queued_hit;
      assign target_full    = entering_hit ? &wr_strb_sum : |(queued_hit & wr_full);

      assign cand_fwd[p][l] = target & {WRQ_DEPTH{target_full}};
      assign cand_dep[p][l] = target & {WRQ_DEPTH{!target_full}};
    end
  end

  logic [WRQ_DEPTH-1:0] ins_fwd;
  logic [WRQ_DEPTH-1:0] ins_dep;

  always_comb begin
    ins_fwd = '0;
    ins_dep = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (rd_gnt[p][l]) begin
          ins_fwd = ins_fwd | cand_fwd[p][l];
          ins_dep = ins_dep | cand_dep[p][l];
        end
      end
    end
  end

  // war and waw check of the entering write
  logic [RDQ_DEPTH-1:0] enter_dep_rd;
  logic [WRQ_DEPTH-1:0] enter_match_wr;

  for (genvar i = 0; i < RDQ_DEPTH; i++) begin : g_war
    assign enter_dep_rd[i] = wr_enter && rd_valid[i] && !rd_fwd[i] && (rd_addr[i] == wr_sel_addr);
  end

  for (genvar k = 0; k < WRQ_DEPTH; k++) begin : g_waw
    assign enter_match_wr[k] = wr_enter && wr_live[k] && (wr_addr[k] == wr_sel_addr);
  end

  fly_cmd_queue_rd #(
    .AGE_W(AGE_W)
  ) u_rd (
    .clk         (clk),
    .rst_n       (rst_n),
    .now         (now_q),
    .age_cap     (cfg.cfg.age_cap),
    .ins_valid   (rd_go),
    .ins_idx     (ins_idx),
    .ins_addr    (ins_addr),
    .ins_port    (ins_port),
    .ins_slot    (ins_slot),
    .ins_hp      (rd_pick_hp),
    .ins_dep     (ins_dep),
    .ins_fwd     (ins_fwd),
    .rd_issue    (qs.rd_issue),
    .rd_issue_idx(qs.rd_issue_idx),
    .rd_issue_hot(rd_issue_hot),
    .wr_issue_hot(wr_issue_hot),
    .promote     (wr_hp_waiters),
    .valid       (rd_valid),
    .addr        (rd_addr),
    .fwd         (rd_fwd),
    .entry       (qs.rd_entry),
    .older       (qs.rd_older),
    .fwd_users   (rd_fwd_users),
    .hp_waiters  (rd_hp_waiters),
    .used_count  (rd_used),
    .be_count    (rd_be_used)
  );

  fly_cmd_queue_wr #(
    .AGE_W(AGE_W)
  ) u_wr (
    .clk            (clk),
    .rst_n          (rst_n),
    .now            (now_q),
    .age_cap        (cfg.cfg.age_cap),
    .alloc_valid    (wr_go && wr_sel_first),
    .alloc_idx      (wr_alloc_idx),
    .enter_valid    (wr_enter),
    .enter_idx      (wr_beat_idx),
    .enter_addr     (wr_sel_addr),
    .enter_full     (&wr_strb_sum),
    .enter_dep_rd   (enter_dep_rd),
    .enter_dep_wr   (enter_match_wr & wr_latest),
    .enter_supersede(enter_match_wr),
    .wr_issue       (qs.wr_issue),
    .rd_issue_hot   (rd_issue_hot),
    .wr_issue_hot   (wr_issue_hot),
    .pending        (wbuf.pending),
    .strb_full      (wbuf.strb_full),
    .fwd_users      (rd_fwd_users),
    .promote        (rd_hp_waiters),
    .busy           (wr_busy),
    .live           (wr_live),
    .latest         (wr_latest),
    .full           (wr_full),
    .addr           (wr_addr),
    .entry          (qs.wr_entry),
    .older          (qs.wr_older),
    .hp_waiters     (wr_hp_waiters),
    .live_count     (qs.wr_count),
    .busy_count     (wr_busy_count)
  );

  assign qs.rd_valid = rd_valid;
  assign qs.wr_valid = wr_live;

  assign status.rdq_count = rd_used;
  assign status.wrq_count = wr_busy_count;

endmodule
