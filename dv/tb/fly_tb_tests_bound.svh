// mrr of mr4 on either channel between two cycles
function automatic string bound_mr4_polls(longint from, longint to);
  string seen;
  seen = "";
  for (int ch = 0; ch < NUM_CH; ch++) begin
    foreach (regress_cmd_log[ch][i]) begin
      regress_cmd_t c;
      c = regress_cmd_log[ch][i];
      if (c.cycle >= from && c.cycle <= to && c.code == CMD_MRR && c.ma == MA_W'(4)) begin
        seen = {seen, $sformatf(" %0d:ch%0d", c.cycle, ch)};
      end
    end
  end
  return seen;
endfunction

function automatic longint bound_first_mr4_poll(longint from);
  longint first;
  first = -1;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    foreach (regress_cmd_log[ch][i]) begin
      regress_cmd_t c;
      c = regress_cmd_log[ch][i];
      if (c.cycle > from && c.code == CMD_MRR && c.ma == MA_W'(4) && (first < 0 || c.cycle < first)) begin
        first = c.cycle;
      end
    end
  end
  return first;
endfunction

// The device's rate code goes from 3 (x1) to 5 (x0.25) within 64 cycles of each read's handshake. Polls run
// every 64 cycles, so the result that cuts the refresh interval lands while the read is open.
task automatic test_hp_2k_mr4_rise();
  int count;
  longint unloaded;
  longint bound;
  longint worst;
  longint one;
  int misses;
  int landed;
  if (!$value$plusargs("COUNT=%d", count)) count = 40;
  watchdog_cycles = 400000;
  rows_setup(0, unloaded);
  bound = unloaded + regress_slack(0);

  rows_mr4_all(3);
  reg_write(REG_REF, 32'h0004_0028);
  rows_load();

  worst = 0;
  misses = 0;
  landed = 0;
  for (int n = 0; n < count; n++) begin
    fly_tb_txn t;
    longint rise;
    longint poll;
    t = make(1, 0, bank_row_addr(3, MARKS_HP_ROW0 + n % MARKS_HP_ROWS), 127, 4, BURST_INCR, 12 + n % 4, 15);
    send(t);
    while (t.accept_cycle == 0) @(posedge clk);
    repeat ($urandom_range(0, 63)) @(posedge clk);
    rise = cycle;
    rows_mr4_all(5);
    wait_txn(t);
    one = t.done ? t.done_cycle - t.accept_cycle : 100000;
    poll = bound_first_mr4_poll(rise);
    if (poll > 0 && poll < t.done_cycle) landed++;
    if (one > bound) begin
      misses++;
      $display("%0d: 2 KB high-priority read of row %0h accepted at %0d took %0d cycles, code 5 from %0d, MR4 polls%s, commands%s",
               cycle, MARKS_HP_ROW0 + n % MARKS_HP_ROWS, t.accept_cycle, one, rise,
               bound_mr4_polls(t.accept_cycle, t.done_cycle), marks_bank3_commands(t));
    end
    if (one > worst) worst = one;

    // back to x1 before the next read, a few polls later
    rows_mr4_all(3);
    repeat ($urandom_range(200, 400)) @(posedge clk);
  end
  background_stop();
  regress_cmd_log_on = 0;
  $display("%0d of %0d reads past the bound, %0d with the rise polled inside the read", misses, count, landed);
  if (landed < count / 2) tb_error($sformatf("the rise was polled inside only %0d of %0d reads", landed, count));
  figure("hp_2k_mr4_rise_latency", worst, bound);
endtask

task automatic run_test_bound(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hp_2k_mr4_rise": test_hp_2k_mr4_rise();
    "hp_2k_hot_sp1": test_hp_2k_rows_refresh(5, 1, "hp_2k_hot_sp1");
    "hp_2k_hot_sp2": test_hp_2k_rows_refresh(5, 2, "hp_2k_hot_sp2");
    "hp_2k_warm_sp1": test_hp_2k_rows_refresh(4, 1, "hp_2k_warm_sp1");
    "hp_2k_warm_sp2": test_hp_2k_rows_refresh(4, 2, "hp_2k_warm_sp2");
    default: found = 1'b0;
  endcase
endtask
