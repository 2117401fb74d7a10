module fly_trn_top
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                                   clk,
  input  logic                                                   trn_rst_n,
  input  logic                                                   mc_rst_n,

  // controller side: command, write data, read data
  input  logic [NUM_CH-1:0]                                      mc_cmd_valid,
  input  logic [NUM_CH-1:0][3:0]                                 mc_cmd,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]                       mc_cs,
  input  logic [NUM_CH-1:0][BANK_W-1:0]                          mc_bank,
  input  logic [NUM_CH-1:0][ROW_W-1:0]                           mc_row,
  input  logic [NUM_CH-1:0][COL_W-1:0]                           mc_col,
  input  logic [NUM_CH-1:0][MA_W-1:0]                            mc_ma,
  input  logic [NUM_CH-1:0][OP_W-1:0]                            mc_op,
  input  logic [NUM_CH-1:0]                                      mc_wrdata_en,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]                      mc_wrdata,
  input  logic [NUM_CH-1:0][AXI_STRB_W-1:0]                      mc_wrdata_mask,
  input  logic [NUM_CH-1:0]                                      mc_rddata_en,
  output logic [NUM_CH-1:0]                                      mc_rddata_valid,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]                      mc_rddata,

  // controller side: frequency change and phy update
  input  logic                                                   mc_init_start,
  input  logic [SP_W-1:0]                                        mc_init_freq,
  output logic                                                   mc_init_complete,
  output logic                                                   mc_phyupd_req,
  input  logic                                                   mc_phyupd_ack,

  // phy datapath: command and primitives
  output logic [NUM_CH-1:0]                                      phy_cmd_valid,
  output logic [NUM_CH-1:0][3:0]                                 phy_cmd,
  output logic [NUM_CH-1:0][2:0]                                 phy_prim,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]                       phy_cs,
  output logic [NUM_CH-1:0][BANK_W-1:0]                          phy_bank,
  output logic [NUM_CH-1:0][ROW_W-1:0]                           phy_row,
  output logic [NUM_CH-1:0][COL_W-1:0]                           phy_col,
  output logic [NUM_CH-1:0][MA_W-1:0]                            phy_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]                            phy_op,

  // phy datapath: write and read data
  output logic [NUM_CH-1:0]                                      phy_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]                      phy_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0]                      phy_wrdata_mask,
  output logic [NUM_CH-1:0]                                      phy_rddata_en,
  input  logic [NUM_CH-1:0]                                      phy_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]                      phy_rddata,
  input  logic [NUM_CH-1:0][DMI_W-1:0]                           phy_rddata_dmi,

  // phy datapath: sampled levels and votes
  input  logic [NUM_CH-1:0]                                      phy_sample_valid,
  input  logic [NUM_CH-1:0][15:0]                                phy_sample,
  input  logic [NUM_CH-1:0][LANES-1:0]                           phy_pd_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]                           phy_pd_late,
  input  logic [NUM_CH-1:0][LANES-1:0]                           phy_gate_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]                           phy_gate_late,
  input  logic [NUM_CH-1:0][RANK_W-1:0]                          phy_vote_rank,

  // pll
  output logic                                                   pll_req,
  output logic [SP_W-1:0]                                        pll_freq,
  input  logic                                                   pll_ack,

  // delay and reference-voltage codes, per channel and rank
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                      phy_ca_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                      phy_cs_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]           phy_wr_dqs_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]           phy_gate_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]           phy_rd_dqs_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]           phy_rd_vref_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_rd_dq_code,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code,

  // apb4 slave
  input  logic                                                   psel,
  input  logic                                                   penable,
  input  logic                                                   pwrite,
  input  logic [APB_ADDR_W-1:0]                                  paddr,
  input  logic [APB_DATA_W-1:0]                                  pwdata,
  input  logic [APB_DATA_W/8-1:0]                                pstrb,
  input  logic [2:0]                                             pprot,
  output logic [APB_DATA_W-1:0]                                  prdata,
  output logic                                                   pready,
  output logic                                                   pslverr,

  output logic                                                   irq
);

  fly_trn_cfg_if   u_cfg_if ();
  fly_trn_stat_if  u_stat_if ();
  fly_trn_win_if   u_win_if ();
  fly_trn_own_if   u_own_if ();
  fly_trn_mon_if   u_mon_if ();
  fly_trn_eye_if   u_eye_if ();
  fly_trn_code_if  u_eye_code_if ();
  fly_trn_code_if  u_trk_code_if ();
  fly_trn_trial_if u_trial_if ();
  fly_trn_codes_if u_codes_if ();
  fly_trn_ld_if    u_ld_if ();
  fly_trn_trk_if   u_trk_if ();
  fly_trn_drift_if u_drift_if ();
  fly_trn_op_if    u_op_if [NUM_CH] ();
  fly_trn_bus_if   u_bus_if [NUM_CH] ();
  fly_trn_rd_if    u_rd_if [NUM_CH] ();
  fly_trn_exp_if   u_exp_if [NUM_CH] ();
  fly_trn_res_if   u_res_if [NUM_CH] ();

  // registers
  fly_trn_regs u_regs (
    .clk    (clk),
    .rst_n  (trn_rst_n),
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
    .irq    (irq),
    .cfg    (u_cfg_if.regs),
    .stat   (u_stat_if.regs),
    .win    (u_win_if.regs)
  );

  // sequencer
  fly_trn_ctl u_ctl (
    .clk             (clk),
    .rst_n           (trn_rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_init_start   (mc_init_start),
    .mc_init_freq    (mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .cfg             (u_cfg_if.sink),
    .stat            (u_stat_if.ctl),
    .own             (u_own_if.ctl),
    .op              (u_op_if),
    .res             (u_res_if),
    .eye             (u_eye_if.ctl),
    .trial           (u_trial_if.ctl),
    .codes           (u_codes_if.sink),
    .ld              (u_ld_if.ctl),
    .trk             (u_trk_if.ctl)
  );

  // command engines and comparators
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    fly_trn_cmd u_cmd (
      .clk  (clk),
      .rst_n(trn_rst_n),
      .cfg  (u_cfg_if.sink),
      .op   (u_op_if[c].engine),
      .bus  (u_bus_if[c].engine),
      .exp  (u_exp_if[c].engine)
    );

    fly_trn_cmp u_cmp (
      .clk  (clk),
      .rst_n(trn_rst_n),
      .cfg  (u_cfg_if.sink),
      .rd   (u_rd_if[c].cmp),
      .exp  (u_exp_if[c].cmp),
      .res  (u_res_if[c].cmp)
    );
  end

  // eye finder
  fly_trn_eye u_eye (
    .clk  (clk),
    .rst_n(trn_rst_n),
    .eye  (u_eye_if.eye),
    .res  (u_res_if),
    .code (u_eye_code_if.writer),
    .stat (u_stat_if.eye)
  );

  // code store
  fly_trn_store u_store (
    .clk     (clk),
    .rst_n   (trn_rst_n),
    .cfg     (u_cfg_if.sink),
    .eye_code(u_eye_code_if.store),
    .trk_code(u_trk_code_if.store),
    .win     (u_win_if.store),
    .trial   (u_trial_if.store),
    .ld      (u_ld_if.store),
    .drift   (u_drift_if.store),
    .mon     (u_mon_if.sink),
    .codes   (u_codes_if.store),
    .stat    (u_stat_if.store)
  );

  // tracker
  fly_trn_track u_track (
    .clk           (clk),
    .rst_n         (trn_rst_n),
    .mc_rst_n      (mc_rst_n),
    .phy_pd_valid  (phy_pd_valid),
    .phy_pd_late   (phy_pd_late),
    .phy_gate_valid(phy_gate_valid),
    .phy_gate_late (phy_gate_late),
    .phy_vote_rank (phy_vote_rank),
    .cfg           (u_cfg_if.sink),
    .trk           (u_trk_if.track),
    .res           (u_res_if),
    .mon           (u_mon_if.sink),
    .code          (u_trk_code_if.writer),
    .codes         (u_codes_if.sink),
    .drift         (u_drift_if.track),
    .stat          (u_stat_if.track)
  );

  // mission mux
  fly_trn_mux u_mux (
    .clk             (clk),
    .rst_n           (trn_rst_n),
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
    .own             (u_own_if.mux),
    .bus             (u_bus_if),
    .rd              (u_rd_if),
    .mon             (u_mon_if.mux)
  );

  // phy codes
  for (genvar c = 0; c < NUM_CH; c++) begin : g_code_ch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_code_rank
      assign phy_ca_code[c][r]      = u_codes_if.drive[c][r].ca;
      assign phy_cs_code[c][r]      = u_codes_if.drive[c][r].cs;
      assign phy_wr_dqs_code[c][r]  = u_codes_if.drive[c][r].wr_dqs;
      assign phy_gate_code[c][r]    = u_codes_if.drive[c][r].gate;
      assign phy_rd_dqs_code[c][r]  = u_codes_if.drive[c][r].rd_dqs;
      assign phy_rd_vref_code[c][r] = u_codes_if.drive[c][r].rd_vref;
      assign phy_rd_dq_code[c][r]   = u_codes_if.drive[c][r].rd_dq;
      assign phy_wr_dq_code[c][r]   = u_codes_if.drive[c][r].wr_dq;
    end
  end

endmodule
