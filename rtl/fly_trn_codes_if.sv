interface fly_trn_codes_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // trained codes, their offsets, the tracked codes (trained plus offset, clamped, registered), and the
  // codes that drive the phy with a sweep's trial code in place
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] active;
  rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0]  offs;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] tracked;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] drive;
  logic [SP_W-1:0]                         active_sp;

  modport store(
    output active,
    output offs,
    output tracked,
    output drive,
    output active_sp
  );
  modport sink(
    input active,
    input offs,
    input tracked,
    input drive,
    input active_sp
  );
endinterface
