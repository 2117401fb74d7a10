// point lists

function automatic setup_t eye_setup(input field_e field, input field_e vref_field, input int step,
                                     input int min_width);
  setup_t s;
  s.mode        = MODE_EYE;
  s.field       = field;
  s.vref_field  = vref_field;
  s.sp          = $urandom_range(0, 2);
  s.rank        = $urandom_range(0, 1);
  s.chs         = 2'b11;
  s.step        = step;
  s.min_width   = min_width;
  s.edge_zeros  = 0;
  s.edge_offset = 0;
  s.recenter    = 1'b0;
  s.final_sweep = 1'b0;
  foreach (s.rd_dq[c, i]) s.rd_dq[c][i] = $urandom_range(0, CODE_MAX);
  return s;
endfunction

function automatic setup_t edge_setup(input field_e field, input int zeros, input int offset);
  setup_t s;
  s             = eye_setup(field, F_NONE, 1, 0);
  s.mode        = MODE_EDGE;
  s.edge_zeros  = zeros;
  s.edge_offset = offset;
  return s;
endfunction

// a re-centring sweep, with small trained deskew codes
function automatic setup_t recenter_setup(input int step, input int min_width,
                                          input bit final_sweep);
  setup_t s;
  s             = eye_setup(F_RD_DQ, F_NONE, step, min_width);
  s.recenter    = 1'b1;
  s.final_sweep = final_sweep;
  foreach (s.rd_dq[c, i]) s.rd_dq[c][i] = $urandom_range(0, 12);
  return s;
endfunction

// one code sweep appended, every bit failing
function automatic void add_sweep(ref point_t pts[$], input int first_code, input int step,
                                  input int count, input int vref, input bit final_sweep);
  int stride;
  stride = (step == 0) ? 1 : step;
  for (int k = 0; k < count; k++) begin
    point_t p;
    p.code       = first_code + k * stride;
    p.vref       = vref;
    p.sweep_last = (k == count - 1);
    p.last       = final_sweep && (k == count - 1);
    p.pass       = '0;
    pts.push_back(p);
  end
endfunction

// points from..to of bit i of channel c pass
function automatic void pass_range(ref point_t pts[$], input int c, input int i, input int from,
                                   input int to);
  for (int j = from; j <= to; j++) pts[j].pass[c][i] = 1'b1;
endfunction

function automatic void pass_lane(ref point_t pts[$], input int c, input int l, input int from,
                                  input int to);
  for (int b = 0; b < LANE_BITS; b++) pass_range(pts, c, l * LANE_BITS + b, from, to);
endfunction

// every bit its own single run
task automatic test_single_run();
  point_t pts[$];
  add_sweep(pts, 10, 1, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, i % 7 + c, 20 + i % 11 + c);
  end
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 4), pts);
endtask

// equal runs keep the first, a longer later run replaces it
task automatic test_equal_runs();
  point_t pts[$];
  add_sweep(pts, 0, 1, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) begin
      pass_range(pts, c, i, 2, 8);
      if (i % 3 == 0) pass_range(pts, c, i, 12, 18);
      if (i % 3 == 1) pass_range(pts, c, i, 12, 19);
      if (i % 3 == 2) pass_range(pts, c, i, 12, 17);
      if (i % 2 == 0) pass_range(pts, c, i, 22, 28);
    end
  end
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 1), pts);
  pts.delete();
  add_sweep(pts, 100, 2, 30, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) begin
    pass_range(pts, 0, i, 0, 4);
    pass_range(pts, 0, i, 6, 10);
    pass_range(pts, 1, i, 3, 3);
    pass_range(pts, 1, i, 5, 5);
  end
  run_step(eye_setup(F_RD_DQ, F_NONE, 2, 0), pts);
endtask

// runs that reach either end of the sweep
task automatic test_sweep_end();
  point_t pts[$];
  add_sweep(pts, 200, 1, 56, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) begin
      if (i % 2 == 0) pass_range(pts, c, i, 0, 9 + i);
      pass_range(pts, c, i, 40 - i, 55);
    end
  end
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 2), pts);
  pts.delete();
  add_sweep(pts, 0, 1, 256, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) pass_lane(pts, c, 0, 0, 255);
  for (int c = 0; c < NUM_CH; c++) pass_lane(pts, c, 1, 1, 255);
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 255), pts);
endtask

// narrow runs are errors and keep their codes
task automatic test_min_width();
  point_t pts[$];
  add_sweep(pts, 50, 1, 30, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, 5, 14);
  end
  pts[9].pass[0][3]  = 1'b0;
  pts[12].pass[1][9] = 1'b0;
  for (int j = 5; j <= 14; j++) pts[j].pass[1][17] = 1'b0;
  pass_range(pts, 1, 17, 20, 28);
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 9), pts);
  run_step(eye_setup(F_WR_DQ, F_NONE, 1, 10), pts);
  run_step(eye_setup(F_RD_DQ, F_NONE, 1, 10), pts);
endtask

// bits and lanes that never pass
task automatic test_never();
  point_t pts[$];
  add_sweep(pts, 0, 4, 20, 0, 1'b1);
  pass_lane(pts, 0, 0, 3, 12);
  pass_lane(pts, 1, 1, 4, 11);
  pass_range(pts, 1, 0, 2, 6);
  run_step(eye_setup(F_WR_DQ, F_NONE, 4, 0), pts);
  pts.delete();
  add_sweep(pts, 0, 1, 8, 0, 1'b1);
  run_step(eye_setup(F_CA, F_NONE, 1, 0), pts);
endtask

// command bus fields, one tracker per channel
task automatic test_ca();
  point_t pts[$];
  add_sweep(pts, 30, 1, 40, 0, 1'b1);
  pass_range(pts, 0, 0, 5, 25);
  pass_range(pts, 1, 0, 10, 12);
  for (int i = 1; i < CH_BITS; i++) pass_range(pts, 0, i, 0, 39);
  run_step(eye_setup(F_CA, F_NONE, 1, 4), pts);
  run_step(eye_setup(F_CS, F_NONE, 1, 3), pts);
endtask

// cbt: ca and vref_ca kept until the cs sweep, and dropped by an abort or a start that does not add them
task automatic test_keep();
  point_t ca_pts[$];
  point_t cs_pts[$];
  setup_t ca;
  setup_t cs;
  setup_t other;
  point_t bad_pts[$];
  int     dones;
  for (int v = 0; v < 3; v++) begin
    int base;
    base = ca_pts.size();
    add_sweep(ca_pts, 30, 1, 40, 20 + 9 * v, v == 2);
    pass_range(ca_pts, 0, 0, base + 5 + v, base + 25 - v);
    pass_range(ca_pts, 1, 0, base + 10 - 3 * v, base + 12 + v);
  end
  add_sweep(cs_pts, 30, 1, 40, 0, 1'b1);
  pass_range(cs_pts, 0, 0, 8, 30);
  pass_range(cs_pts, 1, 0, 2, 17);
  ca          = eye_setup(F_CA, F_VREF_CA, 1, 3);
  ca.keep     = 1'b1;
  cs          = eye_setup(F_CS, F_NONE, 1, 3);
  cs.sp       = ca.sp;
  cs.rank     = ca.rank;
  cs.add_kept = 1'b1;

  // whole step, with one channel and with both
  run_step(ca, ca_pts);
  if (got.size() != 0) fail($sformatf("%0d writes from the ca sweep", got.size()));
  run_step(cs, cs_pts);
  ca.chs = 2'b10;
  cs.chs = 2'b10;
  run_step(ca, ca_pts);
  run_step(cs, cs_pts);
  ca.chs = 2'b11;
  cs.chs = 2'b11;

  // cs sweep cut in mid-sweep, which drops the kept results, and while it writes, which writes them all
  for (int round = 0; round < 2; round++) begin
    run_step(ca, ca_pts);
    dones = done_count;
    got.delete();
    if (round == 0) begin
      drive_points(cs, cs_pts, 20);
    end else begin
      drive_points(cs, cs_pts, -1);
      while (got.size() < 2) @(posedge clk);
    end
    u_eye_if.abort <= 1'b1;
    @(posedge clk);
    u_eye_if.abort <= 1'b0;
    if (round == 0) begin
      kept.delete();
      kept_err_lane = '0;
      got.delete();
      repeat (100) @(posedge clk);
      if (got.size() != 0) fail($sformatf("%0d writes after abort", got.size()));
      if (done_count != dones) fail("done after abort");
      run_step(cs, cs_pts);
    end else begin
      wait_done();
      if (done_count != dones + 1) fail($sformatf("%0d done pulses", done_count - dones));
      check_step(cs, cs_pts);
    end
  end

  // a start between the two sweeps that does not add the kept results drops them
  run_step(ca, ca_pts);
  other = eye_setup(F_WR_DQ, F_NONE, 1, 3);
  run_step(other, cs_pts);
  run_step(cs, cs_pts);

  // a ca bit with no eye is reported with the cs sweep, and not at all when the cs sweep is cut
  bad_pts = ca_pts;
  foreach (bad_pts[j]) bad_pts[j].pass[1][0] = 1'b0;
  run_step(ca, bad_pts);
  run_step(cs, cs_pts);
  run_step(ca, ca_pts);
  run_step(cs, cs_pts);
  run_step(ca, bad_pts);
  dones = done_count;
  drive_points(cs, cs_pts, 20);
  u_eye_if.abort <= 1'b1;
  @(posedge clk);
  u_eye_if.abort <= 1'b0;
  kept.delete();
  kept_err_lane = '0;
  repeat (20) @(posedge clk);
  if (done_count != dones) fail("done after abort");
  if (u_stat_if.eye_err_lane !== last_err_lane || u_stat_if.eye_width !== last_width
      || u_stat_if.eye_vref !== last_vref) begin
    fail("status changed by a step cut in its cs sweep");
  end
  run_step(cs, cs_pts);
endtask

// cbt with a ca bit that has no eye, cut once the cs sweep writes, and cut as the ca sweep finishes
task automatic keep_points(output point_t ca_pts[$], output point_t cs_pts[$], output setup_t ca,
                           output setup_t cs);
  for (int v = 0; v < 3; v++) begin
    int base;
    base = ca_pts.size();
    add_sweep(ca_pts, 30, 1, 40, 20 + 9 * v, v == 2);
    pass_range(ca_pts, 0, 0, base + 5 + v, base + 25 - v);
  end
  add_sweep(cs_pts, 30, 1, 40, 0, 1'b1);
  pass_range(cs_pts, 0, 0, 8, 30);
  pass_range(cs_pts, 1, 0, 2, 17);
  ca          = eye_setup(F_CA, F_VREF_CA, 1, 3);
  ca.keep     = 1'b1;
  cs          = eye_setup(F_CS, F_NONE, 1, 3);
  cs.sp       = ca.sp;
  cs.rank     = ca.rank;
  cs.add_kept = 1'b1;
endtask

// the writes have begun, so the step writes all and reports the ca sweep's failed lane with its own
task automatic test_keep_write_cut();
  point_t ca_pts[$];
  point_t cs_pts[$];
  setup_t ca;
  setup_t cs;
  int     dones;
  keep_points(ca_pts, cs_pts, ca, cs);
  run_step(ca, ca_pts);
  dones = done_count;
  got.delete();
  drive_points(cs, cs_pts, -1);
  while (got.size() < 2) @(posedge clk);
  u_eye_if.abort <= 1'b1;
  @(posedge clk);
  u_eye_if.abort <= 1'b0;
  wait_done();
  @(posedge clk);
  if (done_count != dones + 1) fail($sformatf("%0d done pulses", done_count - dones));
  if (done_err_lane[1][0] !== 1'b1) fail("ca lane error of channel 1 not reported");
  check_step(cs, cs_pts);
endtask

// An abort in the ca sweep's last two cycles, when nothing of it has gone to the store, must drop
// what it keeps, so the cs sweep that follows writes and reports only its own results.
task automatic test_keep_abort_finish();
  point_t ca_pts[$];
  point_t cs_pts[$];
  setup_t ca;
  setup_t cs;
  int     dones;
  keep_points(ca_pts, cs_pts, ca, cs);
  for (int at = 3; at <= 4; at++) begin
    run_step(ca, ca_pts);
    run_step(cs, cs_pts);
    got.delete();
    dones = done_count;
    drive_points(ca, ca_pts, -1);
    @(negedge clk);
    while (u_dut.state != 3'(at)) @(negedge clk);
    u_eye_if.abort = 1'b1;
    @(negedge clk);
    u_eye_if.abort = 1'b0;
    repeat (4) @(posedge clk);
    if (done_count != dones + 1) fail($sformatf("%0d done pulses", done_count - dones));
    check_step(ca, ca_pts);
    kept.delete();
    kept_err_lane = '0;
    run_step(cs, cs_pts);
  end
endtask

// edge after enough zeros
task automatic test_edge();
  point_t pts[$];
  add_sweep(pts, 0, 1, 64, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    pass_range(pts, c, 0, 0, 7);
    pass_range(pts, c, 0, 16 + c, 31);
    pass_range(pts, c, 0, 48, 63);
    pass_range(pts, c, 9, 20 + 3 * c, 40);
  end
  run_step(edge_setup(F_WR_DQS, 4, 0), pts);
  run_step(edge_setup(F_GATE, 8, -3), pts);
  run_step(edge_setup(F_GATE, 0, 5), pts);
endtask

// a rise before enough zeros does not count
task automatic test_edge_early();
  point_t pts[$];
  add_sweep(pts, 10, 2, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    pass_range(pts, c, 0, 3, 4);
    pass_range(pts, c, 0, 7, 8);
    pass_range(pts, c, 0, 15, 20);
    pass_range(pts, c, 9, 5, 5);
    pass_range(pts, c, 9, 9, 39);
  end
  run_step(edge_setup(F_WR_DQS, 3, 0), pts);
  run_step(edge_setup(F_WR_DQS, 5, 1), pts);
endtask

// no qualifying edge in a lane
task automatic test_no_edge();
  point_t pts[$];
  add_sweep(pts, 0, 1, 32, 0, 1'b1);
  pass_range(pts, 0, 0, 0, 31);
  pass_range(pts, 0, 9, 10, 31);
  pass_range(pts, 1, 9, 2, 4);
  run_step(edge_setup(F_GATE, 6, 0), pts);
endtask

// offsets held to the code range both ways
task automatic test_edge_sat();
  point_t pts[$];
  add_sweep(pts, 180, 1, 76, 0, 1'b1);
  pass_range(pts, 0, 0, 60, 75);
  pass_range(pts, 0, 9, 10, 75);
  pass_range(pts, 1, 0, 72, 75);
  pass_range(pts, 1, 9, 40, 75);
  run_step(edge_setup(F_WR_DQS, 2, 127), pts);
  pts.delete();
  add_sweep(pts, 0, 1, 76, 0, 1'b1);
  pass_range(pts, 0, 0, 60, 75);
  pass_range(pts, 0, 9, 10, 75);
  pass_range(pts, 1, 0, 3, 75);
  pass_range(pts, 1, 9, 40, 75);
  run_step(edge_setup(F_GATE, 2, -128), pts);
  run_step(edge_setup(F_GATE, 2, -40), pts);
endtask

// vref sweeps with ties, in lane and channel groups
task automatic test_vref();
  point_t pts[$];
  int widths[4][NUM_CH][LANES];
  widths = '{'{'{10, 10}, '{5, 8}}, '{'{12, 10}, '{5, 9}}, '{'{12, 11}, '{4, 9}}, '{'{11, 10}, '{6, 3}}};
  for (int v = 0; v < 4; v++) begin
    int base;
    base = pts.size();
    add_sweep(pts, 20, 1, 30, 40 + 7 * v, v == 3);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < LANE_BITS; b++) begin
          int wide;
          wide = widths[v][c][l] + ((b == 4) ? 0 : 3 + b % 3);
          pass_range(pts, c, l * LANE_BITS + b, base + b % 4, base + b % 4 + wide - 1);
        end
      end
    end
  end
  run_step(eye_setup(F_RD_DQ, F_RD_VREF, 1, 0), pts);
  run_step(eye_setup(F_WR_DQ, F_VREF_DQ, 1, 0), pts);
  run_step(eye_setup(F_CA, F_VREF_CA, 1, 0), pts);
  run_step(eye_setup(F_RD_DQ, F_RD_VREF, 1, 11), pts);
  for (int v = 0; v < 4; v++) begin
    for (int j = 0; j < 30; j++) pts[v*30+j].pass[1][13] = 1'b0;
  end
  run_step(eye_setup(F_RD_DQ, F_RD_VREF, 1, 0), pts);
  run_step(eye_setup(F_WR_DQ, F_VREF_DQ, 1, 0), pts);
endtask

// code steps above one, and a step of zero taken as one
task automatic test_step();
  point_t pts[$];
  add_sweep(pts, 3, 3, 60, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, 10 + i % 5, 30 + i % 9);
  end
  run_step(eye_setup(F_WR_DQ, F_NONE, 3, 60), pts);
  run_step(eye_setup(F_WR_DQ, F_NONE, 3, 61), pts);
  pts.delete();
  add_sweep(pts, 0, 17, 15, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, i % 3, 10 + i % 5);
  end
  run_step(eye_setup(F_RD_DQ, F_NONE, 17, 0), pts);
  pts.delete();
  add_sweep(pts, 40, 0, 30, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) pass_range(pts, 0, i, 5, 12 + i % 4);
  pass_range(pts, 1, 0, 5, 9);
  run_step(eye_setup(F_WR_DQ, F_NONE, 0, 5), pts);
  run_step(eye_setup(F_CS, F_NONE, 0, 5), pts);
endtask

// read dqs and deskew with a failing bit and a failing lane
task automatic test_split();
  point_t pts[$];
  add_sweep(pts, 60, 1, 50, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) begin
    pass_range(pts, 0, i, 5 + (i * 7) % 11, 25 + (i * 5) % 13);
    pass_range(pts, 1, i, 8 + i % 4, 30 - i % 6);
  end
  for (int j = 0; j < 50; j++) pts[j].pass[0][5] = 1'b0;
  for (int j = 0; j < 50; j++) pts[j].pass[1][LANE_BITS+:LANE_BITS] = '0;
  run_step(eye_setup(F_RD_DQ, F_NONE, 1, 4), pts);
  pts[20].pass[0][LANE_BITS+:LANE_BITS] = '0;
  run_step(eye_setup(F_RD_DQ, F_NONE, 1, 12), pts);
endtask

// abort while points arrive or before the results go out, with no write after it, and while they are
// written, which lets them all go out
task automatic test_abort();
  point_t pts[$];
  setup_t s;
  int     dones;
  add_sweep(pts, 0, 1, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, 3, 30);
  end
  s = eye_setup(F_RD_DQ, F_NONE, 1, 0);

  for (int round = 0; round < 4; round++) begin
    dones = done_count;
    got.delete();
    ready_pct = 30;
    if (round == 0) begin
      drive_points(s, pts, 20);
    end else begin
      drive_points(s, pts, -1);
      while (got.size() < 4 * (round - 1)) @(posedge clk);
    end
    u_eye_if.abort <= 1'b1;
    @(posedge clk);
    u_eye_if.abort <= 1'b0;
    if (round < 2) begin
      got.delete();
      @(posedge clk);
      if (u_eye_if.busy) fail("busy after abort");
      repeat (100) @(posedge clk);
      if (got.size() != 0) fail($sformatf("%0d writes after abort", got.size()));
      if (done_count != dones) fail("done after abort");
    end else begin
      wait_done();
      if (done_count != dones + 1) fail($sformatf("%0d done pulses", done_count - dones));
      check_step(s, pts);
    end
    ready_pct = 70;
    run_step(s, pts);
  end
endtask

// reset in mid-step, then a start in the first cycle after it
task automatic test_reset();
  point_t pts[$];
  setup_t s;
  add_sweep(pts, 0, 1, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) pass_range(pts, c, i, 3 + i % 4, 30);
  end
  s = eye_setup(F_WR_DQ, F_NONE, 1, 0);

  for (int round = 0; round < 2; round++) begin
    got.delete();
    ready_pct = 20;
    if (round == 0) begin
      drive_points(s, pts, 25);
    end else begin
      drive_points(s, pts, -1);
      while (got.size() < 5) @(posedge clk);
    end
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    if (u_eye_if.busy !== 1'b0 || u_eye_if.done !== 1'b0 || u_code_if.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    if (u_stat_if.eye_err !== '0 || u_stat_if.eye_width !== '0 || u_eye_if.vref_best !== '0) begin
      fail("status kept through reset");
    end
    rst_n <= 1'b1;
    foreach (held_width[c, l]) begin
      held_width[c][l] = 0;
      held_vref[c][l]  = 0;
    end
    last_err_lane  = '0;
    last_width     = '0;
    last_vref      = '0;
    last_vref_best = '0;
    last_result    = '0;
    last_result_ok = '0;
    ready_pct = 70;
    got.delete();
    begin
      int dones;
      dones = done_count;
      apply_setup(s);
      u_eye_if.start <= 1'b1;
      @(posedge clk);
      u_eye_if.start <= 1'b0;
      foreach (pts[j]) begin
        repeat (2) @(posedge clk);
        u_eye_if.pt_valid      <= 1'b1;
        u_eye_if.pt_code       <= pts[j].code[CODE_W-1:0];
        u_eye_if.pt_vref       <= pts[j].vref[CODE_W-1:0];
        u_eye_if.pt_sweep_last <= pts[j].sweep_last;
        u_eye_if.pt_last       <= pts[j].last;
        pass_drive <= pts[j].pass;
        @(posedge clk);
        idle_inputs();
      end
      wait_done();
      if (done_count != dones + 1) fail("no single done after reset");
      check_step(s, pts);
    end
  end
endtask

// re-centring: runs cut at either end, narrow counted runs, moves below code 0
task automatic test_recenter_cut();
  point_t pts[$];
  setup_t s;
  add_sweep(pts, 40, 1, 40, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) begin
      case (i % 6)
        // cut at the low end, with a shorter counted run inside
        0: begin
          pass_range(pts, c, i, 0, 20);
          pass_range(pts, c, i, 24, 30);
        end
        // cut at the high end, with a shorter counted run inside
        1: begin
          pass_range(pts, c, i, 3, 9);
          pass_range(pts, c, i, 14, 39);
        end
        // only cut runs: an eye error
        2: begin
          pass_range(pts, c, i, 0, 6);
          pass_range(pts, c, i, 30, 39);
        end
        // passes everywhere: an eye error
        3: pass_range(pts, c, i, 0, 39);
        default: pass_range(pts, c, i, 5 + i % 4, 25 + c);
      endcase
    end
  end
  s = recenter_setup(1, 4, 1'b1);
  run_step(s, pts);
  s = recenter_setup(1, 8, 1'b1);
  run_step(s, pts);

  // deskew larger than the centre gives a position below 0
  s = recenter_setup(1, 2, 1'b1);
  foreach (s.rd_dq[c, i]) s.rd_dq[c][i] = 200 + i;
  run_step(s, pts);

  // a lane without a counted bit writes nothing
  for (int j = 0; j < 40; j++) pts[j].pass[1][LANE_BITS+:LANE_BITS] = '1;
  s = recenter_setup(2, 0, 1'b1);
  run_step(s, pts);
endtask

// a first re-centring sweep that passes at an end asks for a wider one and shows nothing
task automatic test_recenter_widen();
  point_t pts[$];
  setup_t s;

  // a pass at the low end only, then the same codes as the final sweep
  add_sweep(pts, 30, 1, 30, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) pass_range(pts, 0, i, 5, 15);
  pass_range(pts, 1, 4, 0, 8);
  s = recenter_setup(1, 3, 1'b0);
  run_step(s, pts);
  s.final_sweep = 1'b1;
  run_step(s, pts);

  // a pass at the high end only, with an eye in the other channel
  pts.delete();
  add_sweep(pts, 0, 3, 30, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) pass_range(pts, 1, i, 4, 12 + i % 3);
  pass_range(pts, 0, 11, 20, 29);
  s = recenter_setup(3, 6, 1'b0);
  run_step(s, pts);

  // both ends
  pts.delete();
  add_sweep(pts, 100, 1, 50, 0, 1'b1);
  pass_range(pts, 0, 0, 0, 3);
  pass_range(pts, 1, 17, 40, 49);
  run_step(recenter_setup(1, 3, 1'b0), pts);

  // ends already at the code range: cut, not repeated
  pts.delete();
  add_sweep(pts, 0, 1, 256, 0, 1'b1);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) begin
      pass_range(pts, c, i, 0, 10);
      pass_range(pts, c, i, 100 + i, 140 + c);
      pass_range(pts, c, i, 250, 255);
    end
  end
  run_step(recenter_setup(1, 8, 1'b0), pts);

  // a channel outside the pass does not widen it
  pts.delete();
  add_sweep(pts, 60, 1, 30, 0, 1'b1);
  for (int i = 0; i < CH_BITS; i++) pass_range(pts, 0, i, 6, 20);
  s = recenter_setup(1, 3, 1'b0);
  s.chs = 2'b01;
  run_step(s, pts);
endtask

// random set-ups and eyes
function automatic void random_bits(ref point_t pts[$], input setup_t s, input int from,
                                    input int count);
  for (int c = 0; c < NUM_CH; c++) begin
    for (int i = 0; i < CH_BITS; i++) begin
      int kind;
      kind = $urandom_range(0, 9);
      if (s.mode == MODE_EDGE) begin
        int period;
        int phase;
        int high;
        period = $urandom_range(2, 24);
        phase  = $urandom_range(0, period - 1);
        high   = $urandom_range(1, period - 1);
        for (int j = 0; j < count; j++) begin
          pts[from+j].pass[c][i] = ((j + phase) % period) < high;
        end
        if (kind == 0) for (int j = 0; j < count; j++) pts[from+j].pass[c][i] = 1'b0;
        if (kind == 1) for (int j = 0; j < count; j++) pts[from+j].pass[c][i] = 1'b1;
      end else if (kind < 6) begin
        int lo;
        int hi;
        lo = $urandom_range(0, count - 1);
        hi = $urandom_range(lo, count - 1);
        pass_range(pts, c, i, from + lo, from + hi);
        if (kind == 5) begin
          for (int j = 0; j < count; j++) begin
            if ($urandom_range(0, 9) == 0) pts[from+j].pass[c][i] = ~pts[from+j].pass[c][i];
          end
        end
      end else if (kind < 8) begin
        for (int j = 0; j < count; j++) pts[from+j].pass[c][i] = $urandom_range(0, 2) != 0;
      end else if (kind == 8) begin
        pass_range(pts, c, i, from, from + count - 1);
      end
    end
  end
endfunction

task automatic test_random(input int steps);
  for (int n = 0; n < steps; n++) begin
    setup_t s;
    point_t pts[$];
    int     stride;
    int     count;
    int     first;
    int     vrefs;
    int     vref;
    s.sp          = $urandom_range(0, 2);
    s.rank        = $urandom_range(0, 1);
    s.chs         = NUM_CH'($urandom_range(1, 3));
    s.edge_zeros  = 0;
    s.edge_offset = 0;
    s.min_width   = 0;
    s.vref_field  = F_NONE;
    s.recenter    = 1'b0;
    s.final_sweep = 1'b0;
    foreach (s.rd_dq[c, i]) s.rd_dq[c][i] = $urandom_range(0, 40);
    if ($urandom_range(0, 4) == 0) begin
      s.mode        = MODE_EYE;
      s.field       = F_RD_DQ;
      s.recenter    = 1'b1;
      s.final_sweep = $urandom_range(0, 1);
    end else if ($urandom_range(0, 3) == 0) begin
      s.mode        = MODE_EDGE;
      s.field       = ($urandom_range(0, 1) != 0) ? F_WR_DQS : F_GATE;
      s.edge_zeros  = $urandom_range(0, 6);
      s.edge_offset = $urandom_range(0, 255) - 128;
    end else begin
      s.mode = MODE_EYE;
      case ($urandom_range(0, 3))
        0: begin
          s.field = F_RD_DQ;
          if ($urandom_range(0, 1) != 0) s.vref_field = F_RD_VREF;
        end
        1: begin
          s.field = F_WR_DQ;
          if ($urandom_range(0, 1) != 0) s.vref_field = F_VREF_DQ;
        end
        2: begin
          s.field = F_CA;
          if ($urandom_range(0, 1) != 0) s.vref_field = F_VREF_CA;
        end
        default: s.field = F_CS;
      endcase
    end
    s.step = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 6) : 1;
    stride = (s.step == 0) ? 1 : s.step;
    count  = $urandom_range(1, 48);
    if ((count - 1) * stride > CODE_MAX) count = CODE_MAX / stride + 1;
    first  = $urandom_range(0, CODE_MAX - (count - 1) * stride);
    if (s.mode == MODE_EYE) s.min_width = $urandom_range(0, 12) * stride / 2;
    vrefs = (s.vref_field != F_NONE) ? $urandom_range(1, 4) : 1;
    vref  = $urandom_range(0, 100);
    for (int v = 0; v < vrefs; v++) begin
      int from;
      from = pts.size();
      add_sweep(pts, first, s.step, count, vref, v == vrefs - 1);
      random_bits(pts, s, from, count);
      vref += $urandom_range(1, 30);
    end
    ready_pct = $urandom_range(20, 100);
    gap_max   = $urandom_range(1, 5);
    run_step(s, pts);
  end
endtask

task automatic run_test(input string name);
  case (name)
    "trn_eye_single_run": test_single_run();
    "trn_eye_equal_runs": test_equal_runs();
    "trn_eye_sweep_end":  test_sweep_end();
    "trn_eye_min_width":  test_min_width();
    "trn_eye_never":      test_never();
    "trn_eye_ca":         test_ca();
    "trn_eye_keep":       test_keep();
    "trn_eye_keep_write_cut":    test_keep_write_cut();
    "trn_eye_keep_abort_finish": test_keep_abort_finish();
    "trn_eye_edge":       test_edge();
    "trn_eye_edge_early": test_edge_early();
    "trn_eye_no_edge":    test_no_edge();
    "trn_eye_edge_sat":   test_edge_sat();
    "trn_eye_vref":       test_vref();
    "trn_eye_step":       test_step();
    "trn_eye_split":      test_split();
    "trn_eye_abort":      test_abort();
    "trn_eye_reset":      test_reset();
    "trn_eye_recenter_cut":   test_recenter_cut();
    "trn_eye_recenter_widen": test_recenter_widen();
    "trn_eye_random":     test_random(60);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
