interface fly_trn_code_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // one code write into the store
  logic                 valid;
  logic                 ready;
  logic [SP_W-1:0]      sp;
  logic [CH_W-1:0]      ch;
  logic [RANK_W-1:0]    rank;
  field_e               field;
  logic [BIT_IDX_W-1:0] index;
  logic                 delta;
  logic [VALUE_W-1:0]   value;
  logic                 clamped;

  modport writer(
    output valid,
    output sp,
    output ch,
    output rank,
    output field,
    output index,
    output delta,
    output value,
    input  ready,
    input  clamped
  );
  modport store(
    input  valid,
    input  sp,
    input  ch,
    input  rank,
    input  field,
    input  index,
    input  delta,
    input  value,
    output ready,
    output clamped
  );
endinterface
