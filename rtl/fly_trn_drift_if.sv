interface fly_trn_drift_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // present drift state, kept by the tracker: delay per die, drift sums per rank, lane and read loop
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] d;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] e_rd;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] e_gate;

  // a read offset moved by the store, one pulse per move
  logic                                                  move_valid;
  logic [CH_W-1:0]                                       move_ch;
  logic [RANK_W-1:0]                                     move_rank;
  logic [LANE_W-1:0]                                     move_lane;
  logic                                                  move_gate;
  logic [MOVE_W-1:0]                                     move;

  modport track(
    output d,
    output e_rd,
    output e_gate,
    input  move_valid,
    input  move_ch,
    input  move_rank,
    input  move_lane,
    input  move_gate,
    input  move
  );
  modport store(
    input  d,
    input  e_rd,
    input  e_gate,
    output move_valid,
    output move_ch,
    output move_rank,
    output move_lane,
    output move_gate,
    output move
  );
endinterface
