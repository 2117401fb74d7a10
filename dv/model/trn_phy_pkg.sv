package trn_phy_pkg;

  // eye paths of the channel model
  typedef enum int {
    PATH_RD = 0,
    PATH_WR = 1,
    PATH_CA = 2,
    PATH_CS = 3
  } path_e;
  localparam int NUM_PATHS = 4;

  // edge targets of the sweeps
  typedef enum int {
    EDGE_WL   = 0,
    EDGE_GATE = 1
  } edge_e;

  // forced oscillator counts
  typedef enum int {
    OSC_NORMAL    = 0,
    OSC_ZERO      = 1,
    OSC_SATURATED = 2
  } osc_fault_e;

  // dies per rank of a channel (byte mode)
  localparam int DIES = 2;

endpackage
