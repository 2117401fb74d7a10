module fly_seq
  import fly_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  fly_cfg_if.unit         cfg,
  fly_seq_regs_if.seq     regs,
  fly_seq_if.seq          seq [NUM_CH],
  fly_mrr_if.sink         mrr [NUM_CH],
  fly_status_if.sink      status [NUM_CH],
  input  logic            fc_req_valid,
  output logic            fc_req_ready,
  input  logic [SP_W-1:0] fc_req_sp,
  output logic            fc_rsp_valid,
  output logic            fc_rsp_abort,
  output logic            phy_init_start,
  output logic [SP_W-1:0] phy_init_freq,
  input  logic            phy_init_complete,
  output logic            phy_ctrlupd_req,
  input  logic            phy_ctrlupd_ack,
  input  logic            phy_phyupd_req,
  output logic            phy_phyupd_ack,
  output logic            dram_reset_n
);
endmodule
