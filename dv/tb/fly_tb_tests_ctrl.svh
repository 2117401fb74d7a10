// irq must stay low while this is set
bit irq_low_window;

always @(posedge clk) begin
  if (irq_low_window && rst_n && irq !== 1'b0) tb_error("irq high with IRQ_ENABLE zero");
end

task automatic irq_sample(input bit expected, input string what);
  @(posedge clk);
  if (irq !== expected) tb_error($sformatf("irq %b, expected %b %s", irq, expected, what));
endtask

task automatic irq_enable_zero();
  reg_write(REG_IRQ_ENABLE, 32'h0);
  @(posedge clk);
  irq_low_window = 1;
endtask

// one status bit, set by its event with the enable off, walked through enable and clear
task automatic irq_walk(input int bit_index, input string name);
  logic [31:0] only;
  only = 32'(1) << bit_index;
  reg_check(REG_IRQ_STATUS, only);
  irq_low_window = 0;

  reg_write(REG_IRQ_ENABLE, ~only & 32'h1f);
  irq_sample(0, $sformatf("with only %s set and every other bit enabled", name));
  reg_write(REG_IRQ_ENABLE, only);
  irq_sample(1, $sformatf("with %s set and enabled", name));

  // zeros written to a rw1c register clear nothing
  reg_write(REG_IRQ_STATUS, 32'h0);
  reg_check(REG_IRQ_STATUS, only);
  irq_sample(1, $sformatf("after writing zero to IRQ_STATUS with %s set", name));
  reg_write(REG_IRQ_STATUS, ~only);
  reg_check(REG_IRQ_STATUS, only);
  irq_sample(1, $sformatf("after writing zero to the %s bit only", name));

  reg_write(REG_IRQ_STATUS, only);
  reg_check(REG_IRQ_STATUS, 32'h0);
  irq_sample(0, $sformatf("after %s was cleared", name));
  irq_enable_zero();
endtask

// the same event again with its enable already set
task automatic irq_enabled_event_done(input int bit_index, input string name);
  logic [31:0] only;
  only = 32'(1) << bit_index;
  reg_check(REG_IRQ_STATUS, only);
  irq_sample(1, $sformatf("after %s with its enable set", name));
  reg_write(REG_IRQ_STATUS, only);
  irq_sample(0, $sformatf("after %s was cleared with its enable set", name));
  reg_check(REG_IRQ_STATUS, 32'h0);
  irq_enable_zero();
endtask

task automatic irq_event(input int bit_index);
  longint duration;
  bit abort;
  case (bit_index)
    IRQ_FC_DONE: begin
      switch_to(active_sp == 0 ? 1 : 0, duration, abort);
      if (abort) tb_error("switch for FC_DONE aborted");
    end
    IRQ_FC_ABORT: begin
      switch_to(3, duration, abort);
      if (!abort) tb_error("switch to set point 3 not aborted");
    end
    IRQ_SEQ_FAULT: begin
      reg_write(REG_SEQ_START, 32'h200);
      reg_write(REG_SEQ_CTRL, 32'h1);
      repeat (100) @(posedge clk);
    end
    IRQ_OVERTEMP: begin
      // code 7 is over temperature in the reset table, and polls of code 3 afterwards leave the bit alone
      reg_write(REG_REF, 32'h0004_0028);
      mr4_code = {NUM_RANKS * 2{8'h07}};
      repeat (600) @(posedge clk);
      mr4_code = {NUM_RANKS * 2{8'h03}};
      repeat (600) @(posedge clk);
      reg_write(REG_REF, 32'h0000_0028);
      repeat (200) @(posedge clk);
    end
    default: begin
      // the script keeps the refresh hold past several intervals with POSTPONE_MAX at 1
      reg_write(REG_REF, 32'h0000_0021);
      reg_write(REG_SEQ_START, 32'h210);
      reg_write(REG_SEQ_CTRL, 32'h1);
      wait_seq_idle(20000);
      repeat (300) @(posedge clk);
      reg_write(REG_REF, 32'h0000_0028);
    end
  endcase
endtask

// each interrupt from its own cause, seen on irq only while enabled, cleared by writing one
task automatic test_irq_each();
  string names[IRQ_W] = '{"FC_DONE", "FC_ABORT", "SEQ_FAULT", "OVERTEMP", "REF_OVERDUE"};
  bring_up();
  reg_write(REG_CTRL, 32'h3);
  reg_write(REG_UC_ADDR, 32'h200);
  reg_write(REG_UC_DATA, 32'hc000_0000);
  reg_write(REG_UC_ADDR, 32'h210);
  reg_write(REG_UC_DATA, uc_word(OP_QUIESCE));
  reg_write(REG_UC_DATA, uc_word(OP_WAIT, 10000));
  reg_write(REG_UC_DATA, uc_word(OP_RELEASE));
  reg_write(REG_UC_DATA, uc_word(OP_END));
  reg_write(REG_CTRL, 32'h1);
  prefill(34'h0020_0000, 4096);
  reg_check(REG_IRQ_STATUS, 32'h0);
  irq_enable_zero();

  for (int b = 0; b < IRQ_W; b++) begin
    irq_event(b);
    irq_walk(b, names[b]);
    irq_low_window = 0;
    reg_write(REG_IRQ_ENABLE, 32'(1) << b);
    irq_event(b);
    irq_enabled_event_done(b, names[b]);
  end

  // traffic still runs after the faults and the long hold
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0020_0000 + AXI_ADDR_W'(p * 256), 15));
  wait_done();
  irq_low_window = 0;
endtask

// pready and prdata stay low in every cycle of a reset, the first one included
bit check_apb_reset;

always @(negedge clk) begin
  if (check_apb_reset && rst_n === 1'b0 && (pready !== 1'b0 || prdata !== '0)) begin
    tb_error($sformatf("pready %b prdata %h during reset", pready, prdata));
  end
end

// put the controller in reset and leave it there, with the models cleared
task automatic reset_hold(input int cycles = 4);
  rst_n <= 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    ar_req[p].delete();
    aw_req[p].delete();
  end
  repeat (cycles) @(posedge clk);
  ref_model.reset();
  sent = 0;
  ref_model.reads_done = 0;
  ref_model.writes_done = 0;
  map_cfg_reset();
  active_sp = 0;
  for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
endtask

// release reset with an apb access and an axi read and write on every port in the first cycle after it
task automatic release_with_access(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                   input logic [AXI_ADDR_W-1:0] base, output fly_tb_txn writes[NUM_PORTS]);
  fly_tb_txn reads[NUM_PORTS];
  longint release_cycle;
  for (int p = 0; p < NUM_PORTS; p++) begin
    writes[p] = make(p, 1, base + AXI_ADDR_W'(p * 64), 1, 4, BURST_INCR, p);
    reads[p] = make(p, 0, base + AXI_ADDR_W'(4096 + p * 64), 1, 4, BURST_INCR, p);
    send(writes[p]);
    send(reads[p]);
  end
  @(posedge clk);

  rst_n <= 1;
  release_cycle = cycle;
  psel <= 1;
  penable <= 0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= data;
  @(posedge clk);
  penable <= 1;
  @(posedge clk);
  if (pready !== 1'b1 || pslverr !== 1'b0 || (!write && prdata !== data)) begin
    tb_error($sformatf("first apb %s of %h after reset: pready %b pslverr %b prdata %h, expected %h",
                       write ? "write" : "read", addr, pready, pslverr, prdata, write ? 32'h0 : data));
  end
  psel <= 0;
  penable <= 0;
  pwrite <= 0;
  if (write) mirror(addr, data);
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (writes[p].accept_cycle != release_cycle + 1 || reads[p].accept_cycle != release_cycle + 1) begin
      tb_error($sformatf("port %0d: AW at %0d and AR at %0d, expected both at %0d", p, writes[p].accept_cycle,
                         reads[p].accept_cycle, release_cycle + 1));
    end
  end
  @(posedge clk);
endtask

// the transfers taken in the first cycle complete once traffic is enabled, and the writes read back
task automatic finish_after_reset(input fly_tb_txn writes[NUM_PORTS]);
  bring_up();
  wait_done();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, writes[p].addr, 1, 4, BURST_INCR, 5));
  wait_done();
endtask

// reset asserted with the setup phase (-1) or after the given access cycles, the access held a few cycles in it
task automatic reset_in_access(input bit write, input logic [APB_ADDR_W-1:0] addr, input int access_cycles);
  psel <= 1;
  penable <= 0;
  pwrite <= write;
  paddr <= addr;
  pwdata <= 32'h1f1f_03ff;
  if (access_cycles >= 0) begin
    @(posedge clk);
    penable <= 1;
    repeat (access_cycles) @(posedge clk);
  end
  reset_hold(0);
  repeat (3) begin
    @(posedge clk);
    if (pready !== 1'b0) tb_error($sformatf("pready high in reset during an access to %h", addr));
  end
  psel <= 0;
  penable <= 0;
  pwrite <= 0;
  repeat (4) @(posedge clk);
  rst_n <= 1;
  @(posedge clk);
endtask

task automatic test_apb_after_reset();
  fly_tb_txn writes[NUM_PORTS];
  check_apb_reset = 1;

  // a write first, then a read of its register in the first cycle after the next reset
  bring_up();
  reset_hold();
  release_with_access(1, REG_SCHED0, 32'h0408_0080, 34'h0060_0000, writes);
  reg_check(REG_SCHED0, 32'h0408_0080);
  finish_after_reset(writes);
  reg_check(REG_SCHED0, 32'h0408_0080);

  reset_hold();
  release_with_access(0, REG_SCHED0, 32'h040c_0100, 34'h0061_0000, writes);
  finish_after_reset(writes);
  reset_hold();
  release_with_access(0, REG_ID, FLY_ID, 34'h0062_0000, writes);
  finish_after_reset(writes);

  // reset in the access phase of a write, in the wait state of a UC_DATA read and in a setup phase
  reset_in_access(1, REG_SCHED0, 0);
  reg_check(REG_SCHED0, 32'h040c_0100);
  reg_write(REG_CTRL, 32'h2);
  reset_in_access(0, REG_UC_DATA, 1);
  reg_check(REG_CTRL, 32'h0);
  reset_in_access(1, REG_SCHED1, -1);
  reg_check(REG_SCHED1, 32'h000c_0040);

  // the controller comes up as usual afterwards
  bring_up();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 1, 34'h0063_0000 + AXI_ADDR_W'(p * 256), 15));
  wait_done();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0063_0000 + AXI_ADDR_W'(p * 256), 15));
  wait_done();
  check_apb_reset = 0;
endtask

// a random legal value for a register that may be written under traffic
function automatic logic [31:0] traffic_reg_value(logic [APB_ADDR_W-1:0] addr);
  int wr_hi;
  case (addr)
    REG_SCHED0: begin
      wr_hi = $urandom_range(2, 15);
      return {3'd0, 5'($urandom_range(1, wr_hi - 1)), 3'd0, 5'(wr_hi), 6'd0, 10'($urandom_range(32, 1023))};
    end
    REG_SCHED1: return {12'd0, 4'($urandom_range(1, 15)), 6'd0, 10'($urandom_range(0, 1023))};
    REG_REF: begin
      return {16'($urandom_range(3) == 0 ? 0 : $urandom_range(4, 32)), 8'd0, 4'($urandom_range(0, 6)),
              4'($urandom_range(1, 8))};
    end
    REG_PWR: begin
      return {16'($urandom_range(3) == 0 ? $urandom_range(4, 32) : 0), 6'd0,
              10'($urandom_range(1) == 0 ? 0 : $urandom_range(8, 200))};
    end
    default: return 32'($urandom_range(0, 31));
  endcase
endfunction

// an inactive bank slower than the profile in its core timings, latencies kept for the phy model
function automatic timing_t slower_bank(int sp);
  timing_t t;
  t = profile(sp);
  t.rcd += 8'($urandom_range(0, 3));
  t.rp_pb += 8'($urandom_range(0, 3));
  t.ras += 8'($urandom_range(0, 3));
  t.rc = t.ras + t.rp_pb + 8'($urandom_range(0, 3));
  t.faw += 8'($urandom_range(0, 4));
  t.wtr += 8'($urandom_range(0, 2));
  t.rtw += 8'($urandom_range(0, 2));
  return t;
endfunction

// register writes under random traffic: the allowed ones disturb nothing, the refused ones change nothing
task automatic test_reg_write_traffic();
  logic [APB_ADDR_W-1:0] allowed[$] = '{REG_SCHED0, REG_SCHED1, REG_REF, REG_PWR, REG_IRQ_ENABLE};
  logic [TBANK_WORDS-1:0][31:0] words;
  logic [TBANK_WORDS-1:0][31:0] active_words;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] value;
  int count;
  int sp;
  int w;
  if (!$value$plusargs("COUNT=%d", count)) count = 120;
  bring_up();
  prefill(34'h0020_0000, 32768);
  set_pacing(80, 80, 80);
  background(34'h0020_0000, 32768, 48, '1, 15);
  repeat (300) @(posedge clk);
  active_words = tbank_words(tim_bank[0]);

  for (int n = 0; n < count; n++) begin
    case ($urandom_range(0, 5))
      0, 1: begin
        addr = allowed[$urandom_range(0, allowed.size() - 1)];
        value = traffic_reg_value(addr);
        reg_write(addr, value);
        reg_check(addr, value);
      end
      2: begin
        // an inactive bank under the hold, traffic still enabled
        sp = $urandom_range(1, 2);
        tim_bank[sp] = slower_bank(sp);
        words = tbank_words(tim_bank[sp]);
        reg_write(REG_CTRL, 32'h3);
        for (int k = 0; k < TBANK_WORDS; k++) begin
          reg_write(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * k), words[k]);
        end
        reg_write(REG_CTRL, 32'h1);
        for (int k = 0; k < TBANK_WORDS; k++) begin
          reg_check(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * k), words[k]);
        end
      end
      3: begin
        // the active bank while traffic is enabled, with and without the hold
        w = $urandom_range(0, TBANK_WORDS - 1);
        reg_write(REG_CTRL, $urandom_range(1) ? 32'h3 : 32'h1);
        reg_write_expect(REG_TBANK0 + APB_ADDR_W'(4 * w), 32'h0101_0101, 1);
        reg_write_expect(REG_TBANK0 + APB_ADDR_W'(4 * w), ~active_words[w], 1);
        reg_write(REG_CTRL, 32'h1);
        reg_check(REG_TBANK0 + APB_ADDR_W'(4 * w), active_words[w]);
      end
      4: begin
        // an inactive bank without the hold
        sp = $urandom_range(1, 2);
        w = $urandom_range(0, TBANK_WORDS - 1);
        words = tbank_words(tim_bank[sp]);
        reg_write_expect(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), 32'h0101_0101, 1);
        reg_check(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
      end
      default: repeat ($urandom_range(10, 200)) @(posedge clk);
    endcase
  end

  // back to the reset scheduling and refresh settings before the queues drain
  reg_write(REG_SCHED0, 32'h040c_0100);
  reg_write(REG_SCHED1, 32'h000c_0040);
  reg_write(REG_REF, 32'h0000_0028);
  reg_write(REG_PWR, 32'h0);
  background_stop();
  for (int p = 0; p < NUM_PORTS; p++) send(make(p, 0, 34'h0020_0000 + AXI_ADDR_W'(p * 4096), 63));
  wait_done();
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");
endtask

// controller-update handshakes seen on the phy
int     ctrlupd_acks;
longint ctrlupd_req_rise;
longint ctrlupd_req_cycles;
bit     ctrlupd_req_q;
bit     ctrlupd_ack_q;

always @(posedge clk) begin
  if (!rst_n) begin
    ctrlupd_req_q <= 0;
    ctrlupd_ack_q <= 0;
  end else begin
    if (phy_ctrlupd_req && !ctrlupd_req_q) ctrlupd_req_rise = cycle;
    if (!phy_ctrlupd_req && ctrlupd_req_q) ctrlupd_req_cycles = cycle - ctrlupd_req_rise;
    if (phy_ctrlupd_ack && !ctrlupd_ack_q) ctrlupd_acks++;
    if (!phy_ctrlupd_req && ctrlupd_req_q && !ctrlupd_ack_q && !phy_knobs.ctrlupd_no_answer) begin
      tb_error("phy_ctrlupd_req dropped before phy_ctrlupd_ack");
    end
    if (phy_ctrlupd_req && !ctrlupd_req_q && ctrlupd_ack_q) tb_error("phy_ctrlupd_req raised before the last ack fell");
    ctrlupd_req_q <= phy_ctrlupd_req;
    ctrlupd_ack_q <= phy_ctrlupd_ack;
  end
end

// a software-started controller update under traffic, and one that times out into its handler
task automatic test_ctrlupd();
  localparam int ENTRY = 'h200;
  localparam int HANDLER = 'h208;
  localparam int TIMEOUT = 300;
  logic [31:0] words[$];
  logic [31:0] status;
  int acks_before;
  bring_up();
  words = '{uc_word(OP_QUIESCE), uc_word(OP_WREG, {4'(WREG_TIMEOUT), 24'(TIMEOUT)}),
            uc_word(OP_PHY, {2'(PHY_CTRLUPD), 2'd0, 14'd0, 10'(HANDLER)}), uc_word(OP_RELEASE), uc_word(OP_END)};
  reg_write(REG_CTRL, 32'h3);
  reg_write(REG_UC_ADDR, 32'(ENTRY));
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  reg_write(REG_UC_ADDR, 32'(HANDLER));
  reg_write(REG_UC_DATA, uc_word(OP_RELEASE));
  reg_write(REG_UC_DATA, uc_word(OP_END, 1));
  reg_write(REG_SEQ_START, 32'(ENTRY));
  reg_write(REG_CTRL, 32'h1);

  prefill(34'h0020_0000, 16384);
  set_pacing(80, 80, 80);
  background(34'h0020_0000, 16384, 48, '1, 15);
  repeat (300) @(posedge clk);

  // answered updates, the phy model checking the quiet interface
  for (int n = 0; n < 4; n++) begin
    acks_before = ctrlupd_acks;
    reg_write(REG_SEQ_CTRL, 32'h1);
    wait_seq_idle(5000);
    if (ctrlupd_acks != acks_before + 1) tb_error($sformatf("%0d ctrlupd acks for one update", ctrlupd_acks -
                                                             acks_before));
    if (phy_ctrlupd_req !== 1'b0 || phy_ctrlupd_ack !== 1'b0) tb_error("ctrlupd handshake left open");
    irq_expect(IRQ_FC_ABORT, 0);
    repeat ($urandom_range(100, 400)) @(posedge clk);
  end

  // a phy that never acknowledges: the request is withdrawn and the handler ends with an abort
  phy_knobs.ctrlupd_no_answer = 1;
  acks_before = ctrlupd_acks;
  reg_write(REG_SEQ_CTRL, 32'h1);
  wait_seq_idle(5000);
  phy_knobs.ctrlupd_no_answer = 0;
  reg_read(REG_STATUS, status);
  if (status[4:3] != 2'b00) tb_error($sformatf("sequencer halted or owns the buses after the timeout: %h", status));
  if (ctrlupd_acks != acks_before) tb_error("ctrlupd ack with no answer from the phy");
  if (phy_ctrlupd_req !== 1'b0) tb_error("ctrlupd request not withdrawn after the timeout");
  $display("ctrlupd request held %0d cycles with TIMEOUT %0d", ctrlupd_req_cycles, TIMEOUT);
  if (ctrlupd_req_cycles < TIMEOUT + 1) tb_error($sformatf("ctrlupd request withdrawn after %0d cycles",
                                                           ctrlupd_req_cycles));
  irq_expect(IRQ_FC_ABORT, 1);

  // the next update goes through again
  repeat (200) @(posedge clk);
  acks_before = ctrlupd_acks;
  reg_write(REG_SEQ_CTRL, 32'h1);
  wait_seq_idle(5000);
  if (ctrlupd_acks != acks_before + 1) tb_error("update after the timeout not acknowledged");
  irq_expect(IRQ_FC_ABORT, 0);
  repeat (300) @(posedge clk);
  background_stop();
  if (ref_model.bytes_checked == 0) tb_error("no read byte was checked");
endtask
