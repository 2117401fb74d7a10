module fv_refresh_sched
  import fly_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           fly_cfg_if.unit                        cfg,
           fly_qs_if.sched                        qs,
           fly_issue_if.sched                     issue,
           fly_seq_if.sched                       seq,

    // refresh candidates and rank states
    input  logic [NUM_RANKS-1:0]                  cand_valid,
    input  cmd_e [NUM_RANKS-1:0]                  cand_cmd,
    input  logic [NUM_RANKS-1:0][BANK_W-1:0]      cand_bank,
    input  logic [NUM_RANKS-1:0]                  cand_forced,
    input  logic [NUM_RANKS-1:0]                  cand_owed,
    input  logic [NUM_RANKS-1:0]                  rank_pd,
    input  logic [NUM_RANKS-1:0]                  rank_sr,
    input  logic [NUM_RANKS-1:0]                  rank_enable,
    input  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]   row_kept,
    input  logic                                  derate,

    // what the refresh unit sees
    output logic                                  req_valid,
    output cmd_e                                  req_cmd,
    output logic [RANK_W-1:0]                     req_rank,
    output logic [BANK_W-1:0]                     req_bank,
    output logic                                  req_ack,
    output logic                                  cmd_valid,
    output phy_cmd_t                              cmd,
    output logic [NUM_RANKS-1:0]                  rank_pending,
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0]   bank_pending,
    output logic [NUM_RANKS-1:0][NUM_BANKS-1:0]   bank_hp,

    output logic                                  phy_cmd_valid,
    output phy_cmd_t                              phy_cmd
);

  fly_ref_if refr ();

  // the arbiter's forced flag reaches only the scheduler
  fly_refresh_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .cand_valid (cand_valid),
      .cand_cmd   (cand_cmd),
      .cand_bank  (cand_bank),
      .cand_forced(cand_forced),
      .cand_owed  (cand_owed),
      .in_pd      (rank_pd),
      .in_sr      (rank_sr),
      .rank_enable(rank_enable),
      .row_kept   (row_kept),
      .req_ack    (refr.req_ack),
      .req_valid  (refr.req_valid),
      .req_cmd    (refr.req_cmd),
      .req_rank   (refr.req_rank),
      .req_bank   (refr.req_bank),
      .req_forced (refr.req_forced)
  );

  assign refr.rank_pd = rank_pd;
  assign refr.rank_sr = rank_sr;
  assign refr.derate  = derate;

  fly_sched u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .qs           (qs),
      .issue        (issue),
      .refr         (refr.sched),
      .seq          (seq),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd      (phy_cmd)
  );

  assign req_valid    = refr.req_valid;
  assign req_cmd      = refr.req_cmd;
  assign req_rank     = refr.req_rank;
  assign req_bank     = refr.req_bank;
  assign req_ack      = refr.req_ack;
  assign cmd_valid    = refr.cmd_valid;
  assign cmd          = refr.cmd;
  assign rank_pending = refr.rank_pending;
  assign bank_pending = refr.bank_pending;
  assign bank_hp      = refr.bank_hp;

endmodule
