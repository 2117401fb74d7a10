module fly_trn_cmp
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,

  fly_trn_cfg_if.sink cfg,
  fly_trn_rd_if.cmp   rd,
  fly_trn_exp_if.cmp  exp,
  fly_trn_res_if.cmp  res
);

endmodule
