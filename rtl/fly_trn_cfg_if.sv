interface fly_trn_cfg_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  trn_cfg_t cfg;

  // command pulses, one cycle each
  logic     start;
  logic     abort;
  logic     fill;
  logic     recenter;
  logic     osc_now;

  modport regs(
    output cfg,
    output start,
    output abort,
    output fill,
    output recenter,
    output osc_now
  );
  modport sink(
    input cfg,
    input start,
    input abort,
    input fill,
    input recenter,
    input osc_now
  );
endinterface
