module fly_top
  import fly_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,

  // axi4 slave ports
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     s_axi_awid,
  input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]   s_axi_awaddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]    s_axi_awlen,
  input  logic [NUM_PORTS-1:0][2:0]              s_axi_awsize,
  input  logic [NUM_PORTS-1:0][1:0]              s_axi_awburst,
  input  logic [NUM_PORTS-1:0]                   s_axi_awlock,
  input  logic [NUM_PORTS-1:0][3:0]              s_axi_awcache,
  input  logic [NUM_PORTS-1:0][2:0]              s_axi_awprot,
  input  logic [NUM_PORTS-1:0][3:0]              s_axi_awqos,
  input  logic [NUM_PORTS-1:0]                   s_axi_awvalid,
  output logic [NUM_PORTS-1:0]                   s_axi_awready,
  input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]   s_axi_wdata,
  input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0]   s_axi_wstrb,
  input  logic [NUM_PORTS-1:0]                   s_axi_wlast,
  input  logic [NUM_PORTS-1:0]                   s_axi_wvalid,
  output logic [NUM_PORTS-1:0]                   s_axi_wready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     s_axi_bid,
  output logic [NUM_PORTS-1:0][1:0]              s_axi_bresp,
  output logic [NUM_PORTS-1:0]                   s_axi_bvalid,
  input  logic [NUM_PORTS-1:0]                   s_axi_bready,
  input  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     s_axi_arid,
  input  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0]   s_axi_araddr,
  input  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]    s_axi_arlen,
  input  logic [NUM_PORTS-1:0][2:0]              s_axi_arsize,
  input  logic [NUM_PORTS-1:0][1:0]              s_axi_arburst,
  input  logic [NUM_PORTS-1:0]                   s_axi_arlock,
  input  logic [NUM_PORTS-1:0][3:0]              s_axi_arcache,
  input  logic [NUM_PORTS-1:0][2:0]              s_axi_arprot,
  input  logic [NUM_PORTS-1:0][3:0]              s_axi_arqos,
  input  logic [NUM_PORTS-1:0]                   s_axi_arvalid,
  output logic [NUM_PORTS-1:0]                   s_axi_arready,
  output logic [NUM_PORTS-1:0][AXI_ID_W-1:0]     s_axi_rid,
  output logic [NUM_PORTS-1:0][AXI_DATA_W-1:0]   s_axi_rdata,
  output logic [NUM_PORTS-1:0][1:0]              s_axi_rresp,
  output logic [NUM_PORTS-1:0]                   s_axi_rlast,
  output logic [NUM_PORTS-1:0]                   s_axi_rvalid,
  input  logic [NUM_PORTS-1:0]                   s_axi_rready,

  // apb4 slave
  input  logic                                   psel,
  input  logic                                   penable,
  input  logic                                   pwrite,
  input  logic [APB_ADDR_W-1:0]                  paddr,
  input  logic [APB_DATA_W-1:0]                  pwdata,
  input  logic [APB_DATA_W/8-1:0]                pstrb,
  input  logic [2:0]                             pprot,
  output logic [APB_DATA_W-1:0]                  prdata,
  output logic                                   pready,
  output logic                                   pslverr,

  // frequency-change request port
  input  logic                                   fc_req_valid,
  output logic                                   fc_req_ready,
  input  logic [SP_W-1:0]                        fc_req_sp,
  output logic                                   fc_rsp_valid,
  output logic                                   fc_rsp_abort,
  output logic                                   fc_rsp_fault,

  output logic                                   irq,

  // phy command, per channel
  output logic [NUM_CH-1:0]                      phy_cmd_valid,
  output logic [NUM_CH-1:0][3:0]                 phy_cmd,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]       phy_cs,
  output logic [NUM_CH-1:0][BANK_W-1:0]          phy_bank,
  output logic [NUM_CH-1:0][ROW_W-1:0]           phy_row,
  output logic [NUM_CH-1:0][COL_W-1:0]           phy_col,
  output logic [NUM_CH-1:0][MA_W-1:0]            phy_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]            phy_op,

  // phy write data, per channel
  output logic [NUM_CH-1:0]                      phy_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]      phy_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0]      phy_wrdata_mask,

  // phy read data, per channel
  output logic [NUM_CH-1:0]                      phy_rddata_en,
  input  logic [NUM_CH-1:0]                      phy_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]      phy_rddata,

  // phy handshakes, shared
  output logic                                   phy_init_start,
  output logic [SP_W-1:0]                        phy_init_freq,
  input  logic                                   phy_init_complete,
  output logic                                   phy_ctrlupd_req,
  input  logic                                   phy_ctrlupd_ack,
  input  logic                                   phy_phyupd_req,
  output logic                                   phy_phyupd_ack,
  output logic                                   dram_reset_n
);

  fly_cfg_if      u_cfg_if ();
  fly_seq_regs_if u_seq_regs_if ();
  fly_chunk_if    u_chunk_if [NUM_PORTS] ();
  fly_rret_if     u_rret_if [NUM_PORTS] ();
  fly_grant_if    u_grant_if [NUM_CH] ();
  fly_wbuf_if     u_wbuf_if [NUM_CH] ();
  fly_qs_if       u_qs_if [NUM_CH] ();
  fly_issue_if    u_issue_if [NUM_CH] ();
  fly_mrr_if      u_mrr_if [NUM_CH] ();
  fly_ref_if      u_ref_if [NUM_CH] ();
  fly_seq_if      u_seq_if [NUM_CH] ();
  fly_status_if   u_status_if [NUM_CH] ();

  // front ends
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    fly_axi_fe #(
      .PORT(p)
    ) u_axi_fe (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid[p]),
      .s_axi_awaddr (s_axi_awaddr[p]),
      .s_axi_awlen  (s_axi_awlen[p]),
      .s_axi_awsize (s_axi_awsize[p]),
      .s_axi_awburst(s_axi_awburst[p]),
      .s_axi_awlock (s_axi_awlock[p]),
      .s_axi_awcache(s_axi_awcache[p]),
      .s_axi_awprot (s_axi_awprot[p]),
      .s_axi_awqos  (s_axi_awqos[p]),
      .s_axi_awvalid(s_axi_awvalid[p]),
      .s_axi_awready(s_axi_awready[p]),
      .s_axi_wdata  (s_axi_wdata[p]),
      .s_axi_wstrb  (s_axi_wstrb[p]),
      .s_axi_wlast  (s_axi_wlast[p]),
      .s_axi_wvalid (s_axi_wvalid[p]),
      .s_axi_wready (s_axi_wready[p]),
      .s_axi_bid    (s_axi_bid[p]),
      .s_axi_bresp  (s_axi_bresp[p]),
      .s_axi_bvalid (s_axi_bvalid[p]),
      .s_axi_bready (s_axi_bready[p]),
      .s_axi_arid   (s_axi_arid[p]),
      .s_axi_araddr (s_axi_araddr[p]),
      .s_axi_arlen  (s_axi_arlen[p]),
      .s_axi_arsize (s_axi_arsize[p]),
      .s_axi_arburst(s_axi_arburst[p]),
      .s_axi_arlock (s_axi_arlock[p]),
      .s_axi_arcache(s_axi_arcache[p]),
      .s_axi_arprot (s_axi_arprot[p]),
      .s_axi_arqos  (s_axi_arqos[p]),
      .s_axi_arvalid(s_axi_arvalid[p]),
      .s_axi_arready(s_axi_arready[p]),
      .s_axi_rid    (s_axi_rid[p]),
      .s_axi_rdata  (s_axi_rdata[p]),
      .s_axi_rresp  (s_axi_rresp[p]),
      .s_axi_rlast  (s_axi_rlast[p]),
      .s_axi_rvalid (s_axi_rvalid[p]),
      .s_axi_rready (s_axi_rready[p]),
      .cfg          (u_cfg_if),
      .chunk        (u_chunk_if[p]),
      .grant        (u_grant_if),
      .rret         (u_rret_if[p])
    );
  end

  // channels
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    phy_cmd_t phy_cmd_out;

    fly_cmd_queue #(
      .CH(c)
    ) u_cmd_queue (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (u_cfg_if),
      .chunk (u_chunk_if),
      .grant (u_grant_if[c]),
      .wbuf  (u_wbuf_if[c]),
      .qs    (u_qs_if[c]),
      .status(u_status_if[c])
    );

    fly_sched #(
      .CH(c)
    ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (u_cfg_if),
      .qs           (u_qs_if[c]),
      .issue        (u_issue_if[c]),
      .refr         (u_ref_if[c]),
      .seq          (u_seq_if[c]),
      .phy_cmd_valid(phy_cmd_valid[c]),
      .phy_cmd      (phy_cmd_out)
    );

    fly_refresh #(
      .CH(c)
    ) u_refresh (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (u_cfg_if),
      .refr  (u_ref_if[c]),
      .mrr   (u_mrr_if[c]),
      .status(u_status_if[c])
    );

    assign phy_cmd[c]  = phy_cmd_out.cmd;
    assign phy_cs[c]   = phy_cmd_out.cs;
    assign phy_bank[c] = phy_cmd_out.bank;
    assign phy_row[c]  = phy_cmd_out.row;
    assign phy_col[c]  = phy_cmd_out.col;
    assign phy_ma[c]   = phy_cmd_out.ma;
    assign phy_op[c]   = phy_cmd_out.op;
  end

  fly_datapath u_datapath (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (u_cfg_if),
    .wbuf            (u_wbuf_if),
    .issue           (u_issue_if),
    .rret            (u_rret_if),
    .mrr             (u_mrr_if),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata)
  );

  fly_seq u_seq (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (u_cfg_if),
    .regs             (u_seq_regs_if),
    .seq              (u_seq_if),
    .mrr              (u_mrr_if),
    .status           (u_status_if),
    .fc_req_valid     (fc_req_valid),
    .fc_req_ready     (fc_req_ready),
    .fc_req_sp        (fc_req_sp),
    .fc_rsp_valid     (fc_rsp_valid),
    .fc_rsp_abort     (fc_rsp_abort),
    .fc_rsp_fault     (fc_rsp_fault),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .dram_reset_n     (dram_reset_n)
  );

  fly_regs u_regs (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .cfg    (u_cfg_if),
    .seq    (u_seq_regs_if),
    .status (u_status_if),
    .irq    (irq)
  );

endmodule
