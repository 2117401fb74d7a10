module tb_sys;

  timeunit 1ns;
  timeprecision 1ps;

  import fly_pkg::*;
  import fly_trn_pkg::*;
  import fly_tb_pkg::*;
  import timing_mon_pkg::*;

  logic clk;
  logic rst_n;
  logic trn_rst_n;
  logic mc_rst_n;

  assign mc_rst_n = rst_n;

  // axi
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_awid;
  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  s_axi_awlen;
  logic [NUM_PORTS-1:0][2:0]            s_axi_awsize;
  logic [NUM_PORTS-1:0][1:0]            s_axi_awburst;
  logic [NUM_PORTS-1:0]                 s_axi_awlock;
  logic [NUM_PORTS-1:0][3:0]            s_axi_awcache;
  logic [NUM_PORTS-1:0][2:0]            s_axi_awprot;
  logic [NUM_PORTS-1:0][3:0]            s_axi_awqos;
  logic [NUM_PORTS-1:0]                 s_axi_awvalid;
  logic [NUM_PORTS-1:0]                 s_axi_awready;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_wdata;
  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] s_axi_wstrb;
  logic [NUM_PORTS-1:0]                 s_axi_wlast;
  logic [NUM_PORTS-1:0]                 s_axi_wvalid;
  logic [NUM_PORTS-1:0]                 s_axi_wready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_bid;
  logic [NUM_PORTS-1:0][1:0]            s_axi_bresp;
  logic [NUM_PORTS-1:0]                 s_axi_bvalid;
  logic [NUM_PORTS-1:0]                 s_axi_bready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_arid;
  logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_axi_araddr;
  logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  s_axi_arlen;
  logic [NUM_PORTS-1:0][2:0]            s_axi_arsize;
  logic [NUM_PORTS-1:0][1:0]            s_axi_arburst;
  logic [NUM_PORTS-1:0]                 s_axi_arlock;
  logic [NUM_PORTS-1:0][3:0]            s_axi_arcache;
  logic [NUM_PORTS-1:0][2:0]            s_axi_arprot;
  logic [NUM_PORTS-1:0][3:0]            s_axi_arqos;
  logic [NUM_PORTS-1:0]                 s_axi_arvalid;
  logic [NUM_PORTS-1:0]                 s_axi_arready;
  logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   s_axi_rid;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] s_axi_rdata;
  logic [NUM_PORTS-1:0][1:0]            s_axi_rresp;
  logic [NUM_PORTS-1:0]                 s_axi_rlast;
  logic [NUM_PORTS-1:0]                 s_axi_rvalid;
  logic [NUM_PORTS-1:0]                 s_axi_rready;

  // controller apb
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  // training unit apb
  logic                    trn_psel;
  logic                    trn_penable;
  logic                    trn_pwrite;
  logic [APB_ADDR_W-1:0]   trn_paddr;
  logic [APB_DATA_W-1:0]   trn_pwdata;
  logic [APB_DATA_W/8-1:0] trn_pstrb;
  logic [2:0]              trn_pprot;
  logic [APB_DATA_W-1:0]   trn_prdata;
  logic                    trn_pready;
  logic                    trn_pslverr;
  logic                    trn_irq;

  // switch requests
  logic            fc_req_valid = 1'b0;
  logic            fc_req_ready;
  logic [SP_W-1:0] fc_req_sp = '0;
  logic            fc_rsp_valid;
  logic            fc_rsp_abort;
  logic            fc_rsp_fault;

  // controller to training unit
  logic [NUM_CH-1:0]                 mc_cmd_valid;
  logic [NUM_CH-1:0][3:0]            mc_cmd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  mc_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]     mc_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]      mc_row;
  logic [NUM_CH-1:0][COL_W-1:0]      mc_col;
  logic [NUM_CH-1:0][MA_W-1:0]       mc_ma;
  logic [NUM_CH-1:0][OP_W-1:0]       mc_op;
  logic [NUM_CH-1:0]                 mc_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] mc_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] mc_wrdata_mask;
  logic [NUM_CH-1:0]                 mc_rddata_en;
  logic [NUM_CH-1:0]                 mc_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] mc_rddata;
  logic                              mc_init_start;
  logic [SP_W-1:0]                   mc_init_freq;
  logic                              mc_init_complete;
  logic                              mc_phyupd_req;
  logic                              mc_phyupd_ack;
  logic                              ctrlupd_req;
  logic                              ctrlupd_ack;
  logic                              dram_reset_n;

  // training unit to phy
  logic [NUM_CH-1:0]                 phy_cmd_valid;
  logic [NUM_CH-1:0][3:0]            phy_cmd;
  logic [NUM_CH-1:0][2:0]            phy_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  phy_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]     phy_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]      phy_row;
  logic [NUM_CH-1:0][COL_W-1:0]      phy_col;
  logic [NUM_CH-1:0][MA_W-1:0]       phy_ma;
  logic [NUM_CH-1:0][OP_W-1:0]       phy_op;
  logic [NUM_CH-1:0]                 phy_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask;
  logic [NUM_CH-1:0]                 phy_rddata_en;
  logic [NUM_CH-1:0]                 phy_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata;
  logic [NUM_CH-1:0][DMI_W-1:0]      phy_rddata_dmi;
  logic [NUM_CH-1:0]                 phy_sample_valid;
  logic [NUM_CH-1:0][15:0]           phy_sample;
  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_valid;
  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_late;
  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_valid;
  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_late;
  logic [NUM_CH-1:0][RANK_W-1:0]     phy_vote_rank;
  logic                              pll_req;
  logic [SP_W-1:0]                   pll_freq;
  logic                              pll_ack;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                           phy_ca_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                           phy_cs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                phy_wr_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                phy_gate_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                phy_rd_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]                phy_rd_vref_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_rd_dq_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code;

  // clock of the set point that the pll model runs at
  logic [SP_W-1:0] model_sp;
  logic [SP_W-1:0] clock_sp;

  initial clk = 0;

  always begin
    case (clock_sp)
      2'd1: begin
        #(PERIOD_PS[1] / 2 * 1ps) clk = 1;
        #((PERIOD_PS[1] - PERIOD_PS[1] / 2) * 1ps) clk = 0;
      end
      2'd2: begin
        #(PERIOD_PS[2] / 2 * 1ps) clk = 1;
        #((PERIOD_PS[2] - PERIOD_PS[2] / 2) * 1ps) clk = 0;
      end
      default: begin
        #(PERIOD_PS[0] / 2 * 1ps) clk = 1;
        #((PERIOD_PS[0] - PERIOD_PS[0] / 2) * 1ps) clk = 0;
      end
    endcase
  end

  always @(negedge clk) cycle++;

  fly_top u_mc (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axi_awid       (s_axi_awid),
    .s_axi_awaddr     (s_axi_awaddr),
    .s_axi_awlen      (s_axi_awlen),
    .s_axi_awsize     (s_axi_awsize),
    .s_axi_awburst    (s_axi_awburst),
    .s_axi_awlock     (s_axi_awlock),
    .s_axi_awcache    (s_axi_awcache),
    .s_axi_awprot     (s_axi_awprot),
    .s_axi_awqos      (s_axi_awqos),
    .s_axi_awvalid    (s_axi_awvalid),
    .s_axi_awready    (s_axi_awready),
    .s_axi_wdata      (s_axi_wdata),
    .s_axi_wstrb      (s_axi_wstrb),
    .s_axi_wlast      (s_axi_wlast),
    .s_axi_wvalid     (s_axi_wvalid),
    .s_axi_wready     (s_axi_wready),
    .s_axi_bid        (s_axi_bid),
    .s_axi_bresp      (s_axi_bresp),
    .s_axi_bvalid     (s_axi_bvalid),
    .s_axi_bready     (s_axi_bready),
    .s_axi_arid       (s_axi_arid),
    .s_axi_araddr     (s_axi_araddr),
    .s_axi_arlen      (s_axi_arlen),
    .s_axi_arsize     (s_axi_arsize),
    .s_axi_arburst    (s_axi_arburst),
    .s_axi_arlock     (s_axi_arlock),
    .s_axi_arcache    (s_axi_arcache),
    .s_axi_arprot     (s_axi_arprot),
    .s_axi_arqos      (s_axi_arqos),
    .s_axi_arvalid    (s_axi_arvalid),
    .s_axi_arready    (s_axi_arready),
    .s_axi_rid        (s_axi_rid),
    .s_axi_rdata      (s_axi_rdata),
    .s_axi_rresp      (s_axi_rresp),
    .s_axi_rlast      (s_axi_rlast),
    .s_axi_rvalid     (s_axi_rvalid),
    .s_axi_rready     (s_axi_rready),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .fc_req_valid     (fc_req_valid),
    .fc_req_ready     (fc_req_ready),
    .fc_req_sp        (fc_req_sp),
    .fc_rsp_valid     (fc_rsp_valid),
    .fc_rsp_abort     (fc_rsp_abort),
    .fc_rsp_fault     (fc_rsp_fault),
    .irq              (irq),
    .phy_cmd_valid    (mc_cmd_valid),
    .phy_cmd          (mc_cmd),
    .phy_cs           (mc_cs),
    .phy_bank         (mc_bank),
    .phy_row          (mc_row),
    .phy_col          (mc_col),
    .phy_ma           (mc_ma),
    .phy_op           (mc_op),
    .phy_wrdata_en    (mc_wrdata_en),
    .phy_wrdata       (mc_wrdata),
    .phy_wrdata_mask  (mc_wrdata_mask),
    .phy_rddata_en    (mc_rddata_en),
    .phy_rddata_valid (mc_rddata_valid),
    .phy_rddata       (mc_rddata),
    .phy_init_start   (mc_init_start),
    .phy_init_freq    (mc_init_freq),
    .phy_init_complete(mc_init_complete),
    .phy_ctrlupd_req  (ctrlupd_req),
    .phy_ctrlupd_ack  (ctrlupd_ack),
    .phy_phyupd_req   (mc_phyupd_req),
    .phy_phyupd_ack   (mc_phyupd_ack),
    .dram_reset_n     (dram_reset_n)
  );

  fly_trn_top u_trn (
    .clk             (clk),
    .trn_rst_n       (trn_rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_cmd_valid    (mc_cmd_valid),
    .mc_cmd          (mc_cmd),
    .mc_cs           (mc_cs),
    .mc_bank         (mc_bank),
    .mc_row          (mc_row),
    .mc_col          (mc_col),
    .mc_ma           (mc_ma),
    .mc_op           (mc_op),
    .mc_wrdata_en    (mc_wrdata_en),
    .mc_wrdata       (mc_wrdata),
    .mc_wrdata_mask  (mc_wrdata_mask),
    .mc_rddata_en    (mc_rddata_en),
    .mc_rddata_valid (mc_rddata_valid),
    .mc_rddata       (mc_rddata),
    .mc_init_start   (mc_init_start),
    .mc_init_freq    (mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_prim        (phy_prim),
    .phy_cs          (phy_cs),
    .phy_bank        (phy_bank),
    .phy_row         (phy_row),
    .phy_col         (phy_col),
    .phy_ma          (phy_ma),
    .phy_op          (phy_op),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata),
    .phy_rddata_dmi  (phy_rddata_dmi),
    .phy_sample_valid(phy_sample_valid),
    .phy_sample      (phy_sample),
    .phy_pd_valid    (phy_pd_valid),
    .phy_pd_late     (phy_pd_late),
    .phy_gate_valid  (phy_gate_valid),
    .phy_gate_late   (phy_gate_late),
    .phy_vote_rank   (phy_vote_rank),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .phy_ca_code     (phy_ca_code),
    .phy_cs_code     (phy_cs_code),
    .phy_wr_dqs_code (phy_wr_dqs_code),
    .phy_gate_code   (phy_gate_code),
    .phy_rd_dqs_code (phy_rd_dqs_code),
    .phy_rd_vref_code(phy_rd_vref_code),
    .phy_rd_dq_code  (phy_rd_dq_code),
    .phy_wr_dq_code  (phy_wr_dq_code),
    .psel            (trn_psel),
    .penable         (trn_penable),
    .pwrite          (trn_pwrite),
    .paddr           (trn_paddr),
    .pwdata          (trn_pwdata),
    .pstrb           (trn_pstrb),
    .pprot           (trn_pprot),
    .prdata          (trn_prdata),
    .pready          (trn_pready),
    .pslverr         (trn_pslverr),
    .irq             (trn_irq)
  );

  // axi masters
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_master
    fly_tb_axi_master #(
      .PORT(p)
    ) u_master (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (s_axi_awid[p]),
      .awaddr (s_axi_awaddr[p]),
      .awlen  (s_axi_awlen[p]),
      .awsize (s_axi_awsize[p]),
      .awburst(s_axi_awburst[p]),
      .awlock (s_axi_awlock[p]),
      .awcache(s_axi_awcache[p]),
      .awprot (s_axi_awprot[p]),
      .awqos  (s_axi_awqos[p]),
      .awvalid(s_axi_awvalid[p]),
      .awready(s_axi_awready[p]),
      .wdata  (s_axi_wdata[p]),
      .wstrb  (s_axi_wstrb[p]),
      .wlast  (s_axi_wlast[p]),
      .wvalid (s_axi_wvalid[p]),
      .wready (s_axi_wready[p]),
      .bid    (s_axi_bid[p]),
      .bresp  (s_axi_bresp[p]),
      .bvalid (s_axi_bvalid[p]),
      .bready (s_axi_bready[p]),
      .arid   (s_axi_arid[p]),
      .araddr (s_axi_araddr[p]),
      .arlen  (s_axi_arlen[p]),
      .arsize (s_axi_arsize[p]),
      .arburst(s_axi_arburst[p]),
      .arlock (s_axi_arlock[p]),
      .arcache(s_axi_arcache[p]),
      .arprot (s_axi_arprot[p]),
      .arqos  (s_axi_arqos[p]),
      .arvalid(s_axi_arvalid[p]),
      .arready(s_axi_arready[p]),
      .rid    (s_axi_rid[p]),
      .rdata  (s_axi_rdata[p]),
      .rresp  (s_axi_rresp[p]),
      .rlast  (s_axi_rlast[p]),
      .rvalid (s_axi_rvalid[p]),
      .rready (s_axi_rready[p])
    );
  end

  // register masters
  trn_tb_apb u_mc_apb (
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
    .pslverr(pslverr)
  );

  trn_tb_apb u_trn_apb (
    .clk    (clk),
    .rst_n  (trn_rst_n),
    .psel   (trn_psel),
    .penable(trn_penable),
    .pwrite (trn_pwrite),
    .paddr  (trn_paddr),
    .pwdata (trn_pwdata),
    .pstrb  (trn_pstrb),
    .pprot  (trn_pprot),
    .prdata (trn_prdata),
    .pready (trn_pready),
    .pslverr(trn_pslverr)
  );

  // phy channel model and devices
  logic                                       phy_rst_n;
  logic [NUM_SP-1:0][7:0]                     sp_wrlat;
  logic [NUM_SP-1:0][7:0]                     sp_rddata_en;
  logic [NUM_SP-1:0][7:0]                     sp_rdlat;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]           fsp_op;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]           fsp_wr;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][1:0][7:0] mr4_all;
  int unsigned                                env_violations;
  timing_t                                    tim_dram;
  timing_t                                    tim_now;
  real                                        tck0_ns = real'(PERIOD_PS[0]) / 1000.0;

  initial begin
    phy_rst_n = 0;
    repeat (3) @(posedge clk);
    phy_rst_n <= 1;
  end

  always_comb begin
    for (int sp = 0; sp < NUM_SP; sp++) begin
      sp_wrlat[sp] = tim_bank[sp].wrlat == 0 ? 8'd1 : tim_bank[sp].wrlat;
      sp_rddata_en[sp] = tim_bank[sp].rddata_en == 0 ? 8'd1 : tim_bank[sp].rddata_en;
      sp_rdlat[sp] = tim_bank[sp].rdlat;
    end
  end

  always @* mr4_all = {mr4_code, mr4_code};
  assign tim_dram = profile(0);
  always_comb tim_now = tim_bank[clock_sp];

  trn_phy_env #(
    .SEED(1)
  ) u_phy (
    .clk             (clk),
    .rst_n           (phy_rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .dram_reset_n    (dram_reset_n),
    .byte_mode       (dev_cfg.byte_mode),
    .ref_per_bank    (dev_cfg.ref_per_bank),
    .tim             (tim_dram),
    .tck_ns          (tck0_ns),
    .mr4             (mr4_all),
    .sp_wrlat        (sp_wrlat),
    .sp_rddata_en    (sp_rddata_en),
    .sp_rdlat        (sp_rdlat),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_prim        (phy_prim),
    .phy_cs          (phy_cs),
    .phy_bank        (phy_bank),
    .phy_row         (phy_row),
    .phy_col         (phy_col),
    .phy_ma          (phy_ma),
    .phy_op          (phy_op),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata),
    .phy_rddata_dmi  (phy_rddata_dmi),
    .phy_sample_valid(phy_sample_valid),
    .phy_sample      (phy_sample),
    .phy_pd_valid    (phy_pd_valid),
    .phy_pd_late     (phy_pd_late),
    .phy_gate_valid  (phy_gate_valid),
    .phy_gate_late   (phy_gate_late),
    .phy_vote_rank   (phy_vote_rank),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .phy_ca_code     (phy_ca_code),
    .phy_cs_code     (phy_cs_code),
    .phy_wr_dqs_code (phy_wr_dqs_code),
    .phy_gate_code   (phy_gate_code),
    .phy_rd_dqs_code (phy_rd_dqs_code),
    .phy_rd_vref_code(phy_rd_vref_code),
    .phy_rd_dq_code  (phy_rd_dq_code),
    .phy_wr_dq_code  (phy_wr_dq_code),
    .sp              (model_sp),
    .clock_sp        (clock_sp),
    .fsp_op          (fsp_op),
    .fsp_wr          (fsp_wr),
    .violations      (env_violations)
  );

  // the unit's own reads in flight are cut off by its reset
  always @(negedge trn_rst_n) u_phy.unit_reset();

  // The channel model has no controller-update handshake, so the testbench answers it here with the quiet
  // interface that the controller guarantees while the acknowledge is high.
  always @(posedge clk) begin
    if (!rst_n) ctrlupd_ack <= 1'b0;
    else ctrlupd_ack <= ctrlupd_req;
  end

  // controller timing on its own side of the unit
  logic [NUM_CH-1:0][31:0]          mon_violations;
  logic [NUM_CH-1:0][MON_RULES-1:0] mon_rule_fail;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_mon
    timing_mon u_timing_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .tim         (tim_now),
      .derate      (mon_derate[ch]),
      .dram_reset_n(dram_reset_n),
      .cmd_valid   (mc_cmd_valid[ch]),
      .cmd         (mc_cmd[ch]),
      .cs          (mc_cs[ch]),
      .bank        (mc_bank[ch]),
      .row         (mc_row[ch]),
      .op          (mc_op[ch]),
      .wrdata_en   (mc_wrdata_en[ch]),
      .rddata_en   (mc_rddata_en[ch]),
      .rule_fail   (mon_rule_fail[ch]),
      .violations  (mon_violations[ch])
    );
  end

  always @(posedge clk) begin
    model_violations = longint'(env_violations) + longint'(mon_violations[0]) + longint'(mon_violations[1]);
  end

  `include "sys_tb_mon.svh"

  sys_tb_test u_test ();

endmodule
