package fly_pkg;

  // block sizes
  localparam int NUM_PORTS = 3;
  localparam int NUM_CH = 2;
  localparam int NUM_RANKS = 2;
  localparam int NUM_BANKS = 8;
  localparam int NUM_SP = 3;
  localparam int NUM_LANES = 2;

  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int CH_W = $clog2(NUM_CH);
  localparam int RANK_W = $clog2(NUM_RANKS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int SP_W = 2;

  // axi
  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 34;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_LEN_W = 8;

  // reads per port of any class, and table entries on top of them for the high-priority class
  localparam int AR_DEPTH = 32;
  localparam int AR_HP_RSV = 4;
  localparam int AR_ENTRIES = AR_DEPTH + AR_HP_RSV;
  localparam int AW_DEPTH = 16;

  // chunk geometry
  localparam int CHUNK_BYTES = 32;
  localparam int CHUNK_W = CHUNK_BYTES * 8;
  localparam int CHUNK_STRB_W = CHUNK_BYTES;
  localparam int CHUNK_OFS_W = $clog2(CHUNK_BYTES);
  localparam int CHUNK_ADDR_W = AXI_ADDR_W - CHUNK_OFS_W;

  // dram address
  localparam int ROW_W = 18;
  localparam int COL_W = 6;
  localparam int MA_W = 6;
  localparam int OP_W = 8;

  // queues and slots
  localparam int RDQ_DEPTH = 32;
  localparam int RDQ_HP_RSV = 6;
  localparam int WRQ_DEPTH = 16;
  localparam int SLOTS = 16;
  localparam int SLOTS_HP = 6;

  localparam int RDQ_IDX_W = $clog2(RDQ_DEPTH);
  localparam int WRQ_IDX_W = $clog2(WRQ_DEPTH);
  localparam int SLOT_W = $clog2(SLOTS);

  // sequencer
  localparam int UC_DEPTH = 1024;
  localparam int UC_ADDR_W = $clog2(UC_DEPTH);
  localparam int UC_W = 32;
  localparam int SEQ_STACK = 4;

  // apb
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // dram commands, also the phy command code
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_MWR   = 4'd4,
    CMD_PRE   = 4'd5,
    CMD_PREAB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_REFPB = 4'd8,
    CMD_MRW   = 4'd9,
    CMD_MRR   = 4'd10,
    CMD_PDE   = 4'd11,
    CMD_PDX   = 4'd12,
    CMD_SRE   = 4'd13,
    CMD_SRX   = 4'd14,
    CMD_MPC   = 4'd15
  } cmd_e;

  // mpc operands
  localparam logic [OP_W-1:0] MPC_ZQCAL_START = 8'h4f;
  localparam logic [OP_W-1:0] MPC_ZQCAL_LATCH = 8'h51;

  typedef struct packed {
    logic [RANK_W-1:0] rank;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
  } dram_addr_t;

  typedef struct packed {
    cmd_e                 cmd;
    logic [NUM_RANKS-1:0] cs;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
    logic [COL_W-1:0]     col;
    logic [MA_W-1:0]      ma;
    logic [OP_W-1:0]      op;
  } phy_cmd_t;

  // front end to channel queue
  typedef struct packed {
    logic [CH_W-1:0]   ch;
    dram_addr_t        addr;
    logic [SLOT_W-1:0] slot;
    logic              hp;
    logic              last;
  } rd_chunk_t;

  typedef struct packed {
    logic [CH_W-1:0]         ch;
    dram_addr_t              addr;
    logic                    half;
    logic                    first;
    logic                    last;
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_STRB_W-1:0]   strb;
  } wr_beat_t;

  // queue entries as the scheduler sees them
  typedef struct packed {
    dram_addr_t           addr;
    logic [PORT_W-1:0]    port;
    logic [SLOT_W-1:0]    slot;
    logic                 hp;
    logic                 blocked;
    logic                 fwd;
    logic [WRQ_IDX_W-1:0] fwd_idx;
    logic                 old;
  } rdq_entry_t;

  typedef struct packed {
    dram_addr_t addr;
    logic       full;
    logic       hp;
    logic       blocked;
    logic       old;
  } wrq_entry_t;

  // read return tag kinds
  typedef enum logic [1:0] {
    TAG_READ = 2'd0,
    TAG_FWD  = 2'd1,
    TAG_MRR  = 2'd2
  } tag_kind_e;

  // mrr destinations
  typedef enum logic {
    MRR_TO_REFRESH = 1'b0,
    MRR_TO_SEQ     = 1'b1
  } mrr_dst_e;

  // timing bank, in controller cycles of its own set point
  typedef struct packed {
    logic [7:0]  rcd;
    logic [7:0]  rp_pb;
    logic [7:0]  rp_ab;
    logic [7:0]  ras;
    logic [7:0]  rc;
    logic [7:0]  rrd;
    logic [7:0]  faw;
    logic [7:0]  rtp;
    logic [7:0]  wtp;
    logic [7:0]  wtr;
    logic [7:0]  rtw;
    logic [7:0]  ccd;
    logic [7:0]  ccdmw;
    logic [7:0]  rtrs;
    logic [7:0]  pbr2pbr;
    logic [7:0]  pbr2act;
    logic [7:0]  xp;
    logic [7:0]  cke;
    logic [7:0]  mrr;
    logic [7:0]  mrw;
    logic [9:0]  rfc_ab;
    logic [9:0]  rfc_pb;
    logic [9:0]  xsr;
    logic [9:0]  zqcal;
    logic [7:0]  zqlat;
    logic [7:0]  rddata_en;
    logic [7:0]  wrlat;
    logic [7:0]  rdlat;
    logic [15:0] refi;
    logic [15:0] refi_pb;
    logic [3:0]  d_rcd;
    logic [3:0]  d_ras;
    logic [3:0]  d_rp;
    logic [3:0]  d_rc;
    logic [3:0]  d_rrd;
  } timing_t;

  // address map field order, one source bit select each
  localparam int MAP_COL0 = 0;
  localparam int MAP_ROW0 = MAP_COL0 + COL_W;
  localparam int MAP_BANK0 = MAP_ROW0 + ROW_W;
  localparam int MAP_RANK = MAP_BANK0 + BANK_W;
  localparam int MAP_CH = MAP_RANK + 1;
  localparam int MAP_FIELDS = MAP_CH + 1;
  localparam int MAP_SEL_W = 5;

  typedef struct packed {
    // control
    logic                                  traffic_en;
    logic                                  cfg_hold;
    // device
    logic                                  two_ranks;
    logic                                  byte_mode;
    logic                                  ref_per_bank;
    logic [4:0]                            row_bits;
    // address map
    logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0]  map_sel;
    logic [BANK_W-1:0]                     xor_en;
    logic [BANK_W-1:0][4:0]                xor_row;
    logic [14:0]                           capacity_mb;
    // scheduler
    logic [9:0]                            age_cap;
    logic [4:0]                            wr_hi;
    logic [4:0]                            wr_lo;
    logic [9:0]                            idle_close;
    logic [3:0]                            qos_thr;
    // refresh and power
    logic [3:0]                            postpone_max;
    logic [3:0]                            pullin_max;
    logic [15:0]                           mr4_interval;
    logic [9:0]                            pd_idle;
    logic [15:0]                           sr_idle;
    logic [NUM_RANKS-1:0]                  sr_req;
    logic [7:0][3:0]                       mr4_table;
  } cfg_t;

  // address map as the front ends hold it, one-hot source bits with the device rules folded in
  typedef struct packed {
    logic [MAP_FIELDS-1:0][CHUNK_ADDR_W-1:0] src;
    logic [BANK_W-1:0][ROW_W-1:0]            xor_src;
    logic [14:0]                             capacity_mb;
    logic [14:0]                             capacity_less;
  } map_cfg_t;

  // only the device and map fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic map_cfg_t map_decode(cfg_t cfg);
    /* verilator lint_on UNUSEDSIGNAL */
    map_cfg_t m;
    for (int f = 0; f < MAP_FIELDS; f++) begin
      for (int b = 0; b < CHUNK_ADDR_W; b++) begin
        m.src[f][b] = (cfg.map_sel[f] == MAP_SEL_W'(b));
      end
    end
    for (int r = 0; r < ROW_W; r++) begin
      if (5'(r) >= cfg.row_bits) begin
        m.src[MAP_ROW0+r] = '0;
      end
    end
    if (!cfg.two_ranks) begin
      m.src[MAP_RANK] = '0;
    end
    for (int b = 0; b < BANK_W; b++) begin
      for (int r = 0; r < ROW_W; r++) begin
        m.xor_src[b][r] = cfg.xor_en[b] && (cfg.xor_row[b] == 5'(r));
      end
    end
    m.capacity_mb   = cfg.capacity_mb;
    m.capacity_less = (cfg.capacity_mb == '0) ? '0 : cfg.capacity_mb - 1'b1;
    return m;
  endfunction

  // mr4 table entry fields
  localparam int MR4T_SCALE_LO = 0;
  localparam int MR4T_DERATE = 2;
  localparam int MR4T_OVERTEMP = 3;

  // microcode
  typedef enum logic [3:0] {
    OP_END     = 4'd0,
    OP_CMD     = 4'd1,
    OP_WAIT    = 4'd2,
    OP_POLL    = 4'd3,
    OP_PHY     = 4'd4,
    OP_WREG    = 4'd5,
    OP_BR      = 4'd6,
    OP_CALL    = 4'd7,
    OP_RET     = 4'd8,
    OP_QUIESCE = 4'd9,
    OP_RELEASE = 4'd10,
    OP_DJNZ    = 4'd11
  } uc_op_e;

  typedef enum logic [1:0] {
    SWAP_NONE   = 2'd0,
    SWAP_TARGET = 2'd1,
    SWAP_ORIGIN = 2'd2
  } swap_e;

  typedef enum logic [1:0] {
    PHY_FREQ    = 2'd0,
    PHY_CTRLUPD = 2'd1,
    PHY_PHYUPD  = 2'd2
  } phy_op_e;

  typedef enum logic [1:0] {
    POLL_MRR0   = 2'd0,
    POLL_MRR1   = 2'd1,
    POLL_PHY    = 2'd2,
    POLL_FLAGS  = 2'd3
  } poll_src_e;

  typedef enum logic [3:0] {
    WREG_DRAM_RESET = 4'd0,
    WREG_PHY_SP     = 4'd1,
    WREG_TIMEOUT    = 4'd2,
    WREG_SCRATCH0   = 4'd3,
    WREG_SCRATCH1   = 4'd4
  } wreg_e;

  typedef enum logic [3:0] {
    COND_ALWAYS     = 4'd0,
    COND_DEBT       = 4'd1,
    COND_SELF_REF   = 4'd2,
    COND_POLL_MATCH = 4'd3,
    COND_TARGET_SP0 = 4'd4,
    COND_TARGET_SP1 = 4'd5,
    COND_TARGET_SP2 = 4'd6,
    COND_DERATE     = 4'd7
  } cond_e;

  // sequencer events
  typedef enum logic [1:0] {
    EV_NONE   = 2'd0,
    EV_START  = 2'd1,
    EV_FC     = 2'd2,
    EV_PHYUPD = 2'd3
  } seq_event_e;

  // interrupt bits
  localparam int IRQ_FC_DONE = 0;
  localparam int IRQ_FC_ABORT = 1;
  localparam int IRQ_SEQ_FAULT = 2;
  localparam int IRQ_OVERTEMP = 3;
  localparam int IRQ_REF_OVERDUE = 4;
  localparam int IRQ_W = 5;

  // register offsets
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_DEV         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CAPACITY    = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_MAP0        = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_MAP1        = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_MAP2        = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_MAP3        = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_MAP4        = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_BANK_XOR    = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED0      = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SCHED1      = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_REF         = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_PWR         = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_PWR_CTRL    = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_MR4_TABLE   = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_CTRL    = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_START   = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_ENTRY01 = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_ENTRY2U = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_UC_ADDR     = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_UC_DATA     = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REF_STATUS  = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_SEQ_RESULT  = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_Q_STATUS    = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h09c;
  localparam logic [APB_ADDR_W-1:0] REG_TBANK0      = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_TBANK_STEP  = 12'h040;
  localparam int TBANK_WORDS = 10;

  localparam logic [31:0] FLY_ID = 32'h464c_0100;

endpackage
