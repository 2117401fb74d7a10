module trn_phy_model
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import trn_phy_pkg::*;
#(
    parameter int          CHANNELS  = NUM_CH,
    parameter int          RANKS     = NUM_RANKS,
    parameter int unsigned SEED      = 1,
    parameter bit          SELF_TEST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic byte_mode,

    // controller's update handshake, for withdrawn acknowledges
    input logic mc_rst_n      = 1'b1,
    input logic mc_phyupd_req = 1'b0,
    input logic mc_phyupd_ack = 1'b0,

    // latencies of the phy at each set point
    input logic [NUM_SP-1:0][7:0] sp_wrlat,
    input logic [NUM_SP-1:0][7:0] sp_rddata_en,
    input logic [NUM_SP-1:0][7:0] sp_rdlat,

    // training unit side: command and primitives
    input logic [CHANNELS-1:0]             phy_cmd_valid,
    input logic [CHANNELS-1:0][       3:0] phy_cmd,
    input logic [CHANNELS-1:0][       2:0] phy_prim,
    input logic [CHANNELS-1:0][ RANKS-1:0] phy_cs,
    input logic [CHANNELS-1:0][BANK_W-1:0] phy_bank,
    input logic [CHANNELS-1:0][ ROW_W-1:0] phy_row,
    input logic [CHANNELS-1:0][ COL_W-1:0] phy_col,
    input logic [CHANNELS-1:0][  MA_W-1:0] phy_ma,
    input logic [CHANNELS-1:0][  OP_W-1:0] phy_op,

    // training unit side: write and read data
    input  logic [CHANNELS-1:0]                 phy_wrdata_en,
    input  logic [CHANNELS-1:0][AXI_DATA_W-1:0] phy_wrdata,
    input  logic [CHANNELS-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
    input  logic [CHANNELS-1:0]                 phy_rddata_en,
    output logic [CHANNELS-1:0]                 phy_rddata_valid,
    output logic [CHANNELS-1:0][AXI_DATA_W-1:0] phy_rddata,
    output logic [CHANNELS-1:0][     DMI_W-1:0] phy_rddata_dmi,

    // training unit side: samples and votes
    output logic [CHANNELS-1:0]             phy_sample_valid,
    output logic [CHANNELS-1:0][      15:0] phy_sample,
    output logic [CHANNELS-1:0][ LANES-1:0] phy_pd_valid,
    output logic [CHANNELS-1:0][ LANES-1:0] phy_pd_late,
    output logic [CHANNELS-1:0][ LANES-1:0] phy_gate_valid,
    output logic [CHANNELS-1:0][ LANES-1:0] phy_gate_late,
    output logic [CHANNELS-1:0][RANK_W-1:0] phy_vote_rank,

    // pll
    input  logic            pll_req,
    input  logic [SP_W-1:0] pll_freq,
    output logic            pll_ack,

    // delay and reference-voltage codes
    input logic [CHANNELS-1:0][RANKS-1:0][CODE_W-1:0]                            phy_ca_code,
    input logic [CHANNELS-1:0][RANKS-1:0][CODE_W-1:0]                            phy_cs_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_wr_dqs_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_gate_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_rd_dqs_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_rd_vref_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_rd_dq_code,
    input logic [CHANNELS-1:0][RANKS-1:0][ LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code,

    // device side
    output logic [CHANNELS-1:0]                                   dev_cmd_valid,
    output logic [CHANNELS-1:0][             3:0]                 dev_cmd,
    output logic [CHANNELS-1:0][       RANKS-1:0]                 dev_cs,
    output logic [CHANNELS-1:0][      BANK_W-1:0]                 dev_bank,
    output logic [CHANNELS-1:0][       ROW_W-1:0]                 dev_row,
    output logic [CHANNELS-1:0][       COL_W-1:0]                 dev_col,
    output logic [CHANNELS-1:0][        MA_W-1:0]                 dev_ma,
    output logic [CHANNELS-1:0][        OP_W-1:0]                 dev_op,
    output logic [CHANNELS-1:0]                                   dev_prim_valid,
    output logic [CHANNELS-1:0][             2:0]                 dev_prim,
    output logic [CHANNELS-1:0]                                   dev_wr_valid,
    output logic [CHANNELS-1:0][     CHUNK_W-1:0]                 dev_wr_data,
    output logic [CHANNELS-1:0][CHUNK_STRB_W-1:0]                 dev_wr_mask,
    input  logic [CHANNELS-1:0]                                   dev_rd_valid,
    input  logic [CHANNELS-1:0][     CHUNK_W-1:0]                 dev_rd_data,
    input  logic [CHANNELS-1:0][CHUNK_STRB_W-1:0]                 dev_rd_dmi,
    input  logic [CHANNELS-1:0]                                   dev_echo_valid,
    input  logic [CHANNELS-1:0][             5:0]                 dev_echo,
    input  logic [CHANNELS-1:0][       RANKS-1:0]                 dev_cbt_mode,
    input  logic [CHANNELS-1:0][       RANKS-1:0]                 dev_wl_mode,
    input  logic [CHANNELS-1:0][       RANKS-1:0][     7:0]       dev_vref_ca,
    input  logic [CHANNELS-1:0][       RANKS-1:0][     7:0]       dev_vref_dq,
    output logic [CHANNELS-1:0][       RANKS-1:0][DIES-1:0][31:0] dev_dqs2dq_fs,

    // set point of the latencies, and of the clock the testbench must run
    output logic [SP_W-1:0] sp,
    output logic [SP_W-1:0] clock_sp,

    output int unsigned violations
);

  localparam int CHUNK_BEATS = 2 * BEATS;

  typedef struct packed {
    logic [LANES-1:0][CODE_W-1:0]                rd_dqs;
    logic [LANES-1:0][CODE_W-1:0]                rd_vref;
    logic [LANES-1:0][CODE_W-1:0]                gate;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] rd_dq;
    logic [LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] wr_dq;
  } rank_code_t;

  // one read or write burst as the command issued it
  typedef struct packed {
    logic [63:0]     due;
    logic            second;
    logic [3:0]      cmd;
    logic [7:0]      rank;
    logic [SP_W-1:0] sp;
    logic            mission;
    logic            dropped;
    logic            cut;
    rank_code_t      codes;
  } beat_t;

  typedef struct packed {
    logic [63:0]           due;
    logic [AXI_DATA_W-1:0] data;
    logic [DMI_W-1:0]      dmi;
    logic                  vote;
    logic [LANES-1:0]      pd_valid;
    logic [LANES-1:0]      pd_late;
    logic [LANES-1:0]      gate_valid;
    logic [LANES-1:0]      gate_late;
    logic [RANK_W-1:0]     rank;
  } ret_t;

  typedef struct packed {
    logic [CHUNK_W-1:0]      data;
    logic [CHUNK_STRB_W-1:0] dmi;
  } burst_t;

  typedef struct packed {
    logic [63:0] due;
    logic [2:0]  prim;
    logic        echo_seen;
    logic        dqs_seen;
    logic        invert;
    logic [15:0] value;
    logic        dropped;
  } sample_t;

  typedef struct packed {
    logic [63:0] issued;
    logic [63:0] last;
    logic [7:0]  rank;
    rank_code_t  codes;
    logic        reported;
    logic        mission;
  } flight_t;

  typedef enum logic [1:0] {
    PLL_IDLE,
    PLL_MOVE,
    PLL_ACK
  } pll_state_e;

  // eyes, edges and arrivals from the seed
  real rd_centre0[NUM_SP][CHANNELS][RANKS][LANES][LANE_BITS];
  real rd_width0[NUM_SP][CHANNELS][RANKS][LANES][LANE_BITS];
  real wr_centre0[NUM_SP][CHANNELS][RANKS][LANES][LANE_BITS];
  real wr_width0[NUM_SP][CHANNELS][RANKS][LANES][LANE_BITS];
  real ca_centre0[NUM_SP][CHANNELS][RANKS];
  real ca_width0[NUM_SP][CHANNELS][RANKS];
  real cs_centre0[NUM_SP][CHANNELS][RANKS];
  real cs_width0[NUM_SP][CHANNELS][RANKS];
  real rd_vref_best[NUM_SP][CHANNELS][RANKS][LANES];
  real dq_vref_best[NUM_SP][CHANNELS][RANKS];
  real ca_vref_best[NUM_SP][CHANNELS][RANKS];
  int wl_edge0[NUM_SP][CHANNELS][RANKS][LANES];
  int wl_period0[NUM_SP][CHANNELS][RANKS][LANES];
  real arrival0[NUM_SP][CHANNELS][RANKS][LANES];
  bit closed[NUM_PATHS][NUM_SP][CHANNELS][RANKS][LANES][LANE_BITS];
  bit no_edge[2][CHANNELS][RANKS][LANES];

  // knobs of the eye generator
  int unsigned rng_state;
  real width_min[NUM_PATHS];
  real width_max[NUM_PATHS];
  real vref_slope[NUM_PATHS];
  real vref_floor[NUM_PATHS];
  real bit_skew;
  real code_ps[NUM_SP];

  // drift, in ps, with the rate in ps per microsecond
  real dqs2dq_base[CHANNELS][RANKS][DIES];
  real dqs2dq_ref[CHANNELS][RANKS][DIES];
  real dqs2dq_off[CHANNELS][RANKS][DIES];
  real dqs2dq_rate[CHANNELS][RANKS][DIES];
  real dqs2dq_t[CHANNELS][RANKS][DIES];
  real dqsck_off[CHANNELS][RANKS];
  real dqsck_rate[CHANNELS][RANKS];
  real dqsck_t[CHANNELS][RANKS];
  bit dqsck_moves_rd_eye;

  // other knobs and faults
  int sample_latency;
  int pll_cycles;
  bit pll_stuck;
  bit ca_eye_check;
  bit code_check;
  int gate_ref;
  int gate_early;
  int gate_late;
  int drop_reads[CHANNELS];
  int drop_samples[CHANNELS];
  osc_fault_e osc_fault[CHANNELS][RANKS][DIES];

  // transfers
  longint unsigned cycle;
  beat_t wr_due[CHANNELS][$];
  beat_t rd_due[CHANNELS][$];
  bit dev_tags[CHANNELS][$];
  burst_t bursts[CHANNELS][$];
  ret_t returns[CHANNELS][$];
  sample_t samples[CHANNELS][$];
  logic [CHUNK_W-1:0] wr_buffer[CHANNELS];
  logic [CHUNK_STRB_W-1:0] wr_buffer_mask[CHANNELS];
  flight_t inflight[CHANNELS][$];
  flight_t wr_inflight[CHANNELS][$];
  burst_t rd_current[CHANNELS];
  logic [LANES-1:0][LANE_BITS-1:0] rd_fail[CHANNELS];
  bit rd_drop[CHANNELS];

  // update handshake of the previous cycle, and the end of the reads released by the last withdrawal
  logic mc_rst_q;
  logic phyupd_req_q;
  logic phyupd_ack_q;
  longint unsigned withdraw_end;
  longint unsigned reset_edge = 64'hffff_ffff_ffff_ffff;

  pll_state_e pll_state;
  logic [SP_W-1:0] pll_target;
  int pll_count;
  logic pll_req_q;

  int rule_count[string];
  bit knobs_ready;

  // reporting

  function automatic void violation(string rule, int channel, string detail);
    string message;
    violations++;
    if (rule_count.exists(rule)) rule_count[rule]++;
    else rule_count[rule] = 1;
    if (channel < 0)
      message = $sformatf("trn phy %s: %s at cycle %0d (%0t)", rule, detail, cycle, $realtime);
    else
      message = $sformatf(
          "trn phy ch%0d %s: %s at cycle %0d (%0t)", channel, rule, detail, cycle, $realtime
      );
    if (SELF_TEST) $display("%s", message);
    else $error("%s", message);
  endfunction

  function automatic int count_of(string rule);
    return rule_count.exists(rule) ? rule_count[rule] : 0;
  endfunction

  function automatic void clear_counts();
    rule_count.delete();
    violations = 0;
  endfunction

  // generator

  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'(next_random() % 10000) / 10000.0;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(next_random() % unsigned'(high - low + 1));
  endfunction

  function automatic real now_us();
    return $realtime / 1.0us;
  endfunction

  function automatic int die_of(int lane);
    return byte_mode ? lane : 0;
  endfunction

  function automatic void default_knobs();
    width_min = '{28.0, 28.0, 80.0, 80.0};
    width_max = '{40.0, 40.0, 100.0, 100.0};
    vref_slope = '{0.5, 1.0, 1.0, 1.0};
    vref_floor = '{0.5, 0.5, 0.5, 0.5};
    bit_skew = 6.0;
    code_ps = '{3.66, 7.32, 14.65};
    sample_latency = 4;
    pll_cycles = 20;
    pll_stuck = 1'b0;
    ca_eye_check = 1'b1;
    code_check = 1'b1;
    gate_ref = 0;
    gate_early = 128;
    gate_late = 16;
    dqsck_moves_rd_eye = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      drop_reads[c]   = 0;
      drop_samples[c] = 0;
      for (int r = 0; r < RANKS; r++) begin
        dqsck_off[c][r] = 0.0;
        dqsck_rate[c][r] = 0.0;
        dqsck_t[c][r] = now_us();
        for (int d = 0; d < DIES; d++) begin
          dqs2dq_off[c][r][d] = 0.0;
          dqs2dq_rate[c][r][d] = 0.0;
          dqs2dq_t[c][r][d] = now_us();
          osc_fault[c][r][d] = OSC_NORMAL;
        end
      end
    end
    knobs_ready = 1'b1;
  endfunction

  // every eye, edge and delay from the seed; drift and faults are cleared
  function automatic void generate_eyes(int unsigned seed);
    real lane_centre;
    if (!knobs_ready) default_knobs();
    rng_state = seed * 32'h9e37_79b9 + 32'h6d2b_79f5;
    if (rng_state == 0) rng_state = 1;
    for (int s = 0; s < NUM_SP; s++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        for (int r = 0; r < RANKS; r++) begin
          ca_centre0[s][c][r] = real'(pick(120, 136));
          ca_width0[s][c][r] =
              real'(2 * pick(int'(width_min[PATH_CA]) / 2, int'(width_max[PATH_CA]) / 2));
          cs_centre0[s][c][r] = real'(pick(120, 136));
          cs_width0[s][c][r] =
              real'(2 * pick(int'(width_min[PATH_CS]) / 2, int'(width_max[PATH_CS]) / 2));
          ca_vref_best[s][c][r] = real'(pick(30, 90));
          dq_vref_best[s][c][r] = real'(pick(20, 100));
          for (int l = 0; l < LANES; l++) begin
            rd_vref_best[s][c][r][l] = real'(pick(80, 176));
            wl_period0[s][c][r][l] = 64;
            wl_edge0[s][c][r][l] = pick(32, 63);
            arrival0[s][c][r][l] = real'(pick(60, 140)) + 0.5;
            lane_centre = real'(pick(90, 160));
            for (int b = 0; b < LANE_BITS; b++) begin
              rd_centre0[s][c][r][l][b] = $floor(lane_centre + uniform(-bit_skew, bit_skew));
              rd_width0[s][c][r][l][b] =
                  real'(2 * pick(int'(width_min[PATH_RD]) / 2, int'(width_max[PATH_RD]) / 2));
            end
            lane_centre = real'(pick(105, 150));
            for (int b = 0; b < LANE_BITS; b++) begin
              wr_centre0[s][c][r][l][b] = $floor(lane_centre + uniform(-bit_skew, bit_skew));
              wr_width0[s][c][r][l][b] =
                  real'(2 * pick(int'(width_min[PATH_WR]) / 2, int'(width_max[PATH_WR]) / 2));
            end
          end
        end
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      for (int r = 0; r < RANKS; r++) begin
        for (int d = 0; d < DIES; d++) begin
          dqs2dq_base[c][r][d] = real'(pick(400, 450));
          dqs2dq_ref[c][r][d]  = dqs2dq_base[c][r][d] + dqs2dq_drift(c, r, d);
        end
      end
    end
    clear_faults();
  endfunction

  // drift

  function automatic real dqs2dq_drift(int c, int r, int d);
    return dqs2dq_off[c][r][d] + dqs2dq_rate[c][r][d] * (now_us() - dqs2dq_t[c][r][d]);
  endfunction

  function automatic real dqsck_drift(int c, int r);
    return dqsck_off[c][r] + dqsck_rate[c][r] * (now_us() - dqsck_t[c][r]);
  endfunction

  // truth

  function automatic real vref_width(path_e path, real width, real vref, real best);
    real narrowed;
    narrowed = width - vref_slope[path] * ((vref > best) ? vref - best : best - vref);
    if (narrowed < vref_floor[path] * width) narrowed = vref_floor[path] * width;
    return narrowed;
  endfunction

  function automatic real rd_centre(int s, int c, int r, int l, int b);
    real centre;
    centre = rd_centre0[s][c][r][l][b];
    if (dqsck_moves_rd_eye) centre += dqsck_drift(c, r) / code_ps[s];
    return centre;
  endfunction

  function automatic real rd_width(int s, int c, int r, int l, int b, int vref);
    if (closed[PATH_RD][s][c][r][l][b]) return 0.0;
    return vref_width(PATH_RD, rd_width0[s][c][r][l][b], real'(vref), rd_vref_best[s][c][r][l]);
  endfunction

  function automatic real wr_centre(int s, int c, int r, int l, int b);
    return wr_centre0[s][c][r][l][b] +
        (dqs2dq_ps(c, r, die_of(l)) - dqs2dq_ref[c][r][die_of(l)]) / code_ps[s];
  endfunction

  function automatic real wr_width(int s, int c, int r, int l, int b, int vref);
    if (closed[PATH_WR][s][c][r][l][b]) return 0.0;
    return vref_width(PATH_WR, wr_width0[s][c][r][l][b], real'(vref), dq_vref_best[s][c][r]);
  endfunction

  function automatic real ca_centre(int s, int c, int r);
    return ca_centre0[s][c][r];
  endfunction

  function automatic real ca_width(int s, int c, int r, int vref);
    if (closed[PATH_CA][s][c][r][0][0]) return 0.0;
    return vref_width(PATH_CA, ca_width0[s][c][r], real'(vref), ca_vref_best[s][c][r]);
  endfunction

  function automatic real cs_centre(int s, int c, int r);
    return cs_centre0[s][c][r];
  endfunction

  function automatic real cs_width(int s, int c, int r, int vref);
    if (closed[PATH_CS][s][c][r][0][0]) return 0.0;
    return vref_width(PATH_CS, cs_width0[s][c][r], real'(vref), ca_vref_best[s][c][r]);
  endfunction

  function automatic int best_rd_vref(int s, int c, int r, int l);
    return int'(rd_vref_best[s][c][r][l]);
  endfunction

  function automatic int best_vref_dq(int s, int c, int r);
    return int'(dq_vref_best[s][c][r]);
  endfunction

  function automatic int best_vref_ca(int s, int c, int r);
    return int'(ca_vref_best[s][c][r]);
  endfunction

  // a code passes when it lies in [centre - width / 2, centre + width / 2)
  function automatic bit in_eye(real code, real centre, real width);
    return width > 0.0 && code >= centre - width / 2.0 && code < centre + width / 2.0;
  endfunction

  function automatic int wl_edge(int s, int c, int r, int l);
    return wl_edge0[s][c][r][l];
  endfunction

  function automatic int wl_period(int s, int c, int r, int l);
    return wl_period0[s][c][r][l];
  endfunction

  function automatic bit wl_level(int s, int c, int r, int l, int code);
    int phase;
    if (no_edge[EDGE_WL][c][r][l]) return 1'b0;
    phase = (code - wl_edge0[s][c][r][l]) % wl_period0[s][c][r][l];
    if (phase < 0) phase += wl_period0[s][c][r][l];
    return phase < wl_period0[s][c][r][l] / 2;
  endfunction

  // first code from from_code that samples 1 after at least zeros codes that sample 0, or -1
  function automatic int wl_first_edge(int s, int c, int r, int l, int from_code, int zeros);
    int run;
    run = 0;
    for (int code = from_code; code <= CODE_MAX; code++) begin
      if (!wl_level(s, c, r, l, code)) run++;
      else if (run >= zeros) return code;
      else run = 0;
    end
    return -1;
  endfunction

  function automatic real gate_arrival(int s, int c, int r, int l);
    return arrival0[s][c][r][l] + dqsck_drift(c, r) / code_ps[s];
  endfunction

  // first gate code that samples the strobe high
  function automatic int gate_edge(int s, int c, int r, int l);
    return int'($ceil(gate_arrival(s, c, r, l)));
  endfunction

  function automatic bit gate_level(int s, int c, int r, int l, int code);
    if (no_edge[EDGE_GATE][c][r][l]) return 1'b0;
    return real'(code) >= gate_arrival(s, c, r, l);
  endfunction

  function automatic real dqs2dq_ps(int c, int r, int d);
    return dqs2dq_base[c][r][d] + dqs2dq_drift(c, r, d);
  endfunction

  function automatic real dqsck_ps(int c, int r);
    return dqsck_drift(c, r);
  endfunction

  function automatic real code_delay_ps(int s);
    return code_ps[s];
  endfunction

  function automatic int expected_count(int c, int r, int d, real run_ns);
    real count;
    count = $floor(run_ns * 1000.0 / (2.0 * dqs2dq_ps(c, r, d)));
    if (count > 65535.0) return 65535;
    return int'(count);
  endfunction

  // delay that a count over run_ns stands for, run / (2 count) in 1/16 ps, truncated and saturated
  function automatic int expected_delay(int c, int r, int d, real run_ns);
    int  count;
    real delay;
    count = expected_count(c, r, d, run_ns);
    if (count == 0) return 65535;
    delay = $floor(run_ns * 8000.0 / real'(count));
    if (delay > 65535.0) return 65535;
    return int'(delay);
  endfunction

  // knobs

  task automatic set_seed(int unsigned seed);
    generate_eyes(seed);
  endtask

  task automatic set_width_range(path_e path, real low, real high);
    width_min[path] = low;
    width_max[path] = high;
  endtask

  task automatic set_vref_shape(path_e path, real slope, real floor_fraction);
    vref_slope[path] = slope;
    vref_floor[path] = floor_fraction;
  endtask

  task automatic set_bit_skew(real codes);
    bit_skew = codes;
  endtask

  task automatic set_code_ps(int s, real ps);
    code_ps[s] = ps;
  endtask

  task automatic set_eye(path_e path, int s, int c, int r, int l, int b, real centre, real width);
    case (path)
      PATH_RD: begin
        rd_centre0[s][c][r][l][b] = centre;
        rd_width0[s][c][r][l][b]  = width;
      end
      PATH_WR: begin
        wr_centre0[s][c][r][l][b] = centre;
        wr_width0[s][c][r][l][b]  = width;
      end
      PATH_CA: begin
        ca_centre0[s][c][r] = centre;
        ca_width0[s][c][r]  = width;
      end
      default: begin
        cs_centre0[s][c][r] = centre;
        cs_width0[s][c][r]  = width;
      end
    endcase
  endtask

  // lane is ignored for the wr, ca and cs paths
  task automatic set_best_vref(path_e path, int s, int c, int r, int l, int vref);
    case (path)
      PATH_RD: rd_vref_best[s][c][r][l] = real'(vref);
      PATH_WR: dq_vref_best[s][c][r] = real'(vref);
      default: ca_vref_best[s][c][r] = real'(vref);
    endcase
  endtask

  task automatic set_wl(int s, int c, int r, int l, int edge_code, int period);
    wl_edge0[s][c][r][l]   = edge_code;
    wl_period0[s][c][r][l] = period;
  endtask

  task automatic set_gate_arrival(int s, int c, int r, int l, real code);
    arrival0[s][c][r][l] = code;
  endtask

  task automatic set_dqs2dq(int c, int r, int d, real ps);
    dqs2dq_base[c][r][d] = ps;
  endtask

  task automatic set_dqs2dq_drift(int c, int r, int d, real ps_per_us);
    dqs2dq_off[c][r][d]  = dqs2dq_drift(c, r, d);
    dqs2dq_t[c][r][d]    = now_us();
    dqs2dq_rate[c][r][d] = ps_per_us;
  endtask

  task automatic set_dqsck_drift(int c, int r, real ps_per_us);
    dqsck_off[c][r]  = dqsck_drift(c, r);
    dqsck_t[c][r]    = now_us();
    dqsck_rate[c][r] = ps_per_us;
  endtask

  task automatic set_dqsck_moves_rd_eye(bit on);
    dqsck_moves_rd_eye = on;
  endtask

  task automatic set_sample_latency(int cycles);
    sample_latency = cycles;
  endtask

  task automatic set_pll_cycles(int cycles);
    pll_cycles = cycles;
  endtask

  task automatic set_gate_window(int early, int late, int reference);
    gate_early = early;
    gate_late  = late;
    gate_ref   = reference;
  endtask

  task automatic set_checks(bit ca_eye, bit code_stable);
    ca_eye_check = ca_eye;
    code_check   = code_stable;
  endtask

  // faults

  task automatic fault_closed_eye(path_e path, int s, int c, int r, int l, int b);
    closed[path][s][c][r][l][b] = 1'b1;
  endtask

  task automatic fault_no_edge(edge_e kind, int c, int r, int l);
    no_edge[kind][c][r][l] = 1'b1;
  endtask

  task automatic fault_drop_reads(int c, int count);
    drop_reads[c] = count;
  endtask

  task automatic fault_drop_samples(int c, int count);
    drop_samples[c] = count;
  endtask

  task automatic fault_pll_stuck(bit on);
    pll_stuck = on;
  endtask

  task automatic fault_osc_count(int c, int r, int d, osc_fault_e kind);
    osc_fault[c][r][d] = kind;
  endtask

  function automatic void clear_faults();
    for (int p = 0; p < NUM_PATHS; p++) begin
      for (int s = 0; s < NUM_SP; s++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          for (int r = 0; r < RANKS; r++) begin
            for (int l = 0; l < LANES; l++) begin
              for (int b = 0; b < LANE_BITS; b++) closed[p][s][c][r][l][b] = 1'b0;
            end
          end
        end
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      drop_reads[c]   = 0;
      drop_samples[c] = 0;
      for (int r = 0; r < RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          no_edge[EDGE_WL][c][r][l]   = 1'b0;
          no_edge[EDGE_GATE][c][r][l] = 1'b0;
        end
        for (int d = 0; d < DIES; d++) osc_fault[c][r][d] = OSC_NORMAL;
      end
    end
    pll_stuck = 1'b0;
  endfunction

  initial begin
    default_knobs();
    generate_eyes(SEED);
  end


  // data path

  function automatic rank_code_t live_codes(int c, int r);
    rank_code_t codes;
    codes.rd_dqs  = phy_rd_dqs_code[c][r];
    codes.rd_vref = phy_rd_vref_code[c][r];
    codes.gate    = phy_gate_code[c][r];
    codes.rd_dq   = phy_rd_dq_code[c][r];
    codes.wr_dq   = phy_wr_dq_code[c][r];
    return codes;
  endfunction

  function automatic int rank_of(logic [RANKS-1:0] cs);
    for (int r = 0; r < RANKS; r++) begin
      if (cs[r]) return r;
    end
    return 0;
  endfunction

  function automatic bit ca_ok(int c, int r);
    int vref;
    vref = int'(dev_vref_ca[c][r][6:0]);
    return in_eye(
        real'(phy_ca_code[c][r]), ca_centre(int'(sp), c, r), ca_width(int'(sp), c, r, vref)
    ) && in_eye(
        real'(phy_cs_code[c][r]), cs_centre(int'(sp), c, r), cs_width(int'(sp), c, r, vref)
    );
  endfunction

  function automatic void drop_transfers();
    for (int c = 0; c < CHANNELS; c++) begin
      wr_due[c].delete();
      rd_due[c].delete();
      dev_tags[c].delete();
      bursts[c].delete();
      returns[c].delete();
      samples[c].delete();
      inflight[c].delete();
      wr_inflight[c].delete();
    end
  endfunction

  function automatic bit transfers_pending();
    for (int c = 0; c < CHANNELS; c++) begin
      if (wr_due[c].size() != 0 || rd_due[c].size() != 0 || returns[c].size() != 0 ||
          samples[c].size() != 0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void expect_beats(int c, bit is_read, int latency, logic [3:0] code, int r,
                                       bit mission);
    beat_t   first;
    beat_t   second;
    flight_t flight;
    first.due = cycle + longint'(latency);
    if (latency < 1) first.due = cycle + 1;
    first.second = 1'b0;
    first.cmd = code;
    first.rank = 8'(r);
    first.sp = sp;
    first.mission = mission;
    first.dropped = 1'b0;
    first.cut = !mission && cycle == reset_edge;
    first.codes = live_codes(c, r);
    second = first;
    second.due = first.due + 1;
    second.second = 1'b1;
    if (is_read) begin
      if (rd_due[c].size() != 0 && rd_due[c][$].due >= first.due) begin
        violation("rddata_overlap", c, "read bursts share a phy_rddata_en cycle");
      end
      rd_due[c].push_back(first);
      rd_due[c].push_back(second);
      dev_tags[c].push_back(1'b0);
      flight.issued = cycle;
      flight.last = second.due + longint'(sp_rdlat[sp]);
      flight.rank = 8'(r);
      flight.codes = first.codes;
      flight.reported = first.cut;
      flight.mission = mission;
      inflight[c].push_back(flight);
    end else begin
      if (wr_due[c].size() != 0 && wr_due[c][$].due >= first.due) begin
        violation("wrdata_overlap", c, "write bursts share a phy_wrdata_en cycle");
      end
      wr_due[c].push_back(first);
      wr_due[c].push_back(second);
      flight.issued = cycle;
      flight.last = second.due;
      flight.rank = 8'(r);
      flight.codes = first.codes;
      flight.reported = first.cut;
      flight.mission = mission;
      wr_inflight[c].push_back(flight);
    end
  endfunction

  function automatic void push_sample(int c, logic [2:0] prim, logic [15:0] value, bit invert);
    sample_t sample;
    sample.due = cycle + longint'(sample_latency);
    sample.prim = prim;
    sample.echo_seen = 1'b0;
    sample.dqs_seen = 1'b0;
    sample.invert = invert;
    sample.value = value;
    sample.dropped = 1'b0;
    if (drop_samples[c] > 0) begin
      sample.dropped = 1'b1;
      drop_samples[c]--;
    end
    samples[c].push_back(sample);
  endfunction

  function automatic void command(int c);
    logic [2:0] prim;
    logic [3:0] code;
    logic [7:0] operand;
    logic [15:0] level;
    int r;
    prim = phy_prim[c];
    code = phy_cmd[c];
    operand = phy_op[c];
    r = rank_of(phy_cs[c]);
    if ($isunknown(prim)) begin
      violation("unknown_field", c, "phy_prim unknown in a command cycle");
      return;
    end

    // dram command
    if (prim == PRIM_NONE) begin
      if (ca_eye_check) begin
        for (int k = 0; k < RANKS; k++) begin
          if (phy_cs[c][k] && !ca_ok(c, k)) begin
            violation("ca_eye", c, $sformatf(
                      "command %0d to rank %0d with ca code %0d, cs code %0d outside the eye",
                      code,
                      k,
                      phy_ca_code[c][k],
                      phy_cs_code[c][k]
                      ));
          end
        end
      end
      case (code)
        CMD_WR, CMD_MWR: expect_beats(c, 1'b0, int'(sp_wrlat[sp]), code, r, 1'b1);
        CMD_RD: expect_beats(c, 1'b1, int'(sp_rddata_en[sp]), code, r, 1'b1);
        CMD_MRR: expect_beats(c, 1'b1, int'(sp_rddata_en[sp]), code, r, 1'b0);
        CMD_MPC: begin
          if (operand == MPC_WR_FIFO) begin
            expect_beats(c, 1'b0, int'(sp_wrlat[sp]), code, r, 1'b0);
          end else if (operand == MPC_RD_FIFO || operand == MPC_RD_DQCAL) begin
            expect_beats(c, 1'b1, int'(sp_rddata_en[sp]), code, r, 1'b0);
          end
        end
        default: ;
      endcase
      return;
    end

    // primitive
    if (!$onehot(phy_cs[c]) || prim > PRIM_GATE) begin
      violation("bad_primitive", c, $sformatf("primitive %0d with cs 'b%b", prim, phy_cs[c]));
      return;
    end
    level = '0;
    case (prim)
      PRIM_CBT_PAT: push_sample(c, prim, '0, !ca_ok(c, r));
      PRIM_WL_PULSE: begin
        for (int l = 0; l < LANES; l++) begin
          if (dev_wl_mode[c][r] && wl_level(int'(sp), c, r, l, int'(phy_wr_dqs_code[c][r][l])))
            level[8*l+:8] = 8'hff;
        end
        push_sample(c, prim, level, 1'b0);
      end
      PRIM_GATE: begin
        for (int l = 0; l < LANES; l++) begin
          if (gate_level(int'(sp), c, r, l, int'(phy_gate_code[c][r][l]))) level[8*l+:8] = 8'hff;
        end
        push_sample(c, prim, level, 1'b0);
        dev_tags[c].push_back(1'b1);
      end
      default: ;
    endcase
  endfunction

  function automatic void device_burst(int c);
    bit internal;
    burst_t burst;
    if (dev_tags[c].size() == 0) begin
      violation("device_burst", c, "the device returned a burst that no command asked for");
      return;
    end
    internal = dev_tags[c].pop_front();
    if (!internal) begin
      burst.data = dev_rd_data[c];
      burst.dmi  = dev_rd_dmi[c];
      bursts[c].push_back(burst);
      return;
    end
    for (int i = 0; i < samples[c].size(); i++) begin
      if (samples[c][i].prim == PRIM_GATE && !samples[c][i].dqs_seen) begin
        samples[c][i].dqs_seen = 1'b1;
        break;
      end
    end
  endfunction

  function automatic void device_echo(int c);
    for (int i = 0; i < samples[c].size(); i++) begin
      if (samples[c][i].prim == PRIM_CBT_PAT && !samples[c][i].echo_seen) begin
        samples[c][i].echo_seen = 1'b1;
        samples[c][i].value = {10'd0, dev_echo[c]};
        return;
      end
    end
    violation("device_echo", c, "the device echoed a pattern that no primitive sent");
  endfunction

  function automatic void write_beat(int c);
    beat_t beat;
    int s;
    int r;
    int vref;
    bit expected;
    expected = wr_due[c].size() != 0 && wr_due[c][0].due == cycle;
    if (!expected) begin
      if (phy_wrdata_en[c]) violation("wrdata_en_extra", c, "phy_wrdata_en without a write due");
      return;
    end
    beat = wr_due[c].pop_front();
    if (!beat.second) wr_buffer_mask[c] = '1;
    if (phy_wrdata_en[c]) begin
      if (beat.cmd == CMD_WR && phy_wrdata_mask[c] != '0) begin
        violation("wr_mask", c, $sformatf("WR data with mask 'h%04h", phy_wrdata_mask[c]));
      end
      wr_buffer[c][AXI_DATA_W*beat.second+:AXI_DATA_W] = phy_wrdata[c];
      wr_buffer_mask[c][AXI_STRB_W*beat.second+:AXI_STRB_W] = phy_wrdata_mask[c];
    end else if (!beat.cut) begin
      violation("wrdata_en_missing", c, $sformatf(
                "phy_wrdata_en low in beat %0d of a write", beat.second));
    end
    if (!beat.second) return;

    // bits outside the write eye are inverted in every beat
    s = int'(beat.sp);
    r = int'(beat.rank);
    vref = int'(dev_vref_dq[c][r][6:0]);
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_BITS; b++) begin
        if (in_eye(
                real'(beat.codes.wr_dq[l][b]),
                wr_centre(
                    s, c, r, l, b
                ),
                wr_width(
                    s, c, r, l, b, vref)
            ))
          continue;
        for (int i = 0; i < CHUNK_BEATS; i++) begin
          if (b == LANE_DQ) wr_buffer_mask[c][2*i+l] = ~wr_buffer_mask[c][2*i+l];
          else wr_buffer[c][8*(2*i+l)+b] = ~wr_buffer[c][8*(2*i+l)+b];
        end
      end
    end
    dev_wr_valid[c] <= 1'b1;
    dev_wr_data[c]  <= wr_buffer[c];
    dev_wr_mask[c]  <= wr_buffer_mask[c];
  endfunction

  // A failing read bit is flipped in alternate beats and a failing write bit in every beat, so that a bit
  // that fails on both paths still comes back wrong instead of restored.
  function automatic bit read_flip(int beat_index, int b);
    return ((beat_index + b) % 2) == 0;
  endfunction

  // fail mask and votes of a read burst, from its codes and the eyes now
  function automatic void read_eyes(int c, beat_t beat, ref ret_t answer);
    int  s;
    int  r;
    int  late;
    int  early;
    real position;
    real centre;
    real arrival;
    s = int'(beat.sp);
    r = int'(beat.rank);
    answer.vote = beat.mission && beat.cmd == CMD_RD;
    answer.rank = RANK_W'(r);
    for (int l = 0; l < LANES; l++) begin
      late = 0;
      early = 0;
      arrival = gate_arrival(s, c, r, l);
      for (int b = 0; b < LANE_BITS; b++) begin
        position = real'(beat.codes.rd_dqs[l]) + real'(beat.codes.rd_dq[l][b]);
        centre = rd_centre(s, c, r, l, b);
        rd_fail[c][l][b] =
            !in_eye(position, centre, rd_width(s, c, r, l, b, int'(beat.codes.rd_vref[l])));
        if (position < centre) late++;
        if (position > centre) early++;
      end
      if (real'(beat.codes.gate[l]) < arrival - real'(gate_early) ||
          real'(beat.codes.gate[l]) > arrival + real'(gate_late))
        rd_fail[c][l] = '1;
      answer.pd_valid[l] = late != early;
      answer.pd_late[l] = late > early;
      answer.gate_valid[l] = arrival != real'(beat.codes.gate[l]) + real'(gate_ref);
      answer.gate_late[l] = arrival > real'(beat.codes.gate[l]) + real'(gate_ref);
    end
  endfunction

  function automatic void read_beat(int c);
    beat_t beat;
    ret_t answer;
    bit expected;
    int byte_index;
    expected = rd_due[c].size() != 0 && rd_due[c][0].due == cycle;
    answer = '0;
    answer.due = cycle + longint'(sp_rdlat[sp]);
    if (sp_rdlat[sp] == '0) answer.due = cycle + 1;
    if (!expected) begin
      if (phy_rddata_en[c]) begin
        violation("rddata_en_extra", c, "phy_rddata_en without a read due");
        returns[c].push_back(answer);
      end
      return;
    end
    beat = rd_due[c].pop_front();
    if (!beat.second) begin
      rd_fail[c] = '0;
      rd_drop[c] = 1'b0;
      if (bursts[c].size() == 0) begin
        violation("read_data_missing", c, "the device gave no burst for a read");
        rd_current[c] = '0;
      end else begin
        rd_current[c] = bursts[c].pop_front();
      end
      if (drop_reads[c] > 0) begin
        rd_drop[c] = 1'b1;
        drop_reads[c]--;
      end
      read_eyes(c, beat, answer);
    end
    answer.data = rd_current[c].data[AXI_DATA_W*beat.second+:AXI_DATA_W];
    answer.dmi  = rd_current[c].dmi[DMI_W*beat.second+:DMI_W];
    for (int k = 0; k < AXI_STRB_W; k++) begin
      int beat_index;
      beat_index = BEATS * int'(beat.second) + k / LANES;
      for (int b = 0; b < LANE_DQ; b++) begin
        if (rd_fail[c][k%LANES][b] && read_flip(beat_index, b)) answer.data[8*k+b] = ~answer.data[8*k+b];
      end
      byte_index = k;
      if (rd_fail[c][k%LANES][LANE_DQ] && read_flip(beat_index, LANE_DQ))
        answer.dmi[byte_index] = ~answer.dmi[byte_index];
    end
    if (!phy_rddata_en[c]) begin
      if (!beat.cut)
        violation("rddata_en_missing", c, $sformatf(
                  "phy_rddata_en low in beat %0d of a read", beat.second));
    end else if (!rd_drop[c]) begin
      returns[c].push_back(answer);
    end
  endfunction

  // A reset of the unit drops its sweep codes, read enables and write data at once, which cuts off its reads
  // and writes in flight. A command of the unit still sampled at the first edge of the reset is cut as well,
  // because the reset takes effect at that edge. Mission reads and writes belong to the controller and keep
  // every check.
  function automatic void unit_reset();
    reset_edge = cycle;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int i = 0; i < rd_due[c].size(); i++) begin
        if (!rd_due[c][i].mission) rd_due[c][i].cut = 1'b1;
      end
      for (int i = 0; i < wr_due[c].size(); i++) begin
        if (!wr_due[c][i].mission) wr_due[c][i].cut = 1'b1;
      end
      for (int i = 0; i < inflight[c].size(); i++) begin
        if (!inflight[c][i].mission) inflight[c][i].reported = 1'b1;
      end
      for (int i = 0; i < wr_inflight[c].size(); i++) begin
        if (!wr_inflight[c][i].mission) wr_inflight[c][i].reported = 1'b1;
      end
    end
  endfunction

  // The sweep codes leave the outputs as soon as the acknowledge is withdrawn, so the unit's reads issued up
  // to the first cycle with the acknowledge low may see their codes change. Their enables and data stay due.
  function automatic void find_withdrawal();
    if (phyupd_ack_q === 1'b1 && mc_phyupd_ack !== 1'b1 && (phyupd_req_q === 1'b1 || mc_rst_q === 1'b0))
      withdraw_end = cycle + 1;
    mc_rst_q = mc_rst_n;
    phyupd_req_q = mc_phyupd_req;
    phyupd_ack_q = mc_phyupd_ack;
  endfunction

  // a read code of the rank must hold from the read command to its last data
  function automatic void check_flight(int c);
    rank_code_t now_codes;
    while (inflight[c].size() != 0 && inflight[c][0].last < cycle) void'(inflight[c].pop_front());
    if (!code_check) return;
    for (int i = 0; i < inflight[c].size(); i++) begin
      if (inflight[c][i].reported) continue;
      if (!inflight[c][i].mission && inflight[c][i].issued < withdraw_end) continue;
      now_codes = live_codes(c, int'(inflight[c][i].rank));
      if (now_codes.rd_dqs != inflight[c][i].codes.rd_dqs ||
          now_codes.rd_dq != inflight[c][i].codes.rd_dq ||
          now_codes.rd_vref != inflight[c][i].codes.rd_vref ||
          now_codes.gate != inflight[c][i].codes.gate) begin
        inflight[c][i].reported = 1'b1;
        violation(
            "code_in_flight", c, $sformatf(
            "a read code of rank %0d changed while its read was in flight", inflight[c][i].rank));
      end
    end
  endfunction

  // a write code of the rank must hold from the write command to its last data cycle
  function automatic void check_write_flight(int c);
    rank_code_t now_codes;
    while (wr_inflight[c].size() != 0 && wr_inflight[c][0].last < cycle) void'(wr_inflight[c].pop_front());
    if (!code_check) return;
    for (int i = 0; i < wr_inflight[c].size(); i++) begin
      if (wr_inflight[c][i].reported) continue;
      if (!wr_inflight[c][i].mission && wr_inflight[c][i].issued < withdraw_end) continue;
      now_codes = live_codes(c, int'(wr_inflight[c][i].rank));
      if (now_codes.wr_dq != wr_inflight[c][i].codes.wr_dq) begin
        wr_inflight[c][i].reported = 1'b1;
        violation("wr_code_in_flight", c, $sformatf(
                  "a write code of rank %0d changed while its write was in flight", wr_inflight[c][i].rank));
      end
    end
  endfunction

  function automatic logic [31:0] dqs2dq_fs(int c, int r, int d);
    real femto;
    case (osc_fault[c][r][d])
      OSC_SATURATED: return '0;
      OSC_ZERO: return '1;
      default: ;
    endcase
    femto = dqs2dq_ps(c, r, d) * 1000.0;
    if (femto < 1.0) return 32'd1;
    return 32'(longint'(femto));
  endfunction

  // commands pass straight through; GATE reaches the device as the read dq calibration that the phy
  // issues for it, and the other primitives on their own strobe
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      dev_cmd_valid[c] = phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE || phy_prim[c] == PRIM_GATE);
      dev_cmd[c] = (phy_prim[c] == PRIM_GATE) ? CMD_MPC : phy_cmd[c];
      dev_cs[c] = phy_cs[c];
      dev_bank[c] = phy_bank[c];
      dev_row[c] = phy_row[c];
      dev_col[c] = phy_col[c];
      dev_ma[c] = phy_ma[c];
      dev_op[c] = (phy_prim[c] == PRIM_GATE) ? MPC_RD_DQCAL : phy_op[c];
      dev_prim_valid[c] = phy_cmd_valid[c] && phy_prim[c] != PRIM_NONE && phy_prim[c] != PRIM_GATE;
      dev_prim[c] = phy_prim[c];
    end
  end

  // data path, samples and votes
  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      dev_wr_valid[c] <= 1'b0;
      phy_rddata_valid[c] <= 1'b0;
      phy_rddata[c] <= '0;
      phy_rddata_dmi[c] <= '0;
      phy_sample_valid[c] <= 1'b0;
      phy_sample[c] <= '0;
      phy_pd_valid[c] <= '0;
      phy_pd_late[c] <= '0;
      phy_gate_valid[c] <= '0;
      phy_gate_late[c] <= '0;
      for (int r = 0; r < RANKS; r++) begin
        for (int d = 0; d < DIES; d++) dev_dqs2dq_fs[c][r][d] <= dqs2dq_fs(c, r, d);
      end
    end
    find_withdrawal();
    if (!rst_n) begin
      drop_transfers();
      for (int c = 0; c < CHANNELS; c++) phy_vote_rank[c] <= '0;
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        check_flight(c);
        check_write_flight(c);
        if (phy_cmd_valid[c] === 1'b1) command(c);
        else if ($isunknown(phy_cmd_valid[c]))
          violation("unknown_field", c, "phy_cmd_valid unknown");
        if (dev_echo_valid[c] === 1'b1) device_echo(c);
        if (dev_rd_valid[c] === 1'b1) device_burst(c);
        write_beat(c);
        read_beat(c);
        if (returns[c].size() != 0 && returns[c][0].due == cycle + 1) begin
          phy_rddata_valid[c] <= 1'b1;
          phy_rddata[c] <= returns[c][0].data;
          phy_rddata_dmi[c] <= returns[c][0].dmi;
          if (returns[c][0].vote) begin
            phy_pd_valid[c] <= returns[c][0].pd_valid;
            phy_pd_late[c] <= returns[c][0].pd_late;
            phy_gate_valid[c] <= returns[c][0].gate_valid;
            phy_gate_late[c] <= returns[c][0].gate_late;
            phy_vote_rank[c] <= returns[c][0].rank;
          end
          void'(returns[c].pop_front());
        end
        if (samples[c].size() != 0 && samples[c][0].due <= cycle + 1) begin
          if (!samples[c][0].dropped) begin
            phy_sample_valid[c] <= 1'b1;
            case (samples[c][0].prim)
              PRIM_CBT_PAT: begin
                phy_sample[c] <= {10'd0, samples[c][0].value[5:0] ^ {6{samples[c][0].invert}}};
              end
              PRIM_GATE: phy_sample[c] <= samples[c][0].dqs_seen ? samples[c][0].value : '0;
              default:   phy_sample[c] <= samples[c][0].value;
            endcase
          end
          void'(samples[c].pop_front());
        end
      end
    end
    cycle++;
  end

  // pll
  always @(posedge clk) begin
    logic bus_active;
    bus_active = |phy_cmd_valid || |phy_wrdata_en || |phy_rddata_en;
    if (!rst_n) begin
      pll_state <= PLL_IDLE;
      pll_target <= '0;
      pll_count <= 0;
      pll_ack <= 1'b0;
      pll_req_q <= 1'b0;
      sp <= '0;
      clock_sp <= '0;
    end else begin
      pll_req_q <= pll_req;
      if (pll_req && !pll_req_q && pll_ack) begin
        violation("pll_req_during_ack", -1, "pll_req raised while pll_ack was high");
      end
      if (pll_state != PLL_IDLE && pll_req && pll_freq != pll_target) begin
        violation("pll_freq_changed", -1, "pll_freq changed while pll_req was high");
      end
      case (pll_state)
        PLL_IDLE: begin
          if (pll_req && !pll_ack) begin
            pll_target <= pll_freq;
            if (pll_freq == sp) begin
              pll_state <= PLL_ACK;
              pll_ack   <= 1'b1;
            end else begin
              if (transfers_pending()) begin
                violation("bus_during_pll", -1, "transfers in flight when the pll began to move");
              end
              pll_state <= PLL_MOVE;
              pll_count <= pll_cycles;
              clock_sp  <= pll_freq;
            end
          end
        end
        PLL_MOVE: begin
          if (bus_active) violation("bus_during_pll", -1, "command or data while the pll moves");
          if (!pll_stuck) begin
            if (pll_count <= 0) begin
              pll_state <= PLL_ACK;
              pll_ack <= 1'b1;
              sp <= pll_target;
            end else begin
              pll_count <= pll_count - 1;
            end
          end
        end
        default: begin
          if (!pll_req) begin
            pll_state <= PLL_IDLE;
            pll_ack   <= 1'b0;
          end
        end
      endcase
    end
  end

endmodule
