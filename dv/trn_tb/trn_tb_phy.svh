  // phy channel model with one device per channel
  logic                                        phy_rst_n;
  logic                                        dram_reset_n;
  logic [SP_W-1:0]                             model_sp;
  logic [SP_W-1:0]                             clock_sp;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]            fsp_op;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]            fsp_wr;
  int unsigned                                 model_violations;
  logic [NUM_SP-1:0][7:0]                      sp_wrlat;
  logic [NUM_SP-1:0][7:0]                      sp_rddata_en;
  logic [NUM_SP-1:0][7:0]                      sp_rdlat;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][1:0][7:0]  mr4 = {NUM_CH * NUM_RANKS * 2{8'h03}};
  logic                                        byte_mode = 0;
  timing_t                                     tim0;
  real                                         tck0_ns = 1.875;

  initial begin
    tim0 = fly_tb_pkg::profile(0);
    for (int s = 0; s < NUM_SP; s++) begin
      sp_wrlat[s] = fly_tb_pkg::profile(s).wrlat;
      sp_rddata_en[s] = fly_tb_pkg::profile(s).rddata_en;
      sp_rdlat[s] = fly_tb_pkg::profile(s).rdlat;
    end
    phy_rst_n = 0;
    dram_reset_n = 0;
    repeat (4) @(posedge clk);
    phy_rst_n = 1;
  end

  assign clk_sp = int'(clock_sp);

  trn_phy_env u_phy (
    .clk             (clk),
    .rst_n           (phy_rst_n),
    .dram_reset_n    (dram_reset_n),
    .mc_rst_n        (mc_rst_n),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .byte_mode       (byte_mode),
    .ref_per_bank    (1'b0),
    .tim             (tim0),
    .tck_ns          (tck0_ns),
    .mr4             (mr4),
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
    .violations      (model_violations)
  );

  // the unit's own reads in flight are cut off by its reset
  always @(negedge trn_rst_n) u_phy.unit_reset();
