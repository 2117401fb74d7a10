interface fly_trn_trk_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // tracker requests and rank state
  logic                             osc_req;
  logic                             rd_req;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] sr;
  logic                             osc_done;
  logic                             rd_done;

  // sequencer side
  logic                             osc_go;
  logic                             osc_base;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] osc_ranks;
  logic                             osc_end;
  logic                             osc_abort;
  logic                             rd_go;
  logic                             switched;
  logic                             fc_busy;

  modport track(
    output osc_req,
    output rd_req,
    output sr,
    output osc_done,
    output rd_done,
    input  osc_go,
    input  osc_base,
    input  osc_ranks,
    input  osc_end,
    input  osc_abort,
    input  rd_go,
    input  switched,
    input  fc_busy
  );
  modport ctl(
    input  osc_req,
    input  rd_req,
    input  sr,
    input  osc_done,
    input  rd_done,
    output osc_go,
    output osc_base,
    output osc_ranks,
    output osc_end,
    output osc_abort,
    output rd_go,
    output switched,
    output fc_busy
  );
endinterface
