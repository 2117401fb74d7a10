interface fly_wbuf_if;
  import fly_pkg::*;

  // beat into the write buffer
  logic                      wr_valid;
  logic [WRQ_IDX_W-1:0]      wr_idx;
  logic                      wr_half;
  logic                      wr_first;
  logic [AXI_DATA_W-1:0]     wr_data;
  logic [AXI_STRB_W-1:0]     wr_strb;

  // entry state
  logic [WRQ_DEPTH-1:0]      strb_full;
  logic [WRQ_DEPTH-1:0]      pending;

  modport queue(
    output wr_valid,
    output wr_idx,
    output wr_half,
    output wr_first,
    output wr_data,
    output wr_strb,
    input  strb_full,
    input  pending
  );
  modport datapath(
    input  wr_valid,
    input  wr_idx,
    input  wr_half,
    input  wr_first,
    input  wr_data,
    input  wr_strb,
    output strb_full,
    output pending
  );
endinterface
