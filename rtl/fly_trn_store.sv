module fly_trn_store
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,

  fly_trn_cfg_if.sink    cfg,
  fly_trn_code_if.store  eye_code,
  fly_trn_code_if.store  trk_code,
  fly_trn_win_if.store   win,
  fly_trn_trial_if.store trial,
  fly_trn_ld_if.store    ld,
  fly_trn_codes_if.store codes,
  fly_trn_stat_if.store  stat
);

endmodule
