package fly_trn_pkg;
  import fly_pkg::*;

  // lanes and bits
  localparam int LANES = NUM_LANES;
  localparam int LANE_DQ = 8;
  localparam int LANE_BITS = LANE_DQ + 1;
  localparam int CH_BITS = LANES * LANE_BITS;
  localparam int BEATS = 8;
  localparam int BIT_IDX_W = $clog2(CH_BITS);
  localparam int LANE_W = $clog2(LANES);
  localparam int DMI_W = BEATS * LANES;

  // codes and counts
  localparam int CODE_W = 8;
  localparam int CODE_MAX = (1 << CODE_W) - 1;
  localparam int VALUE_W = 16;
  localparam int CNT_W = 16;
  localparam int DELTA_W = 12;

  // drift state: delays and drift sums in picoseconds with PS_FRAC fraction bits, offsets in codes
  localparam int PS_W = 16;
  localparam int PS_FRAC = 4;
  localparam int RUN_PS_W = 24;
  localparam int SCALE_W = 16;
  localparam int SCALE_FRAC = 12;
  localparam int OFF_W = 9;
  localparam int MOVE_W = OFF_W + 1;
  localparam int VOTE_W = 8;
  localparam int CA_W = 6;

  // counters and limits
  localparam int GAP_W = 8;
  localparam int LAT_W = 8;
  localparam int GUARD_W = 16;
  localparam int DEADLINE_W = 32;
  localparam int TRK_DEADLINE_W = 16;
  localparam int OSC_RUN_W = 16;
  localparam int INTERVAL_W = 16;
  localparam int INTERVAL_UNIT_LOG2 = 8;
  localparam int REPEAT_W = 4;
  localparam int TIMEOUT_W = 8;
  localparam int GAP_TIMEOUT_W = 16;
  localparam int EXP_DEPTH = 8;

  // code store geometry: {sp, ch, rank, word}
  localparam int STORE_WORDS = 8;
  localparam int STORE_WORD_W = $clog2(STORE_WORDS);
  localparam int STORE_DATA_W = 64;
  localparam int STORE_ADDR_W = SP_W + CH_W + RANK_W + STORE_WORD_W;
  localparam int STORE_DEPTH = 1 << STORE_ADDR_W;

  localparam int W_RD_DQ0 = 0;
  localparam int W_RD_DQ1 = 1;
  localparam int W_WR_DQ0 = 2;
  localparam int W_WR_DQ1 = 3;
  localparam int W_DMI_DQS = 4;
  localparam int W_READ = 5;
  localparam int W_DIE = 6;
  localparam int W_CA = 7;

  // training steps, in the order that a start runs them
  typedef enum logic [2:0] {
    STEP_CBT   = 3'd0,
    STEP_WL    = 3'd1,
    STEP_GATE  = 3'd2,
    STEP_RDEYE = 3'd3,
    STEP_WREYE = 3'd4,
    STEP_BASE  = 3'd5
  } step_e;
  localparam int NUM_STEPS = 6;
  localparam int SWEEP_STEPS = 5;

  // phy primitives, sent in a command cycle in place of a dram command
  typedef enum logic [2:0] {
    PRIM_NONE      = 3'd0,
    PRIM_CBT_ENTER = 3'd1,
    PRIM_CBT_PAT   = 3'd2,
    PRIM_CBT_VREF  = 3'd3,
    PRIM_CBT_EXIT  = 3'd4,
    PRIM_WL_PULSE  = 3'd5,
    PRIM_GATE      = 3'd6
  } prim_e;

  // mpc operands
  localparam logic [OP_W-1:0] MPC_RD_FIFO = 8'h41;
  localparam logic [OP_W-1:0] MPC_RD_DQCAL = 8'h43;
  localparam logic [OP_W-1:0] MPC_WR_FIFO = 8'h47;
  localparam logic [OP_W-1:0] MPC_OSC_START = 8'h4b;
  localparam logic [OP_W-1:0] MPC_OSC_STOP = 8'h4d;

  // mode registers
  localparam logic [MA_W-1:0] MR_WL = 6'd2;
  localparam logic [MA_W-1:0] MR_VREF_CA = 6'd12;
  localparam logic [MA_W-1:0] MR_FSP = 6'd13;
  localparam logic [MA_W-1:0] MR_VREF_DQ = 6'd14;
  localparam logic [MA_W-1:0] MR_INV_LO = 6'd15;
  localparam logic [MA_W-1:0] MR_OSC_LO = 6'd18;
  localparam logic [MA_W-1:0] MR_OSC_HI = 6'd19;
  localparam logic [MA_W-1:0] MR_INV_HI = 6'd20;
  localparam logic [MA_W-1:0] MR_PAT_A = 6'd32;
  localparam logic [MA_W-1:0] MR_PAT_B = 6'd40;

  // write-eye data: galois lfsr, shifted right once per 32-bit word
  localparam logic [31:0] LFSR_TAPS = 32'ha300_0000;

  // code fields of one rank of one channel
  typedef enum logic [3:0] {
    F_CA      = 4'd0,
    F_CS      = 4'd1,
    F_WR_DQS  = 4'd2,
    F_GATE    = 4'd3,
    F_RD_DQS  = 4'd4,
    F_RD_VREF = 4'd5,
    F_RD_DQ   = 4'd6,
    F_WR_DQ   = 4'd7,
    F_VREF_CA = 4'd8,
    F_VREF_DQ = 4'd9,
    F_D0       = 4'd10,
    F_WR_OFF   = 4'd11,
    F_RD_OFF   = 4'd12,
    F_GATE_OFF = 4'd13,
    F_RD_MOVE  = 4'd14,
    F_NONE     = 4'd15
  } field_e;

  // d0, e0_rd and e0_gate: the drift state at which the set point's codes were trained
  typedef struct packed {
    logic [LANES-1:0][PS_W-1:0]                   e0_gate;
    logic [LANES-1:0][PS_W-1:0]                   e0_rd;
    logic [LANES-1:0][PS_W-1:0]                   d0;
    logic [CODE_W-1:0]                            vref_dq;
    logic [CODE_W-1:0]                            vref_ca;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0]  wr_dq;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0]  rd_dq;
    logic [LANES-1:0][CODE_W-1:0]                 rd_vref;
    logic [LANES-1:0][CODE_W-1:0]                 rd_dqs;
    logic [LANES-1:0][CODE_W-1:0]                 gate;
    logic [LANES-1:0][CODE_W-1:0]                 wr_dqs;
    logic [CODE_W-1:0]                            cs;
    logic [CODE_W-1:0]                            ca;
  } rank_codes_t;

  // tracking offsets of one rank of one channel, signed, added to the trained codes at the outputs
  typedef struct packed {
    logic [LANES-1:0][OFF_W-1:0] gate;
    logic [LANES-1:0][OFF_W-1:0] rd_dqs;
    logic [LANES-1:0][OFF_W-1:0] wr_dq;
  } rank_offs_t;

  // sweep of one step
  typedef struct packed {
    logic [CODE_W-1:0]   code_start;
    logic [CODE_W-1:0]   code_end;
    logic [CODE_W-1:0]   code_step;
    logic                vref_en;
    logic [CODE_W-1:0]   vref_start;
    logic [CODE_W-1:0]   vref_end;
    logic [CODE_W-1:0]   vref_step;
    logic [REPEAT_W-1:0] repeats;
    logic [CODE_W-1:0]   min_width;
    logic [CODE_W-1:0]   edge_zeros;
    logic [CODE_W-1:0]   edge_offset;
  } sweep_t;

  // per set point latencies, gaps and tracking times, in cycles of that set point
  typedef struct packed {
    logic [LAT_W-1:0]      wrlat;
    logic [LAT_W-1:0]      rddata_en;
    logic [LAT_W-1:0]      rdlat;
    logic [GAP_W-1:0]      t_mrw;
    logic [GAP_W-1:0]      t_mrr;
    logic [GAP_W-1:0]      t_cmd;
    logic [GAP_W-1:0]      t_wr_rd;
    logic [GAP_W-1:0]      t_vref;
    logic [GAP_W-1:0]      t_cbt;
    logic [GAP_W-1:0]      t_wl;
    logic [GAP_W-1:0]      t_osco;
    logic [GUARD_W-1:0]    guard;
    logic [OSC_RUN_W-1:0]  osc_run;
    logic [INTERVAL_W-1:0] osc_interval;
    logic [OP_W-1:0]       mr2;
    logic                  fsp;
    logic [RUN_PS_W-1:0]   osc_ps;
    logic [SCALE_W-1:0]    code_scale;
    logic [PS_W-1:0]       code_ps;
  } sp_cfg_t;

  typedef struct packed {
    // device
    logic                              byte_mode;
    logic [NUM_RANKS-1:0]              ranks;
    // training start
    logic [NUM_STEPS-1:0]              steps;
    logic [SP_W-1:0]                   target_sp;
    logic [NUM_RANKS-1:0]              start_ranks;
    logic [NUM_CH-1:0]                 start_chs;
    logic                              win_per_step;
    // sweeps, indexed by step, and set points
    sweep_t [SWEEP_STEPS-1:0]          sweep;
    sp_cfg_t [NUM_SP-1:0]              sp;
    // timing of the window and the data
    logic [DEADLINE_W-1:0]             trn_deadline;
    logic [TRK_DEADLINE_W-1:0]         trk_deadline;
    logic [TIMEOUT_W-1:0]              timeout;
    // mode-register values
    logic [OP_W-1:0]                   mr13;
    logic [OP_W-1:0]                   mr15;
    logic [OP_W-1:0]                   mr20;
    logic [OP_W-1:0]                   mr32;
    logic [OP_W-1:0]                   mr40;
    logic [CA_W-1:0]                   cbt_pat0;
    logic [CA_W-1:0]                   cbt_pat1;
    logic [31:0]                       lfsr_seed;
    // tracking
    logic                              osc_en;
    logic                              osc_timer;
    logic                              rd_en;
    logic                              gate_en;
    logic                              trk_after_switch;
    logic                              recenter_after_switch;
    logic [CODE_W-1:0]                 recenter_span;
    logic [DELTA_W-1:0]                osc_threshold;
    logic [DELTA_W-1:0]                osc_limit;
    logic [VOTE_W-1:0]                 vote_threshold;
    logic [VOTE_W-1:0]                 gate_threshold;
    logic [GAP_TIMEOUT_W-1:0]          gap_timeout;
    // default fill
    logic [CODE_W-1:0]                 def_ca;
    logic [CODE_W-1:0]                 def_cs;
    logic [CODE_W-1:0]                 def_wr_dqs;
    logic [CODE_W-1:0]                 def_gate;
    logic [CODE_W-1:0]                 def_rd_dqs;
    logic [CODE_W-1:0]                 def_dq;
    logic [CODE_W-1:0]                 def_rd_vref;
    logic [CODE_W-1:0]                 def_vref_dq;
    logic [CODE_W-1:0]                 def_vref_ca;
  } trn_cfg_t;

  // error causes, one bit each in the interrupt status
  typedef enum logic [3:0] {
    ERR_EYE       = 4'd0,
    ERR_EDGE      = 4'd1,
    ERR_TIMEOUT   = 4'd2,
    ERR_DEADLINE  = 4'd3,
    ERR_WITHDRAW  = 4'd4,
    ERR_START     = 4'd5,
    ERR_OSC_LIMIT = 4'd6,
    ERR_OSC_COUNT = 4'd7,
    ERR_CLAMP     = 4'd8,
    ERR_SR_SKIP   = 4'd9
  } err_e;
  localparam int NUM_ERR = 10;

  // causes that are not errors
  typedef enum logic [1:0] {
    EV_DONE   = 2'd0,
    EV_ROUND  = 2'd1,
    EV_SWITCH = 2'd2
  } ev_e;
  localparam int NUM_EV = 3;

  // command engine operations
  typedef enum logic [2:0] {
    OP_MRW   = 3'd0,
    OP_MRR   = 3'd1,
    OP_MPC   = 3'd2,
    OP_PRIM  = 3'd3,
    OP_POINT = 3'd4
  } op_e;

  // what the comparator expects of one transfer
  typedef enum logic [2:0] {
    EXP_ECHO   = 3'd0,
    EXP_SAMPLE = 3'd1,
    EXP_DQCAL  = 3'd2,
    EXP_FIFO   = 3'd3,
    EXP_MRR    = 3'd4
  } exp_e;

  // eye finder modes
  typedef enum logic {
    MODE_EYE  = 1'b0,
    MODE_EDGE = 1'b1
  } eye_mode_e;

endpackage
