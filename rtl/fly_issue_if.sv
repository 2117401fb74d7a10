interface fly_issue_if;
  import fly_pkg::*;

  // data-moving command, valid in the cycle it is on the phy command output
  logic                  valid;
  cmd_e                  cmd;
  tag_kind_e             kind;
  logic [PORT_W-1:0]     port;
  logic [SLOT_W-1:0]     slot;
  logic [WRQ_IDX_W-1:0]  widx;
  logic [RANK_W-1:0]     rank;
  mrr_dst_e              mrr_dst;

  modport sched(
    output valid,
    output cmd,
    output kind,
    output port,
    output slot,
    output widx,
    output rank,
    output mrr_dst
  );
  modport datapath(
    input valid,
    input cmd,
    input kind,
    input port,
    input slot,
    input widx,
    input rank,
    input mrr_dst
  );
endinterface
