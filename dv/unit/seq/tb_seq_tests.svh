// test bodies of tb_seq

localparam logic [31:0] UC_QUIESCE = 32'h9000_0000;
localparam logic [31:0] UC_RELEASE = 32'ha000_0000;
localparam logic [31:0] UC_ILLEGAL = 32'hf000_0000;
localparam int SCRATCH_BASE = 'h200;

function automatic logic [31:0] uc_cmd(cmd_e code, int ma, int op, int swap = 0, int ch = 3, int rank = 3);
  return {4'd1, 4'(code), 2'(ch), 2'(rank), 2'(swap), 3'd0, 6'(ma), 1'b0, 8'(op)};
endfunction

function automatic logic [31:0] uc_wreg(int register, int value);
  return {4'd5, 4'(register), 24'(value)};
endfunction

function automatic logic [31:0] uc_jump(int opcode, int sub, int target, bit negate = 0);
  return {4'(opcode), 4'(sub), negate, 13'd0, 10'(target)};
endfunction

function automatic logic [31:0] uc_poll(int src, int mask, int value, int handler);
  return {4'd3, 2'(src), 8'(mask), 8'(value), 10'(handler)};
endfunction

function automatic logic [31:0] uc_phy(int handshake, int sel, int handler);
  return {4'd4, 2'(handshake), 2'(sel), 14'd0, 10'(handler)};
endfunction

// write a short script at base through the load port
task automatic load_words(input int base, input logic [31:0] words[$]);
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_ADDR, 32'(base));
  foreach (words[i]) reg_write(REG_UC_DATA, words[i]);
  reg_write(REG_CTRL, 32'h0);
endtask

task automatic start_at(input int base);
  reg_write(REG_SEQ_START, 32'(base));
  reg_write(REG_SEQ_CTRL, 32'h1);
endtask

task automatic check_status(input bit halted, input bit owns, input int sp);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (status[3] !== halted) fail($sformatf("SEQ_HALTED %0b, expected %0b", status[3], halted));
  if (status[4] !== owns) fail($sformatf("SEQ_OWNS_BUS %0b, expected %0b", status[4], owns));
  if (int'(status[1:0]) != sp) fail($sformatf("ACTIVE_SP %0d, expected %0d", status[1:0], sp));
endtask

task automatic check_irq(input logic [4:0] expected);
  logic [31:0] data;
  reg_read(REG_IRQ_STATUS, data);
  if (data[4:0] !== expected) fail($sformatf("IRQ_STATUS %05b, expected %05b", data[4:0], expected));
  if (irq !== (expected != 0)) fail("irq output does not follow IRQ_STATUS");
  reg_write(REG_IRQ_STATUS, 32'h1f);
  reg_read(REG_IRQ_STATUS, data);
  if (data[4:0] !== 0) fail("IRQ_STATUS not cleared by writing ones");
endtask

// registers: reset values, access rules, load port
task automatic test_regs();
  logic [31:0] data;
  reg_check(REG_CTRL, 32'h0);
  reg_check(REG_DEV, 32'h0000_1000);
  reg_check(REG_CAPACITY, 32'h0000_0800);
  reg_check(REG_MAP0, {2'd0, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1});
  reg_check(REG_MAP1, {2'd0, 5'd15, 5'd14, 5'd13, 5'd12, 5'd11, 5'd10});
  reg_check(REG_MAP3, {2'd0, 5'd28, 5'd27, 5'd25, 5'd24, 5'd23, 5'd22});
  reg_check(REG_MAP4, {7'd0, 5'd0, 5'd26, 5'd9, 5'd8, 5'd7});
  reg_check(REG_SCHED0, 32'h040c_0100);
  reg_check(REG_SCHED1, 32'h000c_0040);
  reg_check(REG_REF, 32'h0000_0028);
  reg_check(REG_MR4_TABLE, 32'hc401_2333);
  reg_check(REG_ID, 32'h464c_0100);
  reg_check(REG_STATUS, 32'h0000_0004);
  reg_check(REG_Q_STATUS, {3'd0, 5'd2, 3'd0, 5'd1, 2'd0, 6'd4, 2'd0, 6'd3});
  reg_check(REG_TBANK0, {8'd23, 8'd12, 8'd10, 8'd10});
  reg_check(REG_TBANK0 + 12'h14, {6'd0, 10'd75, 6'd0, 10'd150});
  reg_check(REG_TBANK0 + REG_TBANK_STEP * 2 + 12'h20, {16'd260, 16'd2082});

  // unmapped, read only, refused
  reg_read(12'h00c, data, 1);
  reg_read(12'h128, data, 1);
  reg_read(12'h1c0, data, 1);
  reg_write(12'h0a0, 32'h1, 1);
  reg_write(REG_ID, 32'h0, 1);
  reg_write(REG_STATUS, 32'h0, 1);
  reg_check(REG_ID, 32'h464c_0100);
  reg_write(REG_UC_DATA, 32'h1234_5678, 1);
  reg_read(REG_UC_DATA, data, 1);
  if (apb_waits != 1) fail("UC_DATA read without one wait state");
  reg_check(REG_UC_ADDR, 32'h0);
  reg_write(REG_TBANK0 + REG_TBANK_STEP, 32'h1, 1);
  reg_write(REG_CTRL, 32'h1);
  reg_write(REG_TBANK0, 32'h1, 1);
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_TBANK0 + REG_TBANK_STEP, 32'h0505_0505);
  reg_check(REG_TBANK0 + REG_TBANK_STEP, 32'h0505_0505);
  reg_write(REG_TBANK0, 32'h1718_191a);
  reg_check(REG_TBANK0, 32'h1718_191a);
  repeat (3) @(posedge clk);
  if (u_cfg_if.tim.rcd !== 8'h1a) fail("active timing not updated after a write to the active bank");

  // load port with auto-increment
  reg_write(REG_UC_ADDR, 32'd1020);
  reg_write(REG_UC_DATA, 32'h2000_0011);
  reg_write(REG_UC_DATA, 32'h2000_0022);
  reg_check(REG_UC_ADDR, 32'd1022);
  reg_write(REG_UC_ADDR, 32'd1020);
  reg_read(REG_UC_DATA, data);
  if (apb_waits != 1) fail("UC_DATA read without one wait state");
  if (data !== 32'h2000_0011) fail("UC_DATA readback");
  reg_check(REG_UC_DATA, 32'h2000_0022);
  reg_write(REG_UC_ADDR, 32'd1023);
  reg_write(REG_UC_DATA, 32'h0);
  reg_check(REG_UC_ADDR, 32'd0);
  reg_write(REG_SEQ_CTRL, 32'h1);
  reg_check(REG_SEQ_CTRL, 32'h0);

  // bit masks
  reg_write(REG_SEQ_ENTRY01, 32'hffff_ffff);
  reg_check(REG_SEQ_ENTRY01, 32'h03ff_03ff);
  reg_write(REG_BANK_XOR, 32'hffff_ffff);
  reg_check(REG_BANK_XOR, 32'h009f_9f9f);
  reg_write(REG_IRQ_ENABLE, 32'hffff_ffff);
  reg_check(REG_IRQ_ENABLE, 32'h1f);
  if (irq !== 1'b0) fail("irq with no status bit set");
  reg_write(REG_CTRL, 32'h0);
  test_reg_walk();
endtask

// every rw register keeps exactly its implemented bits
task automatic test_reg_walk();
  logic [APB_ADDR_W-1:0] addr[$];
  logic [31:0] mask[$];
  logic [31:0] patterns[3];
  logic [31:0] w[TBANK_WORDS];
  logic [31:0] data;
  addr = '{REG_DEV, REG_CAPACITY, REG_MAP0, REG_MAP1, REG_MAP2, REG_MAP3, REG_MAP4, REG_BANK_XOR,
           REG_SCHED0, REG_SCHED1, REG_REF, REG_PWR, REG_PWR_CTRL, REG_MR4_TABLE, REG_SEQ_START,
           REG_SEQ_ENTRY01, REG_SEQ_ENTRY2U, REG_UC_ADDR, REG_IRQ_ENABLE};
  mask = '{32'h0000_1f07, 32'h0000_7fff, 32'h3fff_ffff, 32'h3fff_ffff, 32'h3fff_ffff, 32'h3fff_ffff,
           32'h01ff_ffff, 32'h009f_9f9f, 32'h1f1f_03ff, 32'h000f_03ff, 32'hffff_00ff, 32'hffff_03ff,
           32'h0000_0003, 32'hffff_ffff, 32'h0000_03ff, 32'h03ff_03ff, 32'h03ff_03ff, 32'h0000_03ff,
           32'h0000_001f};
  patterns = '{32'hffff_ffff, 32'ha5a5_5a5a, 32'h0000_0000};
  foreach (patterns[p]) begin
    foreach (addr[i]) reg_write(addr[i], patterns[p]);
    foreach (addr[i]) reg_check(addr[i], patterns[p] & mask[i]);
  end
  reg_write(REG_MAP2, {2'd0, 5'd22, 5'd21, 5'd20, 5'd19, 5'd18, 5'd17});
  reg_write(REG_SCHED1, 32'h0009_0123);
  reg_write(REG_PWR_CTRL, 32'h2);
  reg_write(REG_CAPACITY, 32'h0000_1234);
  @(posedge clk);
  if (u_cfg_if.cfg.map_sel[14] !== 5'd19 || u_cfg_if.cfg.qos_thr !== 4'd9 || u_cfg_if.cfg.idle_close !== 10'h123 ||
      u_cfg_if.cfg.sr_req !== 2'b10 || u_cfg_if.cfg.capacity_mb !== 15'h1234) begin
    fail("configuration fields do not follow their registers");
  end

  // unaligned access
  reg_read(REG_CTRL + 12'h1, data, 1);
  reg_write(REG_TBANK0 + 12'h2, 32'h0, 1);

  // every word of the active bank reaches the timing output
  for (int i = 0; i < TBANK_WORDS; i++) w[i] = $urandom;
  for (int i = 0; i < TBANK_WORDS; i++) reg_write(REG_TBANK0 + 12'(4 * i), w[i]);
  reg_check(REG_TBANK0 + 12'h14, w[5] & 32'h03ff_03ff);
  reg_check(REG_TBANK0 + 12'h18, w[6] & 32'h03ff_03ff);
  reg_check(REG_TBANK0 + 12'h24, w[9] & 32'h000f_ffff);
  for (int i = 0; i < TBANK_WORDS; i++) begin
    if (i != 5 && i != 6 && i != 9) reg_check(REG_TBANK0 + 12'(4 * i), w[i]);
  end
  repeat (2) @(posedge clk);
  if (u_cfg_if.tim.ras !== w[0][31:24] || u_cfg_if.tim.rtp !== w[1][31:24] || u_cfg_if.tim.ccd !== w[2][31:24] ||
      u_cfg_if.tim.pbr2act !== w[3][31:24] || u_cfg_if.tim.mrw !== w[4][31:24] ||
      u_cfg_if.tim.rfc_pb !== w[5][25:16] || u_cfg_if.tim.zqcal !== w[6][25:16] ||
      u_cfg_if.tim.rdlat !== w[7][31:24] || u_cfg_if.tim.refi_pb !== w[8][31:16] ||
      u_cfg_if.tim.d_rrd !== w[9][19:16] || u_cfg_if.tim.rcd !== w[0][7:0] || u_cfg_if.tim.xsr !== w[6][9:0]) begin
    fail("timing fields do not follow the active bank");
  end
endtask

// initialization script
task automatic test_init();
  int mrs[$];
  setup();
  run_init();
  mrs = '{13, 1, 2, 3, 11, 12, 14, 22};
  for (int c = 0; c < NUM_CH; c++) begin
    if (log_cmd[c].size() != 10) fail($sformatf("ch%0d: %0d init commands, expected 10", c, log_cmd[c].size()));
    foreach (mrs[i]) begin
      if (log_cmd[c][i].cmd != CMD_MRW || int'(log_cmd[c][i].ma) != mrs[i]) begin
        fail($sformatf("ch%0d init command %0d is %s MR%0d", c, i, log_cmd[c][i].cmd.name(), log_cmd[c][i].ma));
      end
      if (log_cmd[c][i].cs !== 2'b01) fail("one-rank init command sent to both ranks");
    end
    if (log_cmd[c][8].cmd != CMD_MPC || log_cmd[c][8].op != MPC_ZQCAL_START) fail("ZQ start missing");
    if (log_cmd[c][9].cmd != CMD_MPC || log_cmd[c][9].op != MPC_ZQCAL_LATCH) fail("ZQ latch missing");
  end
  if (mr[0][2] !== 8'h3f || mr[1][1] !== 8'h74) fail("init mode register values");
  check_status(0, 0, 0);
  check_irq('0);
  if (u_seq_if[0].ref_hold !== 1'b0) fail("ref_hold left set after init");
endtask

// switches through every set point, with refresh debt to pay
task automatic test_switch();
  timing_t bank_tim;
  setup();
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_TBANK0 + REG_TBANK_STEP, 32'h0c06_0505);
  reg_write(REG_TBANK0 + REG_TBANK_STEP * 2, 32'h0603_0303);
  reg_write(REG_CTRL, 32'h0);
  reg_write(REG_DEV, 32'h0000_1001);
  run_init();
  reg_write(REG_CTRL, 32'h1);
  check_irq('0);

  // set point 1, fsp 1
  debt[0][0] <= 4'd3;
  debt[1][1] <= 4'd2;
  clear_log();
  fc_port(1);
  expect_rsp(1, 0);
  check_status(0, 0, 1);
  if (debt !== '0) fail("refresh debt not paid");
  if (refab_count < 3) fail($sformatf("%0d REFab, expected at least 3", refab_count));
  if (log_cmd[0][0].cmd != CMD_PREAB) fail("switch does not start with PREab");
  if (log_cmd[0][0].cs !== 2'b11) fail("two-rank PREab not on both ranks");
  if (mr[0][13] !== 'hc0 || mr[1][13] !== 'hc0) fail("MR13 after the switch to set point 1");
  if (mr[0][2] !== 8'h1b) fail("MR2 of set point 1");
  if (phy_sp !== 2'd1 || phy_init_freq !== 2'd1) fail("phy not at set point 1");
  if (u_cfg_if.tim.rcd !== 8'd5 || u_cfg_if.tim.ras !== 8'd12) fail("timing bank 1 not active");
  check_irq(5'b00001);

  // set point 2 from fsp 1, so the target goes to fsp 0
  fc_port(2);
  expect_rsp(2, 0);
  check_status(0, 0, 2);
  if (mr[0][13] !== 8'h00) fail("MR13 after the switch to set point 2");
  if (mr[1][2] !== 8'h09) fail("MR2 of set point 2");
  if (u_cfg_if.tim.rcd !== 8'd3) fail("timing bank 2 not active");

  // back to 0, then a request for the active set point needs no script
  reg_write(REG_SEQ_CTRL, 32'h2);
  expect_rsp(3, 0);
  check_status(0, 0, 0);
  if (u_cfg_if.tim.rcd !== 8'd10) fail("timing bank 0 not active");
  clear_log();
  fc_port(0);
  expect_rsp(4, 0, 50);
  if (log_cmd[0].size() != 0) fail("a switch to the active set point ran a script");
  if (swaps != 3) fail($sformatf("%0d swaps, expected 3", swaps));
  check_irq(5'b00001);
endtask

// the phy takes the request and never finishes: timeout, abort to the origin
task automatic test_abort();
  setup();
  run_init();
  init_no_finish = 1;
  fc_port(2);
  wait (phy_init_start);
  wait (!phy_init_start);
  if (u_cfg_if.active_sp !== 2'd2) fail("target not active before the abort");
  init_no_finish = 0;
  expect_rsp(1, 1);
  check_status(0, 0, 0);
  if (swaps != 2) fail($sformatf("%0d swaps, expected 2", swaps));
  if (mr[0][13] !== 8'h00 || mr[1][13] !== 8'h00) fail("MR13 not back at FSP 0");
  if (phy_sp !== 2'd0) fail("phy not back at set point 0");
  check_irq(5'b00010);

  // a later switch still works and finds FSP 0 operating
  fc_port(1);
  expect_rsp(2, 1);
  check_status(0, 0, 1);
  if (mr[0][13] !== 'hc0) fail("MR13 after the switch that followed the abort");
endtask

// a fault after the swap keeps the buses until a recovery script, and the switch is answered at the fault
task automatic test_fault_hold();
  setup();
  run_init();
  load_words(SCRATCH_BASE, '{UC_QUIESCE, uc_cmd(CMD_MRW, 13, 'hc0, 1), UC_ILLEGAL});
  load_words(SCRATCH_BASE + 16, '{uc_cmd(CMD_MRW, 13, 'h00, 2), UC_RELEASE, 32'h0});
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(SCRATCH_BASE), 6'd0, 10'(ENTRY_FC0)});
  fc_port(1);
  expect_rsp(1, 1, 2000, 1);
  wait_idle();
  check_status(1, 1, 1);
  check_irq(5'b00110);

  // a switch request waits while the buses are held and is answered after the recovery
  fc_port(2);
  repeat (50) @(posedge clk);
  check_status(1, 1, 1);
  if (rsp_count != 1) fail("switch answered while the buses are held");
  load_words(SCRATCH_BASE + 17, '{UC_RELEASE});
  start_at(SCRATCH_BASE + 16);
  expect_rsp(2, 1, 20000, 1);
  wait_idle();
  check_status(0, 0, 2);
  check_irq(5'b00001);

  // the same fault from SEQ_CTRL.FC_REQ, with a port request behind it
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(SCRATCH_BASE), 6'd0, 10'(ENTRY_FC0)});
  reg_write(REG_SEQ_CTRL, 32'h6);
  expect_rsp(3, 2, 2000, 2);
  wait_idle();
  check_status(1, 1, 1);
  check_irq(5'b00110);
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(ENTRY_FC1), 6'd0, 10'(ENTRY_FC0)});
  fc_port(0);
  repeat (50) @(posedge clk);
  if (rsp_count != 3) fail("switch answered while the buses are held");
  start_at(SCRATCH_BASE + 16);
  expect_rsp(4, 2, 20000, 2);
  wait_idle();
  check_status(0, 0, 0);
  check_irq(5'b00001);
endtask

// every script word that the specification makes illegal in a CMD ends the script with a fault that releases
// the buses, and nothing reaches the channels
task automatic test_illegal(input cmd_e code, input int rank);
  logic [31:0] status;
  setup();
  reg_write(REG_DEV, 32'h0000_1001);
  run_init();
  clear_log();
  load_words(SCRATCH_BASE, '{UC_QUIESCE, uc_cmd(CMD_MRW, 1, 'h74), uc_cmd(code, 5, 0, 0, 3, rank), UC_RELEASE,
                             32'h0});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(1, 0, 0);
  reg_read(REG_STATUS, status);
  if (int'(status[25:16]) != SCRATCH_BASE + 2) fail($sformatf("SEQ_PC %03h at the fault", status[25:16]));
  check_irq(5'b00100);
  if (u_seq_if[0].ref_hold || u_seq_if[1].ref_hold) fail("refresh hold kept after a fault that releases the buses");
  for (int c = 0; c < NUM_CH; c++) begin
    if (log_cmd[c].size() != 1) fail($sformatf("ch%0d: %0d commands, expected only the MRW", c, log_cmd[c].size()));
  end

  // the same word in a switch script is answered as an abort with a fault
  reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(SCRATCH_BASE), 6'd0, 10'(ENTRY_FC0)});
  fc_port(1);
  expect_rsp(1, 1, 2000, 1);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00110);
  for (int c = 0; c < NUM_CH; c++) begin
    if (log_cmd[c].size() != 2) fail($sformatf("ch%0d: %0d commands, expected the two MRW", c, log_cmd[c].size()));
  end

  // with one rank the mask loses rank 1, so an MRR to both ranks is legal
  if (code == CMD_MRR) begin
    reg_write(REG_DEV, 32'h0000_1000);
    start_at(SCRATCH_BASE);
    wait_idle();
    check_status(0, 0, 0);
    for (int c = 0; c < NUM_CH; c++) begin
      if (log_cmd[c].size() != 4 || log_cmd[c][3].cmd != CMD_MRR || log_cmd[c][3].cs !== 2'b01) begin
        fail($sformatf("ch%0d: one-rank MRR to both ranks not sent to rank 0", c));
      end
    end
  end
endtask

// a switch waits while a refresh unit holds it off, and switch_wait tells the refresh units
task automatic test_switch_ok();
  setup();
  run_init();
  switch_ok <= 2'b10;
  reg_write(REG_SEQ_CTRL, 32'h6);
  repeat (3) @(posedge clk);
  if (!u_status_if[0].switch_wait || !u_status_if[1].switch_wait) fail("switch_wait low with a switch pending");
  repeat (200) @(posedge clk);
  if (u_seq_if[0].ref_hold || rsp_count != 0) fail("switch dispatched while switch_ok was low");
  if (!u_status_if[0].switch_wait) fail("switch_wait dropped before dispatch");

  // a switch to the active set point needs no script and is answered at once
  fc_port(0);
  expect_rsp(1, 0, 50);

  // a phy update is not held off
  phyupd_count = 0;
  phy_phyupd_req = 1'b1;
  wait (phy_phyupd_ack);
  wait (!phy_phyupd_ack);
  wait_idle();
  if (rsp_count != 1) fail("switch dispatched while switch_ok was low");
  switch_ok <= 2'b01;
  repeat (100) @(posedge clk);
  if (u_seq_if[0].ref_hold || rsp_count != 1) fail("switch dispatched while switch_ok was low");

  // dispatch as soon as both allow it
  @(posedge clk);
  switch_ok <= 2'b11;
  @(posedge clk);
  #0;
  if (!u_seq_if[0].ref_hold) begin
    @(posedge clk);
    #0;
  end
  if (!u_seq_if[0].ref_hold) fail("switch not dispatched once switch_ok rose");
  repeat (2) @(posedge clk);
  if (u_status_if[0].switch_wait) fail("switch_wait high after dispatch");
  expect_rsp(2, 0);
  check_status(0, 0, 1);
endtask

// a fault before any swap releases the buses
task automatic test_fault_release();
  setup();
  run_init();
  load_words(SCRATCH_BASE, '{UC_QUIESCE, uc_wreg(3, 5), uc_jump(11, 3, SCRATCH_BASE + 2), UC_ILLEGAL});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00100);
  if (u_seq_if[0].quiesce_req !== 1'b0) fail("quiesce_req kept after a clean fault");

  // stack overflow
  load_words(SCRATCH_BASE, '{uc_jump(7, 0, SCRATCH_BASE)});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00100);

  // stack underflow
  load_words(SCRATCH_BASE, '{32'h8000_0000});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00100);

  // running past the last word
  load_words(1022, '{32'h2000_0001, 32'h2000_0001});
  start_at(1022);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00100);

  // a command without the buses
  load_words(SCRATCH_BASE, '{uc_cmd(CMD_MRW, 1, 0), 32'h0});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(1, 0, 0);
  check_irq(5'b00100);

  // a clean script afterwards clears SEQ_HALTED
  load_words(SCRATCH_BASE, '{uc_jump(7, 0, SCRATCH_BASE + 2), 32'h0, 32'h8000_0000});
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(0, 0, 0);
endtask

// mrr, poll, branches, controller update
task automatic test_poll();
  logic [31:0] data;
  setup();
  run_init();
  load_words(SCRATCH_BASE, '{
    UC_QUIESCE,
    uc_cmd(CMD_MRW, 5, 'h42, 0, 1),
    uc_cmd(CMD_MRR, 5, 0, 0, 1),
    uc_wreg(2, 100),
    uc_poll(0, 'hff, 'h42, SCRATCH_BASE + 12),
    uc_jump(6, 3, SCRATCH_BASE + 12, 1),
    uc_poll(1, 'h01, 'h01, SCRATCH_BASE + 8),
    uc_jump(6, 0, SCRATCH_BASE + 12),
    uc_jump(6, 3, SCRATCH_BASE + 12),
    uc_phy(1, 0, SCRATCH_BASE + 12),
    UC_RELEASE,
    32'h0,
    UC_RELEASE,
    32'h1
  });
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(0, 0, 0);
  check_irq('0);
  reg_read(REG_SEQ_RESULT, data);
  if (data[7:0] !== 'h42) fail($sformatf("SEQ_RESULT %08h", data));
  if (log_cmd[1].size() != 10) fail("channel mask 1 reached channel 1");
endtask

// configuration hold stops dispatch; refresh in progress delays quiesce
task automatic test_hold();
  logic [31:0] status;
  setup();
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_SEQ_CTRL, 32'h1);
  repeat (30) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[25:16] != 0 || u_seq_if[0].quiesce_req) fail("script dispatched during CFG_HOLD");
  rfc_busy <= 2'b10;
  reg_write(REG_CTRL, 32'h0);
  repeat (40) @(posedge clk);
  if (u_seq_if[0].quiesce_req) fail("quiesce_req while tRFC runs");
  if (!u_seq.ref_hold) fail("ref_hold not set by QUIESCE");
  reg_write(REG_UC_DATA, 32'h0, 1);
  reg_write(REG_CTRL, 32'h2);
  reg_write(REG_UC_DATA, 32'h0, 1);
  reg_write(REG_TBANK0 + REG_TBANK_STEP, 32'h0, 1);
  reg_write(REG_CTRL, 32'h0);
  rfc_busy <= '0;
  wait_idle();
  check_status(0, 0, 0);
endtask

// phy update request runs its script
task automatic test_phyupd();
  setup();
  run_init();
  phy_phyupd_req = 1'b1;
  wait (phy_phyupd_ack);
  if (!gnt[0] || !gnt[1]) fail("phyupd acknowledged without both grants");
  wait (!phy_phyupd_req);
  wait (!phy_phyupd_ack);
  wait_idle();
  check_status(0, 0, 0);
endtask

// a request withdrawn just before the script reaches the acknowledge is never acknowledged
task automatic test_phyupd_withdrawn();
  int latency;
  int acks;
  setup();
  run_init();

  // acknowledge time with the request held
  phyupd_count = 0;
  @(posedge clk);
  phy_phyupd_req <= 1'b1;
  latency = 0;
  do begin
    @(posedge clk);
    latency++;
  end while (!phy_phyupd_ack);
  wait (!phy_phyupd_ack);
  wait_idle();

  // the same script with the request dropped one to five cycles before that time
  for (int early = 1; early <= 5; early++) begin
    acks = phyupd_acks;
    @(posedge clk);
    phy_phyupd_req <= 1'b1;
    repeat (latency - early) @(posedge clk);
    phy_phyupd_req <= 1'b0;
    wait_idle();
    repeat (4) @(posedge clk);
    if (phy_phyupd_ack) fail("phy_phyupd_ack high after the script ended");
    $display("request dropped %0d cycles early: %0d acknowledge", early, phyupd_acks - acks);
  end
  check_status(0, 0, 0);
endtask

// timeouts, requests that need no script, queued events
task automatic test_timeout();
  logic [31:0] status;
  setup();
  run_init();
  ctrlupd_no_answer = 1;
  load_words(SCRATCH_BASE, '{
    UC_QUIESCE,
    uc_wreg(2, 40),
    uc_phy(1, 0, SCRATCH_BASE + 5),
    UC_RELEASE,
    32'h0,
    uc_poll(2, 'h02, 'h00, SCRATCH_BASE + 7),
    uc_jump(6, 0, SCRATCH_BASE + 3),
    UC_ILLEGAL
  });
  start_at(SCRATCH_BASE);
  wait_idle();
  check_status(0, 0, 0);
  if (phy_ctrlupd_req) fail("ctrlupd_req not withdrawn after the timeout");
  ctrlupd_no_answer = 0;

  // set point 3 does not exist, set point 0 is active
  fc_port(3);
  expect_rsp(1, 1, 50);
  reg_write(REG_SEQ_CTRL, 32'h2);
  expect_rsp(2, 1, 50);
  check_irq(5'b00011);

  // two requests while a script runs are served after it
  load_words(SCRATCH_BASE, '{32'h2000_0100, 32'h0});
  start_at(SCRATCH_BASE);
  reg_write(REG_SEQ_CTRL, 32'h6);
  fc_port(2);
  repeat (20) @(posedge clk);
  if (fc_req_ready) fail("fc_req_ready with a request pending");
  expect_rsp(4, 1);
  wait_idle();
  check_status(0, 0, 1);
  check_irq(5'b00001);
endtask

// reset in the middle of a switch, then an access in the first cycle after it
task automatic test_reset();
  logic [31:0] data;
  bit err;
  setup();
  run_init();
  init_no_finish = 1;
  init_cycles = 3000;
  fc_port(1);
  wait (phy_init_start);
  repeat (3) @(posedge clk);
  if (phy_init_complete || phy_init_freq !== 2'd1) fail("phy has not taken the request to set point 1");
  fork
    apply_reset(4);
    begin
      @(negedge rst_n);
      #0;
      if (pready !== 1'b0 || fc_req_ready !== 1'b0 || phy_init_start !== 1'b0 || dram_reset_n !== 1'b0 ||
          irq !== 1'b0 || fc_rsp_valid !== 1'b0 || phy_init_freq !== 2'd0) begin
        fail("outputs active in reset");
      end
    end
  join
  init_no_finish = 0;
  psel <= 1'b1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= REG_STATUS;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  if (!pready || pslverr || prdata !== 32'h0000_0004) fail($sformatf("STATUS after reset reads %08h", prdata));
  psel <= 1'b0;
  penable <= 1'b0;
  if (u_seq_if[0].quiesce_req || u_cfg_if.active_sp !== 0) fail("sequencer state after reset");
  if (!u_seq_if[0].ref_hold || !u_seq_if[1].ref_hold) fail("refresh not held while the dram is in reset");
  if (u_cfg_if.tim.rcd !== 8'd10) fail("timing after reset");

  // the init script waits for the phy to finish the withdrawn request, then brings it to set point 0
  setup();
  if (phy_init_complete) fail("phy finished the withdrawn request before the init script");
  reg_write(REG_SEQ_CTRL, 32'h1);
  wait (phy_init_complete);
  if (phy_sp !== 2'd0) fail("withdrawn request changed the phy set point");
  init_cycles = 20;
  wait (phy_init_start);
  if (phy_init_freq !== 2'd0) fail("init script did not bring the phy to set point 0");
  wait_idle();
  check_status(0, 0, 0);
  if (dram_reset_n !== 1'b1) fail("dram reset still asserted after init");
  fc_port(2);
  expect_rsp(1, 0);
  check_status(0, 0, 2);
  if (phy_sp !== 2'd2) fail("phy not at set point 2");
endtask

// a phy update requested in reset waits for the first software start and runs after its script, ahead of a
// switch requested in the first cycle after reset
task automatic test_reset_phyupd();
  longint ack_cycle;
  longint dram_cycle;
  setup();
  run_init();
  fork
    apply_reset(6);
    begin
      @(negedge rst_n);
      repeat (2) @(posedge clk);
      phyupd_count = 0;
      phy_phyupd_req = 1'b1;
    end
  join
  @(negedge clk);
  if (!fc_req_ready) fail("fc_req_ready low in the first cycle after reset");
  fc_req_valid <= 1'b1;
  fc_req_sp    <= 2'd1;
  @(posedge clk);
  fc_req_valid <= 1'b0;
  repeat (300) @(posedge clk);
  if (phy_phyupd_ack || u_seq_if[0].ref_hold !== 1'b1 || u_seq_if[0].quiesce_req || rsp_count != 0) begin
    fail("event dispatched before the first software start");
  end
  if (!u_status_if[0].switch_wait) fail("switch_wait low with events pending");

  // the init script runs first, then the phy update, then the switch
  setup();
  repeat (100) @(posedge clk);
  if (phy_phyupd_ack || u_seq_if[0].quiesce_req) fail("event dispatched before the first software start");
  fork
    begin
      wait (dram_reset_n);
      dram_cycle = cycle;
    end
    begin
      wait (phy_phyupd_ack);
      ack_cycle = cycle;
    end
    reg_write(REG_SEQ_CTRL, 32'h1);
  join
  if (ack_cycle <= dram_cycle) fail("phy update served before the init script");
  if (rsp_count != 0) fail("switch served before the phy update");
  wait (!phy_phyupd_req);
  expect_rsp(1, 0);
  wait_idle();
  check_status(0, 0, 1);
endtask

task automatic run_test(input string name);
  case (name)
    "seq_regs":         test_regs();
    "seq_init":         test_init();
    "seq_switch":       test_switch();
    "seq_abort":        test_abort();
    "seq_fault_hold":   test_fault_hold();
    "seq_fault_release": test_fault_release();
    "seq_poll":         test_poll();
    "seq_hold":         test_hold();
    "seq_phyupd":       test_phyupd();
    "seq_phyupd_withdrawn": test_phyupd_withdrawn();
    "seq_timeout":      test_timeout();
    "seq_reset":        test_reset();
    "seq_reset_phyupd": test_reset_phyupd();
    "seq_switch_ok":    test_switch_ok();
    "seq_illegal_rd":   test_illegal(CMD_RD, 1);
    "seq_illegal_wr":   test_illegal(CMD_WR, 1);
    "seq_illegal_mwr":  test_illegal(CMD_MWR, 1);
    "seq_illegal_mrr":  test_illegal(CMD_MRR, 3);
    default:            fail($sformatf("unknown test %s", name));
  endcase
endtask
