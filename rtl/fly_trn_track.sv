module fly_trn_track
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              mc_rst_n,

  input  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_pd_late,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_valid,
  input  logic [NUM_CH-1:0][LANES-1:0]      phy_gate_late,
  input  logic [NUM_CH-1:0][RANK_W-1:0]     phy_vote_rank,

  fly_trn_cfg_if.sink                       cfg,
  fly_trn_trk_if.track                      trk,
  fly_trn_res_if.sink                       res [NUM_CH],
  fly_trn_mon_if.sink                       mon,
  fly_trn_code_if.writer                    code,
  fly_trn_codes_if.sink                     codes,
  fly_trn_stat_if.track                     stat
);

endmodule
