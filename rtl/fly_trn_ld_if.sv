interface fly_trn_ld_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // write-back of the active registers, or a load of a set point into them
  logic            req;
  logic            writeback;
  logic [SP_W-1:0] sp;
  logic            done;
  logic            partial;

  modport ctl(
    output req,
    output writeback,
    output sp,
    input  done,
    input  partial
  );
  modport store(
    input  req,
    input  writeback,
    input  sp,
    output done,
    output partial
  );
endinterface
