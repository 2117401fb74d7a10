interface fly_ref_if;
  import fly_pkg::*;

  // refresh and power requests
  logic                                  req_valid;
  cmd_e                                  req_cmd;
  logic [RANK_W-1:0]                     req_rank;
  logic [BANK_W-1:0]                     req_bank;
  logic                                  req_forced;
  logic [NUM_RANKS-1:0]                  rank_pd;
  logic [NUM_RANKS-1:0]                  rank_sr;
  logic                                  derate;

  // what the scheduler did and sees
  logic                                  req_ack;
  logic                                  cmd_valid;
  phy_cmd_t                              cmd;
  logic [NUM_RANKS-1:0]                  rank_pending;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]   bank_pending;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]   bank_hp;

  modport refresh(
    output req_valid,
    output req_cmd,
    output req_rank,
    output req_bank,
    output req_forced,
    output rank_pd,
    output rank_sr,
    output derate,
    input  req_ack,
    input  cmd_valid,
    input  cmd,
    input  rank_pending,
    input  bank_pending,
    input  bank_hp
  );
  modport sched(
    input  req_valid,
    input  req_cmd,
    input  req_rank,
    input  req_bank,
    input  req_forced,
    input  rank_pd,
    input  rank_sr,
    input  derate,
    output req_ack,
    output cmd_valid,
    output cmd,
    output rank_pending,
    output bank_pending,
    output bank_hp
  );
endinterface
