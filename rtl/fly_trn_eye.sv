module fly_trn_eye
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,

  fly_trn_eye_if.eye     eye,
  fly_trn_res_if.sink    res [NUM_CH],
  fly_trn_code_if.writer code,
  fly_trn_stat_if.eye    stat
);

endmodule
