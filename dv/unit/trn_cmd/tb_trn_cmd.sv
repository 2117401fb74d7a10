module tb_trn_cmd;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int DRAIN_LIMIT = 4000;

  typedef struct {
    cmd_e                 cmd;
    prim_e                prim;
    logic [NUM_RANKS-1:0] cs;
    logic [MA_W-1:0]      ma;
    logic [OP_W-1:0]      op;
    int                   gap;
    int                   rden;
    int                   wrlat;
  } cmd_t;

  // what the phy and dram models do with one transfer
  typedef struct {
    bit                    drop;
    int                    late;
    logic [AXI_DATA_W-1:0] flip0;
    logic [AXI_DATA_W-1:0] flip1;
    logic [DMI_W-1:0]      dflip0;
    logic [DMI_W-1:0]      dflip1;
    logic [15:0]           mrr;
    logic [CA_W-1:0]       echo_flip;
    logic [LANES-1:0]      level;
  } xfer_t;

  typedef struct {
    int                 kind;
    logic [CH_BITS-1:0] pass;
    logic [RANK_W-1:0]  rank;
    logic [MA_W-1:0]    ma;
    logic [15:0]        data;
  } result_t;

  localparam int R_POINT = 0;
  localparam int R_MRR = 1;
  localparam int R_TIMEOUT = 2;

  typedef struct {
    int                    due;
    logic [AXI_DATA_W-1:0] data;
    logic [DMI_W-1:0]      dmi;
  } beat_t;

  typedef struct {
    int          due;
    logic [15:0] level;
  } sample_t;

  typedef struct {
    int    kind;
    xfer_t plan;
  } rd_xfer_t;

  localparam int K_DQCAL = 0;
  localparam int K_FIFO = 1;
  localparam int K_MRR = 2;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  string test_name;

  fly_trn_cfg_if u_cfg ();
  fly_trn_op_if u_op ();
  fly_trn_bus_if u_bus ();
  fly_trn_exp_if u_exp ();
  fly_trn_rd_if u_rd ();
  fly_trn_res_if u_res ();

  fly_trn_cmd u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (u_cfg.sink),
      .op   (u_op.engine),
      .bus  (u_bus.engine),
      .exp  (u_exp.engine)
  );

  fly_trn_cmp u_cmp (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (u_cfg.sink),
      .rd   (u_rd.cmp),
      .exp  (u_exp.cmp),
      .res  (u_res.cmp)
  );

  // model state
  cmd_t                            cmd_q           [$];
  int                              rd_due          [$];
  int                              wr_due          [$];
  xfer_t                           plan_q          [$];
  rd_xfer_t                        rd_q            [$];
  beat_t                           beat_q          [$];
  sample_t                         sample_q        [$];
  result_t                         result_q        [$];
  logic     [AXI_DATA_W+DMI_W-1:0] dram_fifo       [$];
  logic     [                31:0] wr_state;
  int                              last_cmd_at;
  int                              last_gap;
  int                              rd_half;
  rd_xfer_t                        rd_cur;
  int                              dones;
  int                              results_seen;
  int                              timeouts_seen;
  int                              beat_delay;
  int                              sample_delay;
  int                              max_outstanding;
  int                              last_stream;
  int                              last_push_at;
  bit                              halted;
  int                              halts;
  int                              cut_points;
  int                              taken_back;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // reference write-eye words: one galois step per 32-bit word, taps 31, 29, 25 and 24
  function automatic logic [31:0] ref_word();
    logic [31:0] word;
    logic        out;
    word = wr_state;
    out = wr_state[0];
    wr_state = wr_state >> 1;
    if (out) begin
      wr_state[31] = !wr_state[31];
      wr_state[29] = !wr_state[29];
      wr_state[25] = !wr_state[25];
      wr_state[24] = !wr_state[24];
    end
    return word;
  endfunction

  // reference read dq calibration data of one cycle of the burst
  function automatic logic [AXI_DATA_W+DMI_W-1:0] ref_dqcal(int half);
    logic [15:0] pat;
    logic [AXI_DATA_W-1:0] data;
    logic [DMI_W-1:0] dmi;
    pat = {u_cfg.cfg.mr40, u_cfg.cfg.mr32};
    for (int beat = 8 * half; beat < 8 * half + 8; beat++) begin
      for (int lane = 0; lane < 2; lane++) begin
        int byte_at;
        logic [7:0] inv;
        byte_at = 2 * (beat - 8 * half) + lane;
        inv = lane == 0 ? u_cfg.cfg.mr15 : u_cfg.cfg.mr20;
        for (int dq = 0; dq < 8; dq++) begin
          data[8*byte_at+dq] = pat[beat] ^ inv[dq];
        end
        dmi[byte_at] = pat[beat];
      end
    end
    return {dmi, data};
  endfunction

  // channel bits that a flip pattern breaks
  function automatic logic [CH_BITS-1:0] flip_bits(xfer_t x);
    logic [CH_BITS-1:0] bits;
    bits = '0;
    for (int byte_at = 0; byte_at < 16; byte_at++) begin
      for (int dq = 0; dq < 8; dq++) begin
        if (x.flip0[8*byte_at+dq] || x.flip1[8*byte_at+dq]) begin
          bits[(byte_at%2)*9+dq] = 1'b1;
        end
      end
      if (x.dflip0[byte_at] || x.dflip1[byte_at]) begin
        bits[(byte_at%2)*9+8] = 1'b1;
      end
    end
    return bits;
  endfunction

  function automatic xfer_t clean_xfer();
    xfer_t x;
    x.drop = 0;
    x.late = 0;
    x.flip0 = '0;
    x.flip1 = '0;
    x.dflip0 = '0;
    x.dflip1 = '0;
    x.mrr = 16'($urandom);
    x.echo_flip = '0;
    x.level = LANES'($urandom);
    return x;
  endfunction

  function automatic xfer_t random_xfer(int fail_pct);
    xfer_t x;
    x = clean_xfer();
    if ($urandom_range(99) < fail_pct) begin
      x.flip0[$urandom_range(AXI_DATA_W-1)] = 1'b1;
    end
    if ($urandom_range(99) < fail_pct) begin
      x.flip1[$urandom_range(AXI_DATA_W-1)] = 1'b1;
    end
    if ($urandom_range(99) < fail_pct / 2) begin
      x.dflip1[$urandom_range(DMI_W-1)] = 1'b1;
    end
    if ($urandom_range(99) < fail_pct) begin
      x.echo_flip[$urandom_range(CA_W-1)] = 1'b1;
    end
    return x;
  endfunction

  // bus monitor: command order, fields and gaps
  always @(posedge clk) begin
    if (rst_n && u_bus.cmd_valid) begin
      cmd_t want;
      if (cmd_q.size() == 0) begin
        fail("command with none expected");
      end else begin
        want = cmd_q.pop_front();
        if (u_bus.cmd != want.cmd || u_bus.prim != want.prim || u_bus.cs != want.cs
            || u_bus.ma != want.ma || u_bus.op != want.op) begin
          fail($sformatf(
               "command %s/%s cs %b ma %0d op %h, expected %s/%s cs %b ma %0d op %h",
               u_bus.cmd.name(),
               u_bus.prim.name(),
               u_bus.cs,
               u_bus.ma,
               u_bus.op,
               want.cmd.name(),
               want.prim.name(),
               want.cs,
               want.ma,
               want.op
               ));
        end
        if (cycle - last_cmd_at < last_gap) begin
          fail($sformatf("command %0d cycles after the last, gap %0d", cycle - last_cmd_at, last_gap
               ));
        end
        last_cmd_at = cycle;
        last_gap = want.gap < 1 ? 1 : want.gap;
        if (want.cmd == CMD_MRR || (want.cmd == CMD_MPC && want.op inside {MPC_RD_DQCAL, MPC_RD_FIFO}))
        begin
          rd_due.push_back(cycle + want.rden);
          rd_due.push_back(cycle + want.rden + 1);
        end
        if (want.cmd == CMD_MPC && want.op == MPC_WR_FIFO) begin
          wr_due.push_back(cycle + want.wrlat);
          wr_due.push_back(cycle + want.wrlat + 1);
        end
      end
    end
  end

  // nothing new from a halt until the next op is taken
  always @(posedge clk) begin
    if (rst_n && (halted || u_op.halt) && (u_bus.cmd_valid || u_exp.valid)) begin
      fail("command or expectation after the halt");
    end
    if (rst_n && u_op.halt && u_cmd.cmd_valid_q) begin
      taken_back++;
    end
    if (!rst_n || (u_op.valid && u_op.ready)) begin
      halted <= 1'b0;
    end else if (u_op.halt) begin
      halted <= 1'b1;
    end
  end

  // phy model: commands start transfers
  always @(posedge clk) begin
    if (rst_n && u_bus.cmd_valid) begin
      xfer_t plan;
      rd_xfer_t rx;
      bit rd;
      bit sampled;
      rd = 0;
      sampled = 0;
      if (u_bus.prim == PRIM_NONE && u_bus.cmd == CMD_MRR) begin
        rd = 1;
        rx.kind = K_MRR;
      end else if (u_bus.prim == PRIM_NONE && u_bus.cmd == CMD_MPC && u_bus.op == MPC_RD_DQCAL) begin
        rd = 1;
        rx.kind = K_DQCAL;
      end else if (u_bus.prim == PRIM_NONE && u_bus.cmd == CMD_MPC && u_bus.op == MPC_RD_FIFO) begin
        rd = 1;
        rx.kind = K_FIFO;
      end else if (u_bus.prim inside {PRIM_CBT_PAT, PRIM_WL_PULSE, PRIM_GATE}) begin
        sampled = 1;
      end
      if (rd || sampled) begin
        plan = plan_q.size() != 0 ? plan_q.pop_front() : clean_xfer();
      end
      if (rd) begin
        rx.plan = plan;
        rd_q.push_back(rx);
      end
      if (sampled && !plan.drop) begin
        sample_t s;
        int last_due;
        last_due = sample_q.size() != 0 ? sample_q[$].due : 0;
        s.due = cycle + $urandom_range(sample_delay, sample_delay + 3) + plan.late;
        if (s.due <= last_due) begin
          s.due = last_due + 1;
        end
        if (u_bus.prim == PRIM_CBT_PAT) begin
          s.level = 16'(u_bus.op[CA_W-1:0] ^ plan.echo_flip) | 16'($urandom) << 8;
        end else begin
          s.level = {{8{plan.level[1]}}, {8{plan.level[0]}}};
        end
        sample_q.push_back(s);
      end
    end
  end

  // phy model: each read enable cycle returns one beat, in order
  always @(posedge clk) begin
    // an enable can come with its command at a latency of 0, so the monitor takes the command of this edge first
    #0;
    if (!rst_n) begin
      rd_half = 0;
    end else if (u_bus.rddata_en) begin
      beat_t b;
      logic [AXI_DATA_W+DMI_W-1:0] word;
      if (rd_due.size() == 0 || rd_due[0] != cycle) begin
        fail($sformatf(
             "read enable at %0d, expected at %0d", cycle, rd_due.size() != 0 ? rd_due[0] : -1));
      end
      if (rd_due.size() != 0) begin
        void'(rd_due.pop_front());
      end
      if (rd_half == 0) begin
        if (rd_q.size() == 0) begin
          fail("read enable with no read command");
          rd_cur.kind = K_DQCAL;
          rd_cur.plan = clean_xfer();
        end else begin
          rd_cur = rd_q.pop_front();
        end
      end
      unique case (rd_cur.kind)
        K_DQCAL: word = ref_dqcal(rd_half);
        K_FIFO: begin
          if (dram_fifo.size() == 0) begin
            fail("read fifo with nothing written");
            word = '0;
          end else begin
            word = dram_fifo.pop_front();
          end
        end
        default: word = {$urandom, $urandom, $urandom, $urandom, $urandom};
      endcase
      if (rd_cur.kind == K_MRR && rd_half == 0) begin
        word[15:0] = rd_cur.plan.mrr;
      end
      b.data = word[AXI_DATA_W-1:0] ^ (rd_half == 0 ? rd_cur.plan.flip0 : rd_cur.plan.flip1);
      b.dmi  = word[AXI_DATA_W+:DMI_W] ^ (rd_half == 0 ? rd_cur.plan.dflip0 : rd_cur.plan.dflip1);
      b.due  = cycle + beat_delay + rd_cur.plan.late;
      if (beat_q.size() != 0 && b.due <= beat_q[$].due) begin
        b.due = beat_q[$].due + 1;
      end
      if (!rd_cur.plan.drop) begin
        beat_q.push_back(b);
      end
      rd_half = 1 - rd_half;
    end
  end

  // dram model: write fifo, checked against the reference words
  always @(posedge clk) begin
    #0;
    if (rst_n && u_bus.wrdata_en) begin
      logic [AXI_DATA_W-1:0] data;
      logic [31:0] dmi_word;
      for (int w = 0; w < 4; w++) begin
        data[32*w+:32] = ref_word();
      end
      dmi_word = ref_word();
      if (wr_due.size() == 0 || wr_due[0] != cycle) begin
        fail($sformatf(
             "write enable at %0d, expected at %0d", cycle, wr_due.size() != 0 ? wr_due[0] : -1));
      end
      if (wr_due.size() != 0) begin
        void'(wr_due.pop_front());
      end
      if (u_bus.wrdata != data || u_bus.wrdata_mask != dmi_word[15:0]) begin
        fail($sformatf(
             "write data %h/%h, expected %h/%h",
             u_bus.wrdata,
             u_bus.wrdata_mask,
             data,
             dmi_word[15:0]
             ));
      end
      dram_fifo.push_back({u_bus.wrdata_mask, u_bus.wrdata});
    end
    // every op writes from the seed
    if (rst_n && u_op.valid && u_op.ready) begin
      wr_state = u_cfg.cfg.lfsr_seed;
    end
  end

  // phy model: drive returning beats and samples
  always @(posedge clk) begin
    u_rd.beat_valid <= 1'b0;
    u_rd.beat <= 'x;
    u_rd.beat_dmi <= 'x;
    u_rd.sample_valid <= 1'b0;
    u_rd.sample <= 'x;
    if (beat_q.size() != 0 && beat_q[0].due <= cycle + 1) begin
      beat_t b;
      b = beat_q.pop_front();
      u_rd.beat_valid <= 1'b1;
      u_rd.beat <= b.data;
      u_rd.beat_dmi <= b.dmi;
    end
    if (sample_q.size() != 0 && sample_q[0].due <= cycle + 1) begin
      sample_t s;
      s = sample_q.pop_front();
      u_rd.sample_valid <= 1'b1;
      u_rd.sample <= s.level;
    end
  end

  // results
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_op.done) begin
        dones++;
      end
      if (u_exp.valid) begin
        last_push_at = cycle;
      end
      if (u_cmp.count_q > max_outstanding) begin
        max_outstanding = u_cmp.count_q;
      end
      if (u_res.res_valid || u_res.mrr_valid || u_res.res_timeout) begin
        result_t want;
        results_seen++;
        if (u_res.res_timeout) begin
          timeouts_seen++;
        end
        if (result_q.size() == 0) begin
          fail("result with none expected");
        end else begin
          want = result_q.pop_front();
          if (want.kind == R_POINT && !(u_res.res_valid && u_res.res_pass == want.pass)) begin
            fail($sformatf(
                 "point result %b valid %b timeout %b, expected pass %b",
                 u_res.res_pass,
                 u_res.res_valid,
                 u_res.res_timeout,
                 want.pass
                 ));
          end
          if (want.kind == R_MRR && !(u_res.mrr_valid && u_res.mrr_rank == want.rank
              && u_res.mrr_ma == want.ma && u_res.mrr_data == want.data)) begin
            fail($sformatf(
                 "mrr result rank %0d ma %0d data %h, expected %0d %0d %h",
                 u_res.mrr_rank,
                 u_res.mrr_ma,
                 u_res.mrr_data,
                 want.rank,
                 want.ma,
                 want.data
                 ));
          end
          if (want.kind == R_TIMEOUT && !u_res.res_timeout) begin
            fail("expected a timeout");
          end
        end
      end
    end
  end

  // set point timing
  task automatic set_sp(int sp, int rden, int wrlat, int gap_lo, int gap_hi);
    u_cfg.cfg.sp[sp].rddata_en = LAT_W'(rden);
    u_cfg.cfg.sp[sp].wrlat = LAT_W'(wrlat);
    u_cfg.cfg.sp[sp].t_mrw = GAP_W'($urandom_range(gap_lo, gap_hi));
    u_cfg.cfg.sp[sp].t_mrr = GAP_W'($urandom_range(gap_lo, gap_hi));
    u_cfg.cfg.sp[sp].t_cmd = GAP_W'($urandom_range(gap_lo, gap_hi));
    u_cfg.cfg.sp[sp].t_wr_rd = GAP_W'($urandom_range(gap_lo, gap_hi));
    u_cfg.cfg.sp[sp].t_cbt = GAP_W'($urandom_range(gap_lo, gap_hi));
    u_cfg.cfg.sp[sp].t_wl = GAP_W'($urandom_range(gap_lo, gap_hi));
  endtask

  function automatic int gap_of(int sp, cmd_e cmd, prim_e prim, logic [OP_W-1:0] op);
    sp_cfg_t s;
    s = u_cfg.cfg.sp[sp];
    if (prim inside {PRIM_CBT_ENTER, PRIM_CBT_PAT, PRIM_CBT_VREF, PRIM_CBT_EXIT}) return s.t_cbt;
    if (prim == PRIM_WL_PULSE) return s.t_wl;
    if (prim == PRIM_GATE) return s.t_cmd;
    if (cmd == CMD_MRW) return s.t_mrw;
    if (cmd == CMD_MRR) return s.t_mrr;
    if (cmd == CMD_MPC && op == MPC_WR_FIFO) return s.t_wr_rd;
    return s.t_cmd;
  endfunction

  function automatic void expect_cmd(int sp, cmd_e cmd, prim_e prim, logic [NUM_RANKS-1:0] cs,
                                     logic [MA_W-1:0] ma, logic [OP_W-1:0] op);
    cmd_t c;
    c.cmd = cmd;
    c.prim = prim;
    c.cs = cs;
    c.ma = ma;
    c.op = op;
    c.gap = gap_of(sp, cmd, prim, op);
    c.rden = u_cfg.cfg.sp[sp].rddata_en;
    c.wrlat = u_cfg.cfg.sp[sp].wrlat;
    cmd_q.push_back(c);
  endfunction

  function automatic void expect_point(logic [CH_BITS-1:0] pass);
    result_t r;
    r.kind = R_POINT;
    r.pass = pass;
    result_q.push_back(r);
  endfunction

  function automatic void expect_timeout();
    result_t r;
    r.kind = R_TIMEOUT;
    result_q.push_back(r);
  endfunction

  // hand one op to the engine and wait for it to be taken
  task automatic send_op(op_e kind, step_e step, int sp, logic [NUM_RANKS-1:0] cs,
                         logic [MA_W-1:0] ma, logic [OP_W-1:0] operand, prim_e prim, bit now = 0);
    int done_before;
    done_before = dones;
    if (!now) begin
      @(negedge clk);
    end
    u_op.valid = 1'b1;
    u_op.op = kind;
    u_op.step = step;
    u_op.sp = SP_W'(sp);
    u_op.cs = cs;
    u_op.ma = ma;
    u_op.operand = operand;
    u_op.prim = prim;
    @(posedge clk);
    while (!u_op.ready) @(posedge clk);
    @(negedge clk);
    u_op.valid = 1'b0;
    u_op.op = OP_MRW;
    while (dones == done_before) @(posedge clk);
  endtask

  task automatic wait_idle();
    int waited;
    waited = 0;
    repeat (2) @(posedge clk);
    while (!(u_res.idle && u_op.ready && beat_q.size() == 0 && sample_q.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        fail("comparator never idle");
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // beats and samples return on their own paths, so the comparator's in-order match needs the
  // other path drained before a transfer of one kind follows transfers of the other
  localparam int S_NONE = 0;
  localparam int S_BEATS = 1;
  localparam int S_SAMPLES = 2;

  task automatic use_stream(int stream);
    if (stream != S_NONE && last_stream != S_NONE && stream != last_stream) begin
      wait_idle();
    end
    if (stream != S_NONE) begin
      last_stream = stream;
    end
  endtask

  // single operations
  task automatic op_mrw(int sp, logic [NUM_RANKS-1:0] cs, logic [MA_W-1:0] ma,
                        logic [OP_W-1:0] value);
    expect_cmd(sp, CMD_MRW, PRIM_NONE, cs, ma, value);
    send_op(OP_MRW, STEP_CBT, sp, cs, ma, value, PRIM_NONE);
  endtask

  task automatic op_mrr(int sp, logic [NUM_RANKS-1:0] cs, logic [MA_W-1:0] ma);
    xfer_t   x;
    result_t r;
    use_stream(S_BEATS);
    x = clean_xfer();
    plan_q.push_back(x);
    r.kind = R_MRR;
    r.rank = cs[0] ? 1'b0 : 1'b1;
    r.ma   = ma;
    r.data = x.mrr;
    result_q.push_back(r);
    expect_cmd(sp, CMD_MRR, PRIM_NONE, cs, ma, '0);
    send_op(OP_MRR, STEP_CBT, sp, cs, ma, '0, PRIM_NONE);
  endtask

  task automatic op_prim(int sp, logic [NUM_RANKS-1:0] cs, prim_e prim, logic [OP_W-1:0] operand,
                         int fail_pct);
    xfer_t x;
    x = random_xfer(fail_pct);
    if (prim inside {PRIM_CBT_PAT, PRIM_WL_PULSE, PRIM_GATE}) begin
      use_stream(S_SAMPLES);
    end
    if (prim == PRIM_CBT_PAT) begin
      plan_q.push_back(x);
      expect_point({{(CH_BITS - 1) {1'b0}}, x.echo_flip == '0});
    end else if (prim inside {PRIM_WL_PULSE, PRIM_GATE}) begin
      plan_q.push_back(x);
      expect_point({8'b0, x.level[1], 8'b0, x.level[0]});
    end
    expect_cmd(sp, CMD_NOP, prim, cs, '0, operand);
    send_op(OP_PRIM, STEP_CBT, sp, cs, '0, operand, prim);
  endtask

  // one point of a step, with its transfers planned here
  task automatic op_point(step_e step, int sp, logic [NUM_RANKS-1:0] cs, int fail_pct,
                          int drop_at = -1, int late_at = -1, int late = 0, bit wait_first = 1);
    int n;
    logic [CH_BITS-1:0] fails;
    bit echo_bad;
    int ones[LANES];
    bit timed_out;
    if (wait_first) begin
      use_stream(step inside {STEP_RDEYE, STEP_WREYE} ? S_BEATS : S_SAMPLES);
    end else begin
      last_stream = step inside {STEP_RDEYE, STEP_WREYE} ? S_BEATS : S_SAMPLES;
    end
    n = u_cfg.cfg.sweep[step].repeats == 0 ? 1 : u_cfg.cfg.sweep[step].repeats;
    fails = '0;
    echo_bad = 0;
    timed_out = 0;
    ones = '{0, 0};
    for (int t = 0; t < n; t++) begin
      xfer_t x;
      logic [CA_W-1:0] pattern;
      x = random_xfer(fail_pct);
      if (t == drop_at) begin
        x.drop = 1;
        timed_out = 1;
      end
      if (t == late_at) begin
        x.late = late;
        timed_out = 1;
      end
      pattern = t % 2 == 0 ? u_cfg.cfg.cbt_pat0 : u_cfg.cfg.cbt_pat1;
      unique case (step)
        STEP_CBT: expect_cmd(sp, CMD_NOP, PRIM_CBT_PAT, cs, '0, OP_W'(pattern));
        STEP_WL: expect_cmd(sp, CMD_NOP, PRIM_WL_PULSE, cs, '0, '0);
        STEP_GATE: expect_cmd(sp, CMD_NOP, PRIM_GATE, cs, '0, '0);
        STEP_RDEYE: expect_cmd(sp, CMD_MPC, PRIM_NONE, cs, '0, MPC_RD_DQCAL);
        default: begin
          expect_cmd(sp, CMD_MPC, PRIM_NONE, cs, '0, MPC_WR_FIFO);
          expect_cmd(sp, CMD_MPC, PRIM_NONE, cs, '0, MPC_RD_FIFO);
        end
      endcase
      plan_q.push_back(x);
      fails |= flip_bits(x);
      echo_bad |= x.echo_flip != '0;
      for (int l = 0; l < LANES; l++) begin
        ones[l] += x.level[l];
      end
    end
    if (timed_out) begin
      expect_timeout();
    end else if (step == STEP_CBT) begin
      expect_point({{(CH_BITS - 1) {1'b0}}, !echo_bad});
    end else if (step inside {STEP_WL, STEP_GATE}) begin
      expect_point({8'b0, 2 * ones[1] > n, 8'b0, 2 * ones[0] > n});
    end else begin
      expect_point(~fails);
    end
    send_op(OP_POINT, step, sp, cs, '0, '0, PRIM_NONE, !wait_first);
  endtask

  // a point halted some cycles after it was taken: the commands that issued keep their enables and
  // data, the others never issue, and a point cut short reports no result
  task automatic halt_point(step_e step, int sp, logic [NUM_RANKS-1:0] cs, int after);
    int timeouts_before;
    bit cut;
    timeouts_before = timeouts_seen;
    fork
      op_point(step, sp, cs, 20);
    join_none
    @(posedge clk iff (u_op.valid && u_op.ready));
    repeat (after) @(posedge clk);
    @(negedge clk);
    u_op.halt = 1'b1;
    @(negedge clk);
    u_op.halt = 1'b0;
    @(posedge clk);
    #1;
    cut = cmd_q.size() != 0;
    if (cut) begin
      cut_points++;
      cmd_q.delete();
      plan_q.delete();
      void'(result_q.pop_back());
    end
    halts++;
    wait fork;
    wait_idle();
    // a write-eye point cut between its write and read fifo leaves data in the dram's fifo
    dram_fifo.delete();
    if (timeouts_seen != timeouts_before) fail("timeout after a halt");
  endtask

  task automatic random_cfg(int sp_lat_lo, int sp_lat_hi, int gap_lo, int gap_hi);
    u_cfg.cfg = '0;
    u_cfg.cfg.timeout = 8'd200;
    u_cfg.cfg.mr32 = OP_W'($urandom);
    u_cfg.cfg.mr40 = OP_W'($urandom);
    u_cfg.cfg.mr15 = OP_W'($urandom);
    u_cfg.cfg.mr20 = OP_W'($urandom);
    u_cfg.cfg.cbt_pat0 = CA_W'($urandom);
    u_cfg.cfg.cbt_pat1 = CA_W'($urandom);
    u_cfg.cfg.lfsr_seed = $urandom;
    for (int s = 0; s < NUM_SP; s++) begin
      int rden;
      rden = $urandom_range(sp_lat_lo, sp_lat_hi);
      set_sp(s, rden, $urandom_range(sp_lat_lo, rden), gap_lo, gap_hi);
    end
    for (int st = 0; st < SWEEP_STEPS; st++) begin
      u_cfg.cfg.sweep[st].repeats = REPEAT_W'($urandom_range(0, 5));
    end
  endtask

  function automatic logic [NUM_RANKS-1:0] random_cs();
    return $urandom_range(1) ? 2'b10 : 2'b01;
  endfunction

  task automatic run_ops();
    for (int i = 0; i < 12; i++) begin
      int sp;
      sp = $urandom_range(NUM_SP - 1);
      op_mrw(sp, random_cs(), MA_W'($urandom), OP_W'($urandom));
      op_mrr(sp, random_cs(), MA_W'($urandom));
      op_prim(sp, random_cs(), prim_e'($urandom_range(1, 6)), OP_W'($urandom_range(0, 63)), 30);
      expect_cmd(sp, CMD_MPC, PRIM_NONE, random_cs(), '0, MPC_OSC_START);
      send_op(OP_MPC, STEP_CBT, sp, cmd_q[$].cs, '0, MPC_OSC_START, PRIM_NONE);
    end
    wait_idle();
  endtask

  task automatic run_points(step_e step, int count, int fail_pct);
    for (int i = 0; i < count; i++) begin
      op_point(step, $urandom_range(NUM_SP - 1), random_cs(), fail_pct);
    end
    wait_idle();
  endtask

  task automatic run_random();
    for (int i = 0; i < 60; i++) begin
      int sp;
      sp = $urandom_range(NUM_SP - 1);
      unique case ($urandom_range(
          5
      ))
        0: op_mrw(sp, random_cs(), MA_W'($urandom), OP_W'($urandom));
        1: op_mrr(sp, random_cs(), MA_W'($urandom));
        2:
        op_prim(sp, random_cs(), prim_e'($urandom_range(1, 6)), OP_W'($urandom_range(0, 63)), 20);
        default: op_point(step_e'($urandom_range(0, 4)), sp, random_cs(), 20);
      endcase
      if ($urandom_range(3) == 0) begin
        u_cfg.cfg.sweep[$urandom_range(0, 4)].repeats = REPEAT_W'($urandom_range(0, 6));
      end
    end
    wait_idle();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    dones = 0;
    results_seen = 0;
    timeouts_seen = 0;
    last_cmd_at = -1000;
    last_gap = 1;
    beat_delay = 6;
    sample_delay = 8;
    max_outstanding = 0;
    last_stream = S_NONE;
    halted = 0;
    halts = 0;
    cut_points = 0;
    taken_back = 0;
    rst_n = 1'b0;
    u_op.valid = 1'b0;
    u_op.halt = 1'b0;
    u_op.op = OP_MRW;
    u_op.step = STEP_CBT;
    u_op.sp = '0;
    u_op.cs = '0;
    u_op.ma = '0;
    u_op.operand = '0;
    u_op.prim = PRIM_NONE;
    u_cfg.start = 1'b0;
    u_cfg.abort = 1'b0;
    u_cfg.fill = 1'b0;
    u_cfg.recenter = 1'b0;
    u_cfg.osc_now = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "trn_cmd_ops";
    end
    random_cfg(2, 30, 0, 6);
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    unique case (test_name)
      "trn_cmd_ops": begin
        run_ops();
        random_cfg(0, 3, 0, 1);
        run_ops();
      end
      "trn_cmd_rdeye": begin
        run_points(STEP_RDEYE, 30, 40);
        random_cfg(0, 2, 0, 2);
        u_cfg.cfg.sweep[STEP_RDEYE].repeats = 4'd3;
        run_points(STEP_RDEYE, 20, 40);
      end
      "trn_cmd_wreye": begin
        // short gaps put a second write fifo on the bus before the first one's data
        random_cfg(20, 40, 0, 2);
        u_cfg.cfg.sweep[STEP_WREYE].repeats = 4'd4;
        run_points(STEP_WREYE, 20, 40);
        random_cfg(2, 30, 0, 8);
        run_points(STEP_WREYE, 20, 40);
        for (int i = 0; i < 6; i++) begin
          expect_cmd(0, CMD_MPC, PRIM_NONE, 2'b01, '0, MPC_WR_FIFO);
          send_op(OP_MPC, STEP_CBT, 0, 2'b01, '0, MPC_WR_FIFO, PRIM_NONE);
          plan_q.push_back(clean_xfer());
          expect_point('1);
          use_stream(S_BEATS);
          expect_cmd(0, CMD_MPC, PRIM_NONE, 2'b01, '0, MPC_RD_FIFO);
          send_op(OP_MPC, STEP_CBT, 0, 2'b01, '0, MPC_RD_FIFO, PRIM_NONE);
        end
        wait_idle();
      end
      "trn_cmd_samples": begin
        for (int r = 0; r < 6; r++) begin
          u_cfg.cfg.sweep[STEP_CBT].repeats  = REPEAT_W'(r);
          u_cfg.cfg.sweep[STEP_WL].repeats   = REPEAT_W'(r);
          u_cfg.cfg.sweep[STEP_GATE].repeats = REPEAT_W'(r);
          run_points(STEP_CBT, 6, 15);
          run_points(STEP_WL, 6, 0);
          run_points(STEP_GATE, 6, 0);
        end
      end
      "trn_cmd_full": begin
        // long latency and short gaps hold more transfers than the comparator can
        random_cfg(40, 60, 1, 2);
        beat_delay   = 30;
        sample_delay = 60;
        for (int st = 0; st < SWEEP_STEPS; st++) begin
          u_cfg.cfg.sweep[st].repeats = 4'd15;
        end
        run_points(STEP_RDEYE, 6, 20);
        run_points(STEP_WREYE, 4, 20);
        run_points(STEP_CBT, 4, 10);
        run_points(STEP_WL, 4, 0);
        if (max_outstanding != EXP_DEPTH) begin
          fail(
              $sformatf(
              "at most %0d transfers outstanding, expected the full %0d", max_outstanding, EXP_DEPTH
              ));
        end
      end
      "trn_cmd_timeout": begin
        u_cfg.cfg.timeout = 8'd60;
        u_cfg.cfg.sweep[STEP_RDEYE].repeats = 4'd3;
        u_cfg.cfg.sweep[STEP_WL].repeats = 4'd3;
        u_cfg.cfg.sweep[STEP_WREYE].repeats = 4'd2;
        for (int i = 0; i < 4; i++) begin
          op_point(STEP_RDEYE, 0, 2'b01, 20);
          op_point(STEP_RDEYE, 0, 2'b01, 20, 2);
          wait_idle();
          op_point(STEP_RDEYE, 1, 2'b10, 20, -1, 1, 120);
          wait_idle();
          op_point(STEP_WL, 1, 2'b10, 0, 1);
          wait_idle();
          op_point(STEP_WL, 2, 2'b10, 0, -1, 0, 100);
          wait_idle();
          op_point(STEP_RDEYE, 2, 2'b01, 20, 0);
          wait_idle();
          op_point(STEP_WREYE, 0, 2'b01, 20);
          op_mrr(1, 2'b10, 6'd18);
          wait_idle();
        end
        // late data of a flushed point arrives while the next transfer waits at the head
        u_cfg.cfg.timeout = 8'd100;
        u_cfg.cfg.sweep[STEP_RDEYE].repeats = 4'd1;
        for (int i = 0; i < 4; i++) begin
          int seen;
          seen = timeouts_seen;
          op_point(STEP_RDEYE, 0, 2'b01, 100, -1, 0, 130 - u_cfg.cfg.sp[0].rddata_en - beat_delay);
          while (timeouts_seen == seen) @(posedge clk);
          op_mrr(0, 2'b01, 6'd18);
          wait_idle();
        end
        // a point still issuing when it times out drops its remaining transfers
        u_cfg.cfg.timeout = 8'd20;
        u_cfg.cfg.sp[2].t_wl = 8'd30;
        u_cfg.cfg.sweep[STEP_WL].repeats = 4'd6;
        op_point(STEP_WL, 2, 2'b10, 0, 0);
        wait_idle();
        u_cfg.cfg.sweep[STEP_WL].repeats = 4'd2;
        op_point(STEP_WL, 2, 2'b01, 0);
        wait_idle();
        // a point whose first transfer is pushed in or after the cycle of another's timeout is kept
        u_cfg.cfg.timeout = 8'd30;
        u_cfg.cfg.sweep[STEP_WL].repeats = 4'd1;
        for (int offset = 0; offset <= 2; offset++) begin
          int target;
          op_point(STEP_WL, 0, 2'b01, 0, -1, 0, 35);
          target = last_push_at + int'(u_cfg.cfg.timeout) + 1 + offset;
          while (cycle < target - 2) @(posedge clk);
          op_point(STEP_WL, 0, 2'b10, 0);
          if (last_push_at != target)
            fail($sformatf("push at %0d, meant for %0d", last_push_at, target));
          wait_idle();
        end
        if (timeouts_seen != 28) begin
          fail($sformatf("%0d timeouts, expected 28", timeouts_seen));
        end
      end
      "trn_cmd_reset": begin
        // reset in mid-point, then an op in the first cycle after it
        random_cfg(2, 20, 0, 4);
        for (int i = 0; i < 8; i++) begin
          fork
            run_points(step_e'($urandom_range(0, 4)), 4, 20);
          join_none
          repeat ($urandom_range(3, 60)) @(posedge clk);
          @(negedge clk);
          rst_n = 1'b0;
          disable fork;
          u_op.valid = 1'b0;
          repeat (3) @(posedge clk);
          cmd_q.delete();
          plan_q.delete();
          rd_q.delete();
          beat_q.delete();
          sample_q.delete();
          result_q.delete();
          dram_fifo.delete();
          rd_due.delete();
          wr_due.delete();
          last_cmd_at = -1000;
          last_stream = S_NONE;
          @(negedge clk);
          rst_n = 1'b1;
          op_point(step_e'($urandom_range(0, 4)), $urandom_range(NUM_SP - 1), random_cs(), 20, -1,
                   -1, 0, 0);
          run_points(step_e'($urandom_range(0, 4)), 3, 20);
        end
      end
      "trn_cmd_halt": begin
        // halts from the op's first cycle to past its end, each followed by a clean point
        random_cfg(2, 30, 0, 6);
        for (int i = 0; i < 60; i++) begin
          step_e step;
          // latencies of 0 and 1 put the taken-back pair at the head of the line
          if (i == 30) begin
            random_cfg(0, 1, 0, 2);
          end
          step = step_e'($urandom_range(0, 4));
          u_cfg.cfg.sweep[step].repeats = REPEAT_W'($urandom_range(3, 8));
          halt_point(step, $urandom_range(NUM_SP - 1), random_cs(), $urandom_range(0, 24));
          run_points(step_e'($urandom_range(0, 4)), 1, 20);
        end
        $display("%0d halts, %0d of them cut a point, %0d took back a command", halts, cut_points, taken_back);
        if (cut_points < 20) fail($sformatf("only %0d of %0d halts cut a point", cut_points, halts));
        if (taken_back == 0) fail("no halt took back a command");
      end
      "trn_cmd_random": begin
        random_cfg(0, 40, 0, 10);
        run_random();
        random_cfg(0, 4, 0, 2);
        run_random();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (cmd_q.size() != 0) fail($sformatf("%0d commands never issued", cmd_q.size()));
    if (result_q.size() != 0) fail($sformatf("%0d results never reported", result_q.size()));
    if (plan_q.size() != 0) fail($sformatf("%0d transfers never issued", plan_q.size()));
    if (rd_due.size() != 0 || wr_due.size() != 0) fail("enables never raised");
    if (dram_fifo.size() != 0)
      fail($sformatf("%0d write fifo entries never read", dram_fifo.size()));
    if (results_seen == 0) fail("no results");
    if (errors == 0) begin
      $display("TEST %s PASSED (%0d results, %0d cycles)", test_name, results_seen, cycle);
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $error("watchdog");
    $finish;
  end

endmodule
