interface fly_qs_if;
  import fly_pkg::*;

  // schedulable entries; older[i][j] is set when entry j is older than entry i
  logic [RDQ_DEPTH-1:0]                rd_valid;
  rdq_entry_t [RDQ_DEPTH-1:0]          rd_entry;
  logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older;

  logic [WRQ_DEPTH-1:0]                wr_valid;
  wrq_entry_t [WRQ_DEPTH-1:0]          wr_entry;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older;
  logic [WRQ_IDX_W:0]                  wr_count;

  // banks of high-priority reads that still have chunks to enter
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] rd_hp_keep;

  // cas or forward issued this cycle
  logic                                rd_issue;
  logic [RDQ_IDX_W-1:0]                rd_issue_idx;
  logic                                wr_issue;
  logic [WRQ_IDX_W-1:0]                wr_issue_idx;

  modport queue(
    output rd_valid,
    output rd_entry,
    output rd_older,
    output wr_valid,
    output wr_entry,
    output wr_older,
    output wr_count,
    output rd_hp_keep,
    input  rd_issue,
    input  rd_issue_idx,
    input  wr_issue,
    input  wr_issue_idx
  );
  modport sched(
    input  rd_valid,
    input  rd_entry,
    input  rd_older,
    input  wr_valid,
    input  wr_entry,
    input  wr_older,
    input  wr_count,
    input  rd_hp_keep,
    output rd_issue,
    output rd_issue_idx,
    output wr_issue,
    output wr_issue_idx
  );
endinterface
