module fly_axi_fe_chk
  import fly_pkg::*;
(
  input logic                                      clk,
  input logic                                      rst_n,
  input logic      [  AXI_ID_W-1:0]                s_axi_awid,
  input logic      [AXI_ADDR_W-1:0]                s_axi_awaddr,
  input logic      [ AXI_LEN_W-1:0]                s_axi_awlen,
  input logic      [           2:0]                s_axi_awsize,
  input logic      [           1:0]                s_axi_awburst,
  input logic                                      s_axi_awvalid,
  input logic                                      s_axi_awready,
  input logic      [AXI_DATA_W-1:0]                s_axi_wdata,
  input logic      [AXI_STRB_W-1:0]                s_axi_wstrb,
  input logic                                      s_axi_wlast,
  input logic                                      s_axi_wvalid,
  input logic                                      s_axi_wready,
  input logic      [  AXI_ID_W-1:0]                s_axi_bid,
  input logic      [           1:0]                s_axi_bresp,
  input logic                                      s_axi_bvalid,
  input logic                                      s_axi_bready,
  input logic      [  AXI_ID_W-1:0]                s_axi_arid,
  input logic      [AXI_ADDR_W-1:0]                s_axi_araddr,
  input logic      [ AXI_LEN_W-1:0]                s_axi_arlen,
  input logic      [           2:0]                s_axi_arsize,
  input logic      [           1:0]                s_axi_arburst,
  input logic      [           3:0]                s_axi_arqos,
  input logic                                      s_axi_arvalid,
  input logic                                      s_axi_arready,
  input logic      [  AXI_ID_W-1:0]                s_axi_rid,
  input logic      [AXI_DATA_W-1:0]                s_axi_rdata,
  input logic      [           1:0]                s_axi_rresp,
  input logic                                      s_axi_rlast,
  input logic                                      s_axi_rvalid,
  input logic                                      s_axi_rready,
  input logic      [ NUM_LANES-1:0]                rd_valid,
  input rd_chunk_t [ NUM_LANES-1:0]                rd_chunk,
  input logic      [    NUM_CH-1:0][NUM_LANES-1:0] rd_grant,
  input logic                                      wr_valid,
  input wr_beat_t                                  wr_beat,
  input logic      [    NUM_CH-1:0]                wr_grant,
  input logic      [ NUM_LANES-1:0]                form,
  input logic      [ NUM_LANES-1:0][ AXI_ID_W-1:0] form_id,
  input logic                                      w_burst_last,
  input logic                                      r_stall,
  input logic                                      rd_hold,
  input logic      [AR_ENTRIES-1:0]                ent_keep,
  input logic                                      split_active,
  input logic      [$clog2(AR_ENTRIES)-1:0]        ar_idx,
  input logic      [$clog2(AR_ENTRIES)-1:0]        split_idx
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // nothing handshakes in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready && !s_axi_rvalid && !s_axi_bvalid);

  // master side of each channel
  a_ar_hold :
  assert property (s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arqos}
  ));
  a_aw_hold :
  assert property (s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  a_w_hold :
  assert property (s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));
  a_w_last :
  assert property (s_axi_wvalid && s_axi_wready |-> s_axi_wlast == w_burst_last);

  // slave side
  a_r_hold :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_b_hold :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // chunk registers hold until their channel takes them
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_chunk_hold :
    assert property (rd_valid[l] && !rd_grant[rd_chunk[l].ch][l] |=> rd_valid[l] && $stable(
        rd_chunk[l]
    ));
    a_chunk_class :
    assert property (rd_valid[l] |-> rd_chunk[l].hp == (l != 0));
    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      a_grant_match :
      assert property (rd_grant[c][l] |-> rd_valid[l] && rd_chunk[l].ch == CH_W'(c));
    end
  end

  a_beat_hold :
  assert property (wr_valid && !wr_grant[wr_beat.ch] |=> wr_valid && $stable(wr_beat));
  for (genvar c = 0; c < NUM_CH; c++) begin : g_wr_ch
    a_beat_grant_match :
    assert property (wr_grant[c] |-> wr_valid && wr_beat.ch == CH_W'(c));
  end

  a_beat_taken :
  assert property (wr_valid && wr_grant[wr_beat.ch] |-> s_axi_wready);

  // split order keeps one id per cycle in the chunk lists
  a_one_id :
  assert property (form[0] && form[1] |-> form_id[0] != form_id[1]);

  // A burst's marks are allowed only while its entry carries them and r has not stalled since
  // its acceptance. The entry of the chunk in the register is tracked here.
  logic [$clog2(AR_ENTRIES)-1:0] chunk_idx;
  logic                          chunk_ok;

  always_ff @(posedge clk) begin
    if (form[1]) begin
      chunk_idx <= split_active ? split_idx : ar_idx;
    end
  end

  assign chunk_ok = rd_valid[1] ? ent_keep[chunk_idx] : (split_active && ent_keep[split_idx]);

  a_hold_stall :
  assert property (r_stall |-> !rd_hold);
  a_hold_marked :
  assert property (rd_hold |-> chunk_ok);

endmodule

bind fly_axi_fe fly_axi_fe_chk u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .s_axi_awid   (s_axi_awid),
  .s_axi_awaddr (s_axi_awaddr),
  .s_axi_awlen  (s_axi_awlen),
  .s_axi_awsize (s_axi_awsize),
  .s_axi_awburst(s_axi_awburst),
  .s_axi_awvalid(s_axi_awvalid),
  .s_axi_awready(s_axi_awready),
  .s_axi_wdata  (s_axi_wdata),
  .s_axi_wstrb  (s_axi_wstrb),
  .s_axi_wlast  (s_axi_wlast),
  .s_axi_wvalid (s_axi_wvalid),
  .s_axi_wready (s_axi_wready),
  .s_axi_bid    (s_axi_bid),
  .s_axi_bresp  (s_axi_bresp),
  .s_axi_bvalid (s_axi_bvalid),
  .s_axi_bready (s_axi_bready),
  .s_axi_arid   (s_axi_arid),
  .s_axi_araddr (s_axi_araddr),
  .s_axi_arlen  (s_axi_arlen),
  .s_axi_arsize (s_axi_arsize),
  .s_axi_arburst(s_axi_arburst),
  .s_axi_arqos  (s_axi_arqos),
  .s_axi_arvalid(s_axi_arvalid),
  .s_axi_arready(s_axi_arready),
  .s_axi_rid    (s_axi_rid),
  .s_axi_rdata  (s_axi_rdata),
  .s_axi_rresp  (s_axi_rresp),
  .s_axi_rlast  (s_axi_rlast),
  .s_axi_rvalid (s_axi_rvalid),
  .s_axi_rready (s_axi_rready),
  .rd_valid     (chunk.rd_valid),
  .rd_chunk     (chunk.rd_chunk),
  .rd_grant     (rd_grant),
  .wr_valid     (chunk.wr_valid),
  .wr_beat      (chunk.wr_beat),
  .wr_grant     (wr_grant),
  .form         (form),
  .form_id      (form_id),
  .w_burst_last (u_wr.step_last),
  .r_stall      (r_stall),
  .rd_hold      (chunk.rd_hold),
  .ent_keep     (ent_keep),
  .split_active (g_lane[1].u_lane.split_active),
  .ar_idx       (ar_idx),
  .split_idx    (g_lane[1].u_lane.split_idx)
);
