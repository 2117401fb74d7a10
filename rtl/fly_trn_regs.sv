module fly_trn_regs
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,

  input  logic                    psel,
  input  logic                    penable,
  input  logic                    pwrite,
  input  logic [APB_ADDR_W-1:0]   paddr,
  input  logic [APB_DATA_W-1:0]   pwdata,
  input  logic [APB_DATA_W/8-1:0] pstrb,
  input  logic [2:0]              pprot,
  output logic [APB_DATA_W-1:0]   prdata,
  output logic                    pready,
  output logic                    pslverr,
  output logic                    irq,

  fly_trn_cfg_if.regs             cfg,
  fly_trn_stat_if.regs            stat,
  fly_trn_win_if.regs             win
);

endmodule
