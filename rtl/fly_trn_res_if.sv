interface fly_trn_res_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // point results of one channel, held from res_valid until the next one
  logic               res_valid;
  logic [CH_BITS-1:0] res_pass;
  logic               res_timeout;

  // mode-register reads
  logic               mrr_valid;
  logic [RANK_W-1:0]  mrr_rank;
  logic [MA_W-1:0]    mrr_ma;
  logic [15:0]        mrr_data;

  // no transfer outstanding
  logic               idle;

  modport cmp(
    output res_valid,
    output res_pass,
    output res_timeout,
    output mrr_valid,
    output mrr_rank,
    output mrr_ma,
    output mrr_data,
    output idle
  );
  modport sink(
    input res_valid,
    input res_pass,
    input res_timeout,
    input mrr_valid,
    input mrr_rank,
    input mrr_ma,
    input mrr_data,
    input idle
  );
endinterface
