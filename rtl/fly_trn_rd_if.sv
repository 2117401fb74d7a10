interface fly_trn_rd_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // read beats and samples of one channel that belong to the unit
  logic                  beat_valid;
  logic [AXI_DATA_W-1:0] beat;
  logic [DMI_W-1:0]      beat_dmi;
  logic                  sample_valid;
  logic [15:0]           sample;

  modport mux(
    output beat_valid,
    output beat,
    output beat_dmi,
    output sample_valid,
    output sample
  );
  modport cmp(
    input beat_valid,
    input beat,
    input beat_dmi,
    input sample_valid,
    input sample
  );
endinterface
