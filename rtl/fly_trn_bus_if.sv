interface fly_trn_bus_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // the unit's command, write-data and read-enable groups of one channel
  logic                  cmd_valid;
  cmd_e                  cmd;
  prim_e                 prim;
  logic [NUM_RANKS-1:0]  cs;
  logic [BANK_W-1:0]     bank;
  logic [ROW_W-1:0]      row;
  logic [COL_W-1:0]      col;
  logic [MA_W-1:0]       ma;
  logic [OP_W-1:0]       op;
  logic                  wrdata_en;
  logic [AXI_DATA_W-1:0] wrdata;
  logic [AXI_STRB_W-1:0] wrdata_mask;
  logic                  rddata_en;

  modport engine(
    output cmd_valid,
    output cmd,
    output prim,
    output cs,
    output bank,
    output row,
    output col,
    output ma,
    output op,
    output wrdata_en,
    output wrdata,
    output wrdata_mask,
    output rddata_en
  );
  modport mux(
    input cmd_valid,
    input cmd,
    input prim,
    input cs,
    input bank,
    input row,
    input col,
    input ma,
    input op,
    input wrdata_en,
    input wrdata,
    input wrdata_mask,
    input rddata_en
  );
endinterface
