interface fly_seq_if;
  import fly_pkg::*;

  // sequencer side
  logic                  ref_hold;
  logic                  quiesce_req;
  logic                  cmd_valid;
  phy_cmd_t              cmd;

  // scheduler side
  logic                  quiesce_gnt;
  logic                  cmd_issued;
  logic                  rfc_busy;
  logic [NUM_RANKS-1:0]  rank_sr;

  modport seq(
    output ref_hold,
    output quiesce_req,
    output cmd_valid,
    output cmd,
    input  quiesce_gnt,
    input  cmd_issued,
    input  rfc_busy,
    input  rank_sr
  );
  modport sched(
    input  ref_hold,
    input  quiesce_req,
    input  cmd_valid,
    input  cmd,
    output quiesce_gnt,
    output cmd_issued,
    output rfc_busy,
    output rank_sr
  );
endinterface
