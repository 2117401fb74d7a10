interface fly_trn_exp_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // one transfer whose data or sample the comparator checks, pushed as its command issues
  logic              valid;
  exp_e              kind;
  logic [CA_W-1:0]   pattern;
  logic [RANK_W-1:0] rank;
  logic [MA_W-1:0]   ma;
  logic              first;
  logic              last;

  // no room for a push in the next cycle
  logic              full;

  modport engine(
    output valid,
    output kind,
    output pattern,
    output rank,
    output ma,
    output first,
    output last,
    input  full
  );
  modport cmp(
    input valid,
    input kind,
    input pattern,
    input rank,
    input ma,
    input first,
    input last,
    output full
  );
endinterface
