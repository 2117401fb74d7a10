module fly_tb_test
  import fly_pkg::*;
  import fly_tb_pkg::*;
(
  input  logic                    clk,
  output logic                    rst_n,
  output logic                    psel,
  output logic                    penable,
  output logic                    pwrite,
  output logic [APB_ADDR_W-1:0]   paddr,
  output logic [APB_DATA_W-1:0]   pwdata,
  output logic [APB_DATA_W/8-1:0] pstrb,
  output logic [2:0]              pprot,
  input  logic [APB_DATA_W-1:0]   prdata,
  input  logic                    pready,
  input  logic                    pslverr,
  output logic                    fc_req_valid,
  input  logic                    fc_req_ready,
  output logic [SP_W-1:0]         fc_req_sp,
  input  logic                    fc_rsp_valid,
  input  logic                    fc_rsp_abort,
  input  logic                    fc_rsp_fault,
  input  logic                    irq,
  input  logic [NUM_CH-1:0]       phy_cmd_valid,
  input  logic [NUM_CH-1:0][3:0]  phy_cmd,
  input  logic                    phy_init_start,
  input  logic [SP_W-1:0]         phy_init_freq,
  input  logic                    phy_init_complete,
  input  logic                    phy_phyupd_req,
  input  logic                    phy_phyupd_ack,
  input  logic                    phy_ctrlupd_req,
  input  logic                    phy_ctrlupd_ack,
  input  logic [SP_W-1:0]         clock_sp
);

  string  test_name;
  longint watchdog_cycles;
  int     sent;
  int     apb_waits;

  // frequency-change responses as {abort, fault, cycle}
  bit     fc_rsp_abort_q[$];
  bit     fc_rsp_fault_q[$];
  longint fc_rsp_cycle_q[$];
  bit     fc_last_fault;
  longint fc_req_cycle;
  int     fc_req_taken;

  // microcode image
  logic [UC_W-1:0] image[UC_DEPTH];

  string image_file;
  int    entry_init;
  int    entry_fc[NUM_SP];
  int    entry_phyupd;

  // apb master, one process serving the requests of the test
  class apb_request;
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [31:0]           rdata;
    bit                    err;
    bit                    done;
    int                    waits;
  endclass

  apb_request apb_queue[$];

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err);
    apb_request request;
    request = new();
    request.write = write;
    request.addr = addr;
    request.wdata = wdata;
    apb_queue.push_back(request);
    while (!request.done) @(posedge clk);
    rdata = request.rdata;
    err = request.err;
    apb_waits = request.waits;
  endtask

  initial begin
    apb_request request;
    forever begin
      @(posedge clk);
      if (apb_queue.size() > 0) begin
        request = apb_queue.pop_front();
        psel <= 1;
        penable <= 0;
        pwrite <= request.write;
        paddr <= request.addr;
        pwdata <= request.wdata;
        @(posedge clk);
        penable <= 1;
        request.waits = 0;
        @(posedge clk);
        while (pready !== 1'b1 && request.waits <= 64) begin
          request.waits++;
          @(posedge clk);
        end
        if (pready !== 1'b1) tb_error($sformatf("APB access to %h: no pready", request.addr));
        request.rdata = prdata;
        request.err = pslverr;
        psel <= 0;
        penable <= 0;
        pwrite <= 0;

        // the caller resumes after the edge that completed the access has taken effect
        @(posedge clk);
        request.done = 1;
      end
    end
  end

  // read data outside an accepted read
  always @(posedge clk) begin
    if (rst_n && !(psel && penable && pready && !pwrite && !pslverr) && prdata !== '0) begin
      tb_error($sformatf("prdata %h outside the completing cycle of an accepted read", prdata));
    end
  end

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, unused, err);
    if (err) tb_error($sformatf("APB write %h <- %h: PSLVERR", addr, data));
    mirror(addr, data);
  endtask

  task automatic reg_write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit exp_err);
    logic [31:0] unused;
    bit err;
    apb_access(1, addr, data, unused, err);
    if (err != exp_err) tb_error($sformatf("APB write %h <- %h: pslverr %0d, expected %0d", addr, data, err, exp_err));
    if (!err) mirror(addr, data);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit err;
    apb_access(0, addr, '0, data, err);
    if (err) tb_error($sformatf("APB read %h: PSLVERR", addr));
  endtask

  task automatic reg_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                           input logic [31:0] mask = '1);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      tb_error($sformatf("APB read %h: %h, expected %h (mask %h)", addr, data, expected, mask));
    end
  endtask

  function automatic void mirror(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    fly_tb_mirror::write(addr, data);
  endfunction

  // frequency-change request port

  task automatic fc_request(input int sp);
    fc_req_valid <= 1;
    fc_req_sp <= SP_W'(sp);
    @(posedge clk);
    while (fc_req_ready !== 1'b1) @(posedge clk);
    fc_req_cycle = cycle;
    fc_req_taken++;
    fc_req_valid <= 0;
  endtask

  always @(posedge clk) begin
    if (fc_rsp_valid === 1'b1) begin
      fc_rsp_abort_q.push_back(fc_rsp_abort);
      fc_rsp_fault_q.push_back(fc_rsp_fault === 1'b1);
      fc_rsp_cycle_q.push_back(cycle);
    end
  end

  task automatic fc_wait(output bit abort, output longint rsp_cycle, input longint limit = 30000);
    longint start;
    start = cycle;
    rsp_cycle = -1;
    abort = 1;
    while (fc_rsp_abort_q.size() == 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error("no frequency-change response");
        return;
      end
    end
    // a test that empties the other queues leaves the fault flags behind
    while (fc_rsp_fault_q.size() > fc_rsp_abort_q.size()) void'(fc_rsp_fault_q.pop_front());
    abort = fc_rsp_abort_q.pop_front();
    fc_last_fault = fc_rsp_fault_q.pop_front();
    rsp_cycle = fc_rsp_cycle_q.pop_front();
  endtask

  // reset, microcode and bring-up

  task automatic apply_reset(input int cycles = 8);
    rst_n <= 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      ar_req[p].delete();
      aw_req[p].delete();
    end
    ref_model.reset();
    sent = 0;
    ref_model.reads_done = 0;
    ref_model.writes_done = 0;
    repeat (cycles) @(posedge clk);
    map_cfg_reset();
    for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
    active_sp = 0;
    rst_n <= 1;
    @(posedge clk);
  endtask

  // an image holds one hex word a line, with an optional comment after it
  function automatic int read_image(string file);
    int fd;
    int n;
    string line;
    logic [UC_W-1:0] word;
    n = 0;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open the microcode image %s", file));
      return 0;
    end
    while (!$feof(fd) && n < UC_DEPTH) begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%h", word) == 1) begin
        image[n] = word;
        n++;
      end
    end
    $fclose(fd);
    if (n == 0) tb_error($sformatf("microcode image %s is empty", file));
    return n;
  endfunction

  task automatic load_image(input string file, input int base = 0);
    int n;
    n = read_image(file);
    reg_write(REG_CTRL, 32'h2);
    reg_write(REG_UC_ADDR, 32'(base));
    for (int i = 0; i < n; i++) reg_write(REG_UC_DATA, image[i]);
  endtask

  task automatic wait_seq_idle(input longint limit = 100000);
    logic [31:0] status;
    longint start;
    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (status[3]) begin
        tb_error($sformatf("sequencer halted at pc %0d", status[25:16]));
        return;
      end
      if (cycle - start > limit) begin
        tb_error($sformatf("sequencer not idle after %0d cycles, pc %0d", limit, status[25:16]));
        return;
      end
    end while (!status[2]);
  endtask

  // program the switch banks, load every script, run the initialization and enable traffic
  task automatic bring_up(input bit traffic = 1);
    logic [TBANK_WORDS-1:0][31:0] words;
    load_image(image_file);
    for (int sp = 1; sp < NUM_SP; sp++) begin
      words = tbank_words(profile(sp));
      for (int w = 0; w < TBANK_WORDS; w++) begin
        reg_write(REG_TBANK0 + APB_ADDR_W'(sp) * REG_TBANK_STEP + APB_ADDR_W'(4 * w), words[w]);
      end
      tim_bank[sp] = profile(sp);
    end
    reg_write(REG_SEQ_START, 32'(entry_init));
    reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(entry_fc[1]), 6'd0, 10'(entry_fc[0])});
    reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(entry_phyupd), 6'd0, 10'(entry_fc[2])});
    reg_write(REG_CTRL, 32'h0);
    reg_write(REG_SEQ_CTRL, 32'h1);
    wait_seq_idle();
    if (traffic) reg_write(REG_CTRL, 32'h1);
  endtask

  // script entries of the boot image, which plusargs can move
  function automatic void image_args();
    if (!$value$plusargs("IMAGE=%s", image_file)) image_file = "dv/tests/cases/boot.hex";
    if (!$value$plusargs("ENTRY_INIT=%h", entry_init)) entry_init = 'h000;
    if (!$value$plusargs("ENTRY_FC0=%h", entry_fc[0])) entry_fc[0] = 'h040;
    if (!$value$plusargs("ENTRY_FC1=%h", entry_fc[1])) entry_fc[1] = 'h080;
    if (!$value$plusargs("ENTRY_FC2=%h", entry_fc[2])) entry_fc[2] = 'h0c0;
    if (!$value$plusargs("ENTRY_PHYUPD=%h", entry_phyupd)) entry_phyupd = 'h120;
  endfunction

  // traffic

  function automatic fly_tb_txn make(int port, bit write, logic [AXI_ADDR_W-1:0] addr, int len = 0, int size = 4,
                                      logic [1:0] burst = BURST_INCR, int id = 0, int qos = 0);
    return fly_tb_txn::create(port, write, addr, len, size, burst, id, qos);
  endfunction

  function automatic void send(fly_tb_txn t);
    if (t.write) aw_req[t.port].push_back(t);
    else ar_req[t.port].push_back(t);
    sent++;
  endfunction

  function automatic int completed();
    return ref_model.reads_done + ref_model.writes_done;
  endfunction

  task automatic wait_done(input longint limit = 20000);
    longint start;
    start = cycle;
    while (completed() < sent) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%0d of %0d transactions completed after %0d cycles", completed(), sent, limit));
        ref_model.report_open();
        return;
      end
    end
  endtask

  task automatic wait_txn(input fly_tb_txn t, input longint limit = 20000);
    longint start;
    start = cycle;
    while (!t.done) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        tb_error($sformatf("%s not completed after %0d cycles", t.describe(), limit));
        return;
      end
    end
  endtask

  function automatic fly_tb_txn random_txn(int port, bit write, logic [AXI_ADDR_W-1:0] base, longint span,
                                            int max_len = 15, bit kinds = 1);
    return fly_tb_txn::random(port, write, base, span, max_len, kinds);
  endfunction

  // full writes over a region so that later reads are checked
  task automatic prefill(input logic [AXI_ADDR_W-1:0] base, input longint bytes);
    for (longint a = 0; a < bytes; a += 256) begin
      send(make(int'((a / 256) % NUM_PORTS), 1, base + AXI_ADDR_W'(a), 15));
    end
    wait_done();
  endtask

  function automatic void set_pacing(int rready, int bready, int wvalid);
    for (int p = 0; p < NUM_PORTS; p++) begin
      rready_pct[p] = rready;
      bready_pct[p] = bready;
      wvalid_pct[p] = wvalid;
    end
  endfunction

  function automatic void figure(string name, longint value, longint limit);
    bit pass;
    pass = value >= 0 && value <= limit;
    $display("FIGURE %s %0d %0d %s", name, value, limit, pass ? "PASS" : "FAIL");
    if (!pass) tb_error($sformatf("figure %s: %0d against the limit %0d", name, value, limit));
  endfunction

  // modes that a test name can ask for, so that each variant has a name of its own
  int force_per_bank = 0;
  int force_ranks = 1;
  int force_byte_mode = 0;

  `include "fly_tb_tests.svh"
  `include "fly_tb_tests_switch.svh"
  `include "fly_tb_tests_hp.svh"
  `include "fly_tb_tests_ctrl.svh"
  `include "fly_tb_tests_regress.svh"
  `include "fly_tb_tests_review.svh"
  `include "fly_tb_tests_cover.svh"
  `include "fly_tb_tests_corner.svh"
  `include "fly_tb_tests_marks.svh"
  `include "fly_tb_tests_bound.svh"
  `include "fly_tb_tests_keep.svh"

  // main

  initial begin
    rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
    fc_req_valid = 0;
    fc_req_sp = '0;
    ref_model = new();
    map_cfg_reset();
    for (int sp = 0; sp < NUM_SP; sp++) tim_bank[sp] = profile(0);
    image_args();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("WATCHDOG=%d", watchdog_cycles)) watchdog_cycles = 50000;
    repeat (2) @(posedge clk);
    apply_reset();
    run_test(test_name);
    @(posedge clk);
    if (model_violations != 0) tb_error($sformatf("%0d violations reported by the phy, device and timing models",
                                                  model_violations));
    if (errors == 0) begin
      $display("TEST %s PASSED (%0d reads, %0d writes, %0d bytes checked, %0d cycles)", test_name,
               ref_model.reads_done, ref_model.writes_done, ref_model.bytes_checked, cycle);
      $finish;
    end else begin
      $fatal(1, "TEST %s FAILED with %0d errors, %0d of them read data", test_name, errors, errors_of_kind[ERR_DATA]);
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_cycles) begin
      ref_model.report_open();
      $fatal(1, "TEST %s: watchdog after %0d cycles", test_name, watchdog_cycles);
    end
  end

  // the beats of each port for the tests of fly_tb_tests_keep.svh; this process comes after the main
  // one, since the simulator seeds each process of the module in the order of the source, and a
  // process placed before it would change every test's random stream
  always @(posedge clk) begin
    if (!rst_n) begin
      keep_beats = '{default: 0};
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (tb_top.s_axi_rvalid[p] === 1'b1 && tb_top.s_axi_rready[p] === 1'b1) keep_beats[p]++;
      end
    end
  end

endmodule
