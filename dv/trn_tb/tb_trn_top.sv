module tb_trn_top;
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import fly_tb_pkg::PERIOD_PS;
  import trn_tb_pkg::*;

  logic clk;
  logic trn_rst_n;
  logic mc_rst_n;

  // controller side
  logic [NUM_CH-1:0]                     mc_cmd_valid;
  logic [NUM_CH-1:0][3:0]                mc_cmd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]      mc_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]         mc_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]          mc_row;
  logic [NUM_CH-1:0][COL_W-1:0]          mc_col;
  logic [NUM_CH-1:0][MA_W-1:0]           mc_ma;
  logic [NUM_CH-1:0][OP_W-1:0]           mc_op;
  logic [NUM_CH-1:0]                     mc_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]     mc_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0]     mc_wrdata_mask;
  logic [NUM_CH-1:0]                     mc_rddata_en;
  logic [NUM_CH-1:0]                     mc_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]     mc_rddata;
  logic                                  mc_init_start;
  logic [SP_W-1:0]                       mc_init_freq;
  logic                                  mc_init_complete;
  logic                                  mc_phyupd_req;
  logic                                  mc_phyupd_ack;

  // phy side
  logic [NUM_CH-1:0]                     phy_cmd_valid;
  logic [NUM_CH-1:0][3:0]                phy_cmd;
  logic [NUM_CH-1:0][2:0]                phy_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]      phy_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]         phy_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]          phy_row;
  logic [NUM_CH-1:0][COL_W-1:0]          phy_col;
  logic [NUM_CH-1:0][MA_W-1:0]           phy_ma;
  logic [NUM_CH-1:0][OP_W-1:0]           phy_op;
  logic [NUM_CH-1:0]                     phy_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]     phy_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0]     phy_wrdata_mask;
  logic [NUM_CH-1:0]                     phy_rddata_en;
  logic [NUM_CH-1:0]                     phy_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]     phy_rddata;
  logic [NUM_CH-1:0][DMI_W-1:0]          phy_rddata_dmi;
  logic [NUM_CH-1:0]                     phy_sample_valid;
  logic [NUM_CH-1:0][15:0]               phy_sample;
  logic [NUM_CH-1:0][LANES-1:0]          phy_pd_valid;
  logic [NUM_CH-1:0][LANES-1:0]          phy_pd_late;
  logic [NUM_CH-1:0][LANES-1:0]          phy_gate_valid;
  logic [NUM_CH-1:0][LANES-1:0]          phy_gate_late;
  logic [NUM_CH-1:0][RANK_W-1:0]         phy_vote_rank;
  logic                                  pll_req;
  logic [SP_W-1:0]                       pll_freq;
  logic                                  pll_ack;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                       phy_ca_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                       phy_cs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]            phy_wr_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]            phy_gate_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]            phy_rd_dqs_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0]            phy_rd_vref_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_rd_dq_code;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code;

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
  logic                    irq;

  // clock of the set point that the pll model runs at
  int clk_sp;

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

  fly_trn_top u_dut (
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
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .pprot           (pprot),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq)
  );

  trn_tb_mc u_mc (
    .clk             (clk),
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
    .mc_phyupd_ack   (mc_phyupd_ack)
  );

  trn_tb_apb u_apb (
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
    .pslverr(pslverr)
  );

  trn_tb_cover u_cover (
    .clk             (clk),
    .trn_rst_n       (trn_rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_rddata_en    (mc_rddata_en),
    .mc_rddata_valid (mc_rddata_valid),
    .mc_init_start   (mc_init_start),
    .mc_init_freq    (mc_init_freq),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_prim        (phy_prim),
    .phy_cs          (phy_cs),
    .phy_ma          (phy_ma),
    .phy_op          (phy_op),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata),
    .pll_req         (pll_req),
    .pll_freq        (pll_freq),
    .pll_ack         (pll_ack),
    .phy_gate_code   (phy_gate_code),
    .phy_rd_dqs_code (phy_rd_dqs_code),
    .phy_wr_dq_code  (phy_wr_dq_code),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr)
  );

  `include "trn_tb_phy.svh"
  `include "trn_tb_mon.svh"

  trn_tb_test u_test ();

endmodule
