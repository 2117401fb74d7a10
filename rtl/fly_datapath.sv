module fly_datapath
  import fly_pkg::*;
(
  input  logic                                              clk,
  input  logic                                              rst_n,
         fly_cfg_if.unit                                    cfg,
         fly_wbuf_if.datapath                               wbuf            [   NUM_CH],
         fly_issue_if.datapath                              issue           [   NUM_CH],
         fly_rret_if.datapath                               rret            [NUM_PORTS],
         fly_mrr_if.datapath                                mrr             [   NUM_CH],
  output logic                 [NUM_CH-1:0]                 phy_wrdata_en,
  output logic                 [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata,
  output logic                 [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
  output logic                 [NUM_CH-1:0]                 phy_rddata_en,
  input  logic                 [NUM_CH-1:0]                 phy_rddata_valid,
  input  logic                 [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata
);

  localparam int TAG_DEPTH = 16;
  localparam int TIME_W = 9;

  logic      [TIME_W-1:0]                 now_q;
  logic      [       7:0]                 soon_q;

  logic      [NUM_CH-1:0]                 issue_write;
  logic      [NUM_CH-1:0]                 issue_read;
  logic      [NUM_CH-1:0]                 issue_fwd;

  logic      [NUM_CH-1:0]                 wr_read_valid;
  logic      [NUM_CH-1:0][ WRQ_IDX_W-1:0] wr_read_idx;
  logic      [NUM_CH-1:0]                 wr_read_half;
  logic      [NUM_CH-1:0]                 wrdata_en_q;
  logic      [NUM_CH-1:0]                 rddata_en_q;

  logic      [NUM_CH-1:0]                 fwd_read_valid;
  logic      [NUM_CH-1:0][ WRQ_IDX_W-1:0] fwd_read_idx;
  logic      [NUM_CH-1:0]                 fwd_read_half;
  logic      [NUM_CH-1:0][AXI_DATA_W-1:0] fwd_data;

  logic      [NUM_CH-1:0]                 ret_valid;
  tag_kind_e [NUM_CH-1:0]                 ret_kind;
  logic      [NUM_CH-1:0][    PORT_W-1:0] ret_port;
  logic      [NUM_CH-1:0][    SLOT_W-1:0] ret_slot;
  logic      [NUM_CH-1:0]                 ret_half;
  logic      [NUM_CH-1:0][AXI_DATA_W-1:0] ret_data;
  logic      [NUM_CH-1:0][    RANK_W-1:0] ret_rank;
  mrr_dst_e  [NUM_CH-1:0]                 ret_mrr_dst;
  logic      [NUM_CH-1:0]                 ret_write;

  logic [NUM_CH-1:0][NUM_PORTS-1:0][SLOTS-1:0][1:0] ret_spot;

  // free-running cycle count for the latency wheels and forward return times, and the next count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q  <= '0;
      soon_q <= 8'd1;
    end else begin
      now_q  <= now_q + 1'b1;
      soon_q <= soon_q + 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch

    // issue decode
    assign issue_write[c] = issue[c].valid && (issue[c].cmd == CMD_WR || issue[c].cmd == CMD_MWR);
    assign issue_fwd[c] = issue[c].valid && !issue_write[c] && issue[c].kind == TAG_FWD;
    assign issue_read[c] = issue[c].valid && (issue[c].cmd == CMD_RD || issue[c].cmd == CMD_MRR)
                           && issue[c].kind != TAG_FWD;

    fly_datapath_align u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now_q[7:0]),
      .soon         (soon_q),
      .wrlat        (cfg.tim.wrlat),
      .rddata_en    (cfg.tim.rddata_en),
      .issue_write  (issue_write[c]),
      .issue_read   (issue_read[c]),
      .issue_widx   (issue[c].widx),
      .wr_read_valid(wr_read_valid[c]),
      .wr_read_idx  (wr_read_idx[c]),
      .wr_read_half (wr_read_half[c]),
      .rddata_en_q  (rddata_en_q[c])
    );

    fly_datapath_wbuf #(
      .FWD_MAX(TAG_DEPTH)
    ) u_wbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (wbuf[c].wr_valid),
      .beat_idx      (wbuf[c].wr_idx),
      .beat_half     (wbuf[c].wr_half),
      .beat_first    (wbuf[c].wr_first),
      .beat_data     (wbuf[c].wr_data),
      .beat_strb     (wbuf[c].wr_strb),
      .issue_write   (issue_write[c]),
      .issue_fwd     (issue_fwd[c]),
      .issue_widx    (issue[c].widx),
      .wr_read_valid (wr_read_valid[c]),
      .wr_read_idx   (wr_read_idx[c]),
      .wr_read_half  (wr_read_half[c]),
      .wrdata_en_q   (wrdata_en_q[c]),
      .wrdata_q      (phy_wrdata[c]),
      .wrdata_mask_q (phy_wrdata_mask[c]),
      .fwd_read_valid(fwd_read_valid[c]),
      .fwd_read_idx  (fwd_read_idx[c]),
      .fwd_read_half (fwd_read_half[c]),
      .fwd_data      (fwd_data[c]),
      .strb_full     (wbuf[c].strb_full),
      .pending       (wbuf[c].pending)
    );

    fly_datapath_rret #(
      .TAG_DEPTH(TAG_DEPTH)
    ) u_rret (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now_q),
      .rddata_en       (cfg.tim.rddata_en),
      .rdlat           (cfg.tim.rdlat),
      .issue_push      (issue_read[c] || issue_fwd[c]),
      .issue_kind      (issue[c].kind),
      .issue_port      (issue[c].port),
      .issue_slot      (issue[c].slot),
      .issue_widx      (issue[c].widx),
      .issue_rank      (issue[c].rank),
      .issue_mrr_dst   (issue[c].mrr_dst),
      .phy_rddata_valid(phy_rddata_valid[c]),
      .phy_rddata      (phy_rddata[c]),
      .fwd_read_valid  (fwd_read_valid[c]),
      .fwd_read_idx    (fwd_read_idx[c]),
      .fwd_read_half   (fwd_read_half[c]),
      .fwd_data        (fwd_data[c]),
      .ret_valid_q     (ret_valid[c]),
      .ret_kind_q      (ret_kind[c]),
      .ret_port_q      (ret_port[c]),
      .ret_slot_q      (ret_slot[c]),
      .ret_half_q      (ret_half[c]),
      .ret_data_q      (ret_data[c]),
      .ret_rank_q      (ret_rank[c]),
      .ret_mrr_dst_q   (ret_mrr_dst[c]),
      .ret_spot_q      (ret_spot[c])
    );

    assign ret_write[c] = ret_valid[c] && ret_kind[c] != TAG_MRR;

    // mode-register value from the first data cycle
    assign mrr[c].valid = ret_valid[c] && ret_kind[c] == TAG_MRR && !ret_half[c];
    assign mrr[c].dst = ret_mrr_dst[c];
    assign mrr[c].rank = ret_rank[c];
    assign mrr[c].data = ret_data[c][15:0];

    assign phy_wrdata_en[c] = wrdata_en_q[c] && rst_n;
    assign phy_rddata_en[c] = rddata_en_q[c] && rst_n;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_CH-1:0][SLOTS-1:0][1:0] spot;

    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      assign spot[c] = ret_spot[c][p];
    end

    fly_datapath_rob #(
      .PORT(p)
    ) u_rob (
      .clk      (clk),
      .rst_n    (rst_n),
      .ret_write(ret_write),
      .ret_port (ret_port),
      .ret_slot (ret_slot),
      .ret_half (ret_half),
      .ret_data (ret_data),
      .ret_spot (spot),
      .rret     (rret[p])
    );
  end

endmodule
