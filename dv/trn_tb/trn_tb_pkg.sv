package trn_tb_pkg;
  import fly_pkg::*;
  import fly_trn_pkg::*;


  // register offsets
  localparam logic [APB_ADDR_W-1:0] R_CMD          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] R_TRAIN        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] R_DEV          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] R_TRK_CTRL     = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] R_TRN_DEADLINE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] R_TRK_DEADLINE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] R_OSC_LIMIT    = 12'h018;
  localparam logic [APB_ADDR_W-1:0] R_VOTE         = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] R_MR_A         = 12'h020;
  localparam logic [APB_ADDR_W-1:0] R_MR_B         = 12'h024;
  localparam logic [APB_ADDR_W-1:0] R_LFSR_SEED    = 12'h028;
  localparam logic [APB_ADDR_W-1:0] R_DEF0         = 12'h030;
  localparam logic [APB_ADDR_W-1:0] R_DEF1         = 12'h034;
  localparam logic [APB_ADDR_W-1:0] R_DEF2         = 12'h038;
  localparam logic [APB_ADDR_W-1:0] R_STATUS       = 12'h040;
  localparam logic [APB_ADDR_W-1:0] R_IRQ_STATUS   = 12'h044;
  localparam logic [APB_ADDR_W-1:0] R_IRQ_ENABLE   = 12'h048;
  localparam logic [APB_ADDR_W-1:0] R_LANE_ERR     = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] R_EYE_WIDTH    = 12'h050;
  localparam logic [APB_ADDR_W-1:0] R_EYE_VREF     = 12'h054;
  localparam logic [APB_ADDR_W-1:0] R_ID           = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] R_OSC_COUNT    = 12'h060;
  localparam logic [APB_ADDR_W-1:0] R_WIN_ADDR     = 12'h080;
  localparam logic [APB_ADDR_W-1:0] R_WIN_CMD      = 12'h084;
  localparam logic [APB_ADDR_W-1:0] R_WIN_DATA_LO  = 12'h088;
  localparam logic [APB_ADDR_W-1:0] R_WIN_DATA_HI  = 12'h08c;
  localparam logic [APB_ADDR_W-1:0] R_SWEEP        = 12'h100;
  localparam logic [APB_ADDR_W-1:0] R_SP           = 12'h200;

  localparam logic [31:0] TRN_ID = 32'h464c_5401;

  localparam int CMD_START = 0;
  localparam int CMD_ABORT = 1;
  localparam int CMD_FILL = 2;
  localparam int CMD_RECENTER = 3;
  localparam int CMD_OSC_NOW = 4;

  localparam int ST_BUSY = 0;
  localparam int ST_TRK_BUSY = 1;
  localparam int ST_WINDOW = 2;
  localparam int ST_FC_BUSY = 3;
  localparam int ST_FILL_BUSY = 4;
  localparam int ST_WIN_BUSY = 5;

  localparam int IRQ_EV0 = 16;

  // code store words
  localparam int CW_RD_DQ0 = 0;
  localparam int CW_RD_DQ1 = 1;
  localparam int CW_WR_DQ0 = 2;
  localparam int CW_WR_DQ1 = 3;
  localparam int CW_DMI_DQS = 4;
  localparam int CW_READ = 5;
  localparam int CW_REF = 6;
  localparam int CW_CA = 7;
  localparam int CODE_WORDS = 8;
  localparam int SP_WORDS = 7;

  // configuration and codes as the testbench keeps them
  typedef struct packed {
    logic [7:0] code_start;
    logic [7:0] code_end;
    logic [7:0] code_step;
    logic [3:0] repeats;
    logic [7:0] vref_start;
    logic [7:0] vref_end;
    logic [7:0] vref_step;
    logic       vref_en;
    logic [7:0] min_width;
    logic [7:0] edge_zeros;
    logic [7:0] edge_offset;
  } tb_sweep_t;

  typedef struct packed {
    logic [7:0]  wrlat;
    logic [7:0]  rddata_en;
    logic [7:0]  rdlat;
    logic [7:0]  mr2;
    logic [7:0]  t_mrw;
    logic [7:0]  t_mrr;
    logic [7:0]  t_cmd;
    logic [7:0]  t_wr_rd;
    logic [7:0]  t_vref;
    logic [7:0]  t_cbt;
    logic [7:0]  t_wl;
    logic [7:0]  t_osco;
    logic [15:0] guard;
    logic [15:0] osc_run;
    logic [15:0] osc_interval;
    logic        fsp;
    logic [23:0] osc_ps;
    logic [15:0] code_scale;
    logic [15:0] code_ps;
  } tb_sp_t;

  typedef struct packed {
    logic [NUM_RANKS-1:0] ranks;
    logic                 byte_mode;
    logic [NUM_STEPS-1:0] steps;
    logic [SP_W-1:0]      target_sp;
    logic [NUM_RANKS-1:0] start_ranks;
    logic [NUM_CH-1:0]    start_chs;
    logic                 win_per_step;
    tb_sweep_t [SWEEP_STEPS-1:0] sweep;
    tb_sp_t [NUM_SP-1:0]  sp;
    logic [31:0]          trn_deadline;
    logic [15:0]          trk_deadline;
    logic [7:0]           timeout;
    logic                 osc_en;
    logic                 osc_timer;
    logic                 rd_en;
    logic                 gate_en;
    logic                 trk_after_switch;
    logic                 recenter_after_switch;
    logic [7:0]           recenter_span;
    logic [11:0]          osc_threshold;
    logic [11:0]          osc_limit;
    logic [7:0]           vote_threshold;
    logic [7:0]           gate_threshold;
    logic [15:0]          gap_timeout;
    logic [7:0]           mr13;
    logic [7:0]           mr15;
    logic [7:0]           mr20;
    logic [7:0]           mr32;
    logic [7:0]           mr40;
    logic [5:0]           cbt_pat0;
    logic [5:0]           cbt_pat1;
    logic [31:0]          lfsr_seed;
    logic [7:0]           def_ca;
    logic [7:0]           def_cs;
    logic [7:0]           def_wr_dqs;
    logic [7:0]           def_gate;
    logic [7:0]           def_rd_dqs;
    logic [7:0]           def_dq;
    logic [7:0]           def_rd_vref;
    logic [7:0]           def_vref_dq;
    logic [7:0]           def_vref_ca;
  } tb_cfg_t;

  typedef struct packed {
    logic [CODE_W-1:0]                              ca;
    logic [CODE_W-1:0]                              cs;
    logic [CODE_W-1:0]                              vref_ca;
    logic [CODE_W-1:0]                              vref_dq;
    logic [LANES-1:0][CODE_W-1:0]                   wr_dqs;
    logic [LANES-1:0][CODE_W-1:0]                   gate;
    logic [LANES-1:0][CODE_W-1:0]                   rd_dqs;
    logic [LANES-1:0][CODE_W-1:0]                   rd_vref;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0]    rd_dq;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0]    wr_dq;
    logic [LANES-1:0][15:0]                         d0;
    logic [LANES-1:0][15:0]                         e0_rd;
    logic [LANES-1:0][15:0]                         e0_gate;
  } tb_codes_t;

  // register images of the configuration
  function automatic logic [31:0] train_word(tb_cfg_t c);
    return {11'd0, c.win_per_step, 2'd0, 2'(c.start_chs), 2'd0, 2'(c.start_ranks), 2'd0, c.target_sp, 2'd0, c.steps};
  endfunction

  function automatic logic [2:0][31:0] sweep_words(tb_sweep_t s);
    logic [2:0][31:0] w;
    w[0] = {4'd0, s.repeats, s.code_step, s.code_end, s.code_start};
    w[1] = {s.vref_en, 7'd0, s.vref_step, s.vref_end, s.vref_start};
    w[2] = {8'd0, s.edge_offset, s.edge_zeros, s.min_width};
    return w;
  endfunction

  function automatic logic [SP_WORDS-1:0][31:0] sp_words(tb_sp_t p);
    logic [SP_WORDS-1:0][31:0] w;
    w[0] = {p.mr2, p.rdlat, p.rddata_en, p.wrlat};
    w[1] = {p.t_wr_rd, p.t_cmd, p.t_mrr, p.t_mrw};
    w[2] = {p.t_osco, p.t_wl, p.t_cbt, p.t_vref};
    w[3] = {p.osc_run, p.guard};
    w[4] = {15'd0, p.fsp, p.osc_interval};
    w[5] = {8'd0, p.osc_ps};
    w[6] = {p.code_ps, p.code_scale};
    return w;
  endfunction

  // OSC_PS is the run in picoseconds, CODE_SCALE codes per ps with 12 fraction bits, CODE_PS ps per code in 1/16
  function automatic tb_sp_t sp_with_delays(tb_sp_t p, real period_ps, real code_ps);
    p.osc_ps = 24'(longint'(real'(p.osc_run) * period_ps + 0.5));
    p.code_scale = 16'(int'(4096.0 / code_ps + 0.5));
    p.code_ps = 16'(int'(16.0 * code_ps + 0.5));
    return p;
  endfunction

  // offset of a drift value against its reference, (S x (X - X0) + 2^15) >>> 16 saturated to -256 to 255
  function automatic int offset_of(int scale, int x, int x0);
    longint v;
    v = (longint'(scale) * longint'(x - x0) + 64'sd32768) >>> 16;
    if (v > 255) return 255;
    if (v < -256) return -256;
    return int'(v);
  endfunction

  // measured delay of a count, (OSC_PS x 8) / count in 1/16 ps, saturated
  function automatic int delay_of(int osc_ps, int count);
    longint m;
    if (count == 0) return 65535;
    m = (longint'(osc_ps) * 8) / longint'(count);
    return (m > 65535) ? 65535 : int'(m);
  endfunction

  // reset values of the registers, as the configuration starts from
  function automatic tb_cfg_t reset_cfg();
    tb_cfg_t c;
    c = '0;
    c.ranks = 2'b01;
    c.steps = 6'h3f;
    c.start_ranks = 2'b11;
    c.start_chs = 2'b11;
    c.win_per_step = 1;
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      c.sweep[s].code_start = 0;
      c.sweep[s].code_end = 255;
      c.sweep[s].code_step = 1;
      c.sweep[s].repeats = 1;
      c.sweep[s].vref_step = 1;
      c.sweep[s].min_width = 8;
      c.sweep[s].edge_zeros = 4;
    end
    c.sp[0] = '{wrlat: 5, rddata_en: 8, rdlat: 4, mr2: 8'h3f, t_mrw: 5, t_mrr: 4, t_cmd: 5, t_wr_rd: 16,
                t_vref: 134, t_cbt: 134, t_wl: 16, t_osco: 22, guard: 168, osc_run: 512, osc_interval: 0, fsp: 0,
                osc_ps: 960000, code_scale: 1119, code_ps: 59};
    c.sp[1] = '{wrlat: 3, rddata_en: 4, rdlat: 3, mr2: 8'h1b, t_mrw: 3, t_mrr: 2, t_cmd: 3, t_wr_rd: 8,
                t_vref: 67, t_cbt: 67, t_wl: 8, t_osco: 11, guard: 84, osc_run: 256, osc_interval: 0, fsp: 1,
                osc_ps: 960000, code_scale: 560, code_ps: 117};
    c.sp[2] = '{wrlat: 2, rddata_en: 2, rdlat: 2, mr2: 8'h09, t_mrw: 2, t_mrr: 1, t_cmd: 2, t_wr_rd: 4,
                t_vref: 34, t_cbt: 34, t_wl: 4, t_osco: 6, guard: 43, osc_run: 128, osc_interval: 0, fsp: 1,
                osc_ps: 960000, code_scale: 280, code_ps: 234};
    c.trn_deadline = 32'h0100_0000;
    c.trk_deadline = 4096;
    c.timeout = 64;
    c.mr13 = 8'h00;
    c.mr15 = 8'h55;
    c.mr20 = 8'h55;
    c.mr32 = 8'h5a;
    c.mr40 = 8'h3c;
    c.cbt_pat0 = 6'h2a;
    c.cbt_pat1 = 6'h15;
    c.lfsr_seed = 32'h1357_9bdf;
    c.recenter_span = 32;
    c.osc_threshold = 1;
    c.osc_limit = 20;
    c.vote_threshold = 16;
    c.gate_threshold = 16;
    c.gap_timeout = 1024;
    c.def_ca = 8'h40;
    c.def_cs = 8'h40;
    c.def_wr_dqs = 8'h40;
    c.def_gate = 8'h40;
    c.def_rd_dqs = 8'h40;
    c.def_dq = 8'h20;
    c.def_rd_vref = 8'h80;
    c.def_vref_dq = 8'h4d;
    c.def_vref_ca = 8'h4d;
    return c;
  endfunction

  // eye mode: longest passing run, a later run only replacing it when strictly longer
  typedef struct {
    bit found;
    int first;
    int last;
    int width;
    int centre;
  } eye_t;

  function automatic eye_t eye_ref(bit pass[$], int codes[$], int step);
    eye_t e;
    int run_first;
    bit in_run;
    int prev;
    e.found = 0;
    e.width = 0;
    in_run = 0;
    for (int i = 0; i < codes.size(); i++) begin
      if (pass[i]) begin
        if (!in_run) run_first = codes[i];
        in_run = 1;
        if (!e.found || codes[i] - run_first + step > e.width) begin
          e.found = 1;
          e.first = run_first;
          e.last = codes[i];
          e.width = codes[i] - run_first + step;
        end
      end else begin
        in_run = 0;
      end
    end
    if (e.found) e.centre = (e.first + e.last) >> 1;
    return e;
  endfunction

  // edge mode: first 1 after at least `zeros` 0 points, plus the signed offset
  function automatic int edge_ref(bit level[$], int codes[$], int zeros, int offset);
    int run;
    run = 0;
    for (int i = 0; i < codes.size(); i++) begin
      if (level[i]) begin
        if (run >= zeros) begin
          int e;
          e = codes[i] + offset;
          return (e < 0) ? 0 : (e > CODE_MAX) ? CODE_MAX : e;
        end
        run = 0;
      end else begin
        run++;
      end
    end
    return -1;
  endfunction

  // codes of one sweep
  function automatic void sweep_codes(tb_sweep_t s, output int codes[$]);
    int step;
    step = (s.code_step == 0) ? 1 : int'(s.code_step);
    codes.delete();
    for (int c = int'(s.code_start); c <= int'(s.code_end); c += step) codes.push_back(c);
  endfunction

  function automatic void sweep_vrefs(tb_sweep_t s, output int vrefs[$]);
    int step;
    step = (s.vref_step == 0) ? 1 : int'(s.vref_step);
    vrefs.delete();
    if (!s.vref_en) return;
    for (int v = int'(s.vref_start); v <= int'(s.vref_end); v += step) vrefs.push_back(v);
  endfunction

  function automatic int abs_int(int x);
    return (x < 0) ? -x : x;
  endfunction

  function automatic real abs_real(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic int sat_code(int x);
    return (x < 0) ? 0 : (x > CODE_MAX) ? CODE_MAX : x;
  endfunction

endpackage
