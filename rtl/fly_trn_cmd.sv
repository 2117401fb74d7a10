module fly_trn_cmd
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,

  fly_trn_cfg_if.sink   cfg,
  fly_trn_op_if.engine  op,
  fly_trn_bus_if.engine bus,
  fly_trn_exp_if.engine exp
);

endmodule
