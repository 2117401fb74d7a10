module fly_tb_cover
  import fly_pkg::*;
  import fly_tb_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   awid,
  input logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] awaddr,
  input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  awlen,
  input logic [NUM_PORTS-1:0][2:0]            awsize,
  input logic [NUM_PORTS-1:0][1:0]            awburst,
  input logic [NUM_PORTS-1:0]                 awvalid,
  input logic [NUM_PORTS-1:0]                 awready,
  input logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] wstrb,
  input logic [NUM_PORTS-1:0]                 wvalid,
  input logic [NUM_PORTS-1:0]                 wready,
  input logic [NUM_PORTS-1:0]                 bvalid,
  input logic [NUM_PORTS-1:0]                 bready,
  input logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   arid,
  input logic [NUM_PORTS-1:0][AXI_ADDR_W-1:0] araddr,
  input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  arlen,
  input logic [NUM_PORTS-1:0][2:0]            arsize,
  input logic [NUM_PORTS-1:0][1:0]            arburst,
  input logic [NUM_PORTS-1:0][3:0]            arqos,
  input logic [NUM_PORTS-1:0]                 arvalid,
  input logic [NUM_PORTS-1:0]                 arready,
  input logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   rid,
  input logic [NUM_PORTS-1:0][1:0]            rresp,
  input logic [NUM_PORTS-1:0]                 rvalid,
  input logic [NUM_PORTS-1:0]                 rready,
  input logic [NUM_CH-1:0]                    phy_cmd_valid,
  input logic [NUM_CH-1:0][3:0]               phy_cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]     phy_cs,
  input logic [NUM_CH-1:0][BANK_W-1:0]        phy_bank,
  input logic [NUM_CH-1:0][ROW_W-1:0]         phy_row,
  input logic [NUM_CH-1:0][COL_W-1:0]         phy_col,
  input logic [NUM_CH-1:0][MA_W-1:0]          phy_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]          phy_op,
  input logic [NUM_CH-1:0]                    phy_rddata_valid,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,
  input logic                                 phy_init_start,
  input logic                                 phy_init_complete,
  input logic                                 phy_phyupd_req,
  input logic                                 phy_phyupd_ack,
  input logic                                 psel,
  input logic                                 penable,
  input logic                                 pwrite,
  input logic [APB_ADDR_W-1:0]                paddr,
  input logic [APB_DATA_W-1:0]                pwdata,
  input logic [APB_DATA_W-1:0]                prdata,
  input logic                                 pready,
  input logic                                 pslverr,
  input logic                                 fc_req_valid,
  input logic                                 fc_req_ready,
  input logic [SP_W-1:0]                      fc_req_sp,
  input logic                                 fc_rsp_valid,
  input logic                                 fc_rsp_abort,
  input logic                                 fc_rsp_fault,
  input logic [SP_W-1:0]                      clock_sp
);

  localparam longint NEVER = -(longint'(1) << 40);
  localparam int RANK_SLOTS = NUM_CH * NUM_RANKS;

  // event codes, one coverpoint bin each

  typedef enum int {
    ORD_FORWARD,
    ORD_WAIT_PARTIAL,
    ORD_WAR,
    ORD_WAW,
    ORD_SAME_CYCLE
  } order_e;

  typedef enum int {
    RACE_READ_AT_ISSUE,
    RACE_MULTI_FORWARD,
    RACE_SUPERSEDED_LATE
  } race_e;

  typedef enum int {
    TURN_RD_WR_HIGH,
    TURN_RD_WR_EMPTY,
    TURN_WR_RD_EMPTY,
    TURN_WR_RD_HP
  } turn_e;

  typedef enum int {
    LIM_RCD,
    LIM_RP_PB,
    LIM_RP_AB,
    LIM_RAS,
    LIM_RC,
    LIM_RRD,
    LIM_FAW,
    LIM_RTP,
    LIM_WTP,
    LIM_WTR,
    LIM_RTW,
    LIM_CCD,
    LIM_CCDMW,
    LIM_RTRS,
    LIM_PBR2PBR,
    LIM_PBR2ACT,
    LIM_XP,
    LIM_CKE,
    LIM_MRR,
    LIM_MRW,
    LIM_RFC_AB,
    LIM_RFC_PB,
    LIM_XSR,
    LIM_ZQCAL,
    LIM_ZQLAT
  } limit_e;

  typedef enum int {
    REF_POSTPONE_LIMIT,
    REF_PULL_IN,
    REF_PB_ROUND,
    REF_FORCED_AB,
    REF_FORCED_PB,
    REF_MR4_CHANGE,
    REF_DERATE_ON,
    REF_DERATE_OFF
  } refresh_e;

  typedef enum int {
    PWR_PDE,
    PWR_PDX,
    PWR_SRE_DEBT,
    PWR_SRX
  } power_e;

  typedef enum int {
    SW_TIMEOUT_ABORT,
    SW_FAULT_AFTER_SWAP
  } switch_e;

  typedef enum int {
    APB_UNMAPPED_RD,
    APB_UNMAPPED_WR,
    APB_UNALIGNED_RD,
    APB_UNALIGNED_WR,
    APB_READ_ONLY,
    APB_ACTIVE_BANK,
    APB_INACTIVE_NO_HOLD,
    APB_INACTIVE_BUSY,
    APB_UC_NO_HOLD_WR,
    APB_UC_NO_HOLD_RD,
    APB_UC_BUSY_WR,
    APB_UC_BUSY_RD,
    APB_UC_RD_WAIT
  } apb_err_e;

  typedef enum int {
    ERR_DECERR,
    ERR_FIXED,
    ERR_RESERVED,
    ERR_SIZE,
    ERR_WRAP_LEN,
    ERR_WRAP_ALIGN,
    ERR_BOTH,
    ERR_CROSS_4K
  } err_case_e;

  typedef enum int {
    FC_SAME,
    FC_SP3,
    FC_DONE,
    FC_END_ABORT,
    FC_FAULT_RELEASE,
    FC_FAULT_KEEP
  } fc_case_e;

  typedef enum int {
    FLT_OPCODE,
    FLT_FETCH_END,
    FLT_NOT_OWNER,
    FLT_CMD_NOP,
    FLT_CMD_RD,
    FLT_CMD_WR,
    FLT_CMD_MWR,
    FLT_MRR_BOTH,
    FLT_NO_CHANNEL,
    FLT_NO_RANK,
    FLT_SWAP3,
    FLT_PHY_HANDSHAKE,
    FLT_PHY_SP,
    FLT_WREG,
    FLT_BR,
    FLT_CALL,
    FLT_RET,
    FLT_DJNZ,
    FLT_NONE
  } fault_e;

  typedef enum int {
    EV_SEVERAL,
    EV_START_MERGED,
    EV_FC_REQ_MERGED
  } event_e;

  typedef enum int {
    POLL_BEFORE_MRR,
    POLL_AFTER_MRR,
    POLL_PHYUPD_LOW
  } poll_e;

  typedef enum int {
    LAT_SUM_30,
    LAT_RDDATA_EN_0,
    LAT_RDDATA_EN_1,
    LAT_WRLAT_0,
    LAT_WRLAT_1,
    LAT_CCD_2
  } latency_e;

  typedef enum int {
    PB_REFAB_LOW_DEBT,
    PB_DEBT_ABOVE_7,
    PB_DEBT_BELOW_8,
    PB_FORCED_MR4,
    PB_PD_POSTPONE
  } refresh_pb_e;

  typedef enum int {
    SR_REQ_QUEUED,
    SR_EXIT_MID_ROUND
  } self_ref_e;

  // values sampled by the covergroups

  int         port;
  logic       write;
  logic [1:0] burst;
  logic [2:0] size;
  logic [7:0] len;
  logic [3:0] id;
  logic       hp;
  int         channel;
  logic [3:0] command;
  logic [1:0] cs;
  int         event_code;
  int         direction;
  int         source;
  int         pair;

  covergroup cg_burst;
    cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
    cp_dir: coverpoint write;
    cp_burst: coverpoint burst {bins kinds[] = {BURST_FIXED, BURST_INCR, BURST_WRAP};}
    cp_size: coverpoint size {bins sizes[] = {[0 : 4]};}
    cp_len: coverpoint len {
      bins one = {0};
      bins short_len = {[1 : 3]};
      bins mid_len = {[4 : 15]};
      bins long_len = {[16 : 255]};
    }
    cp_id: coverpoint id;
    cp_class: coverpoint hp;
    x_kind: cross cp_port, cp_dir, cp_burst;
    x_size: cross cp_burst, cp_size;
    x_len: cross cp_dir, cp_len;
    x_id: cross cp_port, cp_id;
  endgroup

  covergroup cg_order;
    cp_event: coverpoint event_code {
      bins forward = {ORD_FORWARD};
      bins wait_partial = {ORD_WAIT_PARTIAL};
      bins war = {ORD_WAR};
      bins waw = {ORD_WAW};
      bins same_cycle = {ORD_SAME_CYCLE};
    }
  endgroup

  covergroup cg_command;
    cp_channel: coverpoint channel {bins channels[] = {[0 : NUM_CH - 1]};}
    cp_command: coverpoint command {bins codes[] = {[1 : 15]};}
    cp_rank: coverpoint cs {bins rank0 = {2'b01}; bins rank1 = {2'b10}; bins both = {2'b11};}
    x_command: cross cp_channel, cp_command;
  endgroup

  covergroup cg_command_byte;
    cp_command: coverpoint command {bins codes[] = {[1 : 15]};}
  endgroup

  covergroup cg_turn;
    cp_turn: coverpoint event_code {
      bins rd_to_wr_high = {TURN_RD_WR_HIGH};
      bins rd_to_wr_empty = {TURN_RD_WR_EMPTY};
      bins wr_to_rd_empty = {TURN_WR_RD_EMPTY};
      bins wr_to_rd_hp = {TURN_WR_RD_HP};
    }
  endgroup

  covergroup cg_limit;
    cp_field: coverpoint event_code {
      bins rcd = {LIM_RCD};
      bins rp_pb = {LIM_RP_PB};
      bins rp_ab = {LIM_RP_AB};
      bins ras = {LIM_RAS};
      bins rc = {LIM_RC};
      bins rrd = {LIM_RRD};
      bins faw = {LIM_FAW};
      bins rtp = {LIM_RTP};
      bins wtp = {LIM_WTP};
      bins wtr = {LIM_WTR};
      bins rtw = {LIM_RTW};
      bins ccd = {LIM_CCD};
      bins ccdmw = {LIM_CCDMW};
      bins rtrs = {LIM_RTRS};
      bins pbr2pbr = {LIM_PBR2PBR};
      bins pbr2act = {LIM_PBR2ACT};
      bins xp = {LIM_XP};
      bins cke = {LIM_CKE};
      bins mrr = {LIM_MRR};
      bins mrw = {LIM_MRW};
      bins rfc_ab = {LIM_RFC_AB};
      bins rfc_pb = {LIM_RFC_PB};
      bins xsr = {LIM_XSR};
      bins zqcal = {LIM_ZQCAL};
      bins zqlat = {LIM_ZQLAT};
    }
  endgroup

  covergroup cg_refresh;
    cp_event: coverpoint event_code {
      bins postpone_limit = {REF_POSTPONE_LIMIT};
      bins pull_in = {REF_PULL_IN};
      bins per_bank_round = {REF_PB_ROUND};
      bins forced_all_bank = {REF_FORCED_AB};
      bins forced_per_bank = {REF_FORCED_PB};
      bins mr4_change = {REF_MR4_CHANGE};
      bins derate_on = {REF_DERATE_ON};
      bins derate_off = {REF_DERATE_OFF};
    }
  endgroup

  covergroup cg_power;
    cp_event: coverpoint event_code {
      bins pd_entry = {PWR_PDE};
      bins pd_exit = {PWR_PDX};
      bins sr_entry_debt = {PWR_SRE_DEBT};
      bins sr_exit = {PWR_SRX};
    }
  endgroup

  covergroup cg_switch;
    cp_pair: coverpoint pair {
      bins sp0_to_sp1 = {1};
      bins sp0_to_sp2 = {2};
      bins sp1_to_sp0 = {4};
      bins sp1_to_sp2 = {6};
      bins sp2_to_sp0 = {8};
      bins sp2_to_sp1 = {9};
    }
  endgroup

  covergroup cg_switch_fail;
    cp_event: coverpoint event_code {
      bins timeout_abort = {SW_TIMEOUT_ABORT};
      bins fault_after_swap = {SW_FAULT_AFTER_SWAP};
    }
  endgroup

  covergroup cg_apb_err;
    cp_case: coverpoint event_code {
      bins unmapped_read = {APB_UNMAPPED_RD};
      bins unmapped_write = {APB_UNMAPPED_WR};
      bins unaligned_read = {APB_UNALIGNED_RD};
      bins unaligned_write = {APB_UNALIGNED_WR};
      bins read_only = {APB_READ_ONLY};
      bins active_bank = {APB_ACTIVE_BANK};
      bins inactive_bank_no_hold = {APB_INACTIVE_NO_HOLD};
      bins inactive_bank_busy = {APB_INACTIVE_BUSY};
      bins uc_write_no_hold = {APB_UC_NO_HOLD_WR};
      bins uc_read_no_hold = {APB_UC_NO_HOLD_RD};
      bins uc_write_busy = {APB_UC_BUSY_WR};
      bins uc_read_busy = {APB_UC_BUSY_RD};
      bins uc_read_refused_wait = {APB_UC_RD_WAIT};
    }
  endgroup

  covergroup cg_irq;
    cp_raised: coverpoint event_code {bins raised[] = {[0 : IRQ_W - 1]};}
  endgroup

  covergroup cg_irq_clear;
    cp_cleared: coverpoint event_code {bins cleared[] = {[0 : IRQ_W - 1]};}
  endgroup

  covergroup cg_resp_case;
    cp_read: coverpoint event_code {
      bins decerr = {ERR_DECERR};
      bins fixed = {ERR_FIXED};
      bins reserved = {ERR_RESERVED};
      bins size = {ERR_SIZE};
      bins wrap_len = {ERR_WRAP_LEN};
      bins wrap_align = {ERR_WRAP_ALIGN};
      bins both = {ERR_BOTH};
      bins cross_4k = {ERR_CROSS_4K};
    }
  endgroup

  covergroup cg_resp_case_write;
    cp_write: coverpoint event_code {
      bins decerr = {ERR_DECERR};
      bins fixed = {ERR_FIXED};
      bins reserved = {ERR_RESERVED};
      bins size = {ERR_SIZE};
      bins wrap_len = {ERR_WRAP_LEN};
      bins wrap_align = {ERR_WRAP_ALIGN};
      bins both = {ERR_BOTH};
      bins cross_4k = {ERR_CROSS_4K};
    }
  endgroup

  covergroup cg_race;
    cp_event: coverpoint event_code {
      bins read_at_issue = {RACE_READ_AT_ISSUE};
      bins multi_forward = {RACE_MULTI_FORWARD};
      bins superseded_late = {RACE_SUPERSEDED_LATE};
    }
  endgroup

  covergroup cg_fc_rsp;
    cp_port: coverpoint event_code {
      bins same = {FC_SAME};
      bins sp3 = {FC_SP3};
      bins done = {FC_DONE};
      bins end_abort = {FC_END_ABORT};
      bins fault_release = {FC_FAULT_RELEASE};
      bins fault_keep = {FC_FAULT_KEEP};
    }
  endgroup

  covergroup cg_fc_rsp_reg;
    cp_reg: coverpoint event_code {
      bins same = {FC_SAME};
      bins sp3 = {FC_SP3};
      bins done = {FC_DONE};
      bins end_abort = {FC_END_ABORT};
      bins fault_release = {FC_FAULT_RELEASE};
      bins fault_keep = {FC_FAULT_KEEP};
    }
  endgroup

  covergroup cg_seq_fault;
    cp_case: coverpoint event_code {
      bins opcode = {FLT_OPCODE};
      bins fetch_end = {FLT_FETCH_END};
      bins not_owner = {FLT_NOT_OWNER};
      bins cmd_nop = {FLT_CMD_NOP};
      bins cmd_rd = {FLT_CMD_RD};
      bins cmd_wr = {FLT_CMD_WR};
      bins cmd_mwr = {FLT_CMD_MWR};
      bins mrr_both = {FLT_MRR_BOTH};
      bins no_channel = {FLT_NO_CHANNEL};
      bins no_rank = {FLT_NO_RANK};
      bins swap3 = {FLT_SWAP3};
      bins phy_handshake = {FLT_PHY_HANDSHAKE};
      bins phy_sp = {FLT_PHY_SP};
      bins wreg = {FLT_WREG};
      bins br = {FLT_BR};
      bins call = {FLT_CALL};
      bins ret = {FLT_RET};
      bins djnz = {FLT_DJNZ};
    }
  endgroup

  covergroup cg_seq_event;
    cp_event: coverpoint event_code {
      bins several_pending = {EV_SEVERAL};
      bins start_merged = {EV_START_MERGED};
      bins fc_req_merged = {EV_FC_REQ_MERGED};
    }
  endgroup

  covergroup cg_seq_poll;
    cp_event: coverpoint event_code {
      bins before_mrr = {POLL_BEFORE_MRR};
      bins after_mrr = {POLL_AFTER_MRR};
      bins phyupd_ack_request_low = {POLL_PHYUPD_LOW};
    }
  endgroup

  covergroup cg_latency;
    cp_limit: coverpoint event_code {
      bins sum_30 = {LAT_SUM_30};
      bins rddata_en_0 = {LAT_RDDATA_EN_0};
      bins rddata_en_1 = {LAT_RDDATA_EN_1};
      bins wrlat_0 = {LAT_WRLAT_0};
      bins wrlat_1 = {LAT_WRLAT_1};
      bins ccd_2 = {LAT_CCD_2};
    }
  endgroup

  covergroup cg_refresh_pb;
    cp_event: coverpoint event_code {
      bins refab_low_debt = {PB_REFAB_LOW_DEBT};
      bins debt_above_7 = {PB_DEBT_ABOVE_7};
      bins debt_below_minus_8 = {PB_DEBT_BELOW_8};
      bins forced_mr4 = {PB_FORCED_MR4};
      bins pd_postpone_limit = {PB_PD_POSTPONE};
    }
  endgroup

  covergroup cg_self_ref;
    cp_event: coverpoint event_code {
      bins sr_req_queued = {SR_REQ_QUEUED};
      bins exit_mid_round = {SR_EXIT_MID_ROUND};
    }
  endgroup

  cg_burst           burst_cov = new();
  cg_order           order_cov = new();
  cg_command         command_cov = new();
  cg_command_byte    command_byte_cov = new();
  cg_turn            turn_cov = new();
  cg_limit           limit_cov = new();
  cg_refresh         refresh_cov = new();
  cg_power           power_cov = new();
  cg_switch          switch_cov = new();
  cg_switch_fail     switch_fail_cov = new();
  cg_apb_err         apb_err_cov = new();
  cg_irq             irq_cov = new();
  cg_irq_clear       irq_clear_cov = new();
  cg_resp_case       resp_case_cov = new();
  cg_resp_case_write resp_case_write_cov = new();
  cg_race            race_cov = new();
  cg_fc_rsp          fc_rsp_cov = new();
  cg_fc_rsp_reg      fc_rsp_reg_cov = new();
  cg_seq_fault       seq_fault_cov = new();
  cg_seq_event       seq_event_cov = new();
  cg_seq_poll        seq_poll_cov = new();
  cg_latency         latency_cov = new();
  cg_refresh_pb      refresh_pb_cov = new();
  cg_self_ref        self_ref_cov = new();

  // event counts, printed at the end with +COVER_TRACE for simulators that give no bin counts
  int hits[string];

  function automatic void tally(string group, int code);
    string key;
    key = $sformatf("%s %0d", group, code);
    if (hits.exists(key)) hits[key]++;
    else hits[key] = 1;
  endfunction

  final begin
    if ($test$plusargs("COVER_TRACE")) foreach (hits[key]) $display("cover: %s x%0d", key, hits[key]);
  end

  function automatic void hit_order(int code);
    event_code = code;
    order_cov.sample();
    tally("order_cov", code);
  endfunction

  function automatic void hit_race(int code);
    event_code = code;
    race_cov.sample();
    tally("race_cov", code);
  endfunction

  function automatic void hit_turn(int code);
    event_code = code;
    turn_cov.sample();
    tally("turn_cov", code);
  endfunction

  function automatic void hit_limit(int code);
    event_code = code;
    limit_cov.sample();
    tally("limit_cov", code);
  endfunction

  function automatic void hit_refresh(int code);
    event_code = code;
    refresh_cov.sample();
    tally("refresh_cov", code);
  endfunction

  function automatic void hit_power(int code);
    event_code = code;
    power_cov.sample();
    tally("power_cov", code);
  endfunction

  function automatic void hit_switch_fail(int code);
    event_code = code;
    switch_fail_cov.sample();
    tally("switch_fail_cov", code);
  endfunction

  function automatic void hit_apb_err(int code);
    event_code = code;
    apb_err_cov.sample();
    tally("apb_err_cov", code);
  endfunction

  function automatic void hit_seq_event(int code);
    event_code = code;
    seq_event_cov.sample();
    tally("seq_event_cov", code);
  endfunction

  function automatic void hit_seq_poll(int code);
    event_code = code;
    seq_poll_cov.sample();
    tally("seq_poll_cov", code);
  endfunction

  function automatic void hit_latency(int code);
    event_code = code;
    latency_cov.sample();
    tally("latency_cov", code);
  endfunction

  function automatic void hit_refresh_pb(int code);
    event_code = code;
    refresh_pb_cov.sample();
    tally("refresh_pb_cov", code);
  endfunction

  function automatic void hit_self_ref(int code);
    event_code = code;
    self_ref_cov.sample();
    tally("self_ref_cov", code);
  endfunction

  // register mirror, accepted writes only

  logic [31:0]      reg_ctrl;
  logic [31:0]      reg_dev;
  logic [31:0]      reg_sched0;
  logic [31:0]      reg_sched1;
  logic [31:0]      reg_ref;
  logic [31:0]      reg_pwr;
  logic [31:0]      reg_pwr_ctrl;
  logic [31:0]      reg_seq_start;
  logic [31:0]      reg_irq_enable;
  logic [9:0]       uc_addr;
  logic [31:0]      uc_image[UC_DEPTH];
  timing_t          bank[NUM_SP];
  logic [TBANK_WORDS-1:0][31:0] bank_words[NUM_SP];

  function automatic timing_t decode_bank(logic [TBANK_WORDS-1:0][31:0] w);
    timing_t t;
    {t.ras, t.rp_ab, t.rp_pb, t.rcd} = w[0];
    {t.rtp, t.faw, t.rrd, t.rc} = w[1];
    {t.ccd, t.rtw, t.wtr, t.wtp} = w[2];
    {t.pbr2act, t.pbr2pbr, t.rtrs, t.ccdmw} = w[3];
    {t.mrw, t.mrr, t.cke, t.xp} = w[4];
    t.rfc_ab = w[5][9:0];
    t.rfc_pb = w[5][25:16];
    t.xsr = w[6][9:0];
    t.zqcal = w[6][25:16];
    {t.rdlat, t.wrlat, t.rddata_en, t.zqlat} = w[7];
    {t.refi_pb, t.refi} = w[8];
    t.d_rcd = w[9][3:0];
    t.d_ras = w[9][7:4];
    t.d_rp = w[9][11:8];
    t.d_rc = w[9][15:12];
    t.d_rrd = w[9][19:16];
    return t;
  endfunction

  function automatic bit two_ranks();
    return reg_dev[0];
  endfunction

  function automatic bit byte_mode();
    return reg_dev[1];
  endfunction

  function automatic bit per_bank();
    return reg_dev[2];
  endfunction

  function automatic int postpone_max();
    return reg_ref[3:0] > 8 ? 8 : int'(reg_ref[3:0]);
  endfunction

  function automatic int pullin_max();
    return int'(reg_ref[7:4]);
  endfunction

  // chunk bookkeeping: every chunk of an accepted burst, matched to its commands at the phy

  typedef struct {
    longint loc;
    longint block;
    int     ch;
    longint accept_cycle;
    bit     hp;
    int     beats;
    bit     err;
    bit     rd_seen;
    longint rd_cycle;
    int     newest_write;
    bit     write_full;
    bit     write_partial;
    bit     done;
  } read_chunk_t;

  typedef struct {
    longint         loc;
    longint         block;
    int             ch;
    longint         accept_cycle;
    logic [31:0]    mask;
    bit             data_done;
    bit             queued;
    bit             issued;
    longint         wr_cycle;
    int             older_write;
    int             older_read;
    int             forwards;
  } write_chunk_t;

  typedef struct {
    int chunk;
    bit half;
    bit last_of_chunk;
  } write_beat_t;

  read_chunk_t  reads[$];
  write_chunk_t writes[$];
  int           read_order[NUM_PORTS][1 << AXI_ID_W][$];
  write_beat_t  beat_order[NUM_PORTS][$];
  int           b_count[NUM_PORTS][$];
  int           b_chunks[NUM_PORTS][$];
  int           b_seen[NUM_PORTS];
  int           read_wait[longint][$];
  int           write_wait[longint][$];
  int           newest_write[longint];
  int           newest_read[longint];
  int           pending_reads[NUM_CH][$];
  int           queued_writes[NUM_CH];
  int           last_cas_kind[NUM_CH];

  function automatic longint loc_key(dram_loc_t loc);
    return longint'(loc);
  endfunction

  function automatic void drop_pending_read(int index);
    int ch;
    ch = reads[index].ch;
    for (int i = 0; i < pending_reads[ch].size(); i++) begin
      if (pending_reads[ch][i] == index) begin
        pending_reads[ch].delete(i);
        break;
      end
    end
  endfunction

  function automatic void drop_read_wait(int index);
    longint key;
    key = reads[index].loc;
    if (!read_wait.exists(key)) return;
    for (int i = 0; i < read_wait[key].size(); i++) begin
      if (read_wait[key][i] == index) begin
        read_wait[key].delete(i);
        break;
      end
    end
  endfunction

  // chunks of a burst as lists of beats, a chunk being a run of beats in one 32-byte block
  function automatic void burst_chunks(fly_tb_txn t, ref longint blocks[$], ref int beats[$], ref bit halves[$]);
    longint block;
    longint previous;
    logic [AXI_ADDR_W-1:0] a;
    previous = -1;
    for (int b = 0; b <= t.len; b++) begin
      a = t.beat_addr(b);
      block = longint'(a >> CHUNK_OFS_W);
      if (block != previous || b == 0) begin
        blocks.push_back(block);
        beats.push_back(0);
      end
      beats[beats.size()-1]++;
      halves.push_back(a[4]);
      previous = block;
    end
  endfunction

  function automatic int classify_error(fly_tb_txn t);
    bit dec;
    bit slv;
    bit crosses;
    dec = t.expected_resp() == RESP_DECERR;
    slv = t.burst == BURST_FIXED || t.burst == 2'd3 || t.size > 4 || (t.burst == BURST_WRAP && !t.wrap_legal());
    crosses = t.burst == BURST_INCR && t.size <= 4 && (longint'(t.aligned_addr()) / 4096 != t.last_byte() / 4096);
    if (dec && slv) return ERR_BOTH;
    if (crosses) return ERR_CROSS_4K;
    if (dec) return ERR_DECERR;
    if (t.burst == BURST_FIXED) return ERR_FIXED;
    if (t.burst == 2'd3) return ERR_RESERVED;
    if (t.size > 4) return ERR_SIZE;
    if (t.burst == BURST_WRAP && !(t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15)) return ERR_WRAP_LEN;
    if (t.burst == BURST_WRAP && !t.wrap_legal()) return ERR_WRAP_ALIGN;
    return -1;
  endfunction

  function automatic void accept_read(int p, fly_tb_txn t, ref longint ar_blocks[$]);
    longint blocks[$];
    int beats[$];
    bit halves[$];
    read_chunk_t r;
    dram_loc_t loc;
    int index;
    int code;
    code = classify_error(t);
    if (code >= 0) begin
      event_code = code;
      resp_case_cov.sample();
      tally("resp_case_cov", code);
    end
    if (t.expected_resp() != RESP_OKAY) begin
      r = '{default: 0};
      r.err = 1;
      r.beats = t.len + 1;
      r.newest_write = -1;
      reads.push_back(r);
      read_order[p][t.id].push_back(reads.size() - 1);
      return;
    end
    burst_chunks(t, blocks, beats, halves);
    foreach (blocks[k]) begin
      r = '{default: 0};
      loc = map_addr(AXI_ADDR_W'(blocks[k] << CHUNK_OFS_W));
      r.loc = loc_key(loc);
      r.block = blocks[k];
      r.ch = int'(loc.ch);
      r.accept_cycle = cycle;
      r.hp = int'(t.qos) >= int'(reg_sched1[19:16]);
      r.beats = beats[k];
      r.newest_write = -1;
      if (newest_write.exists(blocks[k]) && !writes[newest_write[blocks[k]]].issued &&
          writes[newest_write[blocks[k]]].queued) begin
        r.newest_write = newest_write[blocks[k]];
        r.write_full = writes[r.newest_write].mask == '1;
        r.write_partial = !r.write_full;
      end
      reads.push_back(r);
      index = reads.size() - 1;
      read_order[p][t.id].push_back(index);
      read_wait[r.loc].push_back(index);
      pending_reads[r.ch].push_back(index);
      newest_read[blocks[k]] = index;
      ar_blocks.push_back(blocks[k]);
    end
  endfunction

  function automatic void accept_write(int p, fly_tb_txn t, ref longint aw_blocks[$]);
    longint blocks[$];
    int beats[$];
    bit halves[$];
    write_chunk_t w;
    write_beat_t wb;
    dram_loc_t loc;
    int index;
    int beat;
    int chunks[$];
    int code;
    code = classify_error(t);
    if (code >= 0) begin
      event_code = code;
      resp_case_write_cov.sample();
      tally("resp_case_write_cov", code);
    end
    if (t.expected_resp() != RESP_OKAY) begin
      for (int b = 0; b <= t.len; b++) beat_order[p].push_back('{-1, 1'b0, 1'b0});
      b_count[p].push_back(0);
      return;
    end
    burst_chunks(t, blocks, beats, halves);
    beat = 0;
    foreach (blocks[k]) begin
      w = '{default: 0};
      loc = map_addr(AXI_ADDR_W'(blocks[k] << CHUNK_OFS_W));
      w.loc = loc_key(loc);
      w.block = blocks[k];
      w.ch = int'(loc.ch);
      w.accept_cycle = cycle;
      w.older_write = -1;
      w.older_read = -1;
      if (newest_write.exists(blocks[k]) && !writes[newest_write[blocks[k]]].issued) begin
        w.older_write = newest_write[blocks[k]];
      end
      if (newest_read.exists(blocks[k]) && !reads[newest_read[blocks[k]]].rd_seen &&
          !reads[newest_read[blocks[k]]].done) begin
        w.older_read = newest_read[blocks[k]];
      end
      writes.push_back(w);
      index = writes.size() - 1;
      chunks.push_back(index);
      write_wait[w.loc].push_back(index);
      newest_write[blocks[k]] = index;
      for (int n = 0; n < beats[k]; n++) begin
        wb.chunk = index;
        wb.half = halves[beat];
        wb.last_of_chunk = n == beats[k] - 1;
        beat_order[p].push_back(wb);
        beat++;
      end
      aw_blocks.push_back(blocks[k]);
    end
    b_count[p].push_back(chunks.size());
    foreach (chunks[k]) b_chunks[p].push_back(chunks[k]);
  endfunction

  function automatic void read_chunk_done(int index, logic [1:0] resp);
    read_chunk_t r;
    r = reads[index];
    reads[index].done = 1;
    if (r.err || resp != RESP_OKAY) return;
    if (!r.rd_seen) begin
      drop_read_wait(index);
      drop_pending_read(index);
      hit_order(ORD_FORWARD);
      if (r.newest_write >= 0) begin
        writes[r.newest_write].forwards++;
        if (writes[r.newest_write].forwards == 2) hit_race(RACE_MULTI_FORWARD);
      end
    end else if (r.newest_write >= 0 && writes[r.newest_write].issued &&
                 r.rd_cycle > writes[r.newest_write].wr_cycle) begin
      if (r.write_partial) hit_order(ORD_WAIT_PARTIAL);
      if (r.write_full) hit_race(RACE_READ_AT_ISSUE);
    end
  endfunction

  // timing state per channel and rank, and per bank

  longint act_bank[NUM_CH][NUM_RANKS][NUM_BANKS];
  longint pre_bank[NUM_CH][NUM_RANKS][NUM_BANKS];
  longint rd_bank[NUM_CH][NUM_RANKS][NUM_BANKS];
  longint wr_bank[NUM_CH][NUM_RANKS][NUM_BANKS];
  longint refpb_bank[NUM_CH][NUM_RANKS][NUM_BANKS];
  longint act_hist[NUM_CH][NUM_RANKS][4];
  int     act_last_bank[NUM_CH][NUM_RANKS];
  longint refpb_rank[NUM_CH][NUM_RANKS];
  int     refpb_last_bank[NUM_CH][NUM_RANKS];
  longint preab_rank[NUM_CH][NUM_RANKS];
  longint refab_rank[NUM_CH][NUM_RANKS];
  longint pde_rank[NUM_CH][NUM_RANKS];
  longint pdx_rank[NUM_CH][NUM_RANKS];
  longint sre_rank[NUM_CH][NUM_RANKS];
  longint srx_rank[NUM_CH][NUM_RANKS];
  longint mrr_rank[NUM_CH][NUM_RANKS];
  longint mrw_rank[NUM_CH][NUM_RANKS];
  longint zq_start_rank[NUM_CH][NUM_RANKS];
  longint zq_latch_rank[NUM_CH][NUM_RANKS];
  longint rd_rank[NUM_CH][NUM_RANKS];
  longint wr_rank[NUM_CH][NUM_RANKS];
  longint cas_rank[NUM_CH][NUM_RANKS];
  longint rd_channel[NUM_CH];

  // refresh and power state per rank, indexed as in REF_STATUS
  bit          in_pd[RANK_SLOTS];
  bit          in_sr[RANK_SLOTS];
  bit          after_pdx[RANK_SLOTS];
  bit          after_srx[RANK_SLOTS];
  longint      pd_start[RANK_SLOTS];
  longint      pd_stay[RANK_SLOTS];
  logic [7:0]  round_banks[RANK_SLOTS];
  logic [7:0]  round_at_sre[RANK_SLOTS];
  longint      traffic_last[RANK_SLOTS];
  int          debt_read[RANK_SLOTS];
  longint      debt_read_cycle[RANK_SLOTS];
  bit          debt_read_valid[RANK_SLOTS];
  bit          debt_fresh[RANK_SLOTS];
  int          units_since_read[RANK_SLOTS];
  int          saturated_units[RANK_SLOTS];
  longint      saturated_cycles[RANK_SLOTS];
  bit          derate_seen[NUM_CH];
  logic [7:0]  mr4_last[RANK_SLOTS][2];
  bit          mr4_valid[RANK_SLOTS][2];
  int          sr_request_debt[RANK_SLOTS];

  // read-type commands awaiting their data, for the mr4 results
  typedef struct {
    logic [3:0] cmd;
    int         rank;
    logic [5:0] ma;
    bit         first_beat_seen;
  } read_cmd_t;

  read_cmd_t read_cmds[NUM_CH][$];

  function automatic int slot(int ch, int rank);
    return ch * NUM_RANKS + rank;
  endfunction

  function automatic longint interval(int sp);
    return per_bank() ? longint'(bank[sp].refi_pb) : longint'(bank[sp].refi);
  endfunction

  function automatic bit at(longint t, longint since, longint value);
    return since > NEVER && t - since == value;
  endfunction

  // a command is limited by a field when it issues exactly that many cycles after the command that starts it
  function automatic void check_limits(int ch, cmd_e code, logic [NUM_RANKS-1:0] ranks, int b, bit mpc_latch);
    timing_t t;
    longint now;
    bit any;
    t = bank[clock_sp];
    now = cycle;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!ranks[r]) continue;
      if (at(now, preab_rank[ch][r], t.rp_ab) || at(now, preab_rank[ch][r], t.rp_ab + t.d_rp)) hit_limit(LIM_RP_AB);
      if (at(now, pdx_rank[ch][r], t.xp)) hit_limit(LIM_XP);
      if (at(now, mrr_rank[ch][r], t.mrr)) hit_limit(LIM_MRR);
      if (at(now, mrw_rank[ch][r], t.mrw)) hit_limit(LIM_MRW);
      if (at(now, refab_rank[ch][r], t.rfc_ab)) hit_limit(LIM_RFC_AB);
      if (at(now, srx_rank[ch][r], t.xsr)) hit_limit(LIM_XSR);
      if (at(now, zq_latch_rank[ch][r], t.zqlat)) hit_limit(LIM_ZQLAT);
      case (code)
        CMD_ACT: begin
          if (at(now, pre_bank[ch][r][b], t.rp_pb) || at(now, pre_bank[ch][r][b], t.rp_pb + t.d_rp)) hit_limit(LIM_RP_PB);
          if (at(now, act_bank[ch][r][b], t.rc) || at(now, act_bank[ch][r][b], t.rc + t.d_rc)) hit_limit(LIM_RC);
          if (act_last_bank[ch][r] != b && (at(now, act_hist[ch][r][0], t.rrd) ||
                                            at(now, act_hist[ch][r][0], t.rrd + t.d_rrd))) begin
            hit_limit(LIM_RRD);
          end
          if (at(now, act_hist[ch][r][3], t.faw)) hit_limit(LIM_FAW);
          if (refpb_last_bank[ch][r] != b && at(now, refpb_rank[ch][r], t.pbr2act)) hit_limit(LIM_PBR2ACT);
          if (at(now, refpb_bank[ch][r][b], t.rfc_pb)) hit_limit(LIM_RFC_PB);
        end
        CMD_RD, CMD_WR, CMD_MWR: begin
          if (at(now, act_bank[ch][r][b], t.rcd) || at(now, act_bank[ch][r][b], t.rcd + t.d_rcd)) hit_limit(LIM_RCD);
          if (at(now, cas_rank[ch][1-r], t.rtrs)) hit_limit(LIM_RTRS);
          if (code == CMD_RD) begin
            if (at(now, wr_rank[ch][r], t.wtr)) hit_limit(LIM_WTR);
            if (at(now, rd_rank[ch][r], t.ccd)) hit_limit(LIM_CCD);
            if (t.ccd == 2 && at(now, rd_rank[ch][r], 2)) hit_latency(LAT_CCD_2);
          end else begin
            if (at(now, rd_channel[ch], t.rtw)) hit_limit(LIM_RTW);
            if (at(now, wr_rank[ch][r], t.ccd)) hit_limit(LIM_CCD);
            if (t.ccd == 2 && at(now, wr_rank[ch][r], 2)) hit_latency(LAT_CCD_2);
            if (code == CMD_MWR && at(now, wr_bank[ch][r][b], t.ccdmw)) hit_limit(LIM_CCDMW);
          end
        end
        CMD_PRE: begin
          if (at(now, act_bank[ch][r][b], t.ras) || at(now, act_bank[ch][r][b], t.ras + t.d_ras)) hit_limit(LIM_RAS);
          if (at(now, rd_bank[ch][r][b], t.rtp)) hit_limit(LIM_RTP);
          if (at(now, wr_bank[ch][r][b], t.wtp)) hit_limit(LIM_WTP);
        end
        CMD_REFPB: begin
          if (at(now, pre_bank[ch][r][b], t.rp_pb) || at(now, pre_bank[ch][r][b], t.rp_pb + t.d_rp)) hit_limit(LIM_RP_PB);
          if (at(now, refpb_rank[ch][r], t.pbr2pbr)) hit_limit(LIM_PBR2PBR);
          if (at(now, refpb_bank[ch][r][b], t.rfc_pb)) hit_limit(LIM_RFC_PB);
        end
        CMD_PDX: if (at(now, pde_rank[ch][r], t.cke)) hit_limit(LIM_CKE);
        CMD_SRX: if (at(now, sre_rank[ch][r], t.cke)) hit_limit(LIM_CKE);
        CMD_MPC: if (mpc_latch && at(now, zq_start_rank[ch][r], t.zqcal)) hit_limit(LIM_ZQCAL);
        default: ;
      endcase
    end
  endfunction

  function automatic void record_command(int ch, cmd_e code, logic [NUM_RANKS-1:0] ranks, int b, logic [7:0] op);
    longint now;
    now = cycle;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!ranks[r]) continue;
      case (code)
        CMD_ACT: begin
          act_bank[ch][r][b] = now;
          for (int k = 3; k > 0; k--) act_hist[ch][r][k] = act_hist[ch][r][k-1];
          act_hist[ch][r][0] = now;
          act_last_bank[ch][r] = b;
        end
        CMD_PRE: pre_bank[ch][r][b] = now;
        CMD_PREAB: preab_rank[ch][r] = now;
        CMD_RD: begin
          rd_bank[ch][r][b] = now;
          rd_rank[ch][r] = now;
          cas_rank[ch][r] = now;
          rd_channel[ch] = now;
        end
        CMD_WR, CMD_MWR: begin
          wr_bank[ch][r][b] = now;
          wr_rank[ch][r] = now;
          cas_rank[ch][r] = now;
        end
        CMD_REFPB: begin
          refpb_bank[ch][r][b] = now;
          refpb_rank[ch][r] = now;
          refpb_last_bank[ch][r] = b;
        end
        CMD_REFAB: refab_rank[ch][r] = now;
        CMD_PDE: pde_rank[ch][r] = now;
        CMD_PDX: pdx_rank[ch][r] = now;
        CMD_SRE: sre_rank[ch][r] = now;
        CMD_SRX: srx_rank[ch][r] = now;
        CMD_MRR: mrr_rank[ch][r] = now;
        CMD_MRW: mrw_rank[ch][r] = now;
        CMD_MPC: begin
          mrw_rank[ch][r] = now;
          if (op == MPC_ZQCAL_START) zq_start_rank[ch][r] = now;
          if (op == MPC_ZQCAL_LATCH) zq_latch_rank[ch][r] = now;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic bit rank_has_pending(int ch, int r, int b, bit bank_only);
    dram_loc_t loc;
    for (int i = 0; i < pending_reads[ch].size(); i++) begin
      loc = dram_loc_t'(reads[pending_reads[ch][i]].loc[$bits(dram_loc_t)-1:0]);
      if (cycle - reads[pending_reads[ch][i]].accept_cycle < 8) continue;
      if (int'(loc.addr.rank) == r && (!bank_only || int'(loc.addr.bank) == b)) return 1;
    end
    return 0;
  endfunction

  function automatic void refresh_and_power(int ch, cmd_e code, logic [NUM_RANKS-1:0] ranks, int b);
    int s;
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!ranks[r]) continue;
      s = slot(ch, r);
      if (after_pdx[s] && code != CMD_PDX) begin
        after_pdx[s] = 0;
        if ((code == CMD_REFAB || code == CMD_REFPB) && pd_stay[s] >= interval(clock_sp) / 4) begin
          hit_refresh_pb(PB_PD_POSTPONE);
        end
      end
      if (after_srx[s] && code != CMD_SRX) begin
        after_srx[s] = 0;
        if (code == CMD_MRR && phy_ma[ch] == 6'd4) hit_refresh_pb(PB_FORCED_MR4);
      end
      case (code)
        CMD_ACT, CMD_RD, CMD_WR, CMD_MWR: traffic_last[s] = cycle;
        CMD_REFAB: begin
          units_since_read[s]++;
          round_banks[s] = '0;
          if (!per_bank() && rank_has_pending(ch, r, 0, 0)) hit_refresh(REF_FORCED_AB);
          if (per_bank() && debt_fresh[s] && debt_read[s] <= 5) hit_refresh_pb(PB_REFAB_LOW_DEBT);
          debt_fresh[s] = 0;
        end
        CMD_REFPB: begin
          units_since_read[s]++;
          if (rank_has_pending(ch, r, b, 1)) hit_refresh(REF_FORCED_PB);
          round_banks[s][b] = 1'b1;
          if (round_banks[s] == '1) begin
            hit_refresh(REF_PB_ROUND);
            round_banks[s] = '0;
          end
        end
        CMD_PDE: begin
          in_pd[s] = 1;
          pd_start[s] = cycle;
          hit_power(PWR_PDE);
        end
        CMD_PDX: begin
          in_pd[s] = 0;
          after_pdx[s] = 1;
          pd_stay[s] = cycle - pd_start[s];
          hit_power(PWR_PDX);
        end
        CMD_SRE: begin
          in_sr[s] = 1;
          round_at_sre[s] = round_banks[s];
          if (sr_request_debt[s] > 0) hit_power(PWR_SRE_DEBT);
          sr_request_debt[s] = 0;
        end
        CMD_SRX: begin
          in_sr[s] = 0;
          after_srx[s] = 1;
          hit_power(PWR_SRX);
          if (per_bank() && round_at_sre[s] != '0 && round_at_sre[s] != '1) hit_self_ref(SR_EXIT_MID_ROUND);
          round_banks[s] = '0;
        end
        default: ;
      endcase
    end
  endfunction

  // read/write turns, classified by what is left queued on the channel
  function automatic void turn(int ch, bit to_write, int read_index);
    longint oldest;
    int write_hi;
    int write_lo;
    write_hi = int'(reg_sched0[20:16]);
    write_lo = int'(reg_sched0[28:24]);
    oldest = cycle;
    for (int i = 0; i < pending_reads[ch].size(); i++) begin
      if (reads[pending_reads[ch][i]].accept_cycle < oldest) oldest = reads[pending_reads[ch][i]].accept_cycle;
    end
    if (to_write) begin
      if (cycle - oldest >= 8 && queued_writes[ch] >= write_hi) hit_turn(TURN_RD_WR_HIGH);
      else if (pending_reads[ch].size() == 0) hit_turn(TURN_RD_WR_EMPTY);
    end else begin
      if (read_index >= 0 && reads[read_index].hp && queued_writes[ch] > write_lo) hit_turn(TURN_WR_RD_HP);
      else if (queued_writes[ch] == 0) hit_turn(TURN_WR_RD_EMPTY);
    end
  endfunction

  function automatic void phy_command(int ch);
    cmd_e code;
    dram_loc_t loc;
    longint key;
    int index;
    timing_t t;
    code = cmd_e'(phy_cmd[ch]);
    channel = ch;
    command = phy_cmd[ch];
    cs = phy_cs[ch];
    command_cov.sample();
    if (byte_mode()) command_byte_cov.sample();
    check_limits(ch, code, phy_cs[ch], int'(phy_bank[ch]), phy_op[ch] == MPC_ZQCAL_LATCH);
    refresh_and_power(ch, code, phy_cs[ch], int'(phy_bank[ch]));
    record_command(ch, code, phy_cs[ch], int'(phy_bank[ch]), phy_op[ch]);
    t = bank[clock_sp];

    if (code inside {CMD_RD, CMD_MRR}) begin
      read_cmds[ch].push_back('{phy_cmd[ch], phy_cs[ch][1] && !phy_cs[ch][0] ? 1 : 0, phy_ma[ch], 1'b0});
    end
    if (!(code inside {CMD_RD, CMD_WR, CMD_MWR})) return;

    loc.ch = CH_W'(ch);
    loc.addr.rank = phy_cs[ch][1];
    loc.addr.bank = phy_bank[ch];
    loc.addr.row = phy_row[ch];
    loc.addr.col = phy_col[ch];
    key = loc_key(loc);
    if (code == CMD_RD) begin
      if (t.rddata_en + t.rdlat == 30) hit_latency(LAT_SUM_30);
      if (t.rddata_en == 0) hit_latency(LAT_RDDATA_EN_0);
      if (t.rddata_en == 1) hit_latency(LAT_RDDATA_EN_1);
      index = -1;
      if (read_wait.exists(key) && read_wait[key].size() > 0) begin
        index = read_wait[key].pop_front();
        reads[index].rd_seen = 1;
        reads[index].rd_cycle = cycle;
        drop_pending_read(index);
      end
      if (last_cas_kind[ch] == 1) turn(ch, 0, index);
      last_cas_kind[ch] = 0;
    end else begin
      if (t.wrlat == 0) hit_latency(LAT_WRLAT_0);
      if (t.wrlat == 1) hit_latency(LAT_WRLAT_1);
      if (last_cas_kind[ch] == 0) turn(ch, 1, -1);
      last_cas_kind[ch] = 1;
      if (write_wait.exists(key) && write_wait[key].size() > 0) begin
        index = write_wait[key].pop_front();
        if (writes[index].older_write >= 0 && writes[writes[index].older_write].issued) hit_order(ORD_WAW);
        if (writes[index].older_read >= 0 && reads[writes[index].older_read].rd_seen) hit_order(ORD_WAR);
        if (newest_write[writes[index].block] != index) hit_race(RACE_SUPERSEDED_LATE);
        if (writes[index].queued) queued_writes[ch]--;
        writes[index].issued = 1;
        writes[index].wr_cycle = cycle;
      end
    end
  endfunction

  function automatic void mr4_result(int ch, read_cmd_t rc);
    int s;
    logic [7:0] value;
    s = slot(ch, rc.rank);
    for (int die = 0; die < (byte_mode() ? 2 : 1); die++) begin
      value = phy_rddata[ch][8*die+:8] & 8'h07;
      if (mr4_valid[s][die] && value != mr4_last[s][die]) hit_refresh(REF_MR4_CHANGE);
      mr4_last[s][die] = value;
      mr4_valid[s][die] = 1;
    end
  endfunction

  // sequencer: faults are told apart by the word that halted, read back from the image mirror

  function automatic int fault_of(logic [31:0] word);
    logic [1:0] ranks;
    case (word[31:28])
      OP_CMD: begin
        ranks = word[21:20] & {two_ranks(), 1'b1};
        if (word[27:24] == CMD_NOP) return FLT_CMD_NOP;
        if (word[27:24] == CMD_RD) return FLT_CMD_RD;
        if (word[27:24] == CMD_WR) return FLT_CMD_WR;
        if (word[27:24] == CMD_MWR) return FLT_CMD_MWR;
        if (word[23:22] == 2'b00) return FLT_NO_CHANNEL;
        if (ranks == 2'b00) return FLT_NO_RANK;
        if (word[19:18] == 2'd3) return FLT_SWAP3;
        if (word[27:24] == CMD_MRR && ranks == 2'b11) return FLT_MRR_BOTH;
        return FLT_NOT_OWNER;
      end
      OP_PHY: begin
        if (word[27:26] == 2'd3) return FLT_PHY_HANDSHAKE;
        if (word[25:24] > 2'd1) return FLT_PHY_SP;
        return FLT_NONE;
      end
      OP_WREG: return word[27:24] >= 4'd5 ? FLT_WREG : FLT_NONE;
      OP_BR: return word[27:24] >= 4'd8 ? FLT_BR : FLT_NONE;
      OP_CALL: return FLT_CALL;
      OP_RET: return FLT_RET;
      OP_DJNZ: return word[27:24] inside {4'd3, 4'd4} ? FLT_NONE : FLT_DJNZ;
      default: return word[31:28] >= 4'd12 ? FLT_OPCODE : FLT_NONE;
    endcase
  endfunction

  function automatic void halted_at(int pc);
    int code;
    code = fault_of(uc_image[pc]);
    if (code == FLT_NONE) code = fault_of(uc_image[(pc+UC_DEPTH-1)%UC_DEPTH]);
    if (code == FLT_NONE && (pc == UC_DEPTH - 1 || pc == 0)) code = FLT_FETCH_END;
    if (code == FLT_NONE) return;
    event_code = code;
    seq_fault_cov.sample();
    tally("seq_fault_cov", code);
  endfunction

  function automatic bit script_mrr_before(int entry, int pc, int ch);
    logic [31:0] word;
    for (int a = entry; a < pc; a++) begin
      word = uc_image[a%UC_DEPTH];
      if (word[31:28] == OP_CMD && word[27:24] == CMD_MRR && word[22+ch]) return 1;
    end
    return 0;
  endfunction

  function automatic void running_at(int pc);
    logic [31:0] word;
    int at_pc;
    at_pc = -1;
    if (uc_image[pc][31:28] == OP_POLL) at_pc = pc;
    else if (uc_image[(pc+UC_DEPTH-1)%UC_DEPTH][31:28] == OP_POLL) at_pc = (pc + UC_DEPTH - 1) % UC_DEPTH;
    if (at_pc < 0) return;
    word = uc_image[at_pc];
    if (word[27:26] > 2'd1) return;
    if (int'(reg_seq_start[9:0]) > at_pc || at_pc - int'(reg_seq_start[9:0]) > 64) return;
    hit_seq_poll(script_mrr_before(int'(reg_seq_start[9:0]), at_pc, int'(word[26])) ? POLL_AFTER_MRR :
                                                                                        POLL_BEFORE_MRR);
  endfunction

  // frequency-change requests and responses
  typedef struct {
    int     src;
    int     target;
    int     origin;
    longint when;
  } fc_request_t;

  fc_request_t fc_pending[$];
  int          fc_abort_src;
  bit          init_answered;
  bit          init_withdrawn;
  int          switch_origin;
  bit          hold_start;
  bit          hold_fc;
  bit          hold_port;
  bit          hold_phyupd;
  bit          phyupd_dropped;
  bit          phyupd_acked;
  bit          status_halted;
  bit          started_since;

  function automatic void fc_case(int src, int code);
    event_code = code;
    if (src == 0) fc_rsp_cov.sample();
    else fc_rsp_reg_cov.sample();
    tally(src == 0 ? "fc_rsp_cov" : "fc_rsp_reg_cov", code);
  endfunction

  function automatic void hold_request(int which);
    int count;
    if (!reg_ctrl[1]) return;
    case (which)
      0: begin
        if (hold_start) hit_seq_event(EV_START_MERGED);
        hold_start = 1;
      end
      1: begin
        if (hold_fc) hit_seq_event(EV_FC_REQ_MERGED);
        hold_fc = 1;
      end
      2: hold_port = 1;
      default: hold_phyupd = 1;
    endcase
    count = int'(hold_start) + int'(hold_fc) + int'(hold_port) + int'(hold_phyupd);
    if (count >= 2) hit_seq_event(EV_SEVERAL);
  endfunction

  // apb: register mirror and the sampled read values

  function automatic bit mapped(logic [APB_ADDR_W-1:0] a);
    if (a >= REG_TBANK0 && a < REG_TBANK0 + NUM_SP * REG_TBANK_STEP) begin
      return (a - REG_TBANK0) % REG_TBANK_STEP < 4 * TBANK_WORDS;
    end
    return a inside {REG_CTRL, REG_DEV, REG_CAPACITY, REG_MAP0, REG_MAP1, REG_MAP2, REG_MAP3, REG_MAP4,
                     REG_BANK_XOR, REG_SCHED0, REG_SCHED1, REG_REF, REG_PWR, REG_PWR_CTRL, REG_MR4_TABLE,
                     REG_SEQ_CTRL, REG_SEQ_START, REG_SEQ_ENTRY01, REG_SEQ_ENTRY2U, REG_UC_ADDR, REG_UC_DATA,
                     REG_STATUS, REG_REF_STATUS, REG_SEQ_RESULT, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_Q_STATUS,
                     REG_ID};
  endfunction

  function automatic void apb_refused(logic [APB_ADDR_W-1:0] a, bit is_write, int access_cycles);
    int sp;
    if (a[1:0] != 2'b00) begin
      hit_apb_err(is_write ? APB_UNALIGNED_WR : APB_UNALIGNED_RD);
    end else if (!mapped(a)) begin
      hit_apb_err(is_write ? APB_UNMAPPED_WR : APB_UNMAPPED_RD);
    end else if (a inside {REG_STATUS, REG_REF_STATUS, REG_SEQ_RESULT, REG_Q_STATUS, REG_ID}) begin
      if (is_write) hit_apb_err(APB_READ_ONLY);
    end else if (a == REG_UC_DATA) begin
      if (!reg_ctrl[1]) hit_apb_err(is_write ? APB_UC_NO_HOLD_WR : APB_UC_NO_HOLD_RD);
      else hit_apb_err(is_write ? APB_UC_BUSY_WR : APB_UC_BUSY_RD);
      if (!is_write && access_cycles == 2) hit_apb_err(APB_UC_RD_WAIT);
    end else if (a >= REG_TBANK0 && is_write) begin
      sp = int'((a - REG_TBANK0) / REG_TBANK_STEP);
      if (sp == int'(clock_sp)) begin
        if (reg_ctrl[0]) hit_apb_err(APB_ACTIVE_BANK);
      end else if (!reg_ctrl[1]) begin
        hit_apb_err(APB_INACTIVE_NO_HOLD);
      end else begin
        hit_apb_err(APB_INACTIVE_BUSY);
      end
    end
  endfunction

  bit irq_seen[IRQ_W];
  bit irq_clear_asked[IRQ_W];

  function automatic void apb_write(logic [APB_ADDR_W-1:0] a, logic [31:0] d);
    int sp;
    int w;
    bit merged;
    case (a)
      REG_CTRL: begin
        if (d[1] && !reg_ctrl[1]) begin
          hold_start = 0;
          hold_fc = 0;
          hold_port = 0;
          hold_phyupd = 0;
        end
        reg_ctrl = d;
      end
      REG_DEV: reg_dev = d;
      REG_SCHED0: reg_sched0 = d;
      REG_SCHED1: reg_sched1 = d;
      REG_REF: reg_ref = d;
      REG_PWR: reg_pwr = d;
      REG_PWR_CTRL: begin
        for (int s = 0; s < RANK_SLOTS; s++) begin
          if (d[s%NUM_RANKS] && !reg_pwr_ctrl[s%NUM_RANKS]) begin
            sr_request_debt[s] = debt_read_valid[s] && debt_read_cycle[s] > traffic_last[s] ? debt_read[s] : 0;
          end
        end
        reg_pwr_ctrl = d;
      end
      REG_SEQ_START: reg_seq_start = d;
      REG_IRQ_ENABLE: reg_irq_enable = d;
      REG_UC_ADDR: uc_addr = d[9:0];
      REG_UC_DATA: begin
        uc_image[uc_addr] = d;
        uc_addr++;
      end
      REG_IRQ_STATUS: begin
        for (int b = 0; b < IRQ_W; b++) if (d[b] && irq_seen[b]) irq_clear_asked[b] = 1;
      end
      REG_SEQ_CTRL: begin
        if (d[0]) begin
          started_since = 1;
          hold_request(0);
        end
        if (d[1]) begin
          merged = 0;
          if (reg_ctrl[1]) begin
            foreach (fc_pending[i]) begin
              if (fc_pending[i].src == 1) begin
                fc_pending[i].target = int'(d[3:2]);
                merged = 1;
              end
            end
          end
          started_since = 1;
          hold_request(1);
          if (!merged) fc_pending.push_back('{1, int'(d[3:2]), int'(clock_sp), cycle});
          switch_origin = int'(clock_sp);
        end
      end
      default: begin
        if (a >= REG_TBANK0 && a < REG_TBANK0 + NUM_SP * REG_TBANK_STEP) begin
          sp = int'((a - REG_TBANK0) / REG_TBANK_STEP);
          w = int'(((a - REG_TBANK0) % REG_TBANK_STEP) / 4);
          if (w < TBANK_WORDS) begin
            bank_words[sp][w] = d;
            bank[sp] = decode_bank(bank_words[sp]);
          end
        end
      end
    endcase
  endfunction

  function automatic void apb_read(logic [APB_ADDR_W-1:0] a, logic [31:0] d);
    int s;
    int debt;
    case (a)
      REG_UC_DATA: uc_addr++;
      REG_STATUS: begin
        if (d[3] && (!status_halted || started_since)) halted_at(int'(d[25:16]));
        if (d[3] && d[4] && int'(d[1:0]) != switch_origin) hit_switch_fail(SW_FAULT_AFTER_SWAP);
        if (!d[3] && !d[2]) running_at(int'(d[25:16]));
        if (d[2] && !d[3] && phyupd_dropped && !phyupd_acked) begin
          hit_seq_poll(POLL_PHYUPD_LOW);
          phyupd_dropped = 0;
        end
        if (d[3] && fc_abort_src >= 0) begin
          fc_case(fc_abort_src, d[4] ? FC_FAULT_KEEP : FC_FAULT_RELEASE);
          fc_abort_src = -1;
        end
        status_halted = d[3];
        started_since = 0;
      end
      REG_REF_STATUS: begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (d[16+ch]) begin
            hit_refresh(REF_DERATE_ON);
            derate_seen[ch] = 1;
          end else if (derate_seen[ch]) begin
            hit_refresh(REF_DERATE_OFF);
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) begin
          for (int r = 0; r < (two_ranks() ? 2 : 1); r++) begin
            s = slot(ch, r);
            debt = int'($signed(d[4*s+:4]));
            if (postpone_max() <= 7 ? debt == postpone_max() : debt == 7) hit_refresh(REF_POSTPONE_LIMIT);
            if (debt < 0) hit_refresh(REF_PULL_IN);
            // refreshes beyond the expiries that a window can hold prove a debt below the -8 that is read
            if (debt == -8 && debt_read_valid[s] && debt_read[s] == -8) begin
              saturated_units[s] += units_since_read[s];
              saturated_cycles[s] += cycle - debt_read_cycle[s];
              if (longint'(saturated_units[s]) > saturated_cycles[s] / (interval(clock_sp) / 4 + 1) + 1) begin
                hit_refresh_pb(PB_DEBT_BELOW_8);
              end
            end else begin
              saturated_units[s] = 0;
              saturated_cycles[s] = 0;
            end
            debt_read[s] = debt;
            debt_read_cycle[s] = cycle;
            debt_read_valid[s] = 1;
            debt_fresh[s] = 1;
            units_since_read[s] = 0;
          end
        end
      end
      REG_IRQ_STATUS: begin
        for (int b = 0; b < IRQ_W; b++) begin
          if (d[b]) begin
            event_code = b;
            irq_cov.sample();
            tally("irq_cov", b);
            irq_seen[b] = 1;
          end else if (irq_clear_asked[b]) begin
            event_code = b;
            irq_clear_cov.sample();
            tally("irq_clear_cov", b);
            irq_clear_asked[b] = 0;
          end
        end
        if (d[IRQ_REF_OVERDUE] && postpone_max() >= 7) hit_refresh_pb(PB_DEBT_ABOVE_7);
      end
      default: ;
    endcase
  endfunction

  // reset of the monitor state
  function automatic void clear_state();
    reads.delete();
    writes.delete();
    read_wait.delete();
    write_wait.delete();
    newest_write.delete();
    newest_read.delete();
    fc_pending.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      beat_order[p].delete();
      b_count[p].delete();
      b_chunks[p].delete();
      b_seen[p] = 0;
      for (int i = 0; i < (1 << AXI_ID_W); i++) read_order[p][i].delete();
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pending_reads[ch].delete();
      read_cmds[ch].delete();
      queued_writes[ch] = 0;
      last_cas_kind[ch] = -1;
      rd_channel[ch] = NEVER;
      derate_seen[ch] = 0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          act_bank[ch][r][b] = NEVER;
          pre_bank[ch][r][b] = NEVER;
          rd_bank[ch][r][b] = NEVER;
          wr_bank[ch][r][b] = NEVER;
          refpb_bank[ch][r][b] = NEVER;
        end
        for (int k = 0; k < 4; k++) act_hist[ch][r][k] = NEVER;
        act_last_bank[ch][r] = -1;
        refpb_last_bank[ch][r] = -1;
        refpb_rank[ch][r] = NEVER;
        preab_rank[ch][r] = NEVER;
        refab_rank[ch][r] = NEVER;
        pde_rank[ch][r] = NEVER;
        pdx_rank[ch][r] = NEVER;
        sre_rank[ch][r] = NEVER;
        srx_rank[ch][r] = NEVER;
        mrr_rank[ch][r] = NEVER;
        mrw_rank[ch][r] = NEVER;
        zq_start_rank[ch][r] = NEVER;
        zq_latch_rank[ch][r] = NEVER;
        rd_rank[ch][r] = NEVER;
        wr_rank[ch][r] = NEVER;
        cas_rank[ch][r] = NEVER;
      end
    end
    for (int s = 0; s < RANK_SLOTS; s++) begin
      in_pd[s] = 0;
      in_sr[s] = 0;
      after_pdx[s] = 0;
      after_srx[s] = 0;
      round_banks[s] = '0;
      round_at_sre[s] = '0;
      traffic_last[s] = NEVER;
      debt_read_valid[s] = 0;
      debt_fresh[s] = 0;
      units_since_read[s] = 0;
      saturated_units[s] = 0;
      saturated_cycles[s] = 0;
      sr_request_debt[s] = 0;
      mr4_valid[s] = '{0, 0};
    end
    for (int sp = 0; sp < NUM_SP; sp++) begin
      bank_words[sp] = tbank_words(profile(0));
      bank[sp] = profile(0);
    end
    reg_ctrl = '0;
    reg_dev = 32'h0000_1000;
    reg_sched0 = 32'h040c_0100;
    reg_sched1 = 32'h000c_0040;
    reg_ref = 32'h0000_0028;
    reg_pwr = '0;
    reg_pwr_ctrl = '0;
    reg_seq_start = '0;
    reg_irq_enable = '0;
    uc_addr = '0;
    fc_abort_src = -1;
    init_answered = 0;
    init_withdrawn = 0;
    switch_origin = 0;
    hold_start = 0;
    hold_fc = 0;
    hold_port = 0;
    hold_phyupd = 0;
    phyupd_dropped = 0;
    phyupd_acked = 0;
    status_halted = 0;
    started_since = 0;
    for (int b = 0; b < IRQ_W; b++) begin
      irq_seen[b] = 0;
      irq_clear_asked[b] = 0;
    end
  endfunction

  initial clear_state();

  logic phy_init_start_q;
  logic phy_phyupd_req_q;
  int   apb_cycles;

  always @(posedge clk) begin
    longint ar_blocks[$];
    longint aw_blocks[$];
    fly_tb_txn t;
    write_beat_t wb;
    int index;
    fc_request_t request;
    if (!rst_n) begin
      clear_state();
      phy_init_start_q <= 0;
      phy_phyupd_req_q <= 0;
      apb_cycles = 0;
    end else begin
      ar_blocks.delete();
      aw_blocks.delete();

      // axi requests
      for (int p = 0; p < NUM_PORTS; p++) begin
        port = p;
        if (awvalid[p] && awready[p]) begin
          write = 1;
          burst = awburst[p];
          size = awsize[p];
          len = awlen[p];
          id = awid[p];
          hp = 0;
          burst_cov.sample();
          t = fly_tb_txn::create(p, 0, awaddr[p], int'(awlen[p]), int'(awsize[p]), awburst[p], int'(awid[p]), 0);
          accept_write(p, t, aw_blocks);
        end
        if (arvalid[p] && arready[p]) begin
          write = 0;
          burst = arburst[p];
          size = arsize[p];
          len = arlen[p];
          id = arid[p];
          hp = int'(arqos[p]) >= int'(reg_sched1[19:16]);
          burst_cov.sample();
          t = fly_tb_txn::create(p, 0, araddr[p], int'(arlen[p]), int'(arsize[p]), arburst[p], int'(arid[p]),
                                 int'(arqos[p]));
          accept_read(p, t, ar_blocks);
        end
      end
      foreach (aw_blocks[i]) begin
        foreach (ar_blocks[j]) if (aw_blocks[i] == ar_blocks[j]) hit_order(ORD_SAME_CYCLE);
      end

      // requests reaching a rank held in self-refresh by SR_REQ
      foreach (aw_blocks[i]) ar_blocks.push_back(aw_blocks[i]);
      foreach (ar_blocks[i]) begin
        dram_loc_t loc;
        loc = map_addr(AXI_ADDR_W'(ar_blocks[i] << CHUNK_OFS_W));
        if (in_sr[slot(int'(loc.ch), int'(loc.addr.rank))] && reg_pwr_ctrl[loc.addr.rank]) hit_self_ref(SR_REQ_QUEUED);
      end

      // write data, and the B that says a write is queued
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wvalid[p] && wready[p] && beat_order[p].size() > 0) begin
          wb = beat_order[p].pop_front();
          if (wb.chunk >= 0) begin
            writes[wb.chunk].mask[16*wb.half+:16] |= wstrb[p];
            if (wb.last_of_chunk) writes[wb.chunk].data_done = 1;
          end
        end
        if (bvalid[p] && b_seen[p] == 0 && b_count[p].size() > 0) begin
          for (int k = 0; k < b_count[p][0]; k++) begin
            index = b_chunks[p][k];
            if (!writes[index].issued && !writes[index].queued) queued_writes[writes[index].ch]++;
            writes[index].queued = 1;
          end
          b_seen[p] = 1;
        end
        if (bvalid[p] && bready[p] && b_count[p].size() > 0) begin
          for (int k = 0; k < b_count[p][0]; k++) void'(b_chunks[p].pop_front());
          void'(b_count[p].pop_front());
          b_seen[p] = 0;
        end
      end

      // read data in per-id order
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rvalid[p] && rready[p] && read_order[p][rid[p]].size() > 0) begin
          index = read_order[p][rid[p]][0];
          reads[index].beats--;
          if (reads[index].beats <= 0) begin
            void'(read_order[p][rid[p]].pop_front());
            read_chunk_done(index, rresp[p]);
          end
        end
      end

      // phy commands and read data
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch]) phy_command(ch);
        if (phy_rddata_valid[ch] && read_cmds[ch].size() > 0) begin
          if (!read_cmds[ch][0].first_beat_seen) begin
            if (read_cmds[ch][0].cmd == CMD_MRR && read_cmds[ch][0].ma == 6'd4) mr4_result(ch, read_cmds[ch][0]);
            read_cmds[ch][0].first_beat_seen = 1;
          end else begin
            void'(read_cmds[ch].pop_front());
          end
        end
      end

      // frequency-change handshake at the phy
      phy_init_start_q <= phy_init_start;
      if (phy_init_start && !phy_init_start_q) init_answered = 0;
      if (phy_init_start && !phy_init_complete) init_answered = 1;
      if (!phy_init_start && phy_init_start_q && (!init_answered || !phy_init_complete)) init_withdrawn = 1;

      // phy update
      phy_phyupd_req_q <= phy_phyupd_req;
      if (phy_phyupd_req && !phy_phyupd_req_q) begin
        phyupd_acked = 0;
        phyupd_dropped = 0;
        started_since = 1;
        hold_request(3);
      end
      if (phy_phyupd_ack) phyupd_acked = 1;
      if (!phy_phyupd_req && phy_phyupd_req_q && !phyupd_acked) phyupd_dropped = 1;

      // frequency-change requests and responses
      if (fc_req_valid && fc_req_ready) begin
        fc_pending.push_back('{0, int'(fc_req_sp), int'(clock_sp), cycle});
        switch_origin = int'(clock_sp);
        started_since = 1;
        hold_request(2);
      end
      if (fc_rsp_valid && fc_pending.size() > 0) begin
        // with both sources pending the port request is dispatched first
        index = 0;
        foreach (fc_pending[i]) begin
          if (fc_pending[i].src == 0) begin
            if (fc_pending[i].when <= fc_pending[0].when + 3) index = i;
            break;
          end
        end
        request = fc_pending[index];
        fc_pending.delete(index);
        if (request.target == 3) begin
          fc_case(request.src, FC_SP3);
        end else if (request.target == request.origin) begin
          fc_case(request.src, FC_SAME);
        end else if (!fc_rsp_abort) begin
          fc_case(request.src, FC_DONE);
          pair = request.origin * 4 + request.target;
          switch_cov.sample();
          tally("switch_cov", pair);
        end else if (!fc_rsp_fault) begin
          fc_case(request.src, FC_END_ABORT);
          if (init_withdrawn) hit_switch_fail(SW_TIMEOUT_ABORT);
        end else begin
          // whether the fault kept the buses is read from the next STATUS
          fc_abort_src = request.src;
        end
        init_withdrawn = 0;
      end

      // apb
      if (psel && penable) apb_cycles++;
      if (psel && penable && pready) begin
        if (pslverr) apb_refused(paddr, pwrite, apb_cycles);
        else if (pwrite) apb_write(paddr, pwdata);
        else apb_read(paddr, prdata);
        apb_cycles = 0;
      end
    end
  end

endmodule
