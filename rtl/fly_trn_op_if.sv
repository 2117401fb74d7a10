interface fly_trn_op_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // one operation for the command engine of a channel
  logic                 valid;
  logic                 ready;
  op_e                  op;
  step_e                step;
  logic [SP_W-1:0]      sp;
  logic [NUM_RANKS-1:0] cs;
  logic [MA_W-1:0]      ma;
  logic [OP_W-1:0]      operand;
  prim_e                prim;
  logic                 done;

  // the window was withdrawn: end the operation at once and cancel its enables still due
  logic                 halt;

  modport ctl(
    output valid,
    output op,
    output step,
    output sp,
    output cs,
    output ma,
    output operand,
    output prim,
    output halt,
    input  ready,
    input  done
  );
  modport engine(
    input  valid,
    input  op,
    input  step,
    input  sp,
    input  cs,
    input  ma,
    input  operand,
    input  prim,
    input  halt,
    output ready,
    output done
  );
endinterface
