module fly_axi_fe
  import fly_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic           [  AXI_ID_W-1:0] s_axi_awid,
  input  logic           [AXI_ADDR_W-1:0] s_axi_awaddr,
  input  logic           [ AXI_LEN_W-1:0] s_axi_awlen,
  input  logic           [           2:0] s_axi_awsize,
  input  logic           [           1:0] s_axi_awburst,
  input  logic                            s_axi_awlock,
  input  logic           [           3:0] s_axi_awcache,
  input  logic           [           2:0] s_axi_awprot,
  input  logic           [           3:0] s_axi_awqos,
  input  logic                            s_axi_awvalid,
  output logic                            s_axi_awready,
  input  logic           [AXI_DATA_W-1:0] s_axi_wdata,
  input  logic           [AXI_STRB_W-1:0] s_axi_wstrb,
  input  logic                            s_axi_wlast,
  input  logic                            s_axi_wvalid,
  output logic                            s_axi_wready,
  output logic           [  AXI_ID_W-1:0] s_axi_bid,
  output logic           [           1:0] s_axi_bresp,
  output logic                            s_axi_bvalid,
  input  logic                            s_axi_bready,
  input  logic           [  AXI_ID_W-1:0] s_axi_arid,
  input  logic           [AXI_ADDR_W-1:0] s_axi_araddr,
  input  logic           [ AXI_LEN_W-1:0] s_axi_arlen,
  input  logic           [           2:0] s_axi_arsize,
  input  logic           [           1:0] s_axi_arburst,
  input  logic                            s_axi_arlock,
  input  logic           [           3:0] s_axi_arcache,
  input  logic           [           2:0] s_axi_arprot,
  input  logic           [           3:0] s_axi_arqos,
  input  logic                            s_axi_arvalid,
  output logic                            s_axi_arready,
  output logic           [  AXI_ID_W-1:0] s_axi_rid,
  output logic           [AXI_DATA_W-1:0] s_axi_rdata,
  output logic           [           1:0] s_axi_rresp,
  output logic                            s_axi_rlast,
  output logic                            s_axi_rvalid,
  input  logic                            s_axi_rready,
         fly_cfg_if.unit                  cfg,
         fly_chunk_if.fe                  chunk,
         fly_grant_if.fe                  grant        [NUM_CH],
         fly_rret_if.fe                   rret
);

  localparam int PAGE_W = 12;
  localparam int AR_IDX_W = $clog2(AR_ENTRIES);

  // grants for this port
  logic [   NUM_CH-1:0][NUM_LANES-1:0] rd_grant;
  logic [NUM_LANES-1:0][   NUM_CH-1:0] lane_grant;
  logic [   NUM_CH-1:0]                wr_grant;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_grant
    assign rd_grant[c] = grant[c].rd_grant[PORT];
    assign wr_grant[c] = grant[c].wr_grant[PORT];
    for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
      assign lane_grant[l][c] = rd_grant[c][l];
    end
  end

  // read side
  logic                                                      ar_hp;
  logic                                                      ar_out_of_range;
  logic [    PAGE_W-1:0]                                     ar_wrap_mask;
  logic [           1:0]                                     ar_resp;
  logic                                                      ar_ready;
  logic                                                      ar_fire;
  logic [  AR_IDX_W-1:0]                                     ar_idx;
  logic                                                      ar_split_free;
  logic                                                      ar_mark;
  logic                                                      hp_unmarked;
  logic                                                      r_stall;

  logic [AR_ENTRIES-1:0][          AXI_ID_W-1:0]             ent_id;
  logic [AR_ENTRIES-1:0][        AXI_ADDR_W-1:0]             ent_addr;
  logic [AR_ENTRIES-1:0][PAGE_W-CHUNK_OFS_W-1:0]             ent_chunk;
  logic [AR_ENTRIES-1:0][         AXI_LEN_W-1:0]             ent_len;
  logic [AR_ENTRIES-1:0][                   2:0]             ent_size;
  logic [AR_ENTRIES-1:0][            PAGE_W-1:0]             ent_wrap_mask;
  logic [AR_ENTRIES-1:0]                                     ent_hp;
  logic [AR_ENTRIES-1:0][                   1:0]             ent_resp;
  logic [AR_ENTRIES-1:0]                                     ent_split_ok;
  logic [AR_ENTRIES-1:0]                                     ent_keep;
  logic [ NUM_LANES-1:0]                                     lane_hold;

  logic [ NUM_LANES-1:0]                                     cand_valid;
  logic [ NUM_LANES-1:0][          AR_IDX_W-1:0]             cand_idx;
  logic [ NUM_LANES-1:0][        AR_ENTRIES-1:0]             cand_pick;
  logic [ NUM_LANES-1:0]                                     new_valid;
  logic [ NUM_LANES-1:0]                                     take;
  logic [ NUM_LANES-1:0]                                     take_new;
  logic [ NUM_LANES-1:0]                                     form;
  logic [ NUM_LANES-1:0][          AXI_ID_W-1:0]             form_id;
  logic [ NUM_LANES-1:0][              CH_W-1:0]             form_ch;
  logic [ NUM_LANES-1:0][            SLOT_W-1:0]             form_slot;
  logic [ NUM_LANES-1:0]                                     form_half;
  logic [ NUM_LANES-1:0]                                     done;
  logic [ NUM_LANES-1:0]                                     listed;
  logic [ NUM_LANES-1:0][          AXI_ID_W-1:0]             listed_id;
  logic [ NUM_LANES-1:0][              CH_W-1:0]             listed_ch;
  logic [ NUM_LANES-1:0][            SLOT_W-1:0]             listed_slot;
  logic [ NUM_LANES-1:0]                                     listed_half;
  logic [ NUM_LANES-1:0][          AR_IDX_W-1:0]             done_idx;
  logic [ NUM_LANES-1:0][            NUM_CH-1:0]             slot_ok;
  logic [ NUM_LANES-1:0][            NUM_CH-1:0][SLOT_W-1:0] slot_idx;

  logic                                                      free_valid;
  logic [  AR_IDX_W-1:0]                                     free_idx;
  logic                                                      chunk_sent;
  logic [      CH_W-1:0]                                     chunk_sent_ch;
  logic [    SLOT_W-1:0]                                     chunk_sent_slot;
  logic                                                      r_valid;
  logic                                                      b_valid;
  logic                                                      aw_ready;
  logic                                                      w_ready;

  // address map copy
  map_cfg_t                                                  map;

  // write side
  logic                                                      aw_out_of_range;
  logic [    PAGE_W-1:0]                                     aw_wrap_mask;
  logic [           1:0]                                     aw_resp;

  // lock, cache and prot change nothing, writes carry no class, w beats are counted by len, and
  // best-effort bursts hold no banks
  logic                                                      unused_inputs;
  assign unused_inputs = ^{
    s_axi_awlock,
    s_axi_awcache,
    s_axi_awprot,
    s_axi_awqos,
    s_axi_wlast,
    s_axi_arlock,
    s_axi_arcache,
    s_axi_arprot,
    lane_hold[0]
  };

  // The map and capacity are decoded into a register of their own, which takes them off the AR and AW
  // decisions. A register write therefore reaches the ports a cycle late. The copy loads in every cycle,
  // reset included, so a reset of two cycles leaves it holding the reset values.
  always_ff @(posedge clk) begin
    map <= map_decode(cfg.cfg);
  end

  // burst decode
  assign ar_hp = (s_axi_arqos >= cfg.cfg.qos_thr);

  // the lanes map their own chunks, these two only check capacity
  /* verilator lint_off PINCONNECTEMPTY */
  fly_addr_map u_ar_map (
    .map         (map),
    .addr        (s_axi_araddr),
    .ch          (),
    .daddr       (),
    .out_of_range(ar_out_of_range)
  );

  fly_axi_fe_decode u_ar_decode (
    .capacity_less     (map.capacity_less),
    .addr              (s_axi_araddr),
    .len               (s_axi_arlen),
    .size              (s_axi_arsize),
    .burst             (s_axi_arburst),
    .first_out_of_range(ar_out_of_range),
    .wrap_mask         (ar_wrap_mask),
    .resp              (ar_resp)
  );

  fly_addr_map u_aw_map (
    .map         (map),
    .addr        (s_axi_awaddr),
    .ch          (),
    .daddr       (),
    .out_of_range(aw_out_of_range)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fly_axi_fe_decode u_aw_decode (
    .capacity_less     (map.capacity_less),
    .addr              (s_axi_awaddr),
    .len               (s_axi_awlen),
    .size              (s_axi_awsize),
    .burst             (s_axi_awburst),
    .first_out_of_range(aw_out_of_range),
    .wrap_mask         (aw_wrap_mask),
    .resp              (aw_resp)
  );

  // ar table
  fly_axi_fe_ar u_ar (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_valid     (s_axi_arvalid),
    .ar_hp        (ar_hp),
    .ar_id        (s_axi_arid),
    .ar_addr      (s_axi_araddr),
    .ar_len       (s_axi_arlen),
    .ar_size      (s_axi_arsize),
    .ar_wrap_mask (ar_wrap_mask),
    .ar_resp      (ar_resp),
    .ar_ready     (ar_ready),
    .ar_idx       (ar_idx),
    .ar_split_free(ar_split_free),
    .ar_mark      (ar_mark),
    .hp_unmarked  (hp_unmarked),
    .r_stall      (r_stall),
    .ent_id       (ent_id),
    .ent_addr     (ent_addr),
    .ent_len      (ent_len),
    .ent_size     (ent_size),
    .ent_wrap_mask(ent_wrap_mask),
    .ent_hp       (ent_hp),
    .ent_resp     (ent_resp),
    .ent_split_ok (ent_split_ok),
    .ent_keep     (ent_keep),
    .cand_valid   (cand_valid),
    .cand_idx     (cand_idx),
    .cand_pick    (cand_pick),
    .take         (take),
    .take_new     (take_new),
    .done         (done),
    .done_idx     (done_idx),
    .free_valid   (free_valid),
    .free_idx     (free_idx)
  );

  assign ar_fire = s_axi_arvalid && s_axi_arready;

  // r stall, taken straight from the port into a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_stall <= 1'b0;
    end else begin
      r_stall <= r_valid && !s_axi_rready;
    end
  end

  // splitter lanes, 0 best effort and 1 high priority
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign new_valid[l] = ar_fire && (ar_resp == 2'b00) && (ar_hp == (l != 0));

    fly_axi_fe_lane #(
      .LANE(l)
    ) u_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .map           (map),
      .cand_valid    (cand_valid[l]),
      .cand_idx      (cand_idx[l]),
      .cand_pick     (cand_pick[l]),
      .ent_id        (ent_id),
      .ent_addr      (ent_addr),
      .ent_len       (ent_len),
      .ent_size      (ent_size),
      .ent_wrap_mask (ent_wrap_mask),
      .ent_split_ok  (ent_split_ok),
      .ent_keep      (ent_keep),
      .new_valid     (new_valid[l]),
      .new_idx       (ar_idx),
      .new_id        (s_axi_arid),
      .new_addr      (s_axi_araddr),
      .new_len       (s_axi_arlen),
      .new_size      (s_axi_arsize),
      .new_wrap_mask (ar_wrap_mask),
      .new_split_free(ar_split_free),
      .new_mark      (ar_mark),
      .hp_unmarked   (hp_unmarked),
      .r_stall       (r_stall),
      .slot_ok       (slot_ok[l]),
      .slot_idx      (slot_idx[l]),
      .rd_grant      (lane_grant[l]),
      .take          (take[l]),
      .take_new      (take_new[l]),
      .form          (form[l]),
      .form_id       (form_id[l]),
      .form_ch       (form_ch[l]),
      .form_slot     (form_slot[l]),
      .form_half     (form_half[l]),
      .done          (done[l]),
      .done_idx      (done_idx[l]),
      .rd_valid      (chunk.rd_valid[l]),
      .rd_chunk      (chunk.rd_chunk[l]),
      .hold          (lane_hold[l])
    );
  end

  assign chunk.rd_hold = lane_hold[1];

  fly_axi_fe_slots u_slots (
    .clk          (clk),
    .rst_n        (rst_n),
    .form         (form),
    .form_ch      (form_ch),
    .slot_ok      (slot_ok),
    .slot_idx     (slot_idx),
    .done_valid   (chunk_sent),
    .done_ch      (chunk_sent_ch),
    .done_slot    (chunk_sent_slot),
    .half_valid   (rret.half_valid),
    .release_valid(rret.release_valid),
    .release_ch   (rret.release_ch),
    .release_slot (rret.release_slot)
  );

  // The r lists learn of a chunk a cycle after it forms, which keeps them off the AR decision.
  // Its data cannot return before its queue entry has issued, several cycles later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= '0;
    end else begin
      listed <= form;
    end
  end

  always_ff @(posedge clk) begin
    listed_id   <= form_id;
    listed_ch   <= form_ch;
    listed_slot <= form_slot;
    listed_half <= form_half;
  end

  for (genvar e = 0; e < AR_ENTRIES; e++) begin : g_ent
    assign ent_chunk[e] = ent_addr[e][PAGE_W-1:CHUNK_OFS_W];
  end

  fly_axi_fe_r u_r (
    .clk          (clk),
    .rst_n        (rst_n),
    .ar_fire      (ar_fire),
    .ar_idx       (ar_idx),
    .ar_id        (s_axi_arid),
    .ar_low       (s_axi_araddr[PAGE_W-1:0]),
    .ar_size      (s_axi_arsize),
    .ar_wrap_mask (ar_wrap_mask),
    .ent_chunk    (ent_chunk),
    .ent_len      (ent_len),
    .ent_size     (ent_size),
    .ent_wrap_mask(ent_wrap_mask),
    .ent_hp       (ent_hp),
    .ent_resp     (ent_resp),
    .form         (listed),
    .form_id      (listed_id),
    .form_ch      (listed_ch),
    .form_slot    (listed_slot),
    .form_half    (listed_half),
    .half_valid   (rret.half_valid),
    .rd_ch        (rret.rd_ch),
    .rd_slot      (rret.rd_slot),
    .rd_half      (rret.rd_half),
    .rd_data      (rret.rd_data),
    .r_valid      (r_valid),
    .r_id         (s_axi_rid),
    .r_data       (s_axi_rdata),
    .r_resp       (s_axi_rresp),
    .r_last       (s_axi_rlast),
    .r_ready      (s_axi_rready),
    .free_valid   (free_valid),
    .free_idx     (free_idx),
    .done_valid   (chunk_sent),
    .done_ch      (chunk_sent_ch),
    .done_slot    (chunk_sent_slot)
  );

  fly_axi_fe_wr u_wr (
    .clk         (clk),
    .rst_n       (rst_n),
    .map         (map),
    .aw_valid    (s_axi_awvalid),
    .aw_id       (s_axi_awid),
    .aw_addr     (s_axi_awaddr),
    .aw_len      (s_axi_awlen),
    .aw_size     (s_axi_awsize),
    .aw_wrap_mask(aw_wrap_mask),
    .aw_resp     (aw_resp),
    .aw_ready    (aw_ready),
    .w_valid     (s_axi_wvalid),
    .w_data      (s_axi_wdata),
    .w_strb      (s_axi_wstrb),
    .w_ready     (w_ready),
    .b_valid     (b_valid),
    .b_id        (s_axi_bid),
    .b_resp      (s_axi_bresp),
    .b_ready     (s_axi_bready),
    .wr_valid    (chunk.wr_valid),
    .wr_beat     (chunk.wr_beat),
    .wr_grant    (wr_grant)
  );

  // no handshake while in reset, also before the first edge
  assign s_axi_arready = ar_ready && rst_n;
  assign s_axi_awready = aw_ready && rst_n;
  assign s_axi_wready  = w_ready && rst_n;
  assign s_axi_rvalid  = r_valid && rst_n;
  assign s_axi_bvalid  = b_valid && rst_n;

endmodule
