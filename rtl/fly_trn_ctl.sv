module fly_trn_ctl
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  logic            mc_rst_n,

  input  logic            mc_init_start,
  input  logic [SP_W-1:0] mc_init_freq,
  output logic            mc_init_complete,
  output logic            mc_phyupd_req,
  input  logic            mc_phyupd_ack,

  output logic            pll_req,
  output logic [SP_W-1:0] pll_freq,
  input  logic            pll_ack,

  fly_trn_cfg_if.sink     cfg,
  fly_trn_stat_if.ctl     stat,
  fly_trn_own_if.ctl      own,
  fly_trn_op_if.ctl       op    [NUM_CH],
  fly_trn_res_if.sink     res   [NUM_CH],
  fly_trn_eye_if.ctl      eye,
  fly_trn_trial_if.ctl    trial,
  fly_trn_codes_if.sink   codes,
  fly_trn_ld_if.ctl       ld,
  fly_trn_trk_if.ctl      trk
);

endmodule
