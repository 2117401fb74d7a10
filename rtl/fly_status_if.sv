interface fly_status_if;
  import fly_pkg::*;

  // refresh unit
  logic [NUM_RANKS-1:0][3:0] debt;
  logic                      derate;
  logic [NUM_RANKS-1:0]      pd;
  logic [NUM_RANKS-1:0]      sr;
  logic                      ev_overtemp;
  logic                      ev_overdue;

  // frequency-switch dispatch
  logic                      switch_ok;
  logic                      switch_wait;

  // command queue
  logic [RDQ_IDX_W:0]        rdq_count;
  logic [WRQ_IDX_W:0]        wrq_count;

  modport refresh(
    output debt,
    output derate,
    output pd,
    output sr,
    output ev_overtemp,
    output ev_overdue,
    output switch_ok,
    input  switch_wait
  );
  modport queue(output rdq_count, output wrq_count);
  modport seq(
    input  debt,
    input  derate,
    input  pd,
    input  sr,
    input  ev_overtemp,
    input  ev_overdue,
    input  rdq_count,
    input  wrq_count,
    input  switch_ok,
    output switch_wait
  );
  modport sink(
    input debt,
    input derate,
    input pd,
    input sr,
    input ev_overtemp,
    input ev_overdue,
    input rdq_count,
    input wrq_count,
    input switch_ok
  );
endinterface
