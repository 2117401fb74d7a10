module fly_trn_regs
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,

  input  logic                    psel,
  input  logic                    penable,
  input  logic                    pwrite,
  input  logic [APB_ADDR_W-1:0]   paddr,
  input  logic [APB_DATA_W-1:0]   pwdata,
  input  logic [APB_DATA_W/8-1:0] pstrb,
  input  logic [2:0]              pprot,
  output logic [APB_DATA_W-1:0]   prdata,
  output logic                    pready,
  output logic                    pslverr,
  output logic                    irq,

  fly_trn_cfg_if.regs             cfg,
  fly_trn_stat_if.regs            stat,
  fly_trn_win_if.regs             win
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRAIN = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEV = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_CTRL = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRN_DEADLINE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_DEADLINE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_OSC_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_VOTE = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] ADDR_MR_A = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_MR_B = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LFSR_SEED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEF0 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEF1 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEF2 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_LANE_ERR = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] ADDR_EYE_WIDTH = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_EYE_VREF = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] ADDR_OSC_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_ADDR = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_CMD = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_DATA_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_DATA_HI = 12'h08c;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP_STEP = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SP = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_SP_STEP = 12'h020;

  localparam logic [APB_DATA_W-1:0] TRN_ID = 32'h464c_5401;

  // plain read-write words: the global words, then three per sweep and seven per set point
  localparam int SWEEP_WORDS = 3;
  localparam int SP_WORDS = 7;
  localparam int R_TRAIN = 0;
  localparam int R_DEV = 1;
  localparam int R_TRK_CTRL = 2;
  localparam int R_TRN_DEADLINE = 3;
  localparam int R_TRK_DEADLINE = 4;
  localparam int R_OSC_LIMIT = 5;
  localparam int R_VOTE = 6;
  localparam int R_MR_A = 7;
  localparam int R_MR_B = 8;
  localparam int R_LFSR_SEED = 9;
  localparam int R_DEF0 = 10;
  localparam int R_DEF1 = 11;
  localparam int R_DEF2 = 12;
  localparam int R_IRQ_ENABLE = 13;
  localparam int R_SWEEP = 14;
  localparam int R_SP = R_SWEEP + SWEEP_STEPS * SWEEP_WORDS;
  localparam int RW_WORDS = R_SP + NUM_SP * SP_WORDS;

  localparam int W_CODE = 0;
  localparam int W_VREF = 1;
  localparam int W_RULE = 2;
  localparam int W_LAT = 0;
  localparam int W_GAP0 = 1;
  localparam int W_GAP1 = 2;
  localparam int W_GUARD = 3;
  localparam int W_OSC = 4;
  localparam int W_OSC_PS = 5;
  localparam int W_SCALE = 6;

  // interrupt status layout
  localparam int EV_LSB = 16;
  localparam int LANE_IDX = NUM_CH * LANES;
  localparam int EDGE_LSB = 8;

  localparam int WIN_SP_LSB = CH_W + RANK_W + STORE_WORD_W;

  function automatic logic [APB_ADDR_W-1:0] rw_addr(int index);
    logic [APB_ADDR_W-1:0] addr;
    if (index >= R_SP) begin
      addr = ADDR_SP + APB_ADDR_W'((index - R_SP) / SP_WORDS) * ADDR_SP_STEP
          + APB_ADDR_W'(4 * ((index - R_SP) % SP_WORDS));
    end else if (index >= R_SWEEP) begin
      addr = ADDR_SWEEP + APB_ADDR_W'((index - R_SWEEP) / SWEEP_WORDS) * ADDR_SWEEP_STEP
          + APB_ADDR_W'(4 * ((index - R_SWEEP) % SWEEP_WORDS));
    end else begin
      unique case (index)
        R_TRAIN:        addr = ADDR_TRAIN;
        R_DEV:          addr = ADDR_DEV;
        R_TRK_CTRL:     addr = ADDR_TRK_CTRL;
        R_TRN_DEADLINE: addr = ADDR_TRN_DEADLINE;
        R_TRK_DEADLINE: addr = ADDR_TRK_DEADLINE;
        R_OSC_LIMIT:    addr = ADDR_OSC_LIMIT;
        R_VOTE:         addr = ADDR_VOTE;
        R_MR_A:         addr = ADDR_MR_A;
        R_MR_B:         addr = ADDR_MR_B;
        R_LFSR_SEED:    addr = ADDR_LFSR_SEED;
        R_DEF0:         addr = ADDR_DEF0;
        R_DEF1:         addr = ADDR_DEF1;
        R_DEF2:         addr = ADDR_DEF2;
        default:        addr = ADDR_IRQ_ENABLE;
      endcase
    end
    return addr;
  endfunction

  // defined bits of each word
  function automatic logic [APB_DATA_W-1:0] rw_mask(int index);
    logic [APB_DATA_W-1:0] mask;
    if (index >= R_SP) begin
      unique case ((index - R_SP) % SP_WORDS)
        W_OSC:    mask = 32'h0001_ffff;
        W_OSC_PS: mask = 32'h00ff_ffff;
        default:  mask = 32'hffff_ffff;
      endcase
    end else if (index >= R_SWEEP) begin
      unique case ((index - R_SWEEP) % SWEEP_WORDS)
        W_CODE:  mask = 32'h0fff_ffff;
        W_VREF:  mask = 32'h80ff_ffff;
        default: mask = 32'h00ff_ffff;
      endcase
    end else begin
      unique case (index)
        R_TRAIN:        mask = 32'h0013_333f;
        R_DEV:          mask = 32'h0000_0013;
        R_TRK_CTRL:     mask = 32'h0000_ff3f;
        R_TRK_DEADLINE: mask = 32'h00ff_ffff;
        R_OSC_LIMIT:    mask = 32'h0fff_0fff;
        R_MR_B:         mask = 32'h003f_3fff;
        R_DEF2:         mask = 32'h0000_00ff;
        R_IRQ_ENABLE:   mask = 32'h0007_03ff;
        default:        mask = 32'hffff_ffff;
      endcase
    end
    return mask;
  endfunction

  // reset values: every step on both ranks and channels, a full single-pass sweep, and the set points of
  // the controller's timing profile
  function automatic logic [APB_DATA_W-1:0] rw_reset(int index);
    logic [APB_DATA_W-1:0] value;
    int sp;
    if (index >= R_SP) begin
      sp = (index - R_SP) / SP_WORDS;
      unique case ((index - R_SP) % SP_WORDS)
        W_LAT:    value = (sp == 0) ? 32'h3f04_0805 : (sp == 1) ? 32'h1b03_0403 : 32'h0902_0202;
        W_GAP0:   value = (sp == 0) ? 32'h1005_0405 : (sp == 1) ? 32'h0803_0203 : 32'h0402_0102;
        W_GAP1:   value = (sp == 0) ? 32'h1610_8686 : (sp == 1) ? 32'h0b08_4343 : 32'h0604_2222;
        W_GUARD:  value = (sp == 0) ? 32'h0200_00a8 : (sp == 1) ? 32'h0100_0054 : 32'h0080_002b;
        W_OSC:    value = (sp == 0) ? 32'h0000_0000 : 32'h0001_0000;
        W_OSC_PS: value = 32'd960000;
        // codes of about 3.7, 7.3 and 14.6 ps
        default:  value = (sp == 0) ? 32'h003b_045f : (sp == 1) ? 32'h0075_0230 : 32'h00ea_0118;
      endcase
    end else if (index >= R_SWEEP) begin
      unique case ((index - R_SWEEP) % SWEEP_WORDS)
        W_CODE:  value = 32'h0101_ff00;
        W_VREF:  value = 32'h0001_0000;
        default: value = 32'h0000_0408;
      endcase
    end else begin
      unique case (index)
        R_TRAIN:        value = 32'h0013_303f;
        R_DEV:          value = 32'h0000_0001;
        R_TRK_CTRL:     value = 32'h0000_2000;
        R_TRN_DEADLINE: value = 32'h0100_0000;
        R_TRK_DEADLINE: value = 32'h0040_1000;
        R_OSC_LIMIT:    value = 32'h0014_0001;
        R_VOTE:         value = 32'h0400_1010;
        R_MR_A:         value = 32'h5a55_5500;
        R_MR_B:         value = 32'h0015_2a3c;
        R_LFSR_SEED:    value = 32'h1357_9bdf;
        R_DEF0:         value = 32'h4040_4040;
        R_DEF1:         value = 32'h4d80_2040;
        R_DEF2:         value = 32'h0000_004d;
        default:        value = 32'h0000_0000;
      endcase
    end
    return value;
  endfunction

  // apb phases
  logic                                setup;
  logic                                access;
  logic                                done;
  logic                                wr;
  logic                                setup_read;
  logic                                unmapped;
  logic                                read_only;
  logic                                refused;
  logic                                setup_error_q;
  logic [APB_DATA_W-1:0]               read_data;
  logic [APB_DATA_W-1:0]               rdata_q;

  // registers
  logic [RW_WORDS-1:0]                 rw_hit;
  logic [APB_DATA_W-1:0]               rw_q       [RW_WORDS];
  logic [APB_DATA_W-1:0]               rw_rdata;
  logic [NUM_ERR-1:0]                  err_status_q;
  logic [NUM_EV-1:0]                   ev_status_q;
  logic [LANE_IDX-1:0]                 lane_eye_q;
  logic [LANE_IDX-1:0]                 lane_edge_q;
  logic [NUM_ERR-1:0]                  err_set;
  logic [NUM_EV-1:0]                   ev_set;
  logic [LANE_IDX-1:0]                 eye_lanes;
  logic [APB_DATA_W-1:0]               status_word;

  // commands
  logic                                cmd_wr;
  logic                                start_q;
  logic                                abort_q;
  logic                                fill_q;
  logic                                recenter_q;
  logic                                osc_now_q;

  // code window
  logic                                win_cmd_sel;
  logic                                win_reg_sel;
  logic                                win_start;
  logic                                win_write_req;
  logic                                codes_busy;
  logic                                win_req_q;
  logic                                win_write_q;
  logic [STORE_ADDR_W-1:0]             win_addr_q;
  logic [STORE_DATA_W-1:0]             win_data_q;

  // strobes and protection are ignored
  logic                                unused_apb;

  assign unused_apb = ^{pstrb, pprot};

  // access decode
  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign done   = access && rst_n;
  assign wr     = done && pwrite && !setup_error_q;

  for (genvar i = 0; i < RW_WORDS; i++) begin : g_hit
    assign rw_hit[i] = (paddr == rw_addr(i));
  end

  assign win_cmd_sel   = (paddr == ADDR_WIN_CMD);
  assign win_reg_sel   = win_cmd_sel || (paddr == ADDR_WIN_ADDR) || (paddr == ADDR_WIN_DATA_LO)
      || (paddr == ADDR_WIN_DATA_HI);
  assign codes_busy    = stat.busy || stat.trk_busy || stat.window || stat.fc_busy;
  assign win_write_req = pwdata[1];

  always_comb begin
    unmapped  = 1'b0;
    read_only = 1'b0;
    if (paddr[1:0] != 2'b00) begin
      unmapped = 1'b1;
    end else if (!(|rw_hit)) begin
      unique case (paddr)
        ADDR_CMD, ADDR_IRQ_STATUS, ADDR_LANE_ERR, ADDR_WIN_ADDR, ADDR_WIN_CMD, ADDR_WIN_DATA_LO,
        ADDR_WIN_DATA_HI: begin
          unmapped = 1'b0;
        end
        ADDR_STATUS, ADDR_EYE_WIDTH, ADDR_EYE_VREF, ADDR_ID, ADDR_OSC_COUNT, ADDR_OSC_COUNT + 12'h004,
        ADDR_OSC_COUNT + 12'h008, ADDR_OSC_COUNT + 12'h00c: begin
          read_only = 1'b1;
        end
        default: begin
          unmapped = 1'b1;
        end
      endcase
    end
  end

  // window write rules
  // a code write is refused while training, tracking, a window or a switch can move the same codes
  always_comb begin
    refused = 1'b0;
    if (pwrite && win_reg_sel && win_req_q) begin
      refused = 1'b1;
    end else if (pwrite && (paddr == ADDR_WIN_ADDR)) begin
      refused = (pwdata[WIN_SP_LSB+:SP_W] == SP_W'(NUM_SP));
    end else if (pwrite && win_cmd_sel) begin
      refused = (pwdata[0] && pwdata[1]) || (win_write_req && codes_busy);
    end
  end

  // the decode and the write rules are settled in the setup cycle and taken in reset too, so an access
  // phase in the first cycle after reset finds its decode
  always_ff @(posedge clk) begin
    if (setup) begin
      setup_error_q <= unmapped || (pwrite && read_only) || refused;
    end
  end

  // read mux
  always_comb begin
    rw_rdata = '0;
    for (int i = 0; i < RW_WORDS; i++) begin
      rw_rdata = rw_rdata | (rw_hit[i] ? rw_q[i] : '0);
    end
  end

  assign status_word = {
    8'd0,
    stat.trk_sr,
    3'd0,
    stat.rank,
    1'b0,
    stat.step,
    2'd0,
    stat.active_sp,
    2'd0,
    win_req_q,
    stat.fill_busy,
    stat.fc_busy,
    stat.window,
    stat.trk_busy,
    stat.busy
  };

  always_comb begin
    read_data = rw_rdata;
    unique case (paddr)
      ADDR_STATUS:               read_data = status_word;
      ADDR_IRQ_STATUS:           read_data = {13'd0, ev_status_q, 6'd0, err_status_q};
      ADDR_LANE_ERR:             read_data = {20'd0, lane_edge_q, 4'd0, lane_eye_q};
      ADDR_EYE_WIDTH:            read_data = stat.eye_width;
      ADDR_EYE_VREF:             read_data = stat.eye_vref;
      ADDR_ID:                   read_data = TRN_ID;
      ADDR_OSC_COUNT:            read_data = stat.trk_count[0][0];
      ADDR_OSC_COUNT + 12'h004:  read_data = stat.trk_count[0][1];
      ADDR_OSC_COUNT + 12'h008:  read_data = stat.trk_count[1][0];
      ADDR_OSC_COUNT + 12'h00c:  read_data = stat.trk_count[1][1];
      ADDR_WIN_ADDR:             read_data = {25'd0, win_addr_q};
      ADDR_WIN_DATA_LO:          read_data = win_data_q[31:0];
      ADDR_WIN_DATA_HI:          read_data = win_data_q[63:32];
      default: begin
      end
    endcase
  end

  // read data is taken at the end of the setup phase and cleared after the access phase, which always
  // follows
  assign setup_read = setup && !pwrite;

  always_ff @(posedge clk) begin
    rdata_q <= (setup_read && !unmapped) ? read_data : '0;
  end

  assign prdata  = rdata_q & {APB_DATA_W{rst_n}};
  assign pready  = rst_n;
  assign pslverr = done && setup_error_q;

  // read-write words
  for (genvar i = 0; i < RW_WORDS; i++) begin : g_rw
    localparam logic [APB_DATA_W-1:0] MASK = rw_mask(i);
    localparam logic [APB_DATA_W-1:0] RESET = rw_reset(i);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rw_q[i] <= RESET;
      end else if (wr && rw_hit[i]) begin
        rw_q[i] <= pwdata & MASK;
      end
    end
  end

  // command pulses, one cycle after the access
  assign cmd_wr = wr && (paddr == ADDR_CMD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q    <= 1'b0;
      abort_q    <= 1'b0;
      fill_q     <= 1'b0;
      recenter_q <= 1'b0;
      osc_now_q  <= 1'b0;
    end else begin
      start_q    <= cmd_wr && pwdata[0];
      abort_q    <= cmd_wr && pwdata[1];
      fill_q     <= cmd_wr && pwdata[2];
      recenter_q <= cmd_wr && pwdata[3];
      osc_now_q  <= cmd_wr && pwdata[4];
    end
  end

  assign cfg.start    = start_q;
  assign cfg.abort    = abort_q;
  assign cfg.fill     = fill_q;
  assign cfg.recenter = recenter_q;
  assign cfg.osc_now  = osc_now_q;

  // interrupt status
  assign err_set = stat.ctl_err | stat.eye_err | stat.trk_err;
  assign ev_set  = stat.ctl_ev | stat.trk_ev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status_q <= '0;
      ev_status_q  <= '0;
    end else if (wr && (paddr == ADDR_IRQ_STATUS)) begin
      err_status_q <= (err_status_q & ~pwdata[NUM_ERR-1:0]) | err_set;
      ev_status_q  <= (ev_status_q & ~pwdata[EV_LSB+:NUM_EV]) | ev_set;
    end else begin
      err_status_q <= err_status_q | err_set;
      ev_status_q  <= ev_status_q | ev_set;
    end
  end

  assign irq = rst_n && ((|(err_status_q & rw_q[R_IRQ_ENABLE][NUM_ERR-1:0]))
      || (|(ev_status_q & rw_q[R_IRQ_ENABLE][EV_LSB+:NUM_EV])));

  // lane errors, taken with the eye finder's error pulse
  assign eye_lanes = stat.eye_err_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_eye_q  <= '0;
      lane_edge_q <= '0;
    end else if (wr && (paddr == ADDR_LANE_ERR)) begin
      lane_eye_q  <= (lane_eye_q & ~pwdata[LANE_IDX-1:0])
          | (eye_lanes & {LANE_IDX{stat.eye_err[ERR_EYE]}});
      lane_edge_q <= (lane_edge_q & ~pwdata[EDGE_LSB+:LANE_IDX])
          | (eye_lanes & {LANE_IDX{stat.eye_err[ERR_EDGE]}});
    end else begin
      lane_eye_q  <= lane_eye_q | (eye_lanes & {LANE_IDX{stat.eye_err[ERR_EYE]}});
      lane_edge_q <= lane_edge_q | (eye_lanes & {LANE_IDX{stat.eye_err[ERR_EDGE]}});
    end
  end

  // code window: one access at a time, held until the store's done
  assign win_start = wr && win_cmd_sel && (pwdata[0] || pwdata[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_req_q   <= 1'b0;
      win_write_q <= 1'b0;
    end else if (win_start) begin
      win_req_q   <= 1'b1;
      win_write_q <= win_write_req;
    end else if (win.done) begin
      win_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_addr_q <= '0;
    end else if (wr && (paddr == ADDR_WIN_ADDR)) begin
      win_addr_q <= pwdata[STORE_ADDR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_data_q <= '0;
    end else if (wr && (paddr == ADDR_WIN_DATA_LO)) begin
      win_data_q[31:0] <= pwdata;
    end else if (wr && (paddr == ADDR_WIN_DATA_HI)) begin
      win_data_q[63:32] <= pwdata;
    end else if (win_req_q && win.done && !win_write_q) begin
      win_data_q <= win.rdata;
    end
  end

  assign win.req   = win_req_q;
  assign win.write = win_write_q;
  assign win.addr  = win_addr_q;
  assign win.wdata = win_data_q;

  // configuration to the units
  always_comb begin
    cfg.cfg                       = '0;

    cfg.cfg.steps                 = rw_q[R_TRAIN][NUM_STEPS-1:0];
    cfg.cfg.target_sp             = rw_q[R_TRAIN][9:8];
    cfg.cfg.start_ranks           = rw_q[R_TRAIN][13:12];
    cfg.cfg.start_chs             = rw_q[R_TRAIN][17:16];
    cfg.cfg.win_per_step          = rw_q[R_TRAIN][20];

    cfg.cfg.ranks                 = rw_q[R_DEV][1:0];
    cfg.cfg.byte_mode             = rw_q[R_DEV][4];

    cfg.cfg.osc_en                = rw_q[R_TRK_CTRL][0];
    cfg.cfg.osc_timer             = rw_q[R_TRK_CTRL][1];
    cfg.cfg.rd_en                 = rw_q[R_TRK_CTRL][2];
    cfg.cfg.gate_en               = rw_q[R_TRK_CTRL][3];
    cfg.cfg.trk_after_switch      = rw_q[R_TRK_CTRL][4];
    cfg.cfg.recenter_after_switch = rw_q[R_TRK_CTRL][5];
    cfg.cfg.recenter_span         = rw_q[R_TRK_CTRL][15:8];

    cfg.cfg.trn_deadline          = rw_q[R_TRN_DEADLINE];
    cfg.cfg.trk_deadline          = rw_q[R_TRK_DEADLINE][15:0];
    cfg.cfg.timeout               = rw_q[R_TRK_DEADLINE][23:16];
    cfg.cfg.osc_threshold         = rw_q[R_OSC_LIMIT][11:0];
    cfg.cfg.osc_limit             = rw_q[R_OSC_LIMIT][27:16];
    cfg.cfg.vote_threshold        = rw_q[R_VOTE][7:0];
    cfg.cfg.gate_threshold        = rw_q[R_VOTE][15:8];
    cfg.cfg.gap_timeout           = rw_q[R_VOTE][31:16];

    cfg.cfg.mr13                  = rw_q[R_MR_A][7:0];
    cfg.cfg.mr15                  = rw_q[R_MR_A][15:8];
    cfg.cfg.mr20                  = rw_q[R_MR_A][23:16];
    cfg.cfg.mr32                  = rw_q[R_MR_A][31:24];
    cfg.cfg.mr40                  = rw_q[R_MR_B][7:0];
    cfg.cfg.cbt_pat0              = rw_q[R_MR_B][13:8];
    cfg.cfg.cbt_pat1              = rw_q[R_MR_B][21:16];
    cfg.cfg.lfsr_seed             = rw_q[R_LFSR_SEED];

    cfg.cfg.def_ca                = rw_q[R_DEF0][7:0];
    cfg.cfg.def_cs                = rw_q[R_DEF0][15:8];
    cfg.cfg.def_wr_dqs            = rw_q[R_DEF0][23:16];
    cfg.cfg.def_gate              = rw_q[R_DEF0][31:24];
    cfg.cfg.def_rd_dqs            = rw_q[R_DEF1][7:0];
    cfg.cfg.def_dq                = rw_q[R_DEF1][15:8];
    cfg.cfg.def_rd_vref           = rw_q[R_DEF1][23:16];
    cfg.cfg.def_vref_dq           = rw_q[R_DEF1][31:24];
    cfg.cfg.def_vref_ca           = rw_q[R_DEF2][7:0];

    for (int s = 0; s < SWEEP_STEPS; s++) begin
      cfg.cfg.sweep[s].code_start  = rw_q[R_SWEEP+SWEEP_WORDS*s+W_CODE][7:0];
      cfg.cfg.sweep[s].code_end    = rw_q[R_SWEEP+SWEEP_WORDS*s+W_CODE][15:8];
      cfg.cfg.sweep[s].code_step   = rw_q[R_SWEEP+SWEEP_WORDS*s+W_CODE][23:16];
      cfg.cfg.sweep[s].repeats     = rw_q[R_SWEEP+SWEEP_WORDS*s+W_CODE][27:24];
      cfg.cfg.sweep[s].vref_start  = rw_q[R_SWEEP+SWEEP_WORDS*s+W_VREF][7:0];
      cfg.cfg.sweep[s].vref_end    = rw_q[R_SWEEP+SWEEP_WORDS*s+W_VREF][15:8];
      cfg.cfg.sweep[s].vref_step   = rw_q[R_SWEEP+SWEEP_WORDS*s+W_VREF][23:16];
      cfg.cfg.sweep[s].vref_en     = rw_q[R_SWEEP+SWEEP_WORDS*s+W_VREF][31];
      cfg.cfg.sweep[s].min_width   = rw_q[R_SWEEP+SWEEP_WORDS*s+W_RULE][7:0];
      cfg.cfg.sweep[s].edge_zeros  = rw_q[R_SWEEP+SWEEP_WORDS*s+W_RULE][15:8];
      cfg.cfg.sweep[s].edge_offset = rw_q[R_SWEEP+SWEEP_WORDS*s+W_RULE][23:16];
    end

    for (int p = 0; p < NUM_SP; p++) begin
      cfg.cfg.sp[p].wrlat        = rw_q[R_SP+SP_WORDS*p+W_LAT][7:0];
      cfg.cfg.sp[p].rddata_en    = rw_q[R_SP+SP_WORDS*p+W_LAT][15:8];
      cfg.cfg.sp[p].rdlat        = rw_q[R_SP+SP_WORDS*p+W_LAT][23:16];
      cfg.cfg.sp[p].mr2          = rw_q[R_SP+SP_WORDS*p+W_LAT][31:24];
      cfg.cfg.sp[p].t_mrw        = rw_q[R_SP+SP_WORDS*p+W_GAP0][7:0];
      cfg.cfg.sp[p].t_mrr        = rw_q[R_SP+SP_WORDS*p+W_GAP0][15:8];
      cfg.cfg.sp[p].t_cmd        = rw_q[R_SP+SP_WORDS*p+W_GAP0][23:16];
      cfg.cfg.sp[p].t_wr_rd      = rw_q[R_SP+SP_WORDS*p+W_GAP0][31:24];
      cfg.cfg.sp[p].t_vref       = rw_q[R_SP+SP_WORDS*p+W_GAP1][7:0];
      cfg.cfg.sp[p].t_cbt        = rw_q[R_SP+SP_WORDS*p+W_GAP1][15:8];
      cfg.cfg.sp[p].t_wl         = rw_q[R_SP+SP_WORDS*p+W_GAP1][23:16];
      cfg.cfg.sp[p].t_osco       = rw_q[R_SP+SP_WORDS*p+W_GAP1][31:24];
      cfg.cfg.sp[p].guard        = rw_q[R_SP+SP_WORDS*p+W_GUARD][15:0];
      cfg.cfg.sp[p].osc_run      = rw_q[R_SP+SP_WORDS*p+W_GUARD][31:16];
      cfg.cfg.sp[p].osc_interval = rw_q[R_SP+SP_WORDS*p+W_OSC][15:0];
      cfg.cfg.sp[p].fsp          = rw_q[R_SP+SP_WORDS*p+W_OSC][16];
      cfg.cfg.sp[p].osc_ps       = rw_q[R_SP+SP_WORDS*p+W_OSC_PS][23:0];
      cfg.cfg.sp[p].code_scale   = rw_q[R_SP+SP_WORDS*p+W_SCALE][15:0];
      cfg.cfg.sp[p].code_ps      = rw_q[R_SP+SP_WORDS*p+W_SCALE][31:16];
    end
  end

endmodule
