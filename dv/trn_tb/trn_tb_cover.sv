module trn_tb_cover
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import trn_tb_pkg::*;
(
  input logic                                                    clk,
  input logic                                                    trn_rst_n,
  input logic                                                    mc_rst_n,
  input logic [NUM_CH-1:0]                                       mc_rddata_en,
  input logic [NUM_CH-1:0]                                       mc_rddata_valid,
  input logic                                                    mc_init_start,
  input logic [SP_W-1:0]                                         mc_init_freq,
  input logic                                                    mc_init_complete,
  input logic                                                    mc_phyupd_req,
  input logic                                                    mc_phyupd_ack,
  input logic [NUM_CH-1:0]                                       phy_cmd_valid,
  input logic [NUM_CH-1:0][3:0]                                  phy_cmd,
  input logic [NUM_CH-1:0][2:0]                                  phy_prim,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]                        phy_cs,
  input logic [NUM_CH-1:0][MA_W-1:0]                             phy_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]                             phy_op,
  input logic [NUM_CH-1:0]                                       phy_rddata_en,
  input logic [NUM_CH-1:0]                                       phy_rddata_valid,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]                       phy_rddata,
  input logic                                                    pll_req,
  input logic [SP_W-1:0]                                         pll_freq,
  input logic                                                    pll_ack,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] phy_gate_code,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] phy_rd_dqs_code,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code,
  input logic                                                    psel,
  input logic                                                    penable,
  input logic                                                    pwrite,
  input logic [APB_ADDR_W-1:0]                                   paddr,
  input logic [APB_DATA_W-1:0]                                   pwdata,
  input logic [APB_DATA_W-1:0]                                   prdata,
  input logic                                                    pready,
  input logic                                                    pslverr
);

  localparam int DIES = NUM_CH * NUM_RANKS * LANES;

  // event codes, one coverpoint bin each

  typedef enum int {
    TRN_RST_IDLE,
    TRN_RST_REQUESTED,
    TRN_RST_ACKED,
    TRN_RST_WINDOW,
    TRN_RST_CBT_OTHER_SP,
    TRN_RST_FC_WRITE_BACK_PLL,
    TRN_RST_FC_LOAD,
    TRN_RST_FC_WITHDRAWN,
    TRN_RST_FILL,
    TRN_RST_CODE_WINDOW,
    MC_RST_IDLE,
    MC_RST_WINDOW,
    MC_RST_FC_TAKEN,
    MC_RST_FC_COMPLETE,
    ACK_DROP_BEFORE_SWITCH,
    ACK_DROP_COMMANDS,
    ACK_DROP_DRAINING,
    ACK_DROP_OWNER_BACK,
    START_DROP_WRITE_BACK,
    START_DROP_PLL,
    START_DROP_LOAD
  } reset_e;

  typedef enum int {
    SWEEP_EDGE,
    SWEEP_EDGE_VREF,
    SWEEP_EYE,
    SWEEP_EYE_VREF
  } sweep_e;

  typedef enum int {
    VOTE_READ_UP,
    VOTE_READ_DOWN,
    VOTE_GATE_UP,
    VOTE_GATE_DOWN
  } vote_e;

  typedef enum int {
    CLAMP_WRITE,
    CLAMP_READ
  } clamp_e;

  typedef enum int {
    LIMIT_CONFIRMED,
    LIMIT_FILTERED
  } limit_e;

  typedef enum int {
    AFTER_ROUND = 9,
    AFTER_RECENTER = 10
  } after_e;

  int event_code;

  covergroup cg_trn_step;
    cp_event: coverpoint event_code {
      bins cbt_sp0 = {0};
      bins cbt_sp1 = {1};
      bins cbt_sp2 = {2};
      bins wl_sp0 = {3};
      bins wl_sp1 = {4};
      bins wl_sp2 = {5};
      bins gate_sp0 = {6};
      bins gate_sp1 = {7};
      bins gate_sp2 = {8};
      bins rdeye_sp0 = {9};
      bins rdeye_sp1 = {10};
      bins rdeye_sp2 = {11};
      bins wreye_sp0 = {12};
      bins wreye_sp1 = {13};
      bins wreye_sp2 = {14};
      bins base_sp0 = {15};
      bins base_sp1 = {16};
      bins base_sp2 = {17};
    }
  endgroup

  covergroup cg_trn_step_ranks;
    cp_event: coverpoint event_code {
      bins cbt_one = {0};
      bins cbt_two = {1};
      bins wl_one = {2};
      bins wl_two = {3};
      bins gate_one = {4};
      bins gate_two = {5};
      bins rdeye_one = {6};
      bins rdeye_two = {7};
      bins wreye_one = {8};
      bins wreye_two = {9};
      bins base_one = {10};
      bins base_two = {11};
    }
  endgroup

  covergroup cg_trn_step_dies;
    cp_event: coverpoint event_code {
      bins cbt_x16 = {0};
      bins cbt_byte = {1};
      bins wl_x16 = {2};
      bins wl_byte = {3};
      bins gate_x16 = {4};
      bins gate_byte = {5};
      bins rdeye_x16 = {6};
      bins rdeye_byte = {7};
      bins wreye_x16 = {8};
      bins wreye_byte = {9};
      bins base_x16 = {10};
      bins base_byte = {11};
    }
  endgroup

  covergroup cg_trn_sweep;
    cp_event: coverpoint event_code {
      bins edge_mode = {SWEEP_EDGE};
      bins edge_mode_vref_set = {SWEEP_EDGE_VREF};
      bins eye_mode = {SWEEP_EYE};
      bins eye_mode_vref = {SWEEP_EYE_VREF};
    }
  endgroup

  covergroup cg_trn_irq;
    cp_event: coverpoint event_code {
      bins eye_error = {0};
      bins edge_error = {1};
      bins timeout = {2};
      bins deadline = {3};
      bins withdraw = {4};
      bins start_error = {5};
      bins osc_limit = {6};
      bins osc_count = {7};
      bins clamp = {8};
      bins sr_skip = {9};
      bins done = {16};
      bins round = {17};
      bins switch_done = {18};
    }
  endgroup

  covergroup cg_trn_reset;
    cp_event: coverpoint event_code {
      bins trn_idle = {TRN_RST_IDLE};
      bins trn_requested = {TRN_RST_REQUESTED};
      bins trn_acked = {TRN_RST_ACKED};
      bins trn_window = {TRN_RST_WINDOW};
      bins trn_cbt_other_sp = {TRN_RST_CBT_OTHER_SP};
      bins trn_fc_write_back_pll = {TRN_RST_FC_WRITE_BACK_PLL};
      bins trn_fc_load = {TRN_RST_FC_LOAD};
      bins trn_fc_withdrawn = {TRN_RST_FC_WITHDRAWN};
      bins trn_fill = {TRN_RST_FILL};
      bins trn_code_window = {TRN_RST_CODE_WINDOW};
      bins mc_idle = {MC_RST_IDLE};
      bins mc_window = {MC_RST_WINDOW};
      bins mc_fc_taken = {MC_RST_FC_TAKEN};
      bins mc_fc_complete = {MC_RST_FC_COMPLETE};
    }
  endgroup

  covergroup cg_trn_withdraw;
    cp_event: coverpoint event_code {
      bins ack_before_switch = {ACK_DROP_BEFORE_SWITCH};
      bins ack_commands = {ACK_DROP_COMMANDS};
      bins ack_draining = {ACK_DROP_DRAINING};
      bins ack_owner_back = {ACK_DROP_OWNER_BACK};
      bins start_write_back = {START_DROP_WRITE_BACK};
      bins start_pll = {START_DROP_PLL};
      bins start_load = {START_DROP_LOAD};
    }
  endgroup

  covergroup cg_trn_switch;
    cp_event: coverpoint event_code {
      bins sp0_to_sp1 = {1};
      bins sp0_to_sp2 = {2};
      bins sp1_to_sp0 = {3};
      bins sp1_to_sp2 = {5};
      bins sp2_to_sp0 = {6};
      bins sp2_to_sp1 = {7};
      bins round_after = {AFTER_ROUND};
      bins recenter_after = {AFTER_RECENTER};
    }
  endgroup

  covergroup cg_trn_vote;
    cp_event: coverpoint event_code {
      bins read_up = {VOTE_READ_UP};
      bins read_down = {VOTE_READ_DOWN};
      bins gate_up = {VOTE_GATE_UP};
      bins gate_down = {VOTE_GATE_DOWN};
    }
  endgroup

  covergroup cg_trn_clamp;
    cp_event: coverpoint event_code {
      bins write_code = {CLAMP_WRITE};
      bins read_step = {CLAMP_READ};
    }
  endgroup

  covergroup cg_trn_limit;
    cp_event: coverpoint event_code {
      bins confirmed = {LIMIT_CONFIRMED};
      bins filtered = {LIMIT_FILTERED};
    }
  endgroup

  cg_trn_step       step_cov = new();
  cg_trn_step_ranks step_ranks_cov = new();
  cg_trn_step_dies  step_dies_cov = new();
  cg_trn_sweep      sweep_cov = new();
  cg_trn_irq        irq_cov = new();
  cg_trn_reset      reset_cov = new();
  cg_trn_withdraw   withdraw_cov = new();
  cg_trn_switch     switch_cov = new();
  cg_trn_vote       vote_cov = new();
  cg_trn_clamp      clamp_cov = new();
  cg_trn_limit      limit_cov = new();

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

  function automatic void hit(string group, int code);
    event_code = code;
    case (group)
      "step_cov": step_cov.sample();
      "step_ranks_cov": step_ranks_cov.sample();
      "step_dies_cov": step_dies_cov.sample();
      "sweep_cov": sweep_cov.sample();
      "irq_cov": irq_cov.sample();
      "reset_cov": reset_cov.sample();
      "withdraw_cov": withdraw_cov.sample();
      "switch_cov": switch_cov.sample();
      "vote_cov": vote_cov.sample();
      "clamp_cov": clamp_cov.sample();
      "limit_cov": limit_cov.sample();
      default: ;
    endcase
    tally(group, code);
  endfunction

  // register mirror from accepted apb writes
  logic [31:0] reg_train;
  logic [31:0] reg_dev;
  logic [31:0] reg_osc_limit;
  logic [31:0] reg_sweep_vref[SWEEP_STEPS];
  logic [31:0] reg_sp_gaps[NUM_SP];
  logic [31:0] reg_osc_ps[NUM_SP];
  int          active_sp = 0;

  // operations known from commands and status reads
  bit          start_running = 0;
  bit          step_seen[NUM_STEPS];
  bit          fill_running = 0;
  bit          code_window_running = 0;

  // frequency-change phase
  typedef enum int {FC_NONE, FC_WRITE_BACK, FC_PLL, FC_LOAD, FC_COMPLETE} fc_phase_e;
  fc_phase_e   fc_phase = FC_NONE;
  int          fc_from;
  int          fc_target;
  bit          fc_at_reset = 0;
  bit          cbt_other_sp = 0;

  // window contents
  int          ack_cycles = 0;
  bit          window_round = 0;
  bit          window_recenter = 0;
  bit          window_reset = 0;
  bit          last_cmd_mr19 = 0;
  int          since_cmd = 0;
  int          pending_pair = -1;

  // unit reads in flight and the oscillator counts they return
  typedef struct {
    bit mrr;
    bit high;
    int rank;
    int beats;
  } unit_read_t;
  unit_read_t  unit_reads[NUM_CH][$];
  int          read_beats_due[NUM_CH];
  logic [15:0] round_count[DIES];
  bit [1:0]    round_half[DIES];

  // drift state of each die as the limit rule keeps it
  bit          measured[DIES];
  int          delay_d[DIES];
  bit          has_candidate[DIES];
  int          candidate[DIES];

  logic        trn_rst_n_q = 1'b0;
  logic        mc_rst_n_q = 1'b0;
  logic        ack_q = 1'b0;
  logic        req_q = 1'b0;
  logic        start_q = 1'b0;
  logic        complete_q = 1'b0;
  logic        pll_req_q = 1'b0;
  logic        pll_ack_q = 1'b0;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] gate_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CODE_W-1:0] rd_dqs_q;
  int          quiet_cycles = 0;

  // registers at their reset values
  function automatic void reset_mirror();
    reg_train = 32'h0013_303f;
    reg_dev = 32'h0000_0001;
    reg_osc_limit = 32'h0014_0001;
    foreach (reg_sweep_vref[s]) reg_sweep_vref[s] = 32'h0001_0000;
    foreach (reg_osc_ps[p]) reg_osc_ps[p] = 32'd960000;
    reg_sp_gaps[0] = 32'h1005_0405;
    reg_sp_gaps[1] = 32'h0803_0203;
    reg_sp_gaps[2] = 32'h0402_0102;
  endfunction

  initial begin
    reset_mirror();
    foreach (measured[d]) begin
      measured[d] = 0;
      has_candidate[d] = 0;
    end
  end

  function automatic int die(int ch, int rank, int lane);
    return (ch * NUM_RANKS + rank) * LANES + lane;
  endfunction

  function automatic void clear_drift();
    foreach (measured[d]) begin
      measured[d] = 0;
      has_candidate[d] = 0;
    end
  endfunction

  // apb
  function automatic void apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int index;
    if (addr == R_TRAIN) reg_train = data;
    if (addr == R_DEV) reg_dev = data;
    if (addr == R_OSC_LIMIT) reg_osc_limit = data;
    if (addr >= R_SWEEP && addr < R_SWEEP + 12'(16 * SWEEP_STEPS) && addr[3:0] == 4'h4) begin
      reg_sweep_vref[(int'(addr) - int'(R_SWEEP)) / 16] = data;
    end
    if (addr >= R_SP && addr < R_SP + 12'(32 * NUM_SP)) begin
      index = (int'(addr) - int'(R_SP)) / 32;
      if (addr[4:0] == 5'h04) reg_sp_gaps[index] = data;
      if (addr[4:0] == 5'h14) reg_osc_ps[index] = data;
    end
    if (addr == R_CMD) begin
      if (data[0]) begin
        start_running = 1;
        foreach (step_seen[s]) step_seen[s] = 0;
      end
      if (data[2]) begin
        fill_running = 1;
        active_sp = 0;
        clear_drift();
      end
    end
    if (addr == R_WIN_CMD && data[1:0] != 2'b00) code_window_running = 1;
  endfunction

  function automatic void step_running(int step, int sp);
    bit two;
    bit vref;
    if (step_seen[step]) return;
    step_seen[step] = 1;
    two = (reg_train[13:12] & reg_dev[1:0]) == 2'b11;
    hit("step_cov", step * NUM_SP + sp);
    hit("step_ranks_cov", step * 2 + int'(two));
    hit("step_dies_cov", step * 2 + int'(reg_dev[4]));
    if (step < SWEEP_STEPS) begin
      vref = reg_sweep_vref[step][31];
      if (step == 1 || step == 2) hit("sweep_cov", vref ? SWEEP_EDGE_VREF : SWEEP_EDGE);
      else hit("sweep_cov", vref ? SWEEP_EYE_VREF : SWEEP_EYE);
    end
  endfunction

  function automatic void status_read(logic [31:0] data);
    if (!data[3]) active_sp = int'(data[9:8]);
    if (data[0] && data[14:12] < NUM_STEPS) begin
      step_running(int'(data[14:12]), data[14:12] == 0 ? int'(reg_train[9:8]) : int'(data[9:8]));
    end
    if (!data[0]) start_running = 0;
    if (!data[4]) fill_running = 0;
    if (!data[5]) code_window_running = 0;
  endfunction

  function automatic void irq_read(logic [31:0] data);
    bit write_edge;
    bit read_edge;
    for (int b = 0; b < 32; b++) if (data[b]) hit("irq_cov", b);
    if (!data[ERR_CLAMP]) return;
    write_edge = 0;
    read_edge = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (phy_rd_dqs_code[c][r][l] inside {8'd0, 8'd255} || phy_gate_code[c][r][l] inside {8'd0, 8'd255})
            read_edge = 1;
          for (int b = 0; b < LANE_BITS; b++) if (phy_wr_dq_code[c][r][l][b] inside {8'd0, 8'd255}) write_edge = 1;
        end
      end
    end
    if (write_edge) hit("clamp_cov", CLAMP_WRITE);
    if (read_edge) hit("clamp_cov", CLAMP_READ);
  endfunction

  // limit rule on the counts of a finished round; the base step takes them without it
  function automatic void round_result(bit base);
    int limit;
    int measure;
    int d;
    limit = int'(reg_osc_limit[27:16]) * 16;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          d = die(c, r, l);
          if (round_half[d] != 2'b11) continue;
          if (round_count[d] == 16'h0000 || round_count[d] == 16'hffff) continue;
          measure = int'((longint'(reg_osc_ps[active_sp][23:0]) * 8) / longint'(round_count[d]));
          if (measure > 16'hffff) measure = 16'hffff;
          if (base || !measured[d] || measure - delay_d[d] <= limit && delay_d[d] - measure <= limit) begin
            if (has_candidate[d] && !base) hit("limit_cov", LIMIT_FILTERED);
            delay_d[d] = measure;
            measured[d] = 1;
            has_candidate[d] = 0;
          end else if (has_candidate[d] && measure - candidate[d] <= limit && candidate[d] - measure <= limit) begin
            hit("limit_cov", LIMIT_CONFIRMED);
            delay_d[d] = measure;
            has_candidate[d] = 0;
          end else begin
            has_candidate[d] = 1;
            candidate[d] = measure;
          end
        end
      end
    end
  endfunction

  function automatic void window_start();
    window_round = 0;
    window_recenter = 0;
    window_reset = 0;
    last_cmd_mr19 = 0;
    since_cmd = 0;
    foreach (round_half[d]) round_half[d] = 2'b00;
  endfunction

  function automatic void window_end();
    if (window_round && !window_reset) round_result(start_running && reg_train[5]);
    if (pending_pair >= 0 && (window_round || window_recenter)) begin
      hit("switch_cov", pending_pair);
      hit("switch_cov", window_round ? AFTER_ROUND : AFTER_RECENTER);
      pending_pair = -1;
    end
  endfunction

  // a command of the unit in its window
  function automatic void unit_command(int ch);
    unit_read_t entry;
    since_cmd = 0;
    last_cmd_mr19 = 0;
    if (phy_prim[ch] != PRIM_NONE) return;
    if (phy_cmd[ch] == CMD_MPC && phy_op[ch] == MPC_OSC_START) window_round = 1;
    if (phy_cmd[ch] == CMD_MPC && phy_op[ch] == MPC_RD_DQCAL && !start_running) window_recenter = 1;
    if (phy_cmd[ch] == CMD_MRR || (phy_cmd[ch] == CMD_MPC && phy_op[ch] inside {MPC_RD_FIFO, MPC_RD_DQCAL})) begin
      entry.mrr = phy_cmd[ch] == CMD_MRR && phy_ma[ch] inside {MR_OSC_LO, MR_OSC_HI};
      entry.high = phy_ma[ch] == MR_OSC_HI;
      entry.rank = phy_cs[ch][1] ? 1 : 0;
      entry.beats = 0;
      unit_reads[ch].push_back(entry);
      last_cmd_mr19 = entry.mrr && entry.high;
    end
  endfunction

  function automatic void unit_beat(int ch);
    int d;
    if (unit_reads[ch].size() == 0) return;
    if (unit_reads[ch][0].beats == 0 && unit_reads[ch][0].mrr) begin
      for (int l = 0; l < LANES; l++) begin
        d = die(ch, unit_reads[ch][0].rank, l);
        if (unit_reads[ch][0].high) begin
          round_count[d][15:8] = (reg_dev[4] && l != 0) ? phy_rddata[ch][15:8] : phy_rddata[ch][7:0];
          round_half[d][1] = 1;
        end else begin
          round_count[d][7:0] = (reg_dev[4] && l != 0) ? phy_rddata[ch][15:8] : phy_rddata[ch][7:0];
          round_half[d][0] = 1;
        end
      end
    end
    unit_reads[ch][0].beats++;
    if (unit_reads[ch][0].beats >= 2) void'(unit_reads[ch].pop_front());
  endfunction

  function automatic bit reads_due();
    for (int c = 0; c < NUM_CH; c++) if (unit_reads[c].size() > 0) return 1;
    return 0;
  endfunction

  function automatic void trn_reset_fell();
    int code;
    if (fill_running) code = TRN_RST_FILL;
    else if (code_window_running) code = TRN_RST_CODE_WINDOW;
    else if (fc_phase inside {FC_WRITE_BACK, FC_PLL}) code = TRN_RST_FC_WRITE_BACK_PLL;
    else if (fc_phase == FC_LOAD) code = TRN_RST_FC_LOAD;
    else if (cbt_other_sp && mc_phyupd_ack) code = TRN_RST_CBT_OTHER_SP;
    else if (mc_phyupd_req && !mc_phyupd_ack) code = TRN_RST_REQUESTED;
    else if (mc_phyupd_req && ack_cycles <= 2) code = TRN_RST_ACKED;
    else if (mc_phyupd_req) code = TRN_RST_WINDOW;
    else code = TRN_RST_IDLE;
    hit("reset_cov", code);
    fc_at_reset = fc_phase inside {FC_WRITE_BACK, FC_PLL, FC_LOAD};
    fc_phase = FC_NONE;
    start_running = 0;
    fill_running = 0;
    code_window_running = 0;
    window_reset = 1;
    reset_mirror();
    foreach (has_candidate[d]) has_candidate[d] = 0;
  endfunction

  function automatic void mc_reset_fell();
    if (fc_phase inside {FC_WRITE_BACK, FC_PLL, FC_LOAD}) hit("reset_cov", MC_RST_FC_TAKEN);
    else if (fc_phase == FC_COMPLETE) hit("reset_cov", MC_RST_FC_COMPLETE);
    else if (ack_q) hit("reset_cov", MC_RST_WINDOW);
    else hit("reset_cov", MC_RST_IDLE);
  endfunction

  // the acknowledge falls with the request high
  function automatic void ack_dropped();
    int gap;
    gap = int'(reg_sp_gaps[active_sp][15:8]) + 1;
    if (ack_cycles <= 2) hit("withdraw_cov", ACK_DROP_BEFORE_SWITCH);
    else if (last_cmd_mr19 && since_cmd > gap && reads_due()) hit("withdraw_cov", ACK_DROP_DRAINING);
    else if (last_cmd_mr19 && since_cmd > gap) hit("withdraw_cov", ACK_DROP_OWNER_BACK);
    else hit("withdraw_cov", ACK_DROP_COMMANDS);
  endfunction

  always @(posedge clk) begin
    // resets
    if (trn_rst_n_q === 1'b1 && trn_rst_n === 1'b0) trn_reset_fell();
    if (trn_rst_n === 1'b0 && fc_at_reset && start_q && !mc_init_start) begin
      hit("reset_cov", TRN_RST_FC_WITHDRAWN);
      fc_at_reset = 0;
    end
    if (trn_rst_n === 1'b1) fc_at_reset = 0;
    if (mc_rst_n_q === 1'b1 && mc_rst_n === 1'b0) mc_reset_fell();
    if (mc_rst_n === 1'b0) begin
      foreach (unit_reads[c]) unit_reads[c].delete();
    end

    // frequency change and pll
    if (trn_rst_n === 1'b1 && fc_phase == FC_NONE && mc_init_start && mc_init_complete && complete_q) begin
      fc_phase = FC_WRITE_BACK;
      fc_from = active_sp;
      fc_target = int'(mc_init_freq);
      cbt_other_sp = 0;
    end
    if (fc_phase == FC_WRITE_BACK && pll_req && !pll_req_q) fc_phase = FC_PLL;
    if (fc_phase == FC_PLL && !pll_ack && pll_ack_q && !pll_req) fc_phase = FC_LOAD;
    if (fc_phase != FC_NONE && fc_phase != FC_COMPLETE && mc_init_complete && !complete_q) begin
      if (start_q) begin
        fc_phase = FC_COMPLETE;
        active_sp = fc_target;
      end else begin
        fc_phase = FC_NONE;
      end
    end
    if (start_q && !mc_init_start && trn_rst_n === 1'b1) begin
      if (!complete_q && fc_phase == FC_WRITE_BACK) hit("withdraw_cov", START_DROP_WRITE_BACK);
      if (!complete_q && fc_phase == FC_PLL) hit("withdraw_cov", START_DROP_PLL);
      if (!complete_q && fc_phase == FC_LOAD) hit("withdraw_cov", START_DROP_LOAD);
      if (fc_phase == FC_COMPLETE && fc_from != fc_target) pending_pair = fc_from * NUM_SP + fc_target;
      if (fc_phase == FC_COMPLETE) fc_phase = FC_NONE;
    end
    if (mc_phyupd_ack && pll_req && !pll_req_q) cbt_other_sp = int'(pll_freq) != active_sp;

    // windows and the unit's commands in them
    if (mc_phyupd_req && !req_q) window_start();
    ack_cycles = mc_phyupd_ack ? ack_cycles + 1 : 0;
    since_cmd++;
    for (int c = 0; c < NUM_CH; c++) begin
      if (mc_phyupd_ack && phy_cmd_valid[c] && trn_rst_n === 1'b1) unit_command(c);
      if (phy_rddata_valid[c] && !mc_rddata_valid[c]) unit_beat(c);
    end
    if (ack_q && !mc_phyupd_ack && mc_phyupd_req && trn_rst_n === 1'b1) ack_dropped();
    if (req_q && !mc_phyupd_req) window_end();

    // read-loop steps, seen as moves of one code outside windows
    if (!mc_phyupd_req && !mc_phyupd_ack && mc_init_complete && trn_rst_n === 1'b1 && mc_rst_n === 1'b1
        && !fill_running && !code_window_running) quiet_cycles++;
    else quiet_cycles = 0;
    if (quiet_cycles > 2) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) begin
            if (phy_rd_dqs_code[c][r][l] == rd_dqs_q[c][r][l] + 8'd1) hit("vote_cov", VOTE_READ_UP);
            if (phy_rd_dqs_code[c][r][l] == rd_dqs_q[c][r][l] - 8'd1) hit("vote_cov", VOTE_READ_DOWN);
            if (phy_gate_code[c][r][l] == gate_q[c][r][l] + 8'd1) hit("vote_cov", VOTE_GATE_UP);
            if (phy_gate_code[c][r][l] == gate_q[c][r][l] - 8'd1) hit("vote_cov", VOTE_GATE_DOWN);
          end
        end
      end
    end
    gate_q <= phy_gate_code;
    rd_dqs_q <= phy_rd_dqs_code;

    // apb
    if (psel && penable && pready && !pslverr && trn_rst_n === 1'b1) begin
      if (pwrite) apb_write(paddr, pwdata);
      else if (paddr == R_STATUS) status_read(prdata);
      else if (paddr == R_IRQ_STATUS) irq_read(prdata);
    end

    trn_rst_n_q <= trn_rst_n;
    mc_rst_n_q <= mc_rst_n;
    ack_q <= mc_phyupd_ack;
    req_q <= mc_phyupd_req;
    start_q <= mc_init_start;
    complete_q <= mc_init_complete;
    pll_req_q <= pll_req;
    pll_ack_q <= pll_ack;
  end

endmodule
