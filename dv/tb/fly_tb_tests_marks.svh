// rows and banks of the reset map
localparam logic [AXI_ADDR_W-1:0] MARKS_ROW_STEP = 34'h8000;
localparam logic [AXI_ADDR_W-1:0] MARKS_BANK_STEP = 34'h1000;

localparam int MARKS_HANG_LIMIT = 4000;

// best-effort read slots of one port and channel
localparam int MARKS_BE_SLOTS = SLOTS - SLOTS_HP;

function automatic logic [AXI_ADDR_W-1:0] bank_row_addr(int bank, int row, int offset = 0);
  return AXI_ADDR_W'(row) * MARKS_ROW_STEP + AXI_ADDR_W'(bank) * MARKS_BANK_STEP + AXI_ADDR_W'(offset);
endfunction

// per-bank refresh, reset map and timing, R and B taken at once
task automatic marks_setup();
  bring_up(0);
  reg_write(REG_DEV, 32'h0000_1004);
  dev_cfg.ref_per_bank = 1;
  reg_write(REG_CTRL, 32'h1);
  set_pacing(100, 100, 100);
endtask

function automatic void marks_expect_loc(logic [AXI_ADDR_W-1:0] addr, int bank, int row, int ch);
  dram_loc_t loc;
  loc = map_addr(addr);
  if (loc.addr.bank != BANK_W'(bank) || loc.addr.row != ROW_W'(row) || loc.ch != CH_W'(ch) ||
      loc.addr.rank != 0) begin
    tb_error($sformatf("address %h maps to ch%0d rank %0d bank %0d row %h, expected ch%0d bank %0d row %h", addr,
                       loc.ch, loc.addr.rank, loc.addr.bank, loc.addr.row, ch, bank, row));
  end
endfunction

// a hang leaves nothing to wait for, so the test stops at the first one
task automatic marks_hang(input string what);
  tb_error(what);
  ref_model.report_open();
  $fatal(1, "TEST %s FAILED at the first hang", test_name);
endtask

// waits until every transaction of the list has completed, each within limit cycles of its handshake
task automatic marks_wait(input fly_tb_txn txns[$], input longint limit);
  longint start;
  bit open;
  bit hung;
  start = cycle;
  hung = 0;
  do begin
    @(posedge clk);
    open = 0;
    foreach (txns[i]) begin
      if (txns[i].done) continue;
      open = 1;
      if (cycle - (txns[i].accept_cycle > 0 ? txns[i].accept_cycle : start) > limit) hung = 1;
    end
  end while (open && !hung);
  if (hung) marks_hang($sformatf("transactions open for more than %0d cycles", limit));
endtask

// one best-effort read of a bank and a high-priority 2 KB read of another row of it with the same id, the
// second presented gap cycles after the first. fillers are one-chunk best-effort reads of other ids to other
// rows of the bank, sent ahead of both on the same port and channel.
task automatic marks_same_id_round(input int bank, input int older_row, input int burst_row, input int ch,
                                   input int id, input int gap, input int fillers);
  fly_tb_txn txns[$];
  fly_tb_txn other;
  fly_tb_txn older;
  fly_tb_txn burst;
  for (int n = 0; n < fillers; n++) begin
    fly_tb_txn filler;
    filler = make(0, 0, bank_row_addr(bank, older_row + 1 + n, ch * 32 + 64 * n), 1, 4, BURST_INCR, n, 0);
    marks_expect_loc(filler.addr, bank, older_row + 1 + n, ch);
    txns.push_back(filler);
  end
  other = make(1, 0, bank_row_addr(bank, burst_row, 2048 + ch * 32), 0, 4, BURST_INCR, 5, 0);
  older = make(0, 0, bank_row_addr(bank, older_row, ch * 32), 0, 4, BURST_INCR, id, 0);
  burst = make(0, 0, bank_row_addr(bank, burst_row), 127, 4, BURST_INCR, id, 15);
  burst.delay = gap - 1;
  marks_expect_loc(other.addr, bank, burst_row, ch);
  marks_expect_loc(older.addr, bank, older_row, ch);
  txns.push_back(other);
  txns.push_back(older);
  txns.push_back(burst);
  foreach (txns[i]) send(txns[i]);
  marks_wait(txns, MARKS_HANG_LIMIT);
  $display("bank %0d: older read accepted at %0d done at %0d, burst accepted at %0d done at %0d", bank,
           older.accept_cycle, older.done_cycle, burst.accept_cycle, burst.done_cycle);
endtask

// the reported input first, then rounds over the banks with the rows written and the gap varied
task automatic hp_same_id(input int fillers);
  watchdog_cycles = 120000;
  marks_setup();
  marks_same_id_round(1, 'h200, 'h40, 0, fillers > 0 ? fillers : 3, 1, fillers);
  for (int round = 0; round < 8; round++) begin
    int bank;
    int older_row;
    int burst_row;
    bank = round;
    older_row = 'h100 + 16 * round;
    burst_row = 'h80 + round;
    prefill(bank_row_addr(bank, burst_row), 4096);
    for (int n = 0; n <= fillers; n++) prefill(bank_row_addr(bank, older_row + n), 4096);
    repeat (300) @(posedge clk);
    marks_same_id_round(bank, older_row, burst_row, round % 2, fillers + (3 + round) % (16 - fillers), 1 + round % 4,
                        fillers);
  end
endtask

task automatic test_hp_same_id_older();
  hp_same_id(0);
endtask

task automatic test_hp_same_id_slots();
  hp_same_id(MARKS_BE_SLOTS);
endtask

// queued with traffic off after the rows are written: a best-effort read of bank 1 with ID 7, ten one-chunk reads of ID 7 that fill the
// best-effort slots of channel 1, a high-priority read of ID 7 on bank 2 that takes the high-priority slots of
// channel 1, and a 2 KB high-priority read of bank 1 with ID 3, whose chunks on channel 1 need those slots
task automatic test_hp_marks_slot_cycle();
  fly_tb_txn txns[$];
  watchdog_cycles = 100000;
  marks_setup();
  for (int r = 0; r < MARKS_BE_SLOTS; r++) begin
    marks_expect_loc(bank_row_addr(2, r, 32), 2, r, 1);
    prefill(bank_row_addr(2, r), 4096);
  end
  marks_expect_loc(bank_row_addr(1, 'h200), 1, 'h200, 0);
  marks_expect_loc(bank_row_addr(2, 'h10, 32), 2, 'h10, 1);
  prefill(bank_row_addr(1, 'h200), 4096);
  prefill(bank_row_addr(1, 'h40), 4096);
  prefill(bank_row_addr(2, 'h10), 4096);
  repeat (300) @(posedge clk);
  reg_write(REG_CTRL, 32'h0);
  txns.push_back(make(0, 0, bank_row_addr(1, 'h200), 1, 4, BURST_INCR, 7, 0));
  for (int n = 0; n < MARKS_BE_SLOTS; n++) txns.push_back(make(0, 0, bank_row_addr(2, n, 32), 1, 4, BURST_INCR, 7, 0));
  txns.push_back(make(0, 0, bank_row_addr(2, 'h10, 32), 23, 4, BURST_INCR, 7, 15));
  txns.push_back(make(0, 0, bank_row_addr(1, 'h40), 127, 4, BURST_INCR, 3, 15));
  foreach (txns[i]) send(txns[i]);
  while (txns[txns.size() - 1].accept_cycle == 0) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL, 32'h1);
  marks_wait(txns, MARKS_HANG_LIMIT);
endtask

// queued with traffic off after the rows are written, as in hp_marks_slot_cycle, but with the read without marks
// younger than the 2 KB read. Port 1 marks bank 1 on channel 0 with two 2 KB reads of its own. On port 0 a
// best-effort read of bank 1 with ID 7 and ten one-chunk reads of ID 7 that fill the best-effort slots of
// channel 1 go first. A three-chunk high-priority read of ID 3 is then followed at once by a 2 KB high-priority
// read of ID 3 on bank 1, which is given marks, and by a high-priority read of ID 7 on bank 2, which is given
// none. The lane takes the ID 7 read first, in the cycle the three-chunk read ends its split, because the 2 KB
// read's split order is set only at the next edge.
task automatic test_hp_marks_younger_slots();
  fly_tb_txn txns[$];
  fly_tb_txn older;
  watchdog_cycles = 100000;
  marks_setup();
  for (int r = 0; r < MARKS_BE_SLOTS; r++) begin
    marks_expect_loc(bank_row_addr(2, r, 32), 2, r, 1);
    prefill(bank_row_addr(2, r), 4096);
  end
  marks_expect_loc(bank_row_addr(1, 'h200), 1, 'h200, 0);
  marks_expect_loc(bank_row_addr(1, 'h40), 1, 'h40, 0);
  marks_expect_loc(bank_row_addr(3, 'h20), 3, 'h20, 0);
  prefill(bank_row_addr(1, 'h200), 4096);
  prefill(bank_row_addr(1, 'h40), 4096);
  prefill(bank_row_addr(2, 'h10), 4096);
  prefill(bank_row_addr(3, 'h20), 4096);
  repeat (300) @(posedge clk);
  reg_write(REG_CTRL, 32'h0);
  txns.push_back(make(1, 0, bank_row_addr(1, 'h40), 127, 4, BURST_INCR, 0, 15));
  txns.push_back(make(1, 0, bank_row_addr(1, 'h40), 127, 4, BURST_INCR, 0, 15));
  txns.push_back(make(0, 0, bank_row_addr(1, 'h200), 1, 4, BURST_INCR, 7, 0));
  for (int n = 0; n < MARKS_BE_SLOTS; n++) txns.push_back(make(0, 0, bank_row_addr(2, n, 32), 1, 4, BURST_INCR, 7, 0));

  // the best-effort split ends before the three-chunk read arrives
  older = make(0, 0, bank_row_addr(3, 'h20), 5, 4, BURST_INCR, 3, 15);
  older.delay = 40;
  txns.push_back(older);
  txns.push_back(make(0, 0, bank_row_addr(1, 'h40), 127, 4, BURST_INCR, 3, 15));
  txns.push_back(make(0, 0, bank_row_addr(2, 'h10, 32), 23, 4, BURST_INCR, 7, 15));
  foreach (txns[i]) send(txns[i]);

  while (txns[txns.size() - 1].accept_cycle == 0) @(posedge clk);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL, 32'h1);
  marks_wait(txns, MARKS_HANG_LIMIT);
endtask

// port 0 sends 24 2 KB high-priority reads of one row at once, and port 1 then reads another row of the bank.
// Over AGE_CAP the best-effort read goes ahead of the stream after the age escape's 16 high-priority CAS, so it
// must complete within two AGE_CAP of its handshake, as in hp_rready_held.
task automatic test_hp_stream_age_cap();
  logic [31:0] sched0;
  longint limit;
  fly_tb_txn late;
  watchdog_cycles = 100000;
  marks_setup();
  reg_read(REG_SCHED0, sched0);
  limit = 2 * longint'(sched0[9:0]);
  prefill(bank_row_addr(1, 'h40), 4096);
  prefill(bank_row_addr(1, 'h200), 4096);
  repeat (300) @(posedge clk);
  for (int n = 0; n < 24; n++) send(make(0, 0, bank_row_addr(1, 'h40), 127, 4, BURST_INCR, 12 + n % 4, 15));
  repeat (30) @(posedge clk);
  late = make(1, 0, bank_row_addr(1, 'h200), 1, 4, BURST_INCR, 0, 0);
  send(late);
  wait_txn(late, 8000);
  if (late.done) begin
    $display("%s: %0d cycles from its handshake at %0d", late.describe(), late.done_cycle - late.accept_cycle,
             late.accept_cycle);
    if (late.done_cycle - late.accept_cycle > limit) begin
      tb_error($sformatf("%s took %0d cycles against the limit %0d", late.describe(),
                         late.done_cycle - late.accept_cycle, limit));
    end
  end
  wait_done(20000);
endtask

// random traffic of both classes on a few ids per port, over a few banks and rows
localparam int MARKS_RANDOM_ROWS = 8;
localparam int MARKS_RANDOM_BANKS = 2;
localparam int MARKS_RANDOM_ROW0 = 'h80;
localparam int MARKS_RANDOM_OPEN = 12;
localparam longint MARKS_RANDOM_LIMIT = 20000;

bit     marks_random_run;
bit     marks_random_hung;
longint marks_random_worst;

function automatic fly_tb_txn marks_random_txn(int port);
  fly_tb_txn t;
  int kind;
  int len;
  longint bytes;
  longint offset;
  logic [AXI_ADDR_W-1:0] page;
  kind = $urandom_range(99);
  page = bank_row_addr($urandom_range(0, MARKS_RANDOM_BANKS - 1),
                       MARKS_RANDOM_ROW0 + $urandom_range(0, MARKS_RANDOM_ROWS - 1));
  if (kind < 25) begin
    case ($urandom_range(3))
      0: len = 127;
      1: len = 63;
      2: len = 31;
      default: len = $urandom_range(0, 7);
    endcase
  end else begin
    len = $urandom_range(0, 15);
  end
  bytes = longint'(len + 1) * 16;
  offset = longint'($urandom_range(0, int'(4096 - bytes))) / 16 * 16;
  t = make(port, kind >= 70, page + AXI_ADDR_W'(offset), len, 4, BURST_INCR, $urandom_range(0, 3),
           kind < 25 ? 15 : 0);
  return t;
endfunction

task automatic marks_random_port(input int port, input int count);
  fly_tb_txn open[$];
  int issued;
  issued = 0;
  while (issued < count && marks_random_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (!open[i].done) continue;
      if (open[i].done_cycle - open[i].accept_cycle > marks_random_worst) begin
        marks_random_worst = open[i].done_cycle - open[i].accept_cycle;
      end
      open.delete(i);
    end
    if (open.size() < MARKS_RANDOM_OPEN) begin
      fly_tb_txn t;
      t = marks_random_txn(port);
      send(t);
      open.push_back(t);
      issued++;
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end else begin
      @(posedge clk);
    end
  end
endtask

// any transaction open past the limit stops the stimulus
task automatic marks_random_watch();
  while (marks_random_run) begin
    repeat (64) @(posedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < (1 << AXI_ID_W); i++) begin
        for (int k = 0; k < ref_model.rd_open[p][i].size(); k++) begin
          if (cycle - ref_model.rd_open[p][i][k].accept_cycle > MARKS_RANDOM_LIMIT) marks_random_hung = 1;
        end
      end
      for (int k = 0; k < ref_model.wr_open[p].size(); k++) begin
        if (cycle - ref_model.wr_open[p][k].accept_cycle > MARKS_RANDOM_LIMIT) marks_random_hung = 1;
      end
    end
    if (marks_random_hung) marks_random_run = 0;
  end
endtask

task automatic test_hp_same_id_random();
  int count;
  if (!$value$plusargs("COUNT=%d", count)) count = 600;
  watchdog_cycles = 400000;
  marks_setup();
  for (int b = 0; b < MARKS_RANDOM_BANKS; b++) begin
    for (int r = 0; r < MARKS_RANDOM_ROWS; r++) prefill(bank_row_addr(b, MARKS_RANDOM_ROW0 + r), 4096);
  end
  marks_random_run = 1;
  marks_random_hung = 0;
  marks_random_worst = 0;
  fork
    marks_random_watch();
  join_none
  fork
    marks_random_port(0, count);
    marks_random_port(1, count);
    marks_random_port(2, count);
  join
  while (marks_random_run && completed() < sent) @(posedge clk);
  marks_random_run = 0;
  if (marks_random_hung) begin
    marks_hang($sformatf("transactions open for more than %0d cycles, %0d of %0d completed", MARKS_RANDOM_LIMIT,
                         completed(), sent));
  end

  // a late beat or response would find no open transaction
  repeat (500) @(posedge clk);
  $display("%0d transactions completed, %0d bytes checked, the slowest in %0d cycles", completed(),
           ref_model.bytes_checked, marks_random_worst);
endtask

// port 0 holds rready low through its own high-priority 2 KB read while port 1 reads four other rows of its
// bank. Over AGE_CAP the four go ahead of row hits, so their row cycles, a per-bank refresh and their data fit
// in one more AGE_CAP: each must complete within two AGE_CAP of its handshake, and port 0 holds R for eight,
// so the four complete while R is still held.
task automatic test_hp_rready_held();
  logic [31:0] sched0;
  longint age_cap;
  longint limit;
  longint hold;
  watchdog_cycles = 100000;
  marks_setup();
  reg_read(REG_SCHED0, sched0);
  age_cap = longint'(sched0[9:0]);
  limit = 2 * age_cap;
  hold = 8 * age_cap;
  for (int round = 0; round < 2; round++) begin
    int bank;
    fly_tb_txn burst;
    fly_tb_txn reads[$];
    longint release_cycle;
    bank = 2 + 3 * round;
    for (int r = 0; r <= 4; r++) prefill(bank_row_addr(bank, 'h40 + r), 4096);
    repeat (300) @(posedge clk);

    rready_pct[0] = 0;
    burst = make(0, 0, bank_row_addr(bank, 'h40), 127, 4, BURST_INCR, 12, 15);
    send(burst);
    while (burst.accept_cycle == 0) @(posedge clk);
    repeat (32) @(posedge clk);
    for (int n = 0; n < 4; n++) begin
      fly_tb_txn r;
      r = make(1, 0, bank_row_addr(bank, 'h41 + n, 32 * ((n + round) % 2) + 256 * n), 1, 4, BURST_INCR, n, 0);
      marks_expect_loc(r.addr, bank, 'h41 + n, (n + round) % 2);
      send(r);
      reads.push_back(r);
    end
    while (cycle < burst.accept_cycle + hold) @(posedge clk);
    release_cycle = cycle;
    rready_pct[0] = 100;
    foreach (reads[i]) begin
      if (!reads[i].done) begin
        tb_error($sformatf("%s accepted at %0d still open when port 0 took R again at %0d, %0d cycles later",
                           reads[i].describe(), reads[i].accept_cycle, release_cycle,
                           release_cycle - reads[i].accept_cycle));
      end else begin
        $display("%s: %0d cycles from its handshake at %0d", reads[i].describe(),
                 reads[i].done_cycle - reads[i].accept_cycle, reads[i].accept_cycle);
        if (reads[i].done_cycle - reads[i].accept_cycle > limit) begin
          tb_error($sformatf("%s took %0d cycles against the limit %0d", reads[i].describe(),
                             reads[i].done_cycle - reads[i].accept_cycle, limit));
        end
      end
    end
    wait_txn(burst, 4000);
    wait_done(4000);
  end
endtask

// 2 KB high-priority reads of rows 0x40 to 0x47 of bank 3, one at a time, while every port keeps one-chunk
// best-effort reads and writes open to the other rows of the bank
localparam int MARKS_HP_ROW0 = 'h40;
localparam int MARKS_HP_ROWS = 8;

task automatic marks_bank3_load(input int port);
  fly_tb_txn open[$];
  while (bg_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < CONFLICT_OPEN) begin
      fly_tb_txn t;
      int row;
      do row = $urandom_range(0, 1023); while (row >= MARKS_HP_ROW0 && row < MARKS_HP_ROW0 + MARKS_HP_ROWS);
      t = make(port, $urandom_range(1), bank_row_addr(3, row, $urandom_range(0, 127) * 32), 1, 4, BURST_INCR,
               $urandom_range(0, 11), 0);
      send(t);
      open.push_back(t);
    end else begin
      @(posedge clk);
    end
  end
endtask

// commands of bank 3 and refreshes on both channels while a read was open
function automatic string marks_bank3_commands(fly_tb_txn t);
  string seen;
  seen = "";
  for (int ch = 0; ch < NUM_CH; ch++) begin
    seen = {seen, $sformatf(" ch%0d:", ch)};
    foreach (regress_cmd_log[ch][i]) begin
      regress_cmd_t c;
      c = regress_cmd_log[ch][i];
      if (c.cycle < t.accept_cycle || c.cycle > t.done_cycle || !c.cs[0]) continue;
      if (c.code inside {CMD_REFPB, CMD_REFAB, CMD_PREAB} ||
          (c.bank == 3 && c.code inside {CMD_ACT, CMD_PRE, CMD_WR, CMD_MWR})) begin
        seen = {seen, $sformatf(" %0d:%s/b%0d", c.cycle, c.code.name(), c.bank)};
      end
    end
  end
  return seen;
endfunction

// rows of bank 3 from 0x40 on (0x40 to 0x47 by default), at the given set point, and the same 2 KB read on the
// idle controller, the best of three
task automatic rows_setup(input int sp, output longint unloaded, input int rows = MARKS_HP_ROWS);
  longint one;
  marks_setup();
  for (int r = 0; r < rows; r++) begin
    marks_expect_loc(bank_row_addr(3, MARKS_HP_ROW0 + r), 3, MARKS_HP_ROW0 + r, 0);
    prefill(bank_row_addr(3, MARKS_HP_ROW0 + r), 4096);
  end

  if (sp != active_sp) begin
    longint duration;
    bit abort;
    switch_to(sp, duration, abort);
    if (abort) tb_error($sformatf("idle switch to set point %0d aborted", sp));
    check_active_sp(sp);
  end

  unloaded = 100000;
  for (int n = 0; n < 3; n++) begin
    repeat (300) @(posedge clk);
    hp_read(1, bank_row_addr(3, MARKS_HP_ROW0), 127, 12 + n, one);
    if (one < unloaded) unloaded = one;
  end
  $display("set point %0d: unloaded 2 KB high-priority read %0d cycles, bound %0d", sp, unloaded,
           unloaded + regress_slack(sp));
endtask

function automatic void rows_mr4_all(int code);
  mr4_code = {NUM_RANKS * 2{8'(code)}};
endfunction

// best-effort load of bank 3 from every port, with the command log on
task automatic rows_load();
  regress_cmd_log_on = 1;
  bg_run = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    fork
      automatic int port = p;
      marks_bank3_load(port);
    join_none
  end
  repeat (600) @(posedge clk);
endtask

task automatic test_hp_2k_rows_refresh(input int mr4_default = -1, input int sp = 0,
                                       input string name = "hp_2k_rows_refresh");
  int count;
  longint unloaded;
  longint bound;
  longint worst;
  longint one;
  int misses;
  int mr4;
  if (!$value$plusargs("COUNT=%d", count)) count = 80;
  if (!$value$plusargs("MR4_CODE=%d", mr4)) mr4 = mr4_default;
  watchdog_cycles = 400000;
  rows_setup(sp, unloaded);
  bound = unloaded + regress_slack(sp);

  // a hotter device, polled every 64 cycles, scales the refresh interval by its entry of the reset MR4 table
  if (mr4 >= 0) begin
    rows_mr4_all(mr4);
    reg_write(REG_REF, 32'h0004_0028);
  end

  rows_load();
  worst = 0;
  misses = 0;
  for (int n = 0; n < count; n++) begin
    fly_tb_txn t;
    t = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + n % MARKS_HP_ROWS), 127, 4, BURST_INCR, 12 + n % 4, 15);
    send(t);
    wait_txn(t);
    one = t.done ? t.done_cycle - t.accept_cycle : 100000;
    if (one > bound) begin
      misses++;
      $display("%0d: 2 KB high-priority read of row %0h accepted at %0d took %0d cycles, commands%s", cycle,
               MARKS_HP_ROW0 + n % MARKS_HP_ROWS, t.accept_cycle, one, marks_bank3_commands(t));
    end
    if (one > worst) worst = one;
    repeat ($urandom_range(200, 400)) @(posedge clk);
  end
  background_stop();
  regress_cmd_log_on = 0;
  $display("%0d of %0d reads past the bound", misses, count);
  figure(mr4 >= 0 ? $sformatf("%s_mr4_%0d_latency", name, mr4) : $sformatf("%s_latency", name), worst, bound);
endtask

// refresh debt of rank 0 of each channel as REF_STATUS shows it, and the cycle of its last rise
int     two_channel_debt[NUM_CH];
longint two_channel_rise[NUM_CH];

task automatic two_channel_debt_watch();
  logic [31:0] status;
  while (bg_run) begin
    reg_read(REG_REF_STATUS, status);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      int debt;
      debt = int'($signed(status[8 * ch +: 4]));
      if (debt > two_channel_debt[ch]) two_channel_rise[ch] = cycle;
      two_channel_debt[ch] = debt;
    end
  end
endtask

// one-chunk best-effort reads of bank 3 on one channel, 24 open, each to a new row or all to one row
task automatic two_channel_load(input int port, input int ch, input int row);
  fly_tb_txn open[$];
  int n;
  n = 0;
  while (bg_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < CONFLICT_OPEN) begin
      fly_tb_txn t;
      t = make(port, 0, bank_row_addr(3, row >= 0 ? row : 'h100 + n % 512, (n % 64) * 64 + ch * 32), 1, 4,
               BURST_INCR, n % 12, 0);
      send(t);
      open.push_back(t);
      n++;
    end else begin
      @(posedge clk);
    end
  end
endtask

task automatic test_hp_2k_two_channel_refresh();
  localparam int ROUNDS = 4;
  longint interval;
  longint unloaded;
  longint worst;
  longint one;
  longint anchor;
  logic [31:0] status;
  int misses;
  watchdog_cycles = 100000;
  interval = longint'(tim_bank[0].refi_pb);
  rows_setup(0, unloaded, 1);

  // channel 0 keeps other rows of bank 3 busy, so bank 3 is the last of each of its rounds
  regress_cmd_log_on = 1;
  bg_run = 1;
  fork
    two_channel_load(0, 0, -1);
  join_none

  // channel 1 idles into self-refresh, so that its interval restarts where the bench wakes it
  reg_write(REG_PWR, 32'h0001_0000);
  do reg_read(REG_REF_STATUS, status); while (!status[24]);
  two_channel_debt = '{default: 0};
  fork
    two_channel_debt_watch();
  join_none

  // a rise of channel 0 to 1 that stays unpaid means only bank 3 is left in its round. waking channel 1 200
  // cycles later puts its expiries about that far behind, and its exit debt of eight, paid down to bank 3,
  // leaves it one unit below channel 0 between the two expiries
  do begin
    wait (two_channel_debt[0] == 1);
    anchor = two_channel_rise[0];
    repeat (20) @(posedge clk);
  end while (two_channel_debt[0] != 1 || two_channel_rise[0] != anchor);
  while (cycle < anchor + 200) @(posedge clk);

  // channel 1 reads the high-priority row itself, so the read finds it open there
  fork
    two_channel_load(2, 1, MARKS_HP_ROW0);
  join_none
  reg_write(REG_PWR, 32'h0);

  // the read lands while channel 0 owes 7, which forces its REFpb before the read's ACT, and 130 to 190
  // cycles before channel 1 rises from 6 to 7, which forces a REFpb that closes the read's open row there
  worst = 0;
  misses = 0;
  for (int n = 0; n < ROUNDS; n++) begin
    fly_tb_txn t;
    longint due;
    due = cycle + 10 * interval;
    while (!(two_channel_debt[0] == 7 && two_channel_debt[1] == 6) && cycle < due) @(posedge clk);
    if (two_channel_debt[0] == 7 && two_channel_debt[1] == 6) begin
      due = two_channel_rise[1] + interval - 130 - 20 * n;
      if (due <= two_channel_rise[0] || due <= cycle) begin
        tb_error($sformatf("%0d: channel 1 rises at %0d, too close after channel 0 at %0d", cycle,
                           two_channel_rise[1] + interval, two_channel_rise[0]));
      end
      while (cycle < due) @(posedge clk);
    end else if (n == 0) begin
      tb_error($sformatf("%0d: debts %0d and %0d, the refresh rounds were not lined up", cycle,
                         two_channel_debt[0], two_channel_debt[1]));
    end else begin
      // after a changed refresh of an earlier round the read still runs, and only the bound decides
      $display("%0d: debts %0d and %0d, read sent without the line-up", cycle, two_channel_debt[0],
               two_channel_debt[1]);
    end
    t = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0), 127, 4, BURST_INCR, 12 + n, 15);
    send(t);
    wait_txn(t);
    one = t.done ? t.done_cycle - t.accept_cycle : 100000;
    if (one > unloaded + regress_slack(0)) begin
      misses++;
      $display("%0d: 2 KB high-priority read accepted at %0d took %0d cycles, commands%s", cycle, t.accept_cycle,
               one, marks_bank3_commands(t));
    end
    if (one > worst) worst = one;
    repeat (300) @(posedge clk);
  end
  background_stop();
  regress_cmd_log_on = 0;
  $display("%0d of %0d reads past the bound", misses, ROUNDS);
  figure("hp_2k_two_channel_refresh_latency", worst, unloaded + regress_slack(0));
endtask

task automatic run_test_marks(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hp_same_id_older": test_hp_same_id_older();
    "hp_same_id_slots": test_hp_same_id_slots();
    "hp_same_id_random": test_hp_same_id_random();
    "hp_rready_held": test_hp_rready_held();
    "hp_marks_slot_cycle": test_hp_marks_slot_cycle();
    "hp_marks_younger_slots": test_hp_marks_younger_slots();
    "hp_stream_age_cap": test_hp_stream_age_cap();
    "hp_2k_rows_refresh": test_hp_2k_rows_refresh();
    "hp_2k_rows_refresh_hot": test_hp_2k_rows_refresh(5);
    "hp_2k_two_channel_refresh": test_hp_2k_two_channel_refresh();
    default: found = 1'b0;
  endcase
endtask
