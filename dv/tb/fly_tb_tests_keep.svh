localparam longint KEEP_OPEN_LIMIT = 6000;

// beats taken on each port, counted at the end of fly_tb_test.sv
longint keep_beats[NUM_PORTS];
longint keep_stall_beats;

// any read or write open past the limit ends the test as a hang
bit keep_watch_run;
bit keep_hp_run;

task automatic keep_watch(input longint limit);
  keep_watch_run = 1;
  fork
    while (keep_watch_run) begin
      repeat (32) @(posedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < (1 << AXI_ID_W); i++) begin
          foreach (ref_model.rd_open[p][i][k]) begin
            if (cycle - ref_model.rd_open[p][i][k].accept_cycle > limit) begin
              marks_hang($sformatf("%0d: %s accepted at %0d open for more than %0d cycles", cycle,
                                   ref_model.rd_open[p][i][k].describe(), ref_model.rd_open[p][i][k].accept_cycle,
                                   limit));
            end
          end
        end
        foreach (ref_model.wr_open[p][k]) begin
          if (cycle - ref_model.wr_open[p][k].accept_cycle > limit) begin
            marks_hang($sformatf("%0d: %s accepted at %0d open for more than %0d cycles", cycle,
                                 ref_model.wr_open[p][k].describe(), ref_model.wr_open[p][k].accept_cycle, limit));
          end
        end
      end
    end
  join_none
endtask

// Holds rready low until exactly one cycle has had rvalid high and rready low. The pacing is changed at a
// falling edge, so the master samples it at the next rising edge. rready is lowered once beat - 1 beats are
// taken, because the beat on the bus at that edge still goes through.
task automatic keep_stall_once(input int port, input longint base, input int beat, output longint stall_cycle);
  longint start;
  start = cycle;
  stall_cycle = -1;
  do @(negedge clk); while (keep_beats[port] - base < beat - 1);
  rready_pct[port] = 0;
  while (cycle - start < 4000) begin
    @(negedge clk);
    if (tb_top.s_axi_rvalid[port] === 1'b1 && tb_top.s_axi_rready[port] === 1'b0) begin
      stall_cycle = cycle;
      keep_stall_beats = keep_beats[port] - base;
      break;
    end
  end
  rready_pct[port] = 100;
  if (stall_cycle < 0) tb_error($sformatf("port %0d: no R beat to stall within 4000 cycles", port));
endtask

// one-chunk best-effort traffic to a bank
task automatic keep_load(input int port, input int bank, input int row_lo, input int row_hi, input int open_max,
                         input bit writes, input int id_base);
  fly_tb_txn open[$];
  int n;
  n = 0;
  while (bg_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < open_max) begin
      fly_tb_txn t;
      t = make(port, writes && $urandom_range(1), bank_row_addr(bank, $urandom_range(row_lo, row_hi),
               $urandom_range(0, 127) * 32), 1, 4, BURST_INCR, id_base + n % 8, 0);
      send(t);
      open.push_back(t);
      n++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// both channels' read and write queues empty
task automatic keep_queues_empty();
  logic [31:0] status;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_Q_STATUS, status);
    if (cycle - start > 4000) begin
      tb_error($sformatf("Q_STATUS %h after %0d cycles", status, cycle - start));
      return;
    end
  end while (status != 0);
endtask

task automatic keep_age_cap(output longint age_cap);
  logic [31:0] sched0;
  reg_read(REG_SCHED0, sched0);
  age_cap = longint'(sched0[9:0]);
endtask

// completion within a limit
function automatic void keep_check_within(input fly_tb_txn txns[$], input longint limit, input string what);
  foreach (txns[i]) begin
    if (!txns[i].done) begin
      tb_error($sformatf("%s %s accepted at %0d still open at %0d", what, txns[i].describe(), txns[i].accept_cycle,
                         cycle));
    end else begin
      $display("%s %s: %0d cycles from its handshake at %0d", what, txns[i].describe(),
               txns[i].done_cycle - txns[i].accept_cycle, txns[i].accept_cycle);
      if (txns[i].done_cycle - txns[i].accept_cycle > limit) begin
        tb_error($sformatf("%s %s took %0d cycles against the limit %0d", what, txns[i].describe(),
                           txns[i].done_cycle - txns[i].accept_cycle, limit));
      end
    end
  end
endfunction

// one-cycle R stalls of a 2 KB high-priority read
task automatic test_hp_rready_blip();
  int beats[3] = '{0, 64, 127};
  longint unloaded;
  longint bound;
  longint limit;
  longint worst;
  longint stall_cycle;
  watchdog_cycles = 200000;
  rows_setup(0, unloaded);
  bound = unloaded + regress_slack(0);
  keep_age_cap(limit);
  limit = 2 * limit;
  for (int r = 0; r < 4; r++) prefill(bank_row_addr(3, 'h100 + r), 4096);
  keep_watch(KEEP_OPEN_LIMIT);
  regress_cmd_log_on = 1;
  worst = 0;

  foreach (beats[b]) begin
    fly_tb_txn burst;
    fly_tb_txn reads[$];
    fly_tb_txn clean;
    longint base;
    longint one;

    // unloaded, with four conflicting best-effort reads
    keep_queues_empty();
    repeat (300) @(posedge clk);
    base = keep_beats[1];
    burst = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + b), 127, 4, BURST_INCR, 12, 15);
    send(burst);
    while (burst.accept_cycle == 0) @(posedge clk);
    repeat (8) @(posedge clk);
    for (int n = 0; n < 4; n++) begin
      fly_tb_txn t;
      t = make(n % 2 == 0 ? 0 : 2, 0, bank_row_addr(3, 'h100 + n, 32 * (n % 2) + 512 * n), 1, 4, BURST_INCR, n, 0);
      send(t);
      reads.push_back(t);
    end
    keep_stall_once(1, base, beats[b], stall_cycle);
    reads.push_back(burst);
    marks_wait(reads, 4000);
    $display("beat %0d of the read accepted at %0d stalled at %0d, %0d beats taken before, done after %0d cycles",
             beats[b], burst.accept_cycle, stall_cycle, keep_stall_beats, burst.done_cycle - burst.accept_cycle);
    void'(reads.pop_back());
    keep_check_within(reads, limit, "best-effort read");
    foreach (reads[i]) begin
      if (reads[i].done && reads[i].done_cycle - reads[i].accept_cycle > limit / 2) begin
        $display("%s: commands%s", reads[i].describe(), marks_bank3_commands(reads[i]));
      end
    end

    // the same under load, then a clean read of the row
    repeat (300) @(posedge clk);
    bg_run = 1;
    fork
      keep_load(0, 3, 'h200, 'h3ff, 16, 1, 0);
      keep_load(2, 3, 'h200, 'h3ff, 16, 1, 0);
    join_none
    repeat (400) @(posedge clk);
    base = keep_beats[1];
    burst = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + b), 127, 4, BURST_INCR, 13, 15);
    send(burst);
    keep_stall_once(1, base, beats[b], stall_cycle);
    wait_txn(burst, 4000);
    $display("beat %0d of the loaded read accepted at %0d stalled at %0d, %0d beats taken before, done after %0d cycles",
             beats[b], burst.accept_cycle, stall_cycle, keep_stall_beats, burst.done_cycle - burst.accept_cycle);
    repeat ($urandom_range(100, 200)) @(posedge clk);
    clean = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + b), 127, 4, BURST_INCR, 14, 15);
    send(clean);
    wait_txn(clean, 4000);
    one = clean.done ? clean.done_cycle - clean.accept_cycle : 100000;
    $display("clean read after the stall at beat %0d: %0d cycles, bound %0d", beats[b], one, bound);
    if (one > worst) worst = one;

    // rready low only while rvalid is low, which is no stall, so the read keeps its bank
    repeat ($urandom_range(100, 200)) @(posedge clk);
    clean = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + b), 127, 4, BURST_INCR, 15, 15);
    base = keep_beats[1];
    @(negedge clk);
    rready_pct[1] = 0;
    send(clean);
    while (clean.accept_cycle == 0) @(negedge clk);
    for (int n = 0; n < 4 + 2 * b; n++) begin
      @(negedge clk);
      if (tb_top.s_axi_rvalid[1] === 1'b1 && tb_top.s_axi_rready[1] === 1'b0) begin
        tb_error($sformatf("%0d: rvalid rose inside the bench's rready low window", cycle));
      end
    end
    rready_pct[1] = 100;
    wait_txn(clean, 4000);
    one = clean.done ? clean.done_cycle - clean.accept_cycle : 100000;
    $display("read with rready low for %0d cycles after its handshake: %0d cycles, bound %0d", 4 + 2 * b, one,
             bound);
    if (one > worst) worst = one;

    // a one-cycle stall of port 0's own best-effort reads must not release port 1's read
    repeat ($urandom_range(100, 200)) @(posedge clk);
    clean = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + b), 127, 4, BURST_INCR, 14, 15);
    send(clean);
    while (clean.accept_cycle == 0) @(posedge clk);
    repeat (8 + 16 * b) @(posedge clk);
    keep_stall_once(0, keep_beats[0], 0, stall_cycle);
    wait_txn(clean, 4000);
    one = clean.done ? clean.done_cycle - clean.accept_cycle : 100000;
    $display("read with port 0 stalled at %0d: %0d cycles, bound %0d", stall_cycle, one, bound);
    if (one > worst) worst = one;
    background_stop();
  end
  keep_watch_run = 0;
  regress_cmd_log_on = 0;
  figure("hp_rready_blip_latency", worst, bound);
endtask

// two high-priority readers of one bank, one holding R
task automatic test_hp_two_port_stall();
  longint age_cap;
  longint hold;
  watchdog_cycles = 100000;
  marks_setup();
  keep_age_cap(age_cap);
  hold = 8 * age_cap;
  keep_watch(KEEP_OPEN_LIMIT);
  for (int round = 0; round < 2; round++) begin
    int bank;
    fly_tb_txn first;
    fly_tb_txn stalled;
    fly_tb_txn others[$];
    longint release_cycle;
    bank = 5 + round;
    for (int r = 0; r < 8; r++) prefill(bank_row_addr(bank, 'h40 + r), 4096);
    repeat (300) @(posedge clk);

    rready_pct[1] = 0;
    first = make(0, 0, bank_row_addr(bank, 'h40), 127, 4, BURST_INCR, 12, 15);
    stalled = make(1, 0, bank_row_addr(bank, 'h41), 127, 4, BURST_INCR, 12, 15);
    send(stalled);
    send(first);
    while (first.accept_cycle == 0 || stalled.accept_cycle == 0) @(posedge clk);
    repeat (32) @(posedge clk);
    for (int n = 0; n < 6; n++) begin
      fly_tb_txn t;
      t = make(2, n >= 4, bank_row_addr(bank, 'h42 + n, 32 * ((n + round) % 2) + 256 * n), n >= 4 ? 15 : 1, 4,
               BURST_INCR, n, 0);
      marks_expect_loc(t.addr, bank, 'h42 + n, (n + round) % 2);
      send(t);
      others.push_back(t);
    end
    while (cycle < stalled.accept_cycle + hold) @(posedge clk);
    release_cycle = cycle;
    if (!first.done) begin
      $display("%s accepted at %0d still open when port 1 took R again at %0d", first.describe(),
               first.accept_cycle, release_cycle);
    end
    keep_check_within(others, 2 * age_cap, "port 2");
    rready_pct[1] = 100;
    others.push_back(first);
    others.push_back(stalled);
    marks_wait(others, 4000 + hold);
    $display("round %0d: port 0's read done %0d cycles after its handshake, port 1's %0d", round,
             first.done_cycle - first.accept_cycle, stalled.done_cycle - stalled.accept_cycle);
    wait_done(4000);
  end

  // random traffic with R stalls on every port
  for (int b = 0; b < MARKS_RANDOM_BANKS; b++) begin
    for (int r = 0; r < MARKS_RANDOM_ROWS; r++) prefill(bank_row_addr(b, MARKS_RANDOM_ROW0 + r), 4096);
  end
  keep_watch_run = 0;
  marks_random_run = 1;
  marks_random_hung = 0;
  marks_random_worst = 0;
  fork
    marks_random_watch();
  join_none
  fork
    while (marks_random_run) begin
      for (int p = 0; p < NUM_PORTS; p++) rready_pct[p] = $urandom_range(70, 100);
      repeat ($urandom_range(50, 300)) @(posedge clk);
    end
  join_none
  fork
    marks_random_port(0, 200);
    marks_random_port(1, 200);
    marks_random_port(2, 200);
  join
  while (marks_random_run && completed() < sent) @(posedge clk);
  marks_random_run = 0;
  set_pacing(100, 100, 100);
  if (marks_random_hung) begin
    marks_hang($sformatf("transactions open for more than %0d cycles, %0d of %0d completed", MARKS_RANDOM_LIMIT,
                         completed(), sent));
  end
  $display("random phase: the slowest transaction in %0d cycles", marks_random_worst);
endtask

// a chain of high-priority reads given no banks
task automatic keep_chain_round(input int bank, input int older_row, input int burst_row, input int ch,
                                input int gap, input int fillers, input bit long_middle);
  fly_tb_txn txns[$];
  fly_tb_txn older;
  fly_tb_txn middle;
  fly_tb_txn same;
  fly_tb_txn other;
  for (int n = 0; n < fillers; n++) begin
    txns.push_back(make(0, 0, bank_row_addr(bank, older_row + 1 + n, ch * 32 + 64 * n), 1, 4, BURST_INCR, n, 0));
  end
  txns.push_back(make(1, 0, bank_row_addr(bank, burst_row, 2048 + ch * 32), 0, 4, BURST_INCR, 5, 0));
  txns.push_back(make(1, 0, bank_row_addr(bank, burst_row + 1, 2048 + ch * 32), 0, 4, BURST_INCR, 6, 0));
  older = make(0, 0, bank_row_addr(bank, older_row, ch * 32), 0, 4, BURST_INCR, 12, 0);
  middle = make(0, 0, bank_row_addr((bank + 1) % 8, burst_row), long_middle ? 127 : 1, 4, BURST_INCR, 12, 15);
  same = make(0, 0, bank_row_addr(bank, burst_row), 127, 4, BURST_INCR, 12, 15);
  other = make(0, 0, bank_row_addr(bank, burst_row + 1), 127, 4, BURST_INCR, 13, 15);
  middle.delay = gap - 1;
  same.delay = gap - 1;
  other.delay = gap - 1;
  marks_expect_loc(older.addr, bank, older_row, ch);
  txns.push_back(older);
  txns.push_back(middle);
  txns.push_back(same);
  txns.push_back(other);
  foreach (txns[i]) send(txns[i]);
  marks_wait(txns, MARKS_HANG_LIMIT);
  $display("bank %0d: done at %0d, %0d, %0d and %0d (older, middle, same id, other id)", bank, older.done_cycle,
           middle.done_cycle, same.done_cycle, other.done_cycle);
endtask

task automatic test_hp_same_id_hp_none();
  watchdog_cycles = 200000;
  marks_setup();
  keep_watch(KEEP_OPEN_LIMIT);
  for (int round = 0; round < 8; round++) begin
    int older_row;
    int burst_row;
    int fillers;
    older_row = 'h100 + 16 * round;
    burst_row = 'h80 + 2 * round;
    fillers = round % 2 == 1 ? MARKS_BE_SLOTS : 0;
    prefill(bank_row_addr(round, burst_row), 8192);
    prefill(bank_row_addr((round + 1) % 8, burst_row), 4096);
    for (int n = 0; n <= fillers; n++) prefill(bank_row_addr(round, older_row + n), 4096);
    repeat (300) @(posedge clk);
    keep_chain_round(round, older_row, burst_row, (round / 2) % 2, 1 + round % 4, fillers, round >= 4);
  end
  keep_watch_run = 0;
endtask

// High-priority reads of chunks with an unissued partial write. Row hits of another row keep the bank busy, so
// the write needs a PRE and an ACT that the read's own marks hold back.
task automatic keep_partial_rounds(input int row, input int len, input int chunks[$], input bit both);
  foreach (chunks[c]) begin
    fly_tb_txn w;
    fly_tb_txn burst;
    logic [AXI_ADDR_W-1:0] start;
    start = bank_row_addr(6, row + c, 32 * chunks[c]);
    w = make(0, 1, start, both ? 3 : 1, 4, BURST_INCR, 1, 0);
    for (int b = 0; b <= w.len; b++) w.strb[b] = 16'h0ff0;
    send(w);
    wait_txn(w, 4000);
    burst = make(0, 0, len == 127 ? bank_row_addr(6, row + c) : start, len, 4, BURST_INCR, 12, 15);
    send(burst);
    wait_txn(burst, 4000);
    $display("chunk %0d of row %0h: write done at %0d, read of %0d beats accepted at %0d done %0d cycles later",
             chunks[c], row + c, w.done_cycle, len + 1, burst.accept_cycle, burst.done_cycle - burst.accept_cycle);
    repeat ($urandom_range(50, 150)) @(posedge clk);
  end
endtask

// marks and partial writes, then writes of another bank behind a held one
task automatic test_hp_marks_writes();
  int long_chunks[$] = '{0, 1, 17, 32, 62, 63};
  int short_chunks[$] = '{0, 5, 40, 63};
  longint age_cap;
  fly_tb_txn writes[$];
  fly_tb_txn w;
  longint stream_end;
  watchdog_cycles = 200000;
  marks_setup();
  keep_age_cap(age_cap);
  for (int r = 0; r < 6; r++) prefill(bank_row_addr(6, 'h40 + r), 4096);
  for (int r = 0; r < 8; r++) prefill(bank_row_addr(6, 'h60 + r), 4096);
  prefill(bank_row_addr(6, 'h200), 4096);
  prefill(bank_row_addr(1, 'h10), 4096);
  keep_watch(KEEP_OPEN_LIMIT);
  bg_run = 1;
  fork
    keep_load(1, 6, 'h200, 'h200, 12, 0, 0);
    keep_load(2, 6, 'h200, 'h200, 8, 0, 0);
    keep_load(2, 6, 'h300, 'h33f, 16, 1, 8);
  join_none
  repeat (600) @(posedge clk);
  keep_partial_rounds('h40, 127, long_chunks, 0);
  keep_partial_rounds('h60, 1, short_chunks, 0);
  keep_partial_rounds('h64, 3, short_chunks, 1);
  background_stop();

  bg_run = 1;
  keep_hp_run = 1;
  fork
    keep_hp_stream(6, 'h40, 2, 0);
    keep_big_writes(2, 6, 'h300, 'h33f, 16);
  join_none
  repeat (200) @(posedge clk);
  for (int n = 0; n < 16; n++) begin
    w = make(0, 1, bank_row_addr(1, 'h10, 64 * n), 1, 4, BURST_INCR, 2, 0);
    send(w);
    writes.push_back(w);
    if (n == 8) begin
      logic [31:0] status;
      reg_read(REG_Q_STATUS, status);
      $display("%0d: Q_STATUS %h", cycle, status);
    end
    repeat (100) @(posedge clk);
  end

  // the last write gets its two AGE_CAP under the stream as well, if its AW is taken
  stream_end = cycle + 4 * age_cap;
  while ((w.accept_cycle == 0 || cycle < w.accept_cycle + 2 * age_cap + 16) && cycle < stream_end) @(posedge clk);
  keep_hp_run = 0;
  bg_run = 0;
  keep_check_within(writes, 2 * age_cap, "bank 1 write");
  wait_done(8000);
  keep_watch_run = 0;
  foreach (writes[i]) begin
    $display("bank 1 write %0d: presented at %0d, accepted at %0d, B at %0d", i, writes[i].present_cycle,
             writes[i].accept_cycle, writes[i].done_cycle);
  end
endtask

// 16-beat writes to a bank
task automatic keep_big_writes(input int port, input int bank, input int row_lo, input int row_hi,
                               input int open_max);
  fly_tb_txn open[$];
  int n;
  n = 0;
  while (bg_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < open_max) begin
      fly_tb_txn t;
      t = make(port, 1, bank_row_addr(bank, $urandom_range(row_lo, row_hi), $urandom_range(0, 15) * 256), 15, 4,
               BURST_INCR, n % 4, 0);
      send(t);
      open.push_back(t);
      n++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// 2 KB high-priority reads from port 1. The switch test spaces them, because back-to-back reads of one bank hold
// its best-effort reads past the age cap, which hp_stream_age_cap already shows.
task automatic keep_hp_stream(input int bank, input int row, input int open_max = 1, input int gap = 50);
  fly_tb_txn open[$];
  int n;
  n = 0;
  while (keep_hp_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < open_max) begin
      fly_tb_txn t;
      t = make(1, 0, bank_row_addr(bank, row + n % 4), 127, 4, BURST_INCR, 12 + n % 2, 15);
      send(t);
      open.push_back(t);
      n++;
      if (gap > 0) begin
        while (!t.done) @(posedge clk);
        repeat ($urandom_range(gap, 3 * gap)) @(posedge clk);
      end
    end else begin
      @(posedge clk);
    end
  end
endtask

task automatic keep_after_hp_handshake();
  longint seen;
  seen = ar_hs_cycle[1];
  while (ar_hs_cycle[1] == seen) @(posedge clk);
  repeat (20) @(posedge clk);
endtask

// switches and self-refresh while a read keeps its bank
task automatic test_hp_marks_switch();
  int targets[4] = '{1, 0, 2, 0};
  watchdog_cycles = 200000;
  marks_setup();
  for (int r = 0; r < 4; r++) prefill(bank_row_addr(2, 'h40 + r), 4096);
  keep_watch(KEEP_OPEN_LIMIT);
  bg_run = 1;
  keep_hp_run = 1;
  fork
    keep_load(0, 2, 'h100, 'h1ff, 8, 1, 0);
    keep_load(2, 2, 'h100, 'h1ff, 8, 1, 0);
    keep_hp_stream(2, 'h40);
  join_none
  repeat (600) @(posedge clk);

  foreach (targets[n]) begin
    longint duration;
    bit abort;
    keep_after_hp_handshake();
    switch_to(targets[n], duration, abort, n % 2 == 0);
    $display("%0d: switch to set point %0d from %s in %0d cycles%s", cycle, targets[n],
             n % 2 == 0 ? "SEQ_CTRL.FC_REQ" : "the request port", duration, abort ? ", aborted" : "");
    if (abort) tb_error($sformatf("switch to set point %0d aborted with traffic", targets[n]));
    check_active_sp(active_sp);
    repeat (400) @(posedge clk);

    keep_after_hp_handshake();
    reg_write(REG_PWR_CTRL, 32'h1);
    repeat (400) @(posedge clk);
    reg_write(REG_PWR_CTRL, 32'h0);
    $display("%0d: self-refresh request of rank 0 cleared", cycle);
    repeat (400) @(posedge clk);
  end

  keep_hp_run = 0;
  background_stop();
  keep_watch_run = 0;
  check_active_sp(0);
endtask

task automatic run_test_keep(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hp_rready_blip": test_hp_rready_blip();
    "hp_two_port_stall": test_hp_two_port_stall();
    "hp_same_id_hp_none": test_hp_same_id_hp_none();
    "hp_marks_writes": test_hp_marks_writes();
    "hp_marks_switch": test_hp_marks_switch();
    default: found = 1'b0;
  endcase
endtask
