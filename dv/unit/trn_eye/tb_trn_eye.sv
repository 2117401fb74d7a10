module tb_trn_eye;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int DONE_LIMIT = 2000;

  typedef logic [NUM_CH-1:0][CH_BITS-1:0] pass_t;

  typedef struct {
    eye_mode_e       mode;
    field_e          field;
    field_e          vref_field;
    int              sp;
    int              rank;
    bit [NUM_CH-1:0] chs;
    int              step;
    int              min_width;
    int              edge_zeros;
    int              edge_offset;
    bit              recenter;
    bit              final_sweep;
    bit              keep;
    bit              add_kept;
    int              rd_dq[NUM_CH][CH_BITS];
  } setup_t;

  typedef struct {
    int    code;
    int    vref;
    bit    sweep_last;
    bit    last;
    pass_t pass;
  } point_t;

  typedef struct {
    int     ch;
    field_e field;
    int     index;
    int     value;
  } write_t;

  typedef struct {
    write_t                     writes[$];
    bit                         widen_lo;
    bit                         widen_hi;
    bit [NUM_CH-1:0][LANES-1:0] err_lane;
    bit                         err_eye;
    bit                         err_edge;
    int                         width[NUM_CH][LANES];
    int                         vref[NUM_CH][LANES];
    bit [NUM_CH-1:0]            result_ok;
    int                         result[NUM_CH];
  } result_t;

  logic  clk;
  logic  rst_n;
  int    errors;
  int    steps_checked;
  string test_name;
  int    ready_pct;
  int    gap_max;

  fly_trn_eye_if u_eye_if ();
  fly_trn_res_if u_res_if[NUM_CH] ();
  fly_trn_code_if u_code_if ();
  fly_trn_stat_if u_stat_if ();

  pass_t pass_drive;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_res
    assign u_res_if[c].res_pass = pass_drive[c];
  end

  fly_trn_eye u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .eye  (u_eye_if.eye),
    .res  (u_res_if),
    .code (u_code_if.writer),
    .stat (u_stat_if.eye)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // results and writes as seen at the ports
  write_t                                       got            [     $];
  write_t                                       kept           [     $];
  logic   [ NUM_CH-1:0][ LANES-1:0]             kept_err_lane;
  int                                           done_count;
  int                                           stray_writes;
  logic   [NUM_ERR-1:0]                         done_err;
  logic   [ NUM_CH-1:0][ LANES-1:0]             done_err_lane;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] done_width;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] done_vref;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] done_vref_best;
  logic   [ NUM_CH-1:0][CODE_W-1:0]             done_result;
  logic   [ NUM_CH-1:0]                         done_result_ok;
  logic                                         done_widen_lo;
  logic                                         done_widen_hi;
  logic   [ NUM_CH-1:0][ LANES-1:0]             last_err_lane;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] last_width;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] last_vref;
  logic   [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] last_vref_best;
  logic   [ NUM_CH-1:0][CODE_W-1:0]             last_result;
  logic   [ NUM_CH-1:0]                         last_result_ok;
  int                                           held_width     [NUM_CH] [LANES];
  int                                           held_vref      [NUM_CH] [LANES];
  setup_t                                       now_setup;

  `include "eye_ref.svh"

  function automatic void fail(input string text);
    errors++;
    $error("%s: %s", test_name, text);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_code_if.valid && u_code_if.ready) begin
        got.push_back('{int'(u_code_if.ch), u_code_if.field, int'(u_code_if.index),
                      int'(u_code_if.value)});
        if (u_code_if.sp !== now_setup.sp[SP_W-1:0] || u_code_if.rank !== now_setup.rank[RANK_W-1:0]
            || u_code_if.delta !== 1'b0 || u_code_if.value[VALUE_W-1:CODE_W] !== '0) begin
          fail($sformatf(
               "write with sp %0d rank %0d delta %0d value %h",
               u_code_if.sp,
               u_code_if.rank,
               u_code_if.delta,
               u_code_if.value
               ));
        end
      end
      if (u_eye_if.done) begin
        done_count++;
        done_err       = u_stat_if.eye_err;
        done_err_lane  = u_stat_if.eye_err_lane;
        done_width     = u_stat_if.eye_width;
        done_vref      = u_stat_if.eye_vref;
        done_vref_best = u_eye_if.vref_best;
        done_result    = u_eye_if.result;
        done_result_ok = u_eye_if.result_ok;
        done_widen_lo  = u_eye_if.widen_lo;
        done_widen_hi  = u_eye_if.widen_hi;
      end else if (u_stat_if.eye_err !== '0) begin
        fail("error pulse outside done");
      end
    end
  end

  // random backpressure
  always @(posedge clk) begin
    u_code_if.ready   <= ($urandom_range(0, 99) < ready_pct);
    u_code_if.clamped <= 1'b0;
  end

  // sequencer side at rest
  task automatic idle_inputs();
    u_eye_if.start         <= 1'b0;
    u_eye_if.abort         <= 1'b0;
    u_eye_if.pt_valid      <= 1'b0;
    u_eye_if.pt_sweep_last <= 1'b0;
    u_eye_if.pt_last       <= 1'b0;
  endtask

  task automatic apply_setup(input setup_t s);
    now_setup            <= s;
    u_eye_if.mode        <= s.mode;
    u_eye_if.field       <= s.field;
    u_eye_if.vref_field  <= s.vref_field;
    u_eye_if.sp          <= s.sp[SP_W-1:0];
    u_eye_if.rank        <= s.rank[RANK_W-1:0];
    u_eye_if.chs         <= s.chs;
    u_eye_if.code_step   <= s.step[CODE_W-1:0];
    u_eye_if.min_width   <= s.min_width[CODE_W-1:0];
    u_eye_if.edge_zeros  <= s.edge_zeros[CODE_W-1:0];
    u_eye_if.edge_offset <= s.edge_offset[CODE_W-1:0];
    u_eye_if.recenter    <= s.recenter;
    u_eye_if.final_sweep <= s.final_sweep;
    u_eye_if.keep        <= s.keep;
    u_eye_if.add_kept    <= s.add_kept;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) u_eye_if.rd_dq[c][i] <= s.rd_dq[c][i][CODE_W-1:0];
    end
  endtask

  // start and points at random spacing of two or more cycles, with junk pass vectors on channels
  // outside the step
  task automatic drive_points(input setup_t s, input point_t pts[$], input int stop_after);
    if (!s.add_kept) begin
      kept.delete();
      kept_err_lane = '0;
    end
    apply_setup(s);
    @(posedge clk);
    u_eye_if.start <= 1'b1;
    @(posedge clk);
    u_eye_if.start <= 1'b0;
    foreach (pts[j]) begin
      if (j == stop_after) return;
      repeat ($urandom_range(1, gap_max)) @(posedge clk);
      u_eye_if.pt_valid      <= 1'b1;
      u_eye_if.pt_code       <= pts[j].code[CODE_W-1:0];
      u_eye_if.pt_vref       <= pts[j].vref[CODE_W-1:0];
      u_eye_if.pt_sweep_last <= pts[j].sweep_last;
      u_eye_if.pt_last       <= pts[j].last;
      for (int c = 0; c < NUM_CH; c++) begin
        pass_drive[c] <= s.chs[c] ? pts[j].pass[c] : CH_BITS'({$urandom(), $urandom()});
      end
      @(posedge clk);
      u_eye_if.pt_valid      <= 1'b0;
      u_eye_if.pt_sweep_last <= 1'b0;
      u_eye_if.pt_last       <= 1'b0;
      u_eye_if.pt_code       <= CODE_W'($urandom());
    end
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (!u_eye_if.done && waited < DONE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!u_eye_if.done) fail("no done");
    @(posedge clk);
  endtask

  function automatic string show(input write_t w);
    return $sformatf("ch %0d %s index %0d value %0d", w.ch, w.field.name(), w.index, w.value);
  endfunction

  function automatic void check_step(input setup_t s, input point_t pts[$]);
    result_t exp;
    ref_step(s, pts, exp);

    // a sweep that keeps its writes leaves them to the next sweep, which adds them to its own
    if (s.add_kept) begin
      foreach (kept[k]) exp.writes.push_back(kept[k]);
    end
    kept.delete();
    if (s.keep) begin
      kept = exp.writes;
      exp.writes.delete();
    end

    // and its status, which shows only at the end of the sweep that adds it
    if (s.add_kept) begin
      exp.err_lane = exp.err_lane | kept_err_lane;
      exp.err_eye  = exp.err_eye || (kept_err_lane != '0);
    end
    kept_err_lane = '0;
    if (s.keep) begin
      kept_err_lane = exp.err_lane;
      exp.err_lane  = last_err_lane;
      exp.err_eye   = 1'b0;
    end

    // writes in any order, each once
    foreach (got[g]) begin
      int hit;
      hit = -1;
      foreach (exp.writes[e]) begin
        if (exp.writes[e].ch == got[g].ch && exp.writes[e].field == got[g].field
            && exp.writes[e].index == got[g].index) begin
          hit = e;
        end
      end
      if (hit < 0) begin
        fail($sformatf("unexpected write %s", show(got[g])));
      end else begin
        if (exp.writes[hit].value != got[g].value) begin
          fail($sformatf("write %s, expected value %0d", show(got[g]), exp.writes[hit].value));
        end
        exp.writes.delete(hit);
      end
    end
    foreach (exp.writes[e]) fail($sformatf("missing write %s", show(exp.writes[e])));
    if (done_widen_lo !== exp.widen_lo || done_widen_hi !== exp.widen_hi) begin
      fail($sformatf("widen %b%b, expected %b%b", done_widen_lo, done_widen_hi, exp.widen_lo,
                     exp.widen_hi));
    end

    // a sweep to be repeated wider shows nothing
    if (exp.widen_lo || exp.widen_hi) begin
      if (done_err !== '0) fail($sformatf("errors %b from a sweep to be repeated", done_err));
      if (done_err_lane !== last_err_lane || done_width !== last_width || done_vref !== last_vref
          || done_vref_best !== last_vref_best || done_result_ok !== last_result_ok
          || done_result !== last_result) begin
        fail("status changed by a sweep to be repeated");
      end
      steps_checked++;
      return;
    end

    // status at done
    if (done_err[ERR_EYE] !== exp.err_eye || done_err[ERR_EDGE] !== exp.err_edge) begin
      fail($sformatf("errors %b, expected eye %0d edge %0d", done_err, exp.err_eye, exp.err_edge));
    end
    if (done_err & ~((NUM_ERR'(1) << ERR_EYE) | (NUM_ERR'(1) << ERR_EDGE)))
      fail("other error bits");
    // an edge step or a kept sweep leaves the width and vref of the last eye step
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if ((s.mode == MODE_EDGE) || s.keep) begin
          exp.width[c][l] = held_width[c][l];
        end else begin
          held_width[c][l] = exp.width[c][l];
          held_vref[c][l]  = exp.vref[c][l];
        end
      end
      if (done_result_ok[c] !== exp.result_ok[c]
          || (exp.result_ok[c] && done_result[c] !== exp.result[c])) begin
        fail($sformatf(
             "result ch %0d is %0d ok %0d, expected %0d ok %0d",
             c,
             done_result[c],
             done_result_ok[c],
             exp.result[c],
             exp.result_ok[c]
             ));
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (done_err_lane[c][l] !== exp.err_lane[c][l]) begin
          fail($sformatf("lane error ch %0d lane %0d is %b", c, l, done_err_lane[c][l]));
        end
        if (done_width[c][l] !== exp.width[c][l]) begin
          fail($sformatf(
               "width ch %0d lane %0d is %0d, expected %0d", c, l, done_width[c][l], exp.width[c][l]
               ));
        end
        if (done_vref[c][l] !== held_vref[c][l] || done_vref_best[c][l] !== exp.vref[c][l]) begin
          fail($sformatf(
               "vref ch %0d lane %0d is %0d and %0d, expected %0d and %0d",
               c,
               l,
               done_vref[c][l],
               done_vref_best[c][l],
               held_vref[c][l],
               exp.vref[c][l]
               ));
        end
      end
    end
    last_err_lane  = done_err_lane;
    last_width     = done_width;
    last_vref      = done_vref;
    last_vref_best = done_vref_best;
    last_result    = done_result;
    last_result_ok = done_result_ok;
    steps_checked++;
  endfunction

  // one whole step against the reference
  task automatic run_step(input setup_t s, input point_t pts[$]);
    int dones;
    got.delete();
    dones = done_count;
    drive_points(s, pts, -1);
    wait_done();
    repeat ($urandom_range(0, 3)) @(posedge clk);
    if (done_count != dones + 1) fail($sformatf("%0d done pulses", done_count - dones));
    if (u_eye_if.busy) fail("busy after done");
    check_step(s, pts);
  endtask

  `include "tests.svh"

  initial begin
    errors        = 0;
    steps_checked = 0;
    done_count    = 0;
    ready_pct     = 70;
    gap_max       = 3;
    rst_n         = 1'b0;
    idle_inputs();
    apply_setup(eye_setup(F_WR_DQ, F_NONE, 1, 0));
    u_eye_if.pt_code <= '0;
    u_eye_if.pt_vref <= '0;
    pass_drive <= '0;
    last_err_lane  = '0;
    last_width     = '0;
    last_vref      = '0;
    last_vref_best = '0;
    last_result    = '0;
    last_result_ok = '0;
    kept_err_lane  = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trn_eye_random";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_test(test_name);
    repeat (10) @(posedge clk);
    if (steps_checked == 0) fail("no step checked");
    if (errors == 0) $display("TEST %s PASSED (%0d steps)", test_name, steps_checked);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #20000000;
    $error("watchdog");
    $finish;
  end

endmodule

bind fly_trn_eye fly_trn_eye_sva u_sva (
  .clk          (clk),
  .rst_n        (rst_n),
  .start        (eye.start),
  .abort        (eye.abort),
  .mode         (eye.mode),
  .field        (eye.field),
  .vref_field   (eye.vref_field),
  .sp           (eye.sp),
  .rank         (eye.rank),
  .chs          (eye.chs),
  .code_step    (eye.code_step),
  .min_width    (eye.min_width),
  .edge_zeros   (eye.edge_zeros),
  .edge_offset  (eye.edge_offset),
  .recenter     (eye.recenter),
  .final_sweep  (eye.final_sweep),
  .rd_dq        (eye.rd_dq),
  .keep         (eye.keep),
  .add_kept     (eye.add_kept),
  .pt_valid     (eye.pt_valid),
  .pt_code      (eye.pt_code),
  .pt_vref      (eye.pt_vref),
  .pt_sweep_last(eye.pt_sweep_last),
  .pt_last      (eye.pt_last),
  .res_pass     ({res[1].res_pass, res[0].res_pass}),
  .done         (eye.done),
  .code_valid   (code.valid),
  .code_ready   (code.ready),
  .code_ch      (code.ch),
  .code_field   (code.field),
  .code_index   (code.index),
  .code_value   (code.value),
  .eye_err      (stat.eye_err),
  .eye_err_lane (stat.eye_err_lane),
  .eye_width    (stat.eye_width),
  .eye_vref     (stat.eye_vref),
  .vref_best    (eye.vref_best),
  .result       (eye.result),
  .result_ok    (eye.result_ok),
  .widen_lo     (eye.widen_lo),
  .widen_hi     (eye.widen_hi)
);
