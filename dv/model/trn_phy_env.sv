module trn_phy_env
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import trn_phy_pkg::*;
#(
    parameter int unsigned SEED      = 1,
    parameter bit          SELF_TEST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic dram_reset_n,

    // controller's update handshake, for withdrawn acknowledges
    input logic mc_rst_n      = 1'b1,
    input logic mc_phyupd_req = 1'b0,
    input logic mc_phyupd_ack = 1'b0,

    // configuration
    input     logic                                          byte_mode,
    input     logic                                          ref_per_bank,
    input     timing_t                                       tim,
    input var real                                           tck_ns,
    input     logic    [NUM_CH-1:0][NUM_RANKS-1:0][1:0][7:0] mr4,
    input     logic    [NUM_SP-1:0][          7:0]           sp_wrlat,
    input     logic    [NUM_SP-1:0][          7:0]           sp_rddata_en,
    input     logic    [NUM_SP-1:0][          7:0]           sp_rdlat,

    // training unit side: command and primitives
    input logic [NUM_CH-1:0]                phy_cmd_valid,
    input logic [NUM_CH-1:0][          3:0] phy_cmd,
    input logic [NUM_CH-1:0][          2:0] phy_prim,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0] phy_cs,
    input logic [NUM_CH-1:0][   BANK_W-1:0] phy_bank,
    input logic [NUM_CH-1:0][    ROW_W-1:0] phy_row,
    input logic [NUM_CH-1:0][    COL_W-1:0] phy_col,
    input logic [NUM_CH-1:0][     MA_W-1:0] phy_ma,
    input logic [NUM_CH-1:0][     OP_W-1:0] phy_op,

    // training unit side: write and read data
    input  logic [NUM_CH-1:0]                 phy_wrdata_en,
    input  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata,
    input  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
    input  logic [NUM_CH-1:0]                 phy_rddata_en,
    output logic [NUM_CH-1:0]                 phy_rddata_valid,
    output logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata,
    output logic [NUM_CH-1:0][     DMI_W-1:0] phy_rddata_dmi,

    // training unit side: samples and votes
    output logic [NUM_CH-1:0]             phy_sample_valid,
    output logic [NUM_CH-1:0][      15:0] phy_sample,
    output logic [NUM_CH-1:0][ LANES-1:0] phy_pd_valid,
    output logic [NUM_CH-1:0][ LANES-1:0] phy_pd_late,
    output logic [NUM_CH-1:0][ LANES-1:0] phy_gate_valid,
    output logic [NUM_CH-1:0][ LANES-1:0] phy_gate_late,
    output logic [NUM_CH-1:0][RANK_W-1:0] phy_vote_rank,

    // pll
    input  logic            pll_req,
    input  logic [SP_W-1:0] pll_freq,
    output logic            pll_ack,

    // delay and reference-voltage codes
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                            phy_ca_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][CODE_W-1:0]                            phy_cs_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_wr_dqs_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_gate_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_rd_dqs_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][   CODE_W-1:0]             phy_rd_vref_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_rd_dq_code,
    input logic [NUM_CH-1:0][NUM_RANKS-1:0][ LANES-1:0][LANE_BITS-1:0][CODE_W-1:0] phy_wr_dq_code,

    // set point of the latencies, and of the clock the testbench must run
    output logic [SP_W-1:0] sp,
    output logic [SP_W-1:0] clock_sp,

    // device state
    output logic [NUM_CH-1:0][NUM_RANKS-1:0] fsp_op,
    output logic [NUM_CH-1:0][NUM_RANKS-1:0] fsp_wr,

    output int unsigned violations
);

  logic        [NUM_CH-1:0]                                   dev_cmd_valid;
  logic        [NUM_CH-1:0][             3:0]                 dev_cmd;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0]                 dev_cs;
  logic        [NUM_CH-1:0][      BANK_W-1:0]                 dev_bank;
  logic        [NUM_CH-1:0][       ROW_W-1:0]                 dev_row;
  logic        [NUM_CH-1:0][       COL_W-1:0]                 dev_col;
  logic        [NUM_CH-1:0][        MA_W-1:0]                 dev_ma;
  logic        [NUM_CH-1:0][        OP_W-1:0]                 dev_op;
  logic        [NUM_CH-1:0]                                   dev_prim_valid;
  logic        [NUM_CH-1:0][             2:0]                 dev_prim;
  logic        [NUM_CH-1:0]                                   dev_wr_valid;
  logic        [NUM_CH-1:0][     CHUNK_W-1:0]                 dev_wr_data;
  logic        [NUM_CH-1:0][CHUNK_STRB_W-1:0]                 dev_wr_mask;
  logic        [NUM_CH-1:0]                                   dev_rd_valid;
  logic        [NUM_CH-1:0][     CHUNK_W-1:0]                 dev_rd_data;
  logic        [NUM_CH-1:0][CHUNK_STRB_W-1:0]                 dev_rd_dmi;
  logic        [NUM_CH-1:0]                                   dev_echo_valid;
  logic        [NUM_CH-1:0][             5:0]                 dev_echo;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0]                 dev_cbt_mode;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0]                 dev_wl_mode;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0][     7:0]       dev_vref_ca;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0][     7:0]       dev_vref_dq;
  logic        [NUM_CH-1:0][   NUM_RANKS-1:0][DIES-1:0][31:0] dev_dqs2dq_fs;
  int unsigned                                                phy_violations;
  int unsigned                                                dev_violations [NUM_CH];

  trn_phy_model #(
      .SEED     (SEED),
      .SELF_TEST(SELF_TEST)
  ) u_phy (
      .clk             (clk),
      .rst_n           (rst_n),
      .byte_mode       (byte_mode),
      .mc_rst_n        (mc_rst_n),
      .mc_phyupd_req   (mc_phyupd_req),
      .mc_phyupd_ack   (mc_phyupd_ack),
      .sp_wrlat        (sp_wrlat),
      .sp_rddata_en    (sp_rddata_en),
      .sp_rdlat        (sp_rdlat),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd         (phy_cmd),
      .phy_prim        (phy_prim),
      .phy_cs          (phy_cs),
      .phy_bank        (phy_bank),
      .phy_row         (phy_row),
      .phy_col         (phy_col),
      .phy_ma          (phy_ma),
      .phy_op          (phy_op),
      .phy_wrdata_en   (phy_wrdata_en),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_mask (phy_wrdata_mask),
      .phy_rddata_en   (phy_rddata_en),
      .phy_rddata_valid(phy_rddata_valid),
      .phy_rddata      (phy_rddata),
      .phy_rddata_dmi  (phy_rddata_dmi),
      .phy_sample_valid(phy_sample_valid),
      .phy_sample      (phy_sample),
      .phy_pd_valid    (phy_pd_valid),
      .phy_pd_late     (phy_pd_late),
      .phy_gate_valid  (phy_gate_valid),
      .phy_gate_late   (phy_gate_late),
      .phy_vote_rank   (phy_vote_rank),
      .pll_req         (pll_req),
      .pll_freq        (pll_freq),
      .pll_ack         (pll_ack),
      .phy_ca_code     (phy_ca_code),
      .phy_cs_code     (phy_cs_code),
      .phy_wr_dqs_code (phy_wr_dqs_code),
      .phy_gate_code   (phy_gate_code),
      .phy_rd_dqs_code (phy_rd_dqs_code),
      .phy_rd_vref_code(phy_rd_vref_code),
      .phy_rd_dq_code  (phy_rd_dq_code),
      .phy_wr_dq_code  (phy_wr_dq_code),
      .dev_cmd_valid   (dev_cmd_valid),
      .dev_cmd         (dev_cmd),
      .dev_cs          (dev_cs),
      .dev_bank        (dev_bank),
      .dev_row         (dev_row),
      .dev_col         (dev_col),
      .dev_ma          (dev_ma),
      .dev_op          (dev_op),
      .dev_prim_valid  (dev_prim_valid),
      .dev_prim        (dev_prim),
      .dev_wr_valid    (dev_wr_valid),
      .dev_wr_data     (dev_wr_data),
      .dev_wr_mask     (dev_wr_mask),
      .dev_rd_valid    (dev_rd_valid),
      .dev_rd_data     (dev_rd_data),
      .dev_rd_dmi      (dev_rd_dmi),
      .dev_echo_valid  (dev_echo_valid),
      .dev_echo        (dev_echo),
      .dev_cbt_mode    (dev_cbt_mode),
      .dev_wl_mode     (dev_wl_mode),
      .dev_vref_ca     (dev_vref_ca),
      .dev_vref_dq     (dev_vref_dq),
      .dev_dqs2dq_fs   (dev_dqs2dq_fs),
      .sp              (sp),
      .clock_sp        (clock_sp),
      .violations      (phy_violations)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    lpddr4_dev #(
        .CHANNEL  (ch),
        .SELF_TEST(SELF_TEST)
    ) u_dev (
        .clk         (clk),
        .dram_reset_n(dram_reset_n),
        .byte_mode   (byte_mode),
        .ref_per_bank(ref_per_bank),
        .tim         (tim),
        .tck_ns      (tck_ns),
        .mr4         (mr4[ch]),
        .cmd_valid   (dev_cmd_valid[ch]),
        .cmd         (dev_cmd[ch]),
        .cs          (dev_cs[ch]),
        .bank        (dev_bank[ch]),
        .row         (dev_row[ch]),
        .col         (dev_col[ch]),
        .ma          (dev_ma[ch]),
        .op          (dev_op[ch]),
        .wr_valid    (dev_wr_valid[ch]),
        .wr_data     (dev_wr_data[ch]),
        .wr_mask     (dev_wr_mask[ch]),
        .rd_valid    (dev_rd_valid[ch]),
        .rd_data     (dev_rd_data[ch]),
        .rd_dmi      (dev_rd_dmi[ch]),
        .prim_valid  (dev_prim_valid[ch]),
        .prim        (dev_prim[ch]),
        .dqs2dq_fs   (dev_dqs2dq_fs[ch]),
        .echo_valid  (dev_echo_valid[ch]),
        .echo        (dev_echo[ch]),
        .cbt_mode    (dev_cbt_mode[ch]),
        .wl_mode     (dev_wl_mode[ch]),
        .vref_ca     (dev_vref_ca[ch]),
        .vref_dq     (dev_vref_dq[ch]),
        .fsp_op      (fsp_op[ch]),
        .fsp_wr      (fsp_wr[ch]),
        .violations  (dev_violations[ch])
    );
  end

  always_comb begin
    violations = phy_violations;
    for (int c = 0; c < NUM_CH; c++) violations += dev_violations[c];
  end

  // truth

  function automatic real rd_centre(int s, int c, int r, int l, int b);
    return u_phy.rd_centre(s, c, r, l, b);
  endfunction

  function automatic real rd_width(int s, int c, int r, int l, int b, int vref);
    return u_phy.rd_width(s, c, r, l, b, vref);
  endfunction

  function automatic real wr_centre(int s, int c, int r, int l, int b);
    return u_phy.wr_centre(s, c, r, l, b);
  endfunction

  function automatic real wr_width(int s, int c, int r, int l, int b, int vref);
    return u_phy.wr_width(s, c, r, l, b, vref);
  endfunction

  function automatic real ca_centre(int s, int c, int r);
    return u_phy.ca_centre(s, c, r);
  endfunction

  function automatic real ca_width(int s, int c, int r, int vref);
    return u_phy.ca_width(s, c, r, vref);
  endfunction

  function automatic real cs_centre(int s, int c, int r);
    return u_phy.cs_centre(s, c, r);
  endfunction

  function automatic real cs_width(int s, int c, int r, int vref);
    return u_phy.cs_width(s, c, r, vref);
  endfunction

  function automatic int best_rd_vref(int s, int c, int r, int l);
    return u_phy.best_rd_vref(s, c, r, l);
  endfunction

  function automatic int best_vref_dq(int s, int c, int r);
    return u_phy.best_vref_dq(s, c, r);
  endfunction

  function automatic int best_vref_ca(int s, int c, int r);
    return u_phy.best_vref_ca(s, c, r);
  endfunction

  function automatic int wl_edge(int s, int c, int r, int l);
    return u_phy.wl_edge(s, c, r, l);
  endfunction

  function automatic int wl_period(int s, int c, int r, int l);
    return u_phy.wl_period(s, c, r, l);
  endfunction

  function automatic bit wl_level(int s, int c, int r, int l, int code);
    return u_phy.wl_level(s, c, r, l, code);
  endfunction

  function automatic int wl_first_edge(int s, int c, int r, int l, int from_code, int zeros);
    return u_phy.wl_first_edge(s, c, r, l, from_code, zeros);
  endfunction

  function automatic real gate_arrival(int s, int c, int r, int l);
    return u_phy.gate_arrival(s, c, r, l);
  endfunction

  function automatic int gate_edge(int s, int c, int r, int l);
    return u_phy.gate_edge(s, c, r, l);
  endfunction

  function automatic bit gate_level(int s, int c, int r, int l, int code);
    return u_phy.gate_level(s, c, r, l, code);
  endfunction

  function automatic real dqs2dq_ps(int c, int r, int d);
    return u_phy.dqs2dq_ps(c, r, d);
  endfunction

  function automatic real dqsck_ps(int c, int r);
    return u_phy.dqsck_ps(c, r);
  endfunction

  function automatic real code_delay_ps(int s);
    return u_phy.code_delay_ps(s);
  endfunction

  function automatic int expected_count(int c, int r, int d, real run_ns);
    return u_phy.expected_count(c, r, d, run_ns);
  endfunction

  function automatic int expected_delay(int c, int r, int d, real run_ns);
    return u_phy.expected_delay(c, r, d, run_ns);
  endfunction

  // device state

  function automatic logic [7:0] mr_value(int c, int r, int fsp, int address);
    return c == 0 ? g_ch[0].u_dev.mr_value(r, fsp, address) :
        g_ch[1].u_dev.mr_value(r, fsp, address);
  endfunction

  function automatic logic [15:0] osc_value(int c, int r, int d);
    return c == 0 ? g_ch[0].u_dev.osc_value(r, d) : g_ch[1].u_dev.osc_value(r, d);
  endfunction

  function automatic int count_of(string rule);
    return u_phy.count_of(rule) + g_ch[0].u_dev.count_of(rule) + g_ch[1].u_dev.count_of(rule);
  endfunction

  function automatic void clear_counts();
    u_phy.clear_counts();
    g_ch[0].u_dev.clear_counts();
    g_ch[1].u_dev.clear_counts();
  endfunction

  function automatic void set_train_timing(string rule, real limit_ns, int limit_nck);
    g_ch[0].u_dev.set_train_timing(rule, limit_ns, limit_nck);
    g_ch[1].u_dev.set_train_timing(rule, limit_ns, limit_nck);
  endfunction

  // knobs

  task automatic set_seed(int unsigned seed);
    u_phy.set_seed(seed);
  endtask

  task automatic set_width_range(path_e path, real low, real high);
    u_phy.set_width_range(path, low, high);
  endtask

  task automatic set_vref_shape(path_e path, real slope, real floor_fraction);
    u_phy.set_vref_shape(path, slope, floor_fraction);
  endtask

  task automatic set_bit_skew(real codes);
    u_phy.set_bit_skew(codes);
  endtask

  task automatic set_code_ps(int s, real ps);
    u_phy.set_code_ps(s, ps);
  endtask

  task automatic set_eye(path_e path, int s, int c, int r, int l, int b, real centre, real width);
    u_phy.set_eye(path, s, c, r, l, b, centre, width);
  endtask

  task automatic set_best_vref(path_e path, int s, int c, int r, int l, int vref);
    u_phy.set_best_vref(path, s, c, r, l, vref);
  endtask

  task automatic set_wl(int s, int c, int r, int l, int edge_code, int period);
    u_phy.set_wl(s, c, r, l, edge_code, period);
  endtask

  task automatic set_gate_arrival(int s, int c, int r, int l, real code);
    u_phy.set_gate_arrival(s, c, r, l, code);
  endtask

  task automatic set_dqs2dq(int c, int r, int d, real ps);
    u_phy.set_dqs2dq(c, r, d, ps);
  endtask

  task automatic set_dqs2dq_drift(int c, int r, int d, real ps_per_us);
    u_phy.set_dqs2dq_drift(c, r, d, ps_per_us);
  endtask

  task automatic set_dqsck_drift(int c, int r, real ps_per_us);
    u_phy.set_dqsck_drift(c, r, ps_per_us);
  endtask

  task automatic set_dqsck_moves_rd_eye(bit on);
    u_phy.set_dqsck_moves_rd_eye(on);
  endtask

  task automatic unit_reset();
    u_phy.unit_reset();
  endtask

  task automatic set_sample_latency(int cycles);
    u_phy.set_sample_latency(cycles);
  endtask

  task automatic set_pll_cycles(int cycles);
    u_phy.set_pll_cycles(cycles);
  endtask

  task automatic set_gate_window(int early, int late, int reference);
    u_phy.set_gate_window(early, late, reference);
  endtask

  task automatic set_checks(bit ca_eye, bit code_stable);
    u_phy.set_checks(ca_eye, code_stable);
  endtask

  task automatic fault_closed_eye(path_e path, int s, int c, int r, int l, int b);
    u_phy.fault_closed_eye(path, s, c, r, l, b);
  endtask

  task automatic fault_no_edge(edge_e kind, int c, int r, int l);
    u_phy.fault_no_edge(kind, c, r, l);
  endtask

  task automatic fault_drop_reads(int c, int count);
    u_phy.fault_drop_reads(c, count);
  endtask

  task automatic fault_drop_samples(int c, int count);
    u_phy.fault_drop_samples(c, count);
  endtask

  task automatic fault_pll_stuck(bit on);
    u_phy.fault_pll_stuck(on);
  endtask

  task automatic fault_osc_count(int c, int r, int d, osc_fault_e kind);
    u_phy.fault_osc_count(c, r, d, kind);
  endtask

  task automatic clear_faults();
    u_phy.clear_faults();
  endtask

endmodule
