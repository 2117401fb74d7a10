interface fly_mrr_if;
  import fly_pkg::*;

  // mode-register read result, bytes 0 and 1 of the first data word
  logic                  valid;
  mrr_dst_e              dst;
  logic [RANK_W-1:0]     rank;
  logic [15:0]           data;

  modport datapath(output valid, output dst, output rank, output data);
  modport sink(input valid, input dst, input rank, input data);
endinterface
