module tb_seq;
  import fly_pkg::*;

  localparam int MAX_ISSUE_DELAY = 4;
  localparam int MRR_DELAY = 12;
  localparam string CASES = "dv/tests/cases/";

  // microcode layout of boot.hex
  localparam int ENTRY_INIT = 'h000;
  localparam int ENTRY_FC0 = 'h040;
  localparam int ENTRY_FC1 = 'h080;
  localparam int ENTRY_FC2 = 'h0c0;
  localparam int ENTRY_ABORT = 'h100;
  localparam int ENTRY_PHYUPD = 'h120;

  logic                    clk;
  logic                    rst_n;
  logic                    phy_rst_n;
  longint                  cycle;
  int                      errors;
  string                   test_name;

  // apb
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic   [APB_ADDR_W-1:0] paddr;
  logic   [APB_DATA_W-1:0] pwdata;
  logic   [APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  // request port and phy
  logic                    fc_req_valid;
  logic                    fc_req_ready;
  logic   [      SP_W-1:0] fc_req_sp;
  logic                    fc_rsp_valid;
  logic                    fc_rsp_abort;
  logic                    fc_rsp_fault;
  logic                    phy_init_start;
  logic   [      SP_W-1:0] phy_init_freq;
  logic                    phy_init_complete;
  logic                    phy_ctrlupd_req;
  logic                    phy_ctrlupd_ack;
  logic                    phy_phyupd_req;
  logic                    phy_phyupd_ack;
  logic                    dram_reset_n;

  fly_cfg_if u_cfg_if ();
  fly_seq_regs_if u_seq_regs_if ();
  fly_seq_if u_seq_if[NUM_CH] ();
  fly_mrr_if u_mrr_if[NUM_CH] ();
  fly_status_if u_status_if[NUM_CH] ();

  fly_seq u_seq (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (u_cfg_if),
    .regs             (u_seq_regs_if),
    .seq              (u_seq_if),
    .mrr              (u_mrr_if),
    .status           (u_status_if),
    .fc_req_valid     (fc_req_valid),
    .fc_req_ready     (fc_req_ready),
    .fc_req_sp        (fc_req_sp),
    .fc_rsp_valid     (fc_rsp_valid),
    .fc_rsp_abort     (fc_rsp_abort),
    .fc_rsp_fault     (fc_rsp_fault),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .dram_reset_n     (dram_reset_n)
  );

  fly_regs u_regs (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (4'hf),
    .pprot  (3'd0),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr),
    .cfg    (u_cfg_if),
    .seq    (u_seq_regs_if),
    .status (u_status_if),
    .irq    (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  // scheduler stub, one per channel
  logic     [NUM_CH-1:0]                     gnt;
  logic     [NUM_CH-1:0]                     issued;
  logic     [NUM_CH-1:0]                     rfc_busy;
  logic     [NUM_CH-1:0]                     switch_ok;
  int                                        gnt_delay   [NUM_CH];
  int                                        issue_wait  [NUM_CH];
  int                                        gnt_count   [NUM_CH];
  phy_cmd_t                                  log_cmd     [NUM_CH] [ $];
  longint                                    log_cycle   [NUM_CH] [ $];
  logic     [NUM_CH-1:0][NUM_RANKS-1:0][3:0] debt;
  logic     [       7:0]                     mr          [NUM_CH] [64];
  int                                        mrr_count   [NUM_CH];
  logic     [      15:0]                     mrr_data    [NUM_CH];
  int                                        refab_count;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign u_seq_if[c].quiesce_gnt    = gnt[c];
    assign u_seq_if[c].cmd_issued     = issued[c];
    assign u_seq_if[c].rfc_busy       = rfc_busy[c];
    assign u_seq_if[c].rank_sr        = '0;

    assign u_status_if[c].debt        = debt[c];
    assign u_status_if[c].derate      = 1'b0;
    assign u_status_if[c].pd          = '0;
    assign u_status_if[c].sr          = '0;
    assign u_status_if[c].ev_overtemp = 1'b0;
    assign u_status_if[c].ev_overdue  = 1'b0;
    assign u_status_if[c].switch_ok   = switch_ok[c];
    assign u_status_if[c].rdq_count   = 6'(c + 3);
    assign u_status_if[c].wrq_count   = 5'(c + 1);

    assign u_mrr_if[c].valid          = (mrr_count[c] == 1);
    assign u_mrr_if[c].dst            = MRR_TO_SEQ;
    assign u_mrr_if[c].rank           = '0;
    assign u_mrr_if[c].data           = mrr_data[c];

    // issue after a random delay, only while the bus is granted
    assign issued[c]                  = u_seq_if[c].cmd_valid && gnt[c] && (issue_wait[c] == 0);

    always @(posedge clk) begin
      if (!rst_n) begin
        gnt[c]        <= 1'b0;
        gnt_count[c]  <= 0;
        issue_wait[c] <= $urandom_range(MAX_ISSUE_DELAY);
        mrr_count[c]  <= 0;
      end else begin
        if (u_seq_if[c].quiesce_req && !gnt[c]) begin
          gnt_count[c] <= gnt_count[c] + 1;
          if (gnt_count[c] >= gnt_delay[c]) gnt[c] <= 1'b1;
        end else if (!u_seq_if[c].quiesce_req) begin
          gnt[c]       <= 1'b0;
          gnt_count[c] <= 0;
        end
        if (u_seq_if[c].cmd_valid && gnt[c]) begin
          if (issued[c]) begin
            issue_wait[c] <= $urandom_range(MAX_ISSUE_DELAY);
            log_cmd[c].push_back(u_seq_if[c].cmd);
            log_cycle[c].push_back(cycle);
            case (u_seq_if[c].cmd.cmd)
              CMD_MRW: mr[c][u_seq_if[c].cmd.ma] = u_seq_if[c].cmd.op;
              CMD_MRR: begin
                mrr_count[c] <= MRR_DELAY;
                mrr_data[c]  <= {8'h00, mr[c][u_seq_if[c].cmd.ma]};
              end
              CMD_REFAB: begin
                if (c == 0) refab_count++;
                for (int r = 0; r < NUM_RANKS; r++) begin
                  if (u_seq_if[c].cmd.cs[r] && !debt[c][r][3] && debt[c][r] != 0)
                    debt[c][r] <= debt[c][r] - 1;
                end
              end
              default: ;
            endcase
          end else begin
            issue_wait[c] <= issue_wait[c] - 1;
          end
        end
        if (mrr_count[c] > 0) mrr_count[c] <= mrr_count[c] - 1;
        if (u_seq_if[c].cmd_valid && !gnt[c]) fail($sformatf("ch%0d command without grant", c));
      end
    end
  end

  // phy stub
  bit              init_no_answer;
  bit              init_no_finish;
  bit              ctrlupd_no_answer;
  int              init_cycles;
  int              init_count;
  int              phyupd_cycles;
  int              phyupd_count;
  int              ctrlupd_count;
  logic [SP_W-1:0] phy_sp;
  logic            init_start_q;

  // the phy keeps its own reset, so a request withdrawn by a controller reset still finishes
  always @(posedge clk) begin
    init_start_q <= phy_init_start;
    if (!phy_rst_n) begin
      phy_init_complete <= 1'b1;
      phy_ctrlupd_ack   <= 1'b0;
      phy_sp            <= '0;
      init_count        <= 0;
      ctrlupd_count     <= 0;
    end else begin
      if (phy_init_start && !init_start_q && !phy_init_complete) begin
        fail("phy_init_start raised while phy_init_complete was low");
      end
      if (phy_init_start && phy_init_complete && init_count == 0 && !init_no_answer) begin
        phy_init_complete <= 1'b0;
        init_count        <= init_cycles;
      end else if (!phy_init_complete) begin
        if (init_count > 1) begin
          init_count <= init_count - 1;
        end else if (init_count == 1 && (!init_no_finish || !phy_init_start)) begin
          init_count        <= 0;
          phy_init_complete <= 1'b1;
          if (phy_init_start) phy_sp <= phy_init_freq;
        end
      end
      if (phy_ctrlupd_req && !phy_ctrlupd_ack) begin
        ctrlupd_count <= ctrlupd_count + 1;
        if (ctrlupd_count == 5 && !ctrlupd_no_answer) phy_ctrlupd_ack <= 1'b1;
      end else if (!phy_ctrlupd_req) begin
        phy_ctrlupd_ack <= 1'b0;
        ctrlupd_count   <= 0;
      end
      if (phy_phyupd_req && phy_phyupd_ack) begin
        if (phyupd_count == phyupd_cycles) phy_phyupd_req <= 1'b0;
        phyupd_count <= phyupd_count + 1;
      end
      if (rst_n && (|u_seq_if[0].cmd_valid || |u_seq_if[1].cmd_valid) && phy_init_start) begin
        fail("sequencer command during a frequency change");
      end
    end
  end

  // the acknowledge may rise only after a cycle in which the request was high
  logic phyupd_req_seen;
  logic phyupd_ack_seen;
  int   phyupd_acks;

  always @(posedge clk) begin
    if (rst_n && phy_phyupd_ack && !phyupd_ack_seen) begin
      phyupd_acks++;
      if (!phyupd_req_seen) fail("phy_phyupd_ack raised after phy_phyupd_req fell");
    end
    phyupd_req_seen <= phy_phyupd_req;
    phyupd_ack_seen <= phy_phyupd_ack;
  end

  // request port monitor
  int rsp_count;
  int rsp_abort_count;
  int rsp_fault_count;

  always @(posedge clk) begin
    if (rst_n && fc_rsp_valid) begin
      rsp_count++;
      if (fc_rsp_abort) rsp_abort_count++;
      if (fc_rsp_fault) rsp_fault_count++;
      if (fc_rsp_fault && !fc_rsp_abort) fail("fault response without abort");
    end
    if (rst_n && !fc_rsp_valid && (fc_rsp_abort || fc_rsp_fault)) fail("fc_rsp_abort or fc_rsp_fault without fc_rsp_valid");
  end

  // swap monitor: the bank changes at the edge of the marked command
  int swaps;

  always @(posedge clk) begin
    if (rst_n && u_seq.swap_valid) begin
      swaps++;
      fork
        begin
          automatic logic [SP_W-1:0] sp = u_seq.swap_sp;
          @(posedge clk);
          #0;
          if (u_cfg_if.active_sp !== sp) fail("active set point not updated at the swap edge");
        end
      join_none
    end
  end

  // apb master
  int apb_waits;

  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    apb_waits = 0;
    @(posedge clk);
    while (!pready) begin
      apb_waits++;
      @(posedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] unused_data;
    bit          err;
    apb_access(1, addr, data, unused_data, err);
    if (err != expect_err)
      fail($sformatf("write %03h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    bit err;
    apb_access(0, addr, '0, data, err);
    if (err != expect_err)
      fail($sformatf("read %03h: pslverr %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected) fail($sformatf("read %03h: %08h, expected %08h", addr, data, expected));
  endtask

  // microcode
  logic [UC_W-1:0] image[UC_DEPTH];

  // the words are counted in the file, because a two-state simulator leaves no X past the end of the image
  function automatic int image_words(input string file);
    int              fd;
    int              n;
    string           line;
    logic [UC_W-1:0] word;
    fd = $fopen(file, "r");
    if (fd == 0) return 0;
    n = 0;
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%h", word) == 1) n++;
    end
    $fclose(fd);
    return n;
  endfunction

  task automatic load_image(input string file, input int base = 0);
    int n;
    image = '{default: '0};
    $readmemh(file, image);
    n = image_words(file);
    if (n == 0 || n > UC_DEPTH) fail($sformatf("image %s holds %0d words", file, n));
    if (n > UC_DEPTH) n = UC_DEPTH;
    reg_write(REG_CTRL, 32'h2);
    reg_write(REG_UC_ADDR, 32'(base));
    for (int i = 0; i < n; i++) reg_write(REG_UC_DATA, image[i]);
    reg_write(REG_UC_ADDR, 32'(base));
    for (int i = 0; i < n; i++) begin
      logic [31:0] data;
      reg_read(REG_UC_DATA, data);
      if (data !== image[i])
        fail($sformatf("microcode word %0d reads %08h, wrote %08h", base + i, data, image[i]));
    end
    reg_write(REG_CTRL, 32'h0);
  endtask

  task automatic wait_idle(input longint limit = 20000);
    logic   [31:0] status;
    longint        start;
    start = cycle;
    do begin
      repeat (8) @(posedge clk);
      reg_read(REG_STATUS, status);
      if (cycle - start > limit) begin
        fail($sformatf("sequencer still busy at pc %03h", status[25:16]));
        return;
      end
    end while (!status[2]);
  endtask

  task automatic setup(input string file = {CASES, "boot.hex"});
    load_image(file);
    reg_write(REG_SEQ_START, ENTRY_INIT);
    reg_write(REG_SEQ_ENTRY01, {6'd0, 10'(ENTRY_FC1), 6'd0, 10'(ENTRY_FC0)});
    reg_write(REG_SEQ_ENTRY2U, {6'd0, 10'(ENTRY_PHYUPD), 6'd0, 10'(ENTRY_FC2)});
    reg_write(REG_IRQ_ENABLE, 32'h1f);
  endtask

  task automatic run_init();
    logic [31:0] status;
    reg_write(REG_SEQ_CTRL, 32'h1);
    wait_idle();
    reg_read(REG_STATUS, status);
    if (status[3]) fail("init halted");
    if (status[4]) fail("init left the bus taken");
    if (dram_reset_n !== 1'b1) fail("dram reset still asserted after init");
  endtask

  task automatic fc_port(input int sp);
    wait (fc_req_ready);
    @(posedge clk);
    fc_req_valid <= 1'b1;
    fc_req_sp    <= SP_W'(sp);
    @(posedge clk);
    while (!fc_req_ready) @(posedge clk);
    fc_req_valid <= 1'b0;
  endtask

  task automatic expect_rsp(input int count, input int aborts, input longint limit = 20000, input int faults = 0);
    longint start;
    start = cycle;
    while (rsp_count < count && cycle - start < limit) @(posedge clk);
    if (rsp_count != count) fail($sformatf("%0d switch responses, expected %0d", rsp_count, count));
    if (rsp_abort_count != aborts)
      fail($sformatf("%0d aborted responses, expected %0d", rsp_abort_count, aborts));
    if (rsp_fault_count != faults)
      fail($sformatf("%0d fault responses, expected %0d", rsp_fault_count, faults));
  endtask

  function automatic int count_cmd(int c, cmd_e code, int ma = -1);
    int n;
    n = 0;
    for (int i = 0; i < log_cmd[c].size(); i++) begin
      if (log_cmd[c][i].cmd == code && (ma < 0 || int'(log_cmd[c][i].ma) == ma)) n++;
    end
    return n;
  endfunction

  function automatic void clear_log();
    for (int c = 0; c < NUM_CH; c++) begin
      log_cmd[c].delete();
      log_cycle[c].delete();
    end
  endfunction

  task automatic apply_reset(input int cycles);
    @(posedge clk);
    rst_n        <= 1'b0;
    psel         <= 1'b0;
    penable      <= 1'b0;
    fc_req_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  `include "tb_seq_tests.svh"

  initial begin
    cycle             = 0;
    errors            = 0;
    rst_n             = 1'b0;
    phy_rst_n         = 1'b0;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    fc_req_valid      = 1'b0;
    fc_req_sp         = '0;
    phy_phyupd_req    = 1'b0;
    phyupd_cycles     = 6;
    phyupd_count      = 0;
    phyupd_acks       = 0;
    init_no_answer    = 0;
    init_no_finish    = 0;
    ctrlupd_no_answer = 0;
    init_cycles       = 20;
    rfc_busy          = '0;
    switch_ok         = '1;
    debt              = '0;
    refab_count       = 0;
    rsp_count         = 0;
    rsp_abort_count   = 0;
    rsp_fault_count   = 0;
    swaps             = 0;
    for (int c = 0; c < NUM_CH; c++) gnt_delay[c] = $urandom_range(1, 30);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "seq_init";
    #0;
    if (rst_n !== 1'b0 || pready !== 1'b0 || fc_req_ready !== 1'b0 || irq !== 1'b0 ||
        phy_init_start !== 1'b0 || dram_reset_n !== 1'b0) begin
      fail("outputs active before the first edge of reset");
    end
    repeat (5) @(posedge clk);
    rst_n     <= 1'b1;
    phy_rst_n <= 1'b1;
    run_test(test_name);
    repeat (20) @(posedge clk);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #4000000;
    $error("watchdog");
    $finish;
  end

endmodule
