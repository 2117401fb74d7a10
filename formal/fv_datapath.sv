module fv_datapath
  import fly_pkg::*;
#(
  parameter int RDDATA_EN_MAX = 8,
  parameter int RDLAT_MAX = 4,
  parameter int WRLAT_MAX = 8,
  parameter bit CHECK_DATA = 1'b1
) (
  input logic                                  clk,

  // issued commands, free each cycle
  input logic      [NUM_CH-1:0]                issue_valid,
  input cmd_e      [NUM_CH-1:0]                issue_cmd,
  input tag_kind_e [NUM_CH-1:0]                issue_kind,
  input logic      [NUM_CH-1:0][PORT_W-1:0]    issue_port,
  input logic      [NUM_CH-1:0][SLOT_W-1:0]    issue_slot,
  input logic      [NUM_CH-1:0][WRQ_IDX_W-1:0] issue_widx,
  input logic      [NUM_CH-1:0][RANK_W-1:0]    issue_rank,
  input mrr_dst_e  [NUM_CH-1:0]                issue_mrr_dst,

  // write beats
  input logic      [NUM_CH-1:0]                beat_valid,
  input logic      [NUM_CH-1:0][WRQ_IDX_W-1:0] beat_idx,
  input logic      [NUM_CH-1:0]                beat_half,
  input logic      [NUM_CH-1:0]                beat_first,
  input logic      [NUM_CH-1:0][AXI_DATA_W-1:0] beat_data,
  input logic      [NUM_CH-1:0][AXI_STRB_W-1:0] beat_strb,

  // front end reads and releases
  input logic      [NUM_PORTS-1:0][CH_W-1:0]   fe_rd_ch,
  input logic      [NUM_PORTS-1:0][SLOT_W-1:0] fe_rd_slot,
  input logic      [NUM_PORTS-1:0]             fe_rd_half,
  input logic      [NUM_PORTS-1:0]             fe_release,
  input logic      [NUM_PORTS-1:0][CH_W-1:0]   fe_release_ch,
  input logic      [NUM_PORTS-1:0][SLOT_W-1:0] fe_release_slot,

  // read data of the phy
  input logic      [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata
);

  localparam int LINE = RDDATA_EN_MAX + RDLAT_MAX + 3;

  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // phy latencies, a free constant
  timing_t tim_q;

  always_ff @(posedge clk) begin
    tim_q <= tim_q;
  end

  fly_cfg_if   u_cfg ();
  fly_wbuf_if  u_wbuf [NUM_CH] ();
  fly_issue_if u_issue [NUM_CH] ();
  fly_rret_if  u_rret [NUM_PORTS] ();
  fly_mrr_if   u_mrr [NUM_CH] ();

  assign u_cfg.cfg       = '0;
  assign u_cfg.tim       = tim_q;
  assign u_cfg.active_sp = '0;

  logic [NUM_CH-1:0]                 phy_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask;
  logic [NUM_CH-1:0]                 phy_rddata_en;
  logic [NUM_CH-1:0]                 phy_rddata_valid;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_in
    assign u_issue[c].valid   = issue_valid[c] && rst_n;
    assign u_issue[c].cmd     = issue_cmd[c];
    assign u_issue[c].kind    = issue_kind[c];
    assign u_issue[c].port    = issue_port[c];
    assign u_issue[c].slot    = issue_slot[c];
    assign u_issue[c].widx    = issue_widx[c];
    assign u_issue[c].rank    = issue_rank[c];
    assign u_issue[c].mrr_dst = issue_mrr_dst[c];

    assign u_wbuf[c].wr_valid = beat_valid[c] && rst_n;
    assign u_wbuf[c].wr_idx   = beat_idx[c];
    assign u_wbuf[c].wr_half  = beat_half[c];
    assign u_wbuf[c].wr_first = beat_first[c];
    assign u_wbuf[c].wr_data  = beat_data[c];
    assign u_wbuf[c].wr_strb  = beat_strb[c];
  end

  logic     [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0] half_valid;
  logic     [NUM_PORTS-1:0][AXI_DATA_W-1:0]             rd_data;
  logic     [NUM_CH-1:0]                                mrr_valid;
  mrr_dst_e [NUM_CH-1:0]                                mrr_dst;
  logic     [NUM_CH-1:0][RANK_W-1:0]                    mrr_rank;
  logic     [NUM_CH-1:0][15:0]                          mrr_data;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_mrr_out
    assign mrr_valid[c] = u_mrr[c].valid;
    assign mrr_dst[c]   = u_mrr[c].dst;
    assign mrr_rank[c]  = u_mrr[c].rank;
    assign mrr_data[c]  = u_mrr[c].data;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_in
    assign half_valid[p]           = u_rret[p].half_valid;
    assign rd_data[p]              = u_rret[p].rd_data;
    assign u_rret[p].rd_ch         = fe_rd_ch[p];
    assign u_rret[p].rd_slot       = fe_rd_slot[p];
    assign u_rret[p].rd_half       = fe_rd_half[p];
    assign u_rret[p].release_valid = fe_release[p] && rst_n;
    assign u_rret[p].release_ch    = fe_release_ch[p];
    assign u_rret[p].release_slot  = fe_release_slot[p];
  end

  fly_datapath u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (u_cfg),
    .wbuf            (u_wbuf),
    .issue           (u_issue),
    .rret            (u_rret),
    .mrr             (u_mrr),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata)
  );

  // phy model, data rdlat cycles after each rddata_en cycle
  logic [NUM_CH-1:0][RDLAT_MAX:0] en_line_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_phy
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en_line_q[c] <= '0;
      end else begin
        en_line_q[c] <= {en_line_q[c][RDLAT_MAX-1:0], phy_rddata_en[c]};
      end
    end

    assign phy_rddata_valid[c] = en_line_q[c][tim_q.rdlat - 1'b1] && rst_n;
  end

  fv_datapath_order #(
    .LINE      (LINE),
    .CHECK_DATA(CHECK_DATA)
  ) u_prop (
    .clk          (clk),
    .rst_n        (rst_n),
    .lat          (((tim_q.rddata_en == '0) ? 5'd1 : 5'(tim_q.rddata_en)) + 5'(tim_q.rdlat)),
    .issue_valid  (issue_valid),
    .issue_cmd    (issue_cmd),
    .issue_kind   (issue_kind),
    .issue_port   (issue_port),
    .issue_slot   (issue_slot),
    .issue_rank   (issue_rank),
    .issue_mrr_dst(issue_mrr_dst),
    .fe_rd_ch     (fe_rd_ch),
    .fe_rd_slot   (fe_rd_slot),
    .fe_rd_half   (fe_rd_half),
    .fe_release   (fe_release),
    .fe_release_ch(fe_release_ch),
    .fe_release_slot(fe_release_slot),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata   (phy_rddata),
    .half_valid   (half_valid),
    .rd_data      (rd_data),
    .mrr_valid    (mrr_valid),
    .mrr_dst      (mrr_dst),
    .mrr_rank     (mrr_rank),
    .mrr_data     (mrr_data)
  );

  // latencies in range, bursts two cycles apart per channel
  logic [NUM_CH-1:0] past_cas;

  always_ff @(posedge clk) begin
    past_cas <= issue_valid;
  end

  always_comb begin
    if (rst_n) begin
      assume (tim_q.rddata_en <= 8'(RDDATA_EN_MAX));
      assume (tim_q.rdlat >= 8'd1);
      assume (tim_q.rdlat <= 8'(RDLAT_MAX));
      assume (tim_q.wrlat <= 8'(WRLAT_MAX));
      for (int c = 0; c < NUM_CH; c++) begin
        if (issue_valid[c]) begin
          assume (!past_valid || !past_cas[c]);
          unique case (issue_kind[c])
            TAG_READ, TAG_FWD: begin
              assume ((issue_cmd[c] == CMD_RD) || (issue_cmd[c] == CMD_WR)
                      || (issue_cmd[c] == CMD_MWR));
            end
            TAG_MRR: assume ((issue_cmd[c] == CMD_MRR) || (issue_cmd[c] == CMD_WR)
                             || (issue_cmd[c] == CMD_MWR));
            default: assume (1'b0);
          endcase
        end
      end
    end
  end

endmodule
