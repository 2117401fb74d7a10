interface fly_trn_own_if;
  // bus ownership between the sequencer and the mission mux
  logic take;
  logic owner;
  logic mc_rest;
  logic unit_rest;

  modport ctl(
    output take,
    input  owner,
    input  mc_rest,
    input  unit_rest
  );
  modport mux(
    input  take,
    output owner,
    output mc_rest,
    output unit_rest
  );
endinterface
