  // channel model set-up and its truth, the source of every expected code
  int unsigned model_seed;

  task automatic model_setup();
    if (!$value$plusargs("MODEL_SEED=%d", model_seed)) model_seed = $urandom();
    tb_trn_top.byte_mode = cfg.byte_mode;
    tb_trn_top.u_phy.set_seed(model_seed);
    $display("channel model seed %0d", model_seed);
  endtask

  // drift state of the unit as the testbench follows it, with a flag where the testbench knows it exactly
  int ref_d[NUM_CH][NUM_RANKS][LANES];
  bit ref_d_measured[NUM_CH][NUM_RANKS][LANES];
  bit ref_d_known[NUM_CH][NUM_RANKS][LANES];
  int ref_cand[NUM_CH][NUM_RANKS][LANES];
  bit ref_cand_held[NUM_CH][NUM_RANKS][LANES];
  int ref_wo[NUM_CH][NUM_RANKS][LANES];
  bit ref_wo_known[NUM_CH][NUM_RANKS][LANES];
  int ref_erd[NUM_CH][NUM_RANKS][LANES];
  int ref_egate[NUM_CH][NUM_RANKS][LANES];
  bit ref_e_known = 1;

  function automatic void drift_cleared();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          ref_d[c][r][l] = 0;
          ref_d_measured[c][r][l] = 0;
          ref_d_known[c][r][l] = 1;
          ref_cand_held[c][r][l] = 0;
          ref_wo[c][r][l] = 0;
          ref_wo_known[c][r][l] = 1;
          ref_erd[c][r][l] = 0;
          ref_egate[c][r][l] = 0;
        end
      end
    end
    ref_e_known = 1;
  endfunction

  // rounds that the testbench does not follow one by one
  function automatic void drift_unknown();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          ref_d_known[c][r][l] = 0;
          ref_wo_known[c][r][l] = 0;
        end
      end
    end
  endfunction

  function automatic int code_scale(int s);
    return int'(cfg.sp[s].code_scale);
  endfunction

  // write offset of set point s from the present drift state and the stored d0
  function automatic int write_offset_of(int s, int c, int r, int l, int d0);
    if (!ref_d_measured[c][r][l] || d0 == 0) return 0;
    return offset_of(code_scale(s), ref_d[c][r][l], d0);
  endfunction

  // codes at the phy ports of a rank of the active set point s, from its stored codes and the offsets;
  // a field whose offset the testbench does not know is taken from what is seen
  function automatic tb_codes_t tracked_view(int s, int c, int r, tb_codes_t stored, tb_codes_t seen);
    tb_codes_t want;
    want = port_view(stored);
    for (int l = 0; l < LANES; l++) begin
      if (ref_wo_known[c][r][l]) begin
        for (int b = 0; b < LANE_BITS; b++)
          want.wr_dq[l][b] = CODE_W'(sat_code(int'(stored.wr_dq[l][b]) + ref_wo[c][r][l]));
      end else begin
        want.wr_dq[l] = seen.wr_dq[l];
      end
      if (ref_e_known) begin
        want.rd_dqs[l] = CODE_W'(sat_code(int'(stored.rd_dqs[l])
                                          + offset_of(code_scale(s), ref_erd[c][r][l], int'($signed(stored.e0_rd[l])))));
        want.gate[l] = CODE_W'(sat_code(int'(stored.gate[l])
                                        + offset_of(code_scale(s), ref_egate[c][r][l], int'($signed(stored.e0_gate[l])))));
      end else begin
        want.rd_dqs[l] = seen.rd_dqs[l];
        want.gate[l] = seen.gate[l];
      end
    end
    return want;
  endfunction

  // a load computes every offset of the new set point again, with no threshold
  function automatic void loaded(int s, int c, int r, tb_codes_t stored);
    for (int l = 0; l < LANES; l++) begin
      ref_wo_known[c][r][l] = ref_d_known[c][r][l];
      ref_wo[c][r][l] = write_offset_of(s, c, r, l, int'(stored.d0[l]));
    end
  endfunction

  function automatic int model_errors();
    return int'(tb_trn_top.model_violations);
  endfunction

  // a code passes when it lies in [centre - width / 2, centre + width / 2)
  function automatic bit model_pass(int code, real centre, real width);
    return width > 0.0 && real'(code) >= centre - width / 2.0 && real'(code) < centre + width / 2.0;
  endfunction

  function automatic eye_t ref_eye(real centre, real width, tb_sweep_t s);
    int codes[$];
    bit pass[$];
    sweep_codes(s, codes);
    foreach (codes[i]) pass.push_back(model_pass(codes[i], centre, width));
    return eye_ref(pass, codes, (s.code_step == 0) ? 1 : int'(s.code_step));
  endfunction

  function automatic bit eye_ok(eye_t e, tb_sweep_t s);
    return e.found && e.width >= int'(s.min_width);
  endfunction

  // expected results of one step, kept beside the codes they came from
  typedef struct {
    tb_codes_t codes;
    real         truth_rd[LANES][LANE_BITS];
    real         truth_wr[LANES][LANE_BITS];
    real         truth_wl[LANES];
    real         truth_gate[LANES];
    real         truth_ca;
    real         truth_cs;
    int          width[LANES];
    int          vref[LANES];
    bit          d0_free[LANES];
    bit          e0_rd_free[LANES];
    bit          e0_gate_free[LANES];
    bit          lane_has_write[LANES];
    bit          lane_err[LANES];
    bit          edge_err[LANES];
    bit          wl_err[LANES];
    bit          gate_err[LANES];
    bit          rd_err[LANES][LANE_BITS];
    bit          wr_err[LANES][LANE_BITS];
  } expect_t;

  // read eye of one rank: vref group per lane
  function automatic void ref_rdeye(int s, int c, int r, tb_codes_t prev, ref expect_t e);
    tb_sweep_t sw;
    int vrefs[$];
    int best_v;
    int best_w;
    sw = cfg.sweep[STEP_RDEYE];
    sweep_vrefs(sw, vrefs);
    for (int l = 0; l < LANES; l++) begin
      int use_vrefs[$];
      eye_t eyes[LANE_BITS];
      int min_centre;
      bit any;
      use_vrefs = vrefs;
      if (use_vrefs.size() == 0) use_vrefs.push_back(int'(prev.rd_vref[l]));
      best_w = -1;
      foreach (use_vrefs[v]) begin
        int narrow;
        narrow = 1 << 30;
        for (int b = 0; b < LANE_BITS; b++) begin
          eye_t eb;
          eb = ref_eye(tb_trn_top.u_phy.rd_centre(s, c, r, l, b),
                       tb_trn_top.u_phy.rd_width(s, c, r, l, b, use_vrefs[v]), sw);
          if (!eye_ok(eb, sw)) narrow = 0;
          else if (eb.width < narrow) narrow = eb.width;
        end
        if (narrow > best_w) begin
          best_w = narrow;
          best_v = use_vrefs[v];
        end
      end
      e.width[l] = best_w;
      e.vref[l] = sw.vref_en ? best_v : 0;
      if (sw.vref_en) e.codes.rd_vref[l] = CODE_W'(best_v);
      min_centre = 1 << 30;
      any = 0;
      for (int b = 0; b < LANE_BITS; b++) begin
        eyes[b] = ref_eye(tb_trn_top.u_phy.rd_centre(s, c, r, l, b),
                          tb_trn_top.u_phy.rd_width(s, c, r, l, b, best_v), sw);
        e.truth_rd[l][b] = tb_trn_top.u_phy.rd_centre(s, c, r, l, b);
        e.rd_err[l][b] = !eye_ok(eyes[b], sw);
        if (!e.rd_err[l][b]) begin
          any = 1;
          if (eyes[b].centre < min_centre) min_centre = eyes[b].centre;
        end else begin
          e.lane_err[l] = 1;
        end
      end
      if (any) begin
        e.codes.rd_dqs[l] = CODE_W'(min_centre);
        e.codes.e0_rd[l] = 16'(ref_erd[c][r][l]);
        e.e0_rd_free[l] = !ref_e_known;
        for (int b = 0; b < LANE_BITS; b++) begin
          if (!e.rd_err[l][b]) e.codes.rd_dq[l][b] = CODE_W'(eyes[b].centre - min_centre);
        end
      end
    end
  endfunction

  // the fifo read-back of a bit passes only inside its read eye
  function automatic bit read_ok(int s, int c, int r, int l, int b, tb_codes_t codes);
    return model_pass(int'(codes.rd_dqs[l]) + int'(codes.rd_dq[l][b]), tb_trn_top.u_phy.rd_centre(s, c, r, l, b),
                      tb_trn_top.u_phy.rd_width(s, c, r, l, b, int'(codes.rd_vref[l])));
  endfunction

  // write eye of one rank: vref group per channel, both lanes
  function automatic void ref_wreye(int s, int c, int r, tb_codes_t prev, ref expect_t e);
    tb_sweep_t sw;
    int vrefs[$];
    int best_v;
    int best_w;
    sw = cfg.sweep[STEP_WREYE];
    sweep_vrefs(sw, vrefs);
    if (vrefs.size() == 0) vrefs.push_back(int'(tb_trn_top.u_phy.dev_vref_dq[c][r]));
    best_w = -1;
    foreach (vrefs[v]) begin
      int narrow;
      narrow = 1 << 30;
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          eye_t eb;
          eb = ref_eye(tb_trn_top.u_phy.wr_centre(s, c, r, l, b),
                       tb_trn_top.u_phy.wr_width(s, c, r, l, b, vrefs[v] & 8'h7f), sw);
          if (!eye_ok(eb, sw) || !read_ok(s, c, r, l, b, prev)) narrow = 0;
          else if (eb.width < narrow) narrow = eb.width;
        end
      end
      if (narrow > best_w) begin
        best_w = narrow;
        best_v = vrefs[v];
      end
    end
    if (sw.vref_en) e.codes.vref_dq = CODE_W'(best_v);
    for (int l = 0; l < LANES; l++) begin
      e.width[l] = best_w;
      e.vref[l] = sw.vref_en ? best_v : 0;
      for (int b = 0; b < LANE_BITS; b++) begin
        eye_t eb;
        eb = ref_eye(tb_trn_top.u_phy.wr_centre(s, c, r, l, b),
                     tb_trn_top.u_phy.wr_width(s, c, r, l, b, best_v & 8'h7f), sw);
        e.truth_wr[l][b] = tb_trn_top.u_phy.wr_centre(s, c, r, l, b);
        e.wr_err[l][b] = !eye_ok(eb, sw) || !read_ok(s, c, r, l, b, prev);
        if (e.wr_err[l][b]) e.lane_err[l] = 1;
        else e.codes.wr_dq[l][b] = CODE_W'(eb.centre);
      end

      // a write-eye result of a lane takes the present D as its reference
      for (int b = 0; b < LANE_BITS; b++) begin
        if (!e.wr_err[l][b]) begin
          e.codes.d0[l] = ref_d_measured[c][r][l] ? 16'(ref_d[c][r][l]) : '0;
          e.lane_has_write[l] = 1;
          e.d0_free[l] = !ref_d_known[c][r][l];
        end
      end
    end
  endfunction

  // command bus: ca with a vref sweep, then cs at the chosen vref
  function automatic void ref_cbt(int s, int c, int r, tb_codes_t prev, ref expect_t e);
    tb_sweep_t sw;
    int vrefs[$];
    int best_v;
    int best_w;
    eye_t eb;
    sw = cfg.sweep[STEP_CBT];
    sweep_vrefs(sw, vrefs);
    if (vrefs.size() == 0) vrefs.push_back(int'(tb_trn_top.u_phy.dev_vref_ca[c][r]));
    best_w = -1;
    foreach (vrefs[v]) begin
      eb = ref_eye(tb_trn_top.u_phy.ca_centre(s, c, r), tb_trn_top.u_phy.ca_width(s, c, r, vrefs[v] & 8'h7f), sw);
      if (!eye_ok(eb, sw)) eb.width = 0;
      if (eb.width > best_w) begin
        best_w = eb.width;
        best_v = vrefs[v];
      end
    end
    eb = ref_eye(tb_trn_top.u_phy.ca_centre(s, c, r), tb_trn_top.u_phy.ca_width(s, c, r, best_v & 8'h7f), sw);
    e.truth_ca = tb_trn_top.u_phy.ca_centre(s, c, r);
    if (eye_ok(eb, sw)) e.codes.ca = CODE_W'(eb.centre);
    else e.lane_err[0] = 1;
    if (sw.vref_en) e.codes.vref_ca = CODE_W'(best_v);
    e.width[0] = best_w;
    e.vref[0] = sw.vref_en ? best_v : 0;
    eb = ref_eye(tb_trn_top.u_phy.cs_centre(s, c, r), tb_trn_top.u_phy.cs_width(s, c, r, best_v & 8'h7f), sw);
    e.truth_cs = tb_trn_top.u_phy.cs_centre(s, c, r);
    if (eye_ok(eb, sw)) e.codes.cs = CODE_W'(eb.centre);
    else e.lane_err[0] = 1;
  endfunction

  // write leveling and gate: edge mode per lane
  function automatic void ref_edge(step_e step, int s, int c, int r, ref expect_t e);
    tb_sweep_t sw;
    int codes[$];
    bit level[$];
    sw = cfg.sweep[step];
    sweep_codes(sw, codes);
    for (int l = 0; l < LANES; l++) begin
      int edge_code;
      level.delete();
      foreach (codes[i]) begin
        level.push_back(step == STEP_WL ? tb_trn_top.u_phy.wl_level(s, c, r, l, codes[i])
                                        : tb_trn_top.u_phy.gate_level(s, c, r, l, codes[i]));
      end
      edge_code = edge_ref(level, codes, int'(sw.edge_zeros), int'($signed(sw.edge_offset)));
      if (step == STEP_WL) e.truth_wl[l] = real'(tb_trn_top.u_phy.wl_edge(s, c, r, l));
      else e.truth_gate[l] = real'(tb_trn_top.u_phy.gate_edge(s, c, r, l));
      if (edge_code < 0) begin
        e.edge_err[l] = 1;
        if (step == STEP_WL) e.wl_err[l] = 1;
        else e.gate_err[l] = 1;
      end else if (step == STEP_WL) begin
        e.codes.wr_dqs[l] = CODE_W'(edge_code);
      end else begin
        e.codes.gate[l] = CODE_W'(edge_code);
        e.codes.e0_gate[l] = 16'(ref_egate[c][r][l]);
        e.e0_gate_free[l] = !ref_e_known;
      end
    end
  endfunction

  // expected codes of a rank after a start, from its codes before it
  function automatic expect_t ref_start(int s, int c, int r, logic [NUM_STEPS-1:0] steps, tb_codes_t prev);
    expect_t e;
    e.codes = prev;
    e.truth_ca = 0.0;
    e.truth_cs = 0.0;
    for (int l = 0; l < LANES; l++) begin
      e.lane_err[l] = 0;
      e.edge_err[l] = 0;
      e.wl_err[l] = 0;
      e.gate_err[l] = 0;
      e.width[l] = 0;
      e.vref[l] = 0;
      e.d0_free[l] = 0;
      e.e0_rd_free[l] = 0;
      e.e0_gate_free[l] = 0;
      e.lane_has_write[l] = 0;
      e.truth_wl[l] = 0.0;
      e.truth_gate[l] = 0.0;
      for (int b = 0; b < LANE_BITS; b++) begin
        e.rd_err[l][b] = 0;
        e.wr_err[l][b] = 0;
        e.truth_rd[l][b] = 0.0;
        e.truth_wr[l][b] = 0.0;
      end
    end
    if (steps[STEP_CBT]) ref_cbt(s, c, r, prev, e);
    if (steps[STEP_WL]) ref_edge(STEP_WL, s, c, r, e);
    if (steps[STEP_GATE]) ref_edge(STEP_GATE, s, c, r, e);
    if (steps[STEP_RDEYE]) ref_rdeye(s, c, r, e.codes, e);
    if (steps[STEP_WREYE]) ref_wreye(s, c, r, e.codes, e);
    return e;
  endfunction

  // oscillator count of a lane over a run of osc_run cycles, with a few cycles of slack
  function automatic bit count_ok(int c, int r, int l, int s, int count);
    real tck;
    int lo;
    int hi;
    int d;
    d = cfg.byte_mode ? l : 0;
    tck = real'(fly_tb_pkg::PERIOD_PS[s]) / 1000.0;
    lo = tb_trn_top.u_phy.expected_count(c, r, d, real'(cfg.sp[s].osc_run - 2) * tck) - 1;
    hi = tb_trn_top.u_phy.expected_count(c, r, d, real'(cfg.sp[s].osc_run + 8) * tck) + 1;
    return count >= lo && count <= hi;
  endfunction

  // trained codes against the reference and against the truth's accuracy rule
  function automatic void check_rank(string what, int s, int c, int r, logic [NUM_STEPS-1:0] steps,
                                     tb_codes_t got, expect_t e);
    tb_codes_t want;
    string where;
    where = $sformatf("%s sp%0d ch%0d rank %0d", what, s, c, r);
    want = e.codes;
    checks++;

    // accuracy against the model's eyes and edges
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < LANE_BITS; b++) begin
        if (steps[STEP_RDEYE] && !e.rd_err[l][b] && cfg.sweep[STEP_RDEYE].code_step <= 1) begin
          int pos;
          pos = int'(got.rd_dqs[l]) + int'(got.rd_dq[l][b]);
          if (abs_int(pos - int'($floor(e.truth_rd[l][b]))) > 1)
            fail($sformatf("%s: read position of lane %0d bit %0d is %0d, eye centre %0.1f", where, l, b, pos,
                           e.truth_rd[l][b]));
        end
        if (steps[STEP_WREYE] && !e.wr_err[l][b] && cfg.sweep[STEP_WREYE].code_step <= 1) begin
          if (abs_int(int'(got.wr_dq[l][b]) - int'($floor(e.truth_wr[l][b]))) > 1)
            fail($sformatf("%s: write code of lane %0d bit %0d is %0d, eye centre %0.1f", where, l, b,
                           got.wr_dq[l][b], e.truth_wr[l][b]));
        end
      end
      if (steps[STEP_WL] && !e.wl_err[l]) begin
        int period;
        int off;
        period = tb_trn_top.u_phy.wl_period(s, c, r, l);
        off = (int'(got.wr_dqs[l]) - int'($signed(cfg.sweep[STEP_WL].edge_offset)) - int'(e.truth_wl[l])) % period;
        if (off < 0) off += period;
        if (off > 1 && off < period - 1 && got.wr_dqs[l] != 0 && got.wr_dqs[l] != CODE_MAX)
          fail($sformatf("%s: write DQS code of lane %0d is %0d, not within one code of an edge at %0d + n x %0d plus %0d",
                         where, l, got.wr_dqs[l], int'(e.truth_wl[l]), period, $signed(cfg.sweep[STEP_WL].edge_offset)));
      end
      if (steps[STEP_GATE] && !e.gate_err[l]) begin
        if (abs_int(int'(got.gate[l]) - sat_code(int'($signed(cfg.sweep[STEP_GATE].edge_offset)) + int'(e.truth_gate[l]))) > 1)
          fail($sformatf("%s: gate code of lane %0d is %0d, edge %0d plus %0d", where, l, got.gate[l],
                         int'(e.truth_gate[l]), $signed(cfg.sweep[STEP_GATE].edge_offset)));
      end
    end
    if (steps[STEP_CBT] && !e.lane_err[0] && cfg.sweep[STEP_CBT].code_step <= 1) begin
      if (abs_int(int'(got.ca) - int'($floor(e.truth_ca))) > 1)
        fail($sformatf("%s: ca code %0d, eye centre %0.1f", where, got.ca, e.truth_ca));
      if (abs_int(int'(got.cs) - int'($floor(e.truth_cs))) > 1)
        fail($sformatf("%s: cs code %0d, eye centre %0.1f", where, got.cs, e.truth_cs));
    end

    // references the testbench cannot know, then every field against the reference
    for (int l = 0; l < LANES; l++) begin
      if (e.d0_free[l]) want.d0[l] = got.d0[l];
      if (e.e0_rd_free[l]) want.e0_rd[l] = got.e0_rd[l];
      if (e.e0_gate_free[l]) want.e0_gate[l] = got.e0_gate[l];
    end
    if (got !== want) begin
      fail($sformatf("%s: codes differ from the reference eye finder", where));
      show_codes("seen", got);
      show_codes("expected", want);
    end
  endfunction
