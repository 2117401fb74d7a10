interface fly_rret_if;
  import fly_pkg::*;

  // reorder slot state of one port, halves written this cycle included
  logic [NUM_CH-1:0][SLOTS-1:0][1:0] half_valid;

  // beat read for the r register, combinational data
  logic [CH_W-1:0]                   rd_ch;
  logic [SLOT_W-1:0]                 rd_slot;
  logic                              rd_half;
  logic [AXI_DATA_W-1:0]             rd_data;

  // slot given back after its last beat
  logic                              release_valid;
  logic [CH_W-1:0]                   release_ch;
  logic [SLOT_W-1:0]                 release_slot;

  modport datapath(
    output half_valid,
    input  rd_ch,
    input  rd_slot,
    input  rd_half,
    output rd_data,
    input  release_valid,
    input  release_ch,
    input  release_slot
  );
  modport fe(
    input  half_valid,
    output rd_ch,
    output rd_slot,
    output rd_half,
    input  rd_data,
    output release_valid,
    output release_ch,
    output release_slot
  );
endinterface
