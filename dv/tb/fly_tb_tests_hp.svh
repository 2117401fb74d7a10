localparam logic [AXI_ADDR_W-1:0] HP_BASE = 34'h0020_0000;
localparam longint HP_SPAN = 32768;

// per-bank refresh, as the bound is stated for it
task automatic hp_setup();
  marks_setup();
  prefill(HP_BASE, HP_SPAN);
endtask

task automatic hp_read(input int port, input logic [AXI_ADDR_W-1:0] addr, input int len, input int id,
                       output longint latency);
  fly_tb_txn t;
  t = make(port, 0, addr, len, 4, BURST_INCR, id, 15);
  send(t);
  wait_txn(t);
  latency = t.done ? t.done_cycle - t.accept_cycle : 100000;
endtask

// the best of a few lone reads to precharged banks
task automatic hp_unloaded(input int len, output longint latency);
  longint one;
  latency = 100000;
  for (int n = 0; n < 3; n++) begin
    repeat (200) @(posedge clk);
    hp_read(0, HP_BASE + AXI_ADDR_W'(n * 4096 + 2048), len, 15, one);
    if (one < latency) latency = one;
  end
  $display("unloaded high-priority read of %0d beats: %0d cycles", len + 1, latency);
endtask

// a chunk-aligned burst start that keeps the burst inside its 4 KB page
function automatic logic [AXI_ADDR_W-1:0] hp_random_addr(int len);
  longint bytes;
  longint page;
  bytes = longint'(len + 1) * 16;
  page = longint'($urandom % (HP_SPAN / 4096)) * 4096;
  return HP_BASE + AXI_ADDR_W'(page + ($urandom % (4096 - bytes + 1)) / 32 * 32);
endfunction

// high-priority reads on port 0 under random best-effort load from every port
task automatic hp_under_load(input string name, input int len, input int count, input int max_open);
  longint unloaded;
  longint worst;
  longint one;
  hp_setup();
  hp_unloaded(len, unloaded);
  for (int p = 1; p < NUM_PORTS; p++) rready_pct[p] = 60;
  background(HP_BASE, HP_SPAN, max_open, '1, 15);
  repeat (500) @(posedge clk);
  worst = 0;
  for (int n = 0; n < count; n++) begin
    logic [AXI_ADDR_W-1:0] a;
    a = hp_random_addr(len);
    hp_read(0, a, len, 12 + n % 4, one);
    if (one > unloaded + regress_slack(0)) $display("%0d: high-priority read of %h took %0d cycles", cycle, a, one);
    if (one > worst) worst = one;
    repeat ($urandom_range(10, 80)) @(posedge clk);
  end
  background_stop();
  figure(name, worst, unloaded + regress_slack(0));
endtask

task automatic test_hp_latency();
  hp_under_load("hp_latency", 1, 40, 64);
endtask

task automatic test_hp_long_read();
  hp_under_load("hp_long_read_latency", 127, 8, 64);
endtask

// 2 KB high-priority reads of one row while every port keeps one-chunk best-effort reads and writes open to its
// bank, the given share of them to the same row and the rest to other rows
task automatic hp_long_read_bank(input string name, input int hit_pct);
  localparam longint ROW_BYTES = 32768;
  localparam int LOAD_ROWS = 8;
  localparam int OPEN_PER_PORT = 24;
  logic [AXI_ADDR_W-1:0] bank3;
  logic [AXI_ADDR_W-1:0] target;
  longint unloaded;
  longint worst;
  longint one;
  hp_setup();
  bank3 = HP_BASE + AXI_ADDR_W'(3 * 4096);
  target = bank3;
  for (int k = 0; k <= LOAD_ROWS; k++) prefill(bank3 + AXI_ADDR_W'(k * ROW_BYTES), 4096);
  repeat (200) @(posedge clk);
  hp_read(1, target, 127, 12, unloaded);
  $display("unloaded 2 KB high-priority read of bank 3: %0d cycles", unloaded);
  repeat (200) @(posedge clk);
  bg_run = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    fork
      automatic int port = p;
      begin
        fly_tb_txn open[$];
        while (bg_run) begin
          fly_tb_txn t;
          logic [AXI_ADDR_W-1:0] a;
          if ($urandom_range(99) < hit_pct) a = bank3 + AXI_ADDR_W'($urandom_range(0, 127) * 32);
          else a = bank3 + AXI_ADDR_W'($urandom_range(1, LOAD_ROWS) * ROW_BYTES + $urandom_range(0, 127) * 32);
          t = make(port, $urandom_range(1), a, 1, 4, BURST_INCR, $urandom_range(0, 11), 0);
          send(t);
          open.push_back(t);
          do begin
            @(posedge clk);
            open = open.find(x) with (!x.done);
          end while (bg_run && open.size() >= OPEN_PER_PORT);
        end
      end
    join_none
  end
  regress_cmd_log_on = 1;
  repeat (600) @(posedge clk);
  worst = 0;
  for (int n = 0; n < 40; n++) begin
    fly_tb_txn t;
    t = make(1, 0, target, 127, 4, BURST_INCR, 12 + n % 4, 15);
    send(t);
    wait_txn(t);
    one = t.done ? t.done_cycle - t.accept_cycle : 100000;
    if (one > unloaded + regress_slack(0)) begin
      $display("%0d: high-priority read %0d accepted at %0d took %0d cycles, commands%s", cycle, n, t.accept_cycle,
               one, marks_bank3_commands(t));
    end
    if (one > worst) worst = one;
  end
  regress_cmd_log_on = 0;
  background_stop();
  figure(name, worst, unloaded + regress_slack(0));
endtask

task automatic test_hp_long_read_conflict();
  hp_long_read_bank("hp_long_read_conflict_latency", 0);
endtask

task automatic test_hp_long_read_hits();
  hp_long_read_bank("hp_long_read_hits_latency", 50);
endtask

// a high-priority read of a chunk that a best-effort write has just been acknowledged for
task automatic hp_after_write(input string name, input bit full);
  longint unloaded;
  longint worst;
  longint one;
  fly_tb_txn w;
  hp_setup();
  hp_unloaded(1, unloaded);
  background(HP_BASE, HP_SPAN, 64, 3'b110, 15);
  repeat (500) @(posedge clk);
  worst = 0;
  for (int n = 0; n < 12; n++) begin
    w = make(1 + n % 2, 1, hp_random_addr(1), 1, 4, BURST_INCR, 13);
    if (!full) w.fill(1);
    send(w);
    wait_txn(w);
    hp_read(0, w.addr, 1, 12, one);
    if (one > worst) worst = one;
    repeat ($urandom_range(10, 60)) @(posedge clk);
  end
  background_stop();
  figure(name, worst, unloaded + regress_slack(0));
endtask

task automatic test_hp_raw_partial();
  hp_after_write("hp_raw_partial_latency", 0);
endtask

task automatic test_hp_raw_full();
  hp_after_write("hp_raw_full_latency", 1);
endtask

// best-effort reads from every port pile up on one bank, then a high-priority read on port 0
task automatic test_hp_blocked_be_lane();
  longint unloaded;
  longint worst;
  longint one;
  hp_setup();
  hp_unloaded(1, unloaded);
  worst = 0;
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < 40; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        send(make(p, 0, HP_BASE + AXI_ADDR_W'(((n * 3 + p) % 8) * 34'h1_0000 + (n % 4) * 64), 1, 4, BURST_INCR,
                  n % 12));
      end
    end
    repeat (60) @(posedge clk);
    hp_read(0, HP_BASE + AXI_ADDR_W'(4096 + round * 8192), 1, 12, one);
    if (one > worst) worst = one;
    wait_done();
  end
  figure("hp_blocked_be_lane_latency", worst, unloaded + regress_slack(0));
endtask

// other ports stream row hits to one bank while a high-priority read needs another row there
task automatic test_hp_row_conflict();
  longint unloaded;
  longint worst;
  longint one;
  hp_setup();
  hp_unloaded(1, unloaded);
  worst = 0;
  bg_run = 1;
  fork
    begin
      int n;
      n = 0;
      while (bg_run) begin
        send(make(1 + n % 2, 0, HP_BASE + AXI_ADDR_W'((n * 64) % 4096), 1, 4, BURST_INCR, n % 8));
        n++;
        while (bg_run && sent - completed() >= 40) @(posedge clk);
      end
    end
  join_none
  repeat (300) @(posedge clk);
  for (int n = 0; n < 10; n++) begin
    hp_read(0, HP_BASE + AXI_ADDR_W'(34'h1_0000 * (1 + n % 3) + 64 * n), 1, 12, one);
    if (one > worst) worst = one;
    repeat (50) @(posedge clk);
  end
  background_stop();
  figure("hp_row_conflict_latency", worst, unloaded + regress_slack(0));
endtask

// high-priority read behind a partial write that waits on a best-effort read of the same chunk
task automatic test_hp_promote_chain();
  longint unloaded;
  longint worst;
  longint one;
  fly_tb_txn w;
  hp_setup();
  hp_unloaded(1, unloaded);
  background(HP_BASE, HP_SPAN, 64, 3'b110, 15);
  repeat (400) @(posedge clk);
  worst = 0;
  for (int n = 0; n < 10; n++) begin
    logic [AXI_ADDR_W-1:0] a;
    a = hp_random_addr(1);
    send(make(1, 0, a, 1, 4, BURST_INCR, 3));
    w = make(2, 1, a, 1, 4, BURST_INCR, 4);
    w.fill(1);
    send(w);
    wait_txn(w);
    hp_read(0, a, 1, 12, one);
    if (one > worst) worst = one;
    repeat (40) @(posedge clk);
  end
  background_stop();
  figure("hp_promote_chain_latency", worst, unloaded + regress_slack(0));
endtask

// a steady high-priority stream must not starve best-effort writes
task automatic test_hp_stream_writes();
  longint worst;
  fly_tb_txn writes[$];
  hp_setup();
  bg_run = 1;
  fork
    begin
      int n;
      n = 0;
      while (bg_run) begin
        send(make(0, 0, hp_random_addr(7), 7, 4, BURST_INCR, 12 + n % 4, 15));
        n++;
        while (bg_run && sent - completed() >= 16) @(posedge clk);
      end
    end
  join_none
  repeat (300) @(posedge clk);
  for (int n = 0; n < 40; n++) begin
    fly_tb_txn w;
    w = make(1 + n % 2, 1, hp_random_addr(3), 3, 4, BURST_INCR, n % 8);
    send(w);
    writes.push_back(w);
    repeat (20) @(posedge clk);
  end
  foreach (writes[i]) wait_txn(writes[i], 20000);
  background_stop();
  worst = 0;
  foreach (writes[i]) begin
    if (writes[i].done_cycle - writes[i].present_cycle > worst) worst = writes[i].done_cycle - writes[i].present_cycle;
  end
  $display("worst best-effort write latency under a high-priority stream: %0d cycles", worst);
endtask

// a high-priority read held by its own id must not hold up another high-priority read
task automatic test_hp_id_blocked();
  longint unloaded;
  longint worst;
  longint one;
  fly_tb_txn slow;
  hp_setup();
  hp_unloaded(1, unloaded);
  background(HP_BASE, HP_SPAN, 64, 3'b110, 15);
  repeat (400) @(posedge clk);
  worst = 0;
  for (int n = 0; n < 8; n++) begin
    slow = make(0, 0, hp_random_addr(127), 127, 4, BURST_INCR, 5, 0);
    send(slow);
    send(make(0, 0, hp_random_addr(1), 1, 4, BURST_INCR, 5, 15));
    repeat (2) @(posedge clk);
    hp_read(0, hp_random_addr(1), 1, 9, one);
    if (one > worst) worst = one;
    wait_txn(slow);
  end
  background_stop();
  figure("hp_id_blocked_latency", worst, unloaded + regress_slack(0));
endtask
