// best-effort one-chunk reads and writes of bank 3 in random rows other than the high-priority one
localparam logic [AXI_ADDR_W-1:0] CONFLICT_BANK_OFS = 34'h3000;
localparam logic [AXI_ADDR_W-1:0] CONFLICT_ROW_STEP = 34'h8000;
localparam int CONFLICT_HP_ROW = 40;
localparam int CONFLICT_OPEN = 24;

function automatic logic [AXI_ADDR_W-1:0] conflict_addr(int row, int offset);
  return AXI_ADDR_W'(row) * CONFLICT_ROW_STEP + CONFLICT_BANK_OFS + AXI_ADDR_W'(offset);
endfunction

task automatic conflict_load(input int port);
  fly_tb_txn open[$];
  while (bg_run) begin
    for (int i = open.size() - 1; i >= 0; i--) begin
      if (open[i].done) open.delete(i);
    end
    if (open.size() < CONFLICT_OPEN) begin
      fly_tb_txn t;
      int row;
      do row = $urandom_range(0, 1023); while (row == CONFLICT_HP_ROW);
      t = make(port, $urandom_range(1), conflict_addr(row, $urandom_range(0, 127) * 32), 1, 4, BURST_INCR,
               $urandom_range(0, 11), 0);
      send(t);
      open.push_back(t);
    end else begin
      @(posedge clk);
    end
  end
endtask

// 2 KB high-priority reads of one row of bank 3 while every port thrashes the other rows of that bank
task automatic test_hp_2k_bank_conflict();
  logic [AXI_ADDR_W-1:0] hp_addr;
  dram_loc_t loc;
  longint unloaded;
  longint worst;
  longint one;
  watchdog_cycles = 400000;
  bring_up(0);
  reg_write(REG_DEV, 32'h0000_1004);
  dev_cfg.ref_per_bank = 1;
  reg_write(REG_CTRL, 32'h1);
  hp_addr = conflict_addr(CONFLICT_HP_ROW, 0);
  loc = map_addr(hp_addr);
  if (loc.addr.bank != 3 || loc.addr.rank != 0) tb_error($sformatf("address %h is not in bank 3 of rank 0", hp_addr));
  prefill(hp_addr, 4096);
  set_pacing(100, 100, 100);

  // the same read on an idle controller, the best of three
  unloaded = 100000;
  for (int n = 0; n < 3; n++) begin
    repeat (300) @(posedge clk);
    hp_read(1, hp_addr, 127, 12 + n, one);
    if (one < unloaded) unloaded = one;
  end
  $display("unloaded 2 KB high-priority read: %0d cycles", unloaded);

  bg_run = 1;
  for (int p = 0; p < NUM_PORTS; p++) begin
    fork
      automatic int port = p;
      conflict_load(port);
    join_none
  end
  repeat (600) @(posedge clk);
  worst = 0;
  for (int n = 0; n < 40; n++) begin
    hp_read(1, hp_addr, 127, 12 + n % 4, one);
    if (one > unloaded + regress_slack(0)) $display("%0d: 2 KB high-priority read took %0d cycles", cycle, one);
    if (one > worst) worst = one;
    repeat ($urandom_range(10, 80)) @(posedge clk);
  end
  background_stop();
  figure("hp_2k_bank_conflict_latency", worst, unloaded + regress_slack(0));
endtask

// the phy drops its update request a few cycles before the acknowledge would rise
task automatic phyupd_drop(input int after);
  longint start;
  start = cycle;
  phy_knobs.phyupd_request = 1;
  @(negedge clk);
  while (phy_phyupd_req !== 1'b1 && cycle - start < 400) @(negedge clk);
  if (after > 1) repeat (after - 1) @(negedge clk);
  @(posedge clk);
  tb_top.phyupd_withdraw <= 1'b1;
  $display("%0d: phy update request dropped %0d cycles after it rose", cycle, after);
  repeat (60) @(posedge clk);
  wait_seq_idle(4000);

  // unless its update ended before the drop, the model still holds its request, which the controller then
  // sees as a new one
  tb_top.phyupd_withdraw <= 1'b0;
  start = cycle;
  if (tb_top.model_phyupd_req === 1'b1) begin
    while (phy_phyupd_ack !== 1'b1 && cycle - start < 4000) @(posedge clk);
    if (phy_phyupd_ack !== 1'b1) tb_error("no acknowledge for the phy update raised again");
    while (phy_phyupd_req === 1'b1 && cycle - start < 4000) @(posedge clk);
  end
  phy_knobs.phyupd_request = 0;
  repeat (20) @(posedge clk);
  wait_seq_idle(4000);
endtask

task automatic test_phyupd_request_falls();
  longint start;
  int ack_delay;
  bring_up();
  tb_top.phyupd_watch = 1;
  repeat (2000) @(posedge clk);

  // acknowledge delay of an idle controller
  phy_knobs.phyupd_request = 1;
  start = cycle;
  @(negedge clk);
  while (phy_phyupd_req !== 1'b1 && cycle - start < 400) @(negedge clk);
  ack_delay = 0;
  while (phy_phyupd_ack !== 1'b1 && ack_delay < 400) begin
    @(negedge clk);
    ack_delay++;
  end
  while (phy_phyupd_req === 1'b1 && cycle - start < 4000) @(negedge clk);
  phy_knobs.phyupd_request = 0;
  wait_seq_idle(4000);
  $display("phy update acknowledged %0d cycles after the request", ack_delay);
  if (ack_delay < 8 || ack_delay >= 400) begin
    tb_error($sformatf("acknowledge delay %0d, too short to drop the request ahead of it", ack_delay));
    return;
  end

  // request low from 1 to 6 cycles before the acknowledge time, no traffic
  for (int early = 1; early <= 6; early++) begin
    phyupd_drop(ack_delay - early);
    repeat (100) @(posedge clk);
  end

  // under traffic the acknowledge waits for the buses, so the drop falls anywhere in the wait
  prefill(34'h0020_0000, 8192);
  background(34'h0020_0000, 8192, 32);
  repeat (300) @(posedge clk);
  for (int n = 0; n < 12; n++) begin
    phyupd_drop($urandom_range(2, 60));
    repeat ($urandom_range(50, 300)) @(posedge clk);
  end
  background_stop();
  tb_top.phyupd_watch = 0;
  if (tb_top.phyupd_late_acks != 0) begin
    tb_error($sformatf("%0d acknowledges after the request fell", tb_top.phyupd_late_acks));
  end
endtask

// refresh debt of channel 0 rank 0 as REF_STATUS gives it
task automatic debt_ch0_rank0(output int debt, output longint seen);
  logic [31:0] status;
  reg_read(REG_REF_STATUS, status);
  seen = cycle;
  debt = int'($signed(status[3:0]));
endtask

// the first expiry after each swap comes one interval of the new set point after it
task automatic test_refresh_interval_after_switch();
  int targets[$] = '{2, 0, 1, 0, 2, 1, 2, 0};
  longint duration;
  bit abort;
  watchdog_cycles = 100000;
  bring_up(0);
  reg_write(REG_MR4_TABLE, 32'h2222_2222);
  reg_write(REG_REF, 32'h0000_0028);
  reg_write(REG_CTRL, 32'h1);
  repeat (3000) @(posedge clk);
  foreach (targets[i]) begin
    int from;
    int to;
    int refi;
    int base_debt;
    int debt;
    longint base_refab;
    longint seen;
    longint last_clear;
    longint found;
    longint confirmed;
    longint swap;
    from = active_sp;
    to = targets[i];
    refi = int'(tim_bank[to].refi);
    switch_to(to, duration, abort);
    if (abort) begin
      tb_error($sformatf("switch from %0d to %0d aborted", from, to));
      return;
    end
    swap = tb_top.swap_cycle;
    debt_ch0_rank0(base_debt, seen);
    base_refab = tb_top.ch0_refab_rank0;
    last_clear = seen;
    if (seen - swap > refi - 16) begin
      tb_error($sformatf("switch to %0d answered %0d cycles after its swap, too late to time the interval", to,
                         seen - swap));
      return;
    end

    // an expiry raises the debt by one and a REFab lowers it by one, so their sum counts the expiries
    found = -1;
    confirmed = -1;
    while (confirmed < 0 && cycle - swap < 2 * refi + 200) begin
      int expiries;
      debt_ch0_rank0(debt, seen);
      expiries = debt - base_debt + int'(tb_top.ch0_refab_rank0 - base_refab);
      if (expiries < 1) begin
        found = -1;
        last_clear = seen;
      end else if (found < 0) begin
        found = seen;
      end else begin
        confirmed = found;
      end
    end
    if (confirmed < 0) begin
      tb_error($sformatf("no refresh expiry within %0d cycles of the swap from %0d to %0d", 2 * refi + 200, from,
                         to));
    end else begin
      $display("swap from %0d to %0d at %0d: first expiry between %0d and %0d cycles after it, interval %0d", from,
               to, swap, last_clear - swap, confirmed - swap, refi);
      if (confirmed - swap < refi - 2 || last_clear - swap > refi + 12) begin
        tb_error($sformatf("first expiry after the swap from %0d to %0d at %0d to %0d cycles, expected %0d", from,
                           to, last_clear - swap, confirmed - swap, refi));
      end
    end
    repeat (200) @(posedge clk);
  end
endtask

// queue occupancy with traffic off: six high-priority reads of channel 1 and three writes of channel 0
task automatic test_q_status_counts();
  fly_tb_txn reads[$];
  fly_tb_txn writes[$];
  logic [31:0] status;
  bring_up(0);
  for (int n = 0; n < 6; n++) begin
    fly_tb_txn r;
    r = make(n % NUM_PORTS, 0, 34'h0010_0020 + AXI_ADDR_W'(n) * 34'h1000, 0, 4, BURST_INCR, 12 + n / NUM_PORTS, 15);
    if (map_addr(r.addr).ch != 1) tb_error($sformatf("read address %h is not on channel 1", r.addr));
    send(r);
    reads.push_back(r);
  end
  for (int n = 0; n < 3; n++) begin
    fly_tb_txn w;
    w = make(n, 1, 34'h0020_0000 + AXI_ADDR_W'(n) * 34'h1000, 1, 4, BURST_INCR, n);
    if (map_addr(w.addr).ch != 0) tb_error($sformatf("write address %h is not on channel 0", w.addr));
    send(w);
    writes.push_back(w);
  end
  foreach (writes[i]) wait_txn(writes[i], 2000);
  repeat (40) @(posedge clk);
  foreach (reads[i]) begin
    if (reads[i].accept_cycle <= 0 || reads[i].done) tb_error($sformatf("%s not waiting", reads[i].describe()));
  end
  reg_read(REG_Q_STATUS, status);
  $display("Q_STATUS %h with six reads queued on channel 1 and three writes on channel 0", status);
  if (status !== 32'h0003_0600) tb_error($sformatf("Q_STATUS %h, expected 00030600", status));
  reg_write(REG_CTRL, 32'h1);
  wait_done(4000);
  reg_check(REG_Q_STATUS, 32'h0);
endtask

// POSTPONE_MAX below the switch's reach is legal, and switches and traffic go on
task automatic test_postpone_low();
  longint duration;
  bit abort;
  watchdog_cycles = 100000;
  for (int postpone = 0; postpone < 2; postpone++) begin
    if (postpone != 0) apply_reset();
    bring_up(0);
    reg_write(REG_REF, 32'h0000_0020 | 32'(postpone));
    reg_write(REG_CTRL, 32'h1);
    repeat (50) @(posedge clk);
    prefill(34'h0020_0000, 16384);
    background(34'h0020_0000, 16384, 32);
    repeat (3000) @(posedge clk);
    switch_to(1, duration, abort);
    if (abort) tb_error($sformatf("switch to 1 aborted with POSTPONE_MAX %0d", postpone));
    repeat (2500) @(posedge clk);
    switch_to(0, duration, abort);
    if (abort) tb_error($sformatf("switch to 0 aborted with POSTPONE_MAX %0d", postpone));
    repeat (2500) @(posedge clk);
    background_stop();
    check_active_sp(0);
  end
endtask

// two ranks in per-bank mode, idle, and TWO_RANKS cleared just before rank 1 refreshes again
task automatic two_ranks_off(input int lead);
  longint apb_cycles;
  longint start;
  longint due;
  longint cleared;
  longint period;
  int n;
  apply_reset();
  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'b1, 1'b0, 1'b1});
  dev_cfg.ref_per_bank = 1;
  reg_write(REG_CAPACITY, 32'h0000_1000);
  reg_write(REG_MAP1, {2'd0, 5'd16, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11});
  reg_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
  reg_write(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd26, 5'd25, 5'd24, 5'd23});
  reg_write(REG_MAP4, {7'd0, 5'd0, 5'd10, 5'd9, 5'd8, 5'd7});
  bring_up(0);
  reg_write(REG_CTRL, 32'h1);

  // pulled-in refresh of an idle rank follows its interval
  repeat (2000) @(posedge clk);
  start = cycle;
  reg_write(REG_IRQ_ENABLE, 32'h0);
  apb_cycles = cycle - start;
  n = tb_top.ch0_refpb_rank1.size();
  start = cycle;
  while (tb_top.ch0_refpb_rank1.size() < n + 2 && cycle - start < 2000) @(posedge clk);
  if (tb_top.ch0_refpb_rank1.size() < n + 2) begin
    tb_error("no steady refresh of rank 1 to time the write against");
    return;
  end
  period = tb_top.ch0_refpb_rank1[$] - tb_top.ch0_refpb_rank1[$-1];
  due = tb_top.ch0_refpb_rank1[$] + period;
  while (cycle < due - lead - apb_cycles) @(posedge clk);
  reg_write(REG_DEV, {19'd0, 5'd16, 5'd0, 1'b1, 1'b0, 1'b0});
  cleared = cycle;
  dev_cfg.ref_per_bank = 1;
  $display("TWO_RANKS cleared at %0d, %0d cycles before the refresh of rank 1 due at %0d", cleared, due - cleared,
           due);

  // rank 0 carries traffic afterwards
  repeat (20) @(posedge clk);
  prefill(34'h0040_0000, 8192);
  for (int k = 0; k < 32; k++) send(make(k % NUM_PORTS, 0, 34'h0040_0000 + AXI_ADDR_W'(k) * 256, 15));
  wait_done();
  if (tb_top.ch0_rank1_last > cleared) begin
    $display("last command to rank 1 at %0d, %0d cycles after TWO_RANKS was cleared", tb_top.ch0_rank1_last,
             tb_top.ch0_rank1_last - cleared);
  end
endtask

task automatic test_two_ranks_off();
  int leads[$] = '{1, 2, 3, 4, 6, 8, 12};
  watchdog_cycles = 200000;
  foreach (leads[i]) two_ranks_off(leads[i]);
endtask

// a two-cycle reset with read beats owed by the phy, which keeps its own reset
task automatic test_reset_owed_reads();
  fly_tb_txn w;
  fly_tb_txn r;
  longint start;
  bring_up();
  prefill(34'h0020_0000, 8192);
  for (int n = 0; n < 30; n++) send(make(n % NUM_PORTS, 0, 34'h0020_0000 + AXI_ADDR_W'(n) * 64, 1));
  start = cycle;
  while (tb_top.phy_rddata_en[0] !== 1'b1 && tb_top.phy_rddata_en[1] !== 1'b1 && cycle - start < 400) begin
    @(posedge clk);
  end
  repeat (6) @(posedge clk);
  while (tb_top.phy_rddata_en[0] !== 1'b1 && tb_top.phy_rddata_en[1] !== 1'b1 && cycle - start < 800) begin
    @(posedge clk);
  end
  if (completed() >= sent) tb_error("reads done before the reset");
  tb_top.phy_returns_owed <= 1'b1;
  apply_reset(2);
  repeat (40) @(posedge clk);
  tb_top.phy_returns_owed <= 1'b0;
  if (tb_top.owed_beats == 0) tb_error("no read beat owed across the reset");
  $display("%0d read beats returned after the reset fell", tb_top.owed_beats);

  // initialization again, then data written and read back
  bring_up();
  for (int n = 0; n < 12; n++) begin
    w = make(n % NUM_PORTS, 1, 34'h0020_0000 + AXI_ADDR_W'(n) * 64, 1);
    send(w);
  end
  wait_done();
  for (int n = 0; n < 12; n++) begin
    r = make((n + 1) % NUM_PORTS, 0, 34'h0020_0000 + AXI_ADDR_W'(n) * 64, 1);
    send(r);
  end
  wait_done();
  if (ref_model.bytes_checked < 12 * 32) tb_error($sformatf("%0d bytes checked", ref_model.bytes_checked));
endtask

task automatic run_test_corner(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hp_2k_bank_conflict": test_hp_2k_bank_conflict();
    "phyupd_request_falls": test_phyupd_request_falls();
    "refresh_interval_after_switch": test_refresh_interval_after_switch();
    "q_status_counts": test_q_status_counts();
    "postpone_low": test_postpone_low();
    "two_ranks_off": test_two_ranks_off();
    "reset_owed_reads": test_reset_owed_reads();
    default: found = 1'b0;
  endcase
endtask
