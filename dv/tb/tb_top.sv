module tb_top;

  timeunit 1ns;
  timeprecision 1ps;

  import fly_pkg::*;
  import fly_tb_pkg::*;
  import timing_mon_pkg::*;

  logic clk;
  logic rst_n;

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

  // apb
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

  // switch requests and interrupt
  logic            fc_req_valid;
  logic            fc_req_ready;
  logic [SP_W-1:0] fc_req_sp;
  logic            fc_rsp_valid;
  logic            fc_rsp_abort;
  logic            fc_rsp_fault;
  logic            irq;

  // phy
  logic [NUM_CH-1:0]                 phy_cmd_valid;
  logic [NUM_CH-1:0][3:0]            phy_cmd;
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
  logic                              phy_init_start;
  logic [SP_W-1:0]                   phy_init_freq;
  logic                              phy_init_complete;
  logic                              phy_ctrlupd_req;
  logic                              phy_ctrlupd_ack;
  logic                              phy_phyupd_req;
  logic                              phy_phyupd_ack;
  logic                              dram_reset_n;

  // a test withdraws the phy update request at the controller while the model keeps it raised
  logic                              model_phyupd_req;
  logic                              phyupd_withdraw = 1'b0;

  assign phy_phyupd_req = model_phyupd_req && !phyupd_withdraw;

  // clock, its period set by the phy model's set point
  int clk_sp;

  // constant delays per set point, so that every simulator sees them as never zero
  initial clk = 0;

  always begin
    case (clk_sp)
      1: begin
        #(PERIOD_PS[1] / 2 * 1ps) clk = 1;
        #((PERIOD_PS[1] - PERIOD_PS[1] / 2) * 1ps) clk = 0;
      end
      2: begin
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

  fly_top u_dut (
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
    .phy_cmd_valid    (phy_cmd_valid),
    .phy_cmd          (phy_cmd),
    .phy_cs           (phy_cs),
    .phy_bank         (phy_bank),
    .phy_row          (phy_row),
    .phy_col          (phy_col),
    .phy_ma           (phy_ma),
    .phy_op           (phy_op),
    .phy_wrdata_en    (phy_wrdata_en),
    .phy_wrdata       (phy_wrdata),
    .phy_wrdata_mask  (phy_wrdata_mask),
    .phy_rddata_en    (phy_rddata_en),
    .phy_rddata_valid (phy_rddata_valid),
    .phy_rddata       (phy_rddata),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .dram_reset_n     (dram_reset_n)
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

  // phy and dram
  logic [NUM_CH-1:0]                    dev_cmd_valid;
  logic [NUM_CH-1:0][3:0]               dev_cmd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]     dev_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]        dev_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]         dev_row;
  logic [NUM_CH-1:0][COL_W-1:0]         dev_col;
  logic [NUM_CH-1:0][MA_W-1:0]          dev_ma;
  logic [NUM_CH-1:0][OP_W-1:0]          dev_op;
  logic [NUM_CH-1:0]                    dev_wr_valid;
  logic [NUM_CH-1:0][CHUNK_W-1:0]       dev_wr_data;
  logic [NUM_CH-1:0][CHUNK_STRB_W-1:0]  dev_wr_mask;
  logic [NUM_CH-1:0]                    dev_rd_valid;
  logic [NUM_CH-1:0][CHUNK_W-1:0]       dev_rd_data;
  logic [NUM_SP-1:0][7:0]               sp_wrlat;
  logic [NUM_SP-1:0][7:0]               sp_rddata_en;
  logic [NUM_SP-1:0][7:0]               sp_rdlat;
  logic [SP_W-1:0]                      phy_sp;
  logic [SP_W-1:0]                      phy_clock_sp;
  logic                                 phy_rst_n;
  int unsigned                          phy_violations;
  int unsigned                          dev_violations[NUM_CH];
  logic [NUM_CH-1:0][31:0]              mon_violations;
  logic [NUM_CH-1:0][MON_RULES-1:0]     mon_rule_fail;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]     fsp_op;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]     fsp_wr;
  timing_t                              tim_now;
  timing_t                              tim_dram;

  // the phy keeps its own reset, released once at the start
  initial begin
    phy_rst_n = 0;
    repeat (3) @(posedge clk);
    phy_rst_n <= 1;
  end

  // the phy follows the latencies the test has programmed, where 0 acts as 1
  always_comb begin
    for (int sp = 0; sp < NUM_SP; sp++) begin
      sp_wrlat[sp] = tim_bank[sp].wrlat == 0 ? 8'd1 : tim_bank[sp].wrlat;
      sp_rddata_en[sp] = tim_bank[sp].rddata_en == 0 ? 8'd1 : tim_bank[sp].rddata_en;
      sp_rdlat[sp] = tim_bank[sp].rdlat;
    end
  end

  always_comb clk_sp = int'(phy_clock_sp);

  // the monitor checks the bank in force, the device the nanosecond values of the profile
  always_comb tim_now = tim_bank[phy_clock_sp];
  assign tim_dram = profile(0);

  // the phy model drops its transfers at a controller reset, but a phy that keeps its own reset returns the read
  // beats it owes; with phy_returns_owed set, those beats reach the controller from its reset on
  logic [NUM_CH-1:0]                    model_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    model_rddata;
  logic                                 phy_returns_owed = 1'b0;
  logic                                 owed_window;
  logic [NUM_CH-1:0][31:0]              rddata_en_history;
  int                                   owed_beats;

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      rddata_en_history[ch] <= {rddata_en_history[ch][30:0], phy_rddata_en[ch] === 1'b1};
    end
    if (!phy_returns_owed) owed_window <= 1'b0;
    else if (!rst_n) owed_window <= 1'b1;
  end

  always_comb begin
    int latency;
    latency = sp_rdlat[phy_sp] < 1 ? 1 : int'(sp_rdlat[phy_sp]);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      phy_rddata_valid[ch] = owed_window === 1'b1 ? rddata_en_history[ch][latency-1] : model_rddata_valid[ch];
      phy_rddata[ch] = owed_window === 1'b1 ? '0 : model_rddata[ch];
    end
  end

  always @(posedge clk) begin
    if (owed_window === 1'b1) begin
      for (int ch = 0; ch < NUM_CH; ch++) owed_beats += int'(phy_rddata_valid[ch]);
    end
  end

  phy_model u_phy (
    .clk              (clk),
    .rst_n            (phy_rst_n),
    .ctrl_rst_n       (rst_n),
    .sp_wrlat         (sp_wrlat),
    .sp_rddata_en     (sp_rddata_en),
    .sp_rdlat         (sp_rdlat),
    .phy_cmd_valid    (phy_cmd_valid),
    .phy_cmd          (phy_cmd),
    .phy_cs           (phy_cs),
    .phy_bank         (phy_bank),
    .phy_row          (phy_row),
    .phy_col          (phy_col),
    .phy_ma           (phy_ma),
    .phy_op           (phy_op),
    .phy_wrdata_en    (phy_wrdata_en),
    .phy_wrdata       (phy_wrdata),
    .phy_wrdata_mask  (phy_wrdata_mask),
    .phy_rddata_en    (phy_rddata_en),
    .phy_rddata_valid (model_rddata_valid),
    .phy_rddata       (model_rddata),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .phy_phyupd_req   (model_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .dev_cmd_valid    (dev_cmd_valid),
    .dev_cmd          (dev_cmd),
    .dev_cs           (dev_cs),
    .dev_bank         (dev_bank),
    .dev_row          (dev_row),
    .dev_col          (dev_col),
    .dev_ma           (dev_ma),
    .dev_op           (dev_op),
    .dev_wr_valid     (dev_wr_valid),
    .dev_wr_data      (dev_wr_data),
    .dev_wr_mask      (dev_wr_mask),
    .dev_rd_valid     (dev_rd_valid),
    .dev_rd_data      (dev_rd_data),
    .sp               (phy_sp),
    .clock_sp         (phy_clock_sp),
    .init_cycles      (phy_knobs.init_cycles),
    .init_no_answer   (phy_knobs.init_no_answer),
    .init_no_finish   (phy_knobs.init_no_finish),
    .ctrlupd_cycles   (phy_knobs.ctrlupd_cycles),
    .ctrlupd_no_answer(phy_knobs.ctrlupd_no_answer),
    .phyupd_request   (phy_knobs.phyupd_request),
    .phyupd_cycles    (phy_knobs.phyupd_cycles),
    .phyupd_stuck     (phy_knobs.phyupd_stuck),
    .violations       (phy_violations)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    lpddr4_dev #(
      .CHANNEL(ch)
    ) u_dev (
      .clk         (clk),
      .dram_reset_n(dram_reset_n),
      .byte_mode   (dev_cfg.byte_mode),
      .ref_per_bank(dev_cfg.ref_per_bank),
      .tim         (tim_dram),
      .tck_ns      (real'(PERIOD_PS[0]) / 1000.0),
      .mr4         (mr4_code),
      .cmd_valid   (dev_cmd_valid[ch]),
      .cmd         (dev_cmd[ch]),
      .cs          (dev_cs[ch]),
      .bank        (dev_bank[ch]),
      .row         (dev_row[ch]),
      .col         (dev_col[ch]),
      .ma          (dev_ma[ch]),
      .op          (dev_op[ch]),
      .wr_valid    (dev_wr_valid[ch]),
      .wr_data     (dev_wr_data[ch]),
      .wr_mask     (dev_wr_mask[ch]),
      .rd_valid    (dev_rd_valid[ch]),
      .rd_data     (dev_rd_data[ch]),
      .rd_dmi      (),
      .prim_valid  (1'b0),
      .prim        (3'd0),
      .dqs2dq_fs   ('0),
      .echo_valid  (),
      .echo        (),
      .cbt_mode    (),
      .wl_mode     (),
      .vref_ca     (),
      .vref_dq     (),
      .fsp_op      (fsp_op[ch]),
      .fsp_wr      (fsp_wr[ch]),
      .violations  (dev_violations[ch])
    );

    timing_mon u_timing_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .tim         (tim_now),
      .derate      (mon_derate[ch]),
      .dram_reset_n(dram_reset_n),
      .cmd_valid   (phy_cmd_valid[ch]),
      .cmd         (phy_cmd[ch]),
      .cs          (phy_cs[ch]),
      .bank        (phy_bank[ch]),
      .row         (phy_row[ch]),
      .op          (phy_op[ch]),
      .wrdata_en   (phy_wrdata_en[ch]),
      .rddata_en   (phy_rddata_en[ch]),
      .rule_fail   (mon_rule_fail[ch]),
      .violations  (mon_violations[ch])
    );
  end

  // derating as the monitor sees it: from an MR4 read whose code the reset MR4 table derates until the next MR4
  // read of that rank, for the whole channel, because the controller derates per channel
  localparam logic [7:0][3:0] MR4_TABLE_RESET = 32'hc401_2333;

  logic [NUM_CH-1:0][NUM_RANKS-1:0] rank_hot;

  always @(posedge clk) begin
    if (!rst_n || dram_reset_n !== 1'b1) begin
      rank_hot <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch] === 1'b1 && phy_cmd[ch] == CMD_MRR && phy_ma[ch] == MA_W'(4)) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            if (phy_cs[ch][r]) begin
              logic [2:0] code;
              code = mr4_code[r][0][2:0];
              if (dev_cfg.byte_mode && mr4_code[r][1][2:0] > code) code = mr4_code[r][1][2:0];
              rank_hot[ch][r] <= MR4_TABLE_RESET[code][MR4T_DERATE];
            end
          end
        end
      end
    end
  end

  // the package gives the flag an initial value, so a plain always block drives it rather than always_comb
  always @* begin
    for (int ch = 0; ch < NUM_CH; ch++) mon_derate[ch] = |rank_hot[ch];
  end

  // model findings reach the test's verdict
  always @(posedge clk) begin
    model_violations = longint'(phy_violations) + longint'(dev_violations[0]) + longint'(dev_violations[1]) +
                       longint'(mon_violations[0]) + longint'(mon_violations[1]);
  end

  // commands of channel 0 by rank, the swap cycle and the phy update acknowledge, for the rule checks
  longint ch0_refab_rank0;
  longint ch0_rank1_last;
  longint ch0_refpb_rank1[$];
  longint mr13_cycle[NUM_CH];
  longint swap_cycle;
  logic   init_start_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_start_q <= 1'b0;
    end else begin
      init_start_q <= phy_init_start;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch] === 1'b1 && phy_cmd[ch] == CMD_MRW && phy_ma[ch] == MA_W'(13)) begin
          mr13_cycle[ch] = cycle;
        end
      end

      // the swap-marked MR13 is the last MRW of MR13 before the frequency-change handshake
      if (phy_init_start === 1'b1 && !init_start_q) begin
        swap_cycle = mr13_cycle[0] > mr13_cycle[1] ? mr13_cycle[0] : mr13_cycle[1];
      end
      if (phy_cmd_valid[0] === 1'b1) begin
        if (phy_cmd[0] == CMD_REFAB && phy_cs[0][0]) ch0_refab_rank0++;
        if (phy_cs[0][1] === 1'b1) begin
          ch0_rank1_last = cycle;
          if (phy_cmd[0] == CMD_REFPB) ch0_refpb_rank1.push_back(cycle);
        end
      end
    end
  end

  // phy update acknowledge: it may rise only after a cycle in which the request was high
  bit   phyupd_watch;
  logic phyupd_req_prev;
  logic phyupd_ack_prev;
  int   phyupd_late_acks;

  always @(negedge clk) begin
    if (phyupd_watch && rst_n && phy_phyupd_ack === 1'b1 && phyupd_ack_prev !== 1'b1 &&
        phyupd_req_prev !== 1'b1) begin
      phyupd_late_acks++;
      tb_error($sformatf("phy_phyupd_ack raised in cycle %0d after phy_phyupd_req was low", cycle));
    end
    phyupd_req_prev = phy_phyupd_req;
    phyupd_ack_prev = phy_phyupd_ack;
  end

  fly_tb_phy_mon u_phy_mon (
    .clk             (clk),
    .rst_n           (rst_n),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_cs          (phy_cs),
    .phy_bank        (phy_bank),
    .phy_row         (phy_row),
    .phy_col         (phy_col),
    .phy_ma          (phy_ma),
    .phy_op          (phy_op),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata      (phy_rddata),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_init_start  (phy_init_start),
    .phy_ctrlupd_req (phy_ctrlupd_req),
    .phy_phyupd_ack  (phy_phyupd_ack),
    .dram_reset_n    (dram_reset_n)
  );

  fly_tb_cover u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .awid             (s_axi_awid),
    .awaddr           (s_axi_awaddr),
    .awlen            (s_axi_awlen),
    .awsize           (s_axi_awsize),
    .awburst          (s_axi_awburst),
    .awvalid          (s_axi_awvalid),
    .awready          (s_axi_awready),
    .wstrb            (s_axi_wstrb),
    .wvalid           (s_axi_wvalid),
    .wready           (s_axi_wready),
    .bvalid           (s_axi_bvalid),
    .bready           (s_axi_bready),
    .arid             (s_axi_arid),
    .araddr           (s_axi_araddr),
    .arlen            (s_axi_arlen),
    .arsize           (s_axi_arsize),
    .arburst          (s_axi_arburst),
    .arqos            (s_axi_arqos),
    .arvalid          (s_axi_arvalid),
    .arready          (s_axi_arready),
    .rid              (s_axi_rid),
    .rresp            (s_axi_rresp),
    .rvalid           (s_axi_rvalid),
    .rready           (s_axi_rready),
    .phy_cmd_valid    (phy_cmd_valid),
    .phy_cmd          (phy_cmd),
    .phy_cs           (phy_cs),
    .phy_bank         (phy_bank),
    .phy_row          (phy_row),
    .phy_col          (phy_col),
    .phy_ma           (phy_ma),
    .phy_op           (phy_op),
    .phy_rddata_valid (phy_rddata_valid),
    .phy_rddata       (phy_rddata),
    .phy_init_start   (phy_init_start),
    .phy_init_complete(phy_init_complete),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .fc_req_valid     (fc_req_valid),
    .fc_req_ready     (fc_req_ready),
    .fc_req_sp        (fc_req_sp),
    .fc_rsp_valid     (fc_rsp_valid),
    .fc_rsp_abort     (fc_rsp_abort),
    .fc_rsp_fault     (fc_rsp_fault),
    .clock_sp         (phy_clock_sp)
  );

  fly_tb_test u_test (
    .clk              (clk),
    .rst_n            (rst_n),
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
    .phy_cmd_valid    (phy_cmd_valid),
    .phy_cmd          (phy_cmd),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .clock_sp         (phy_clock_sp)
  );

  // concurrent forms of the proved properties
  fly_sva_bind u_sva_bind ();

endmodule
