interface fly_trn_mon_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // controller commands as they pass, read and write bursts in flight on the phy side, and the bus owner
  logic [NUM_CH-1:0]                mc_cmd_valid;
  cmd_e [NUM_CH-1:0]                mc_cmd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] mc_cs;
  logic [NUM_CH-1:0]                rd_cmd;
  logic [NUM_CH-1:0]                rd_inflight;
  logic [NUM_CH-1:0]                wr_cmd;
  logic [NUM_CH-1:0]                wr_inflight;
  logic                             owner;

  modport mux(
    output mc_cmd_valid,
    output mc_cmd,
    output mc_cs,
    output rd_cmd,
    output rd_inflight,
    output wr_cmd,
    output wr_inflight,
    output owner
  );
  modport sink(
    input mc_cmd_valid,
    input mc_cmd,
    input mc_cs,
    input rd_cmd,
    input rd_inflight,
    input wr_cmd,
    input wr_inflight,
    input owner
  );
endinterface
