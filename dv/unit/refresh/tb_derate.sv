module tb_derate;
  import fly_pkg::*;

  localparam int RCD = 10;
  localparam int RAS = 23;
  localparam int RP_PB = 10;
  localparam int RP_AB = 12;
  localparam int RC = 33;
  localparam int RRD = 4;
  localparam int D_RCD = 2;
  localparam int D_RAS = 3;
  localparam int D_RP = 1;
  localparam int D_RC = 4;
  localparam int D_RRD = 2;

  typedef enum int {
    RULE_RCD,
    RULE_RAS,
    RULE_RP,
    RULE_RP_AB,
    RULE_RC,
    RULE_RRD
  } rule_e;

  logic clk;
  logic rst_n;
  timing_t tim;
  logic derate;
  logic cmd_valid;
  phy_cmd_t cmd;

  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] act_ok;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] pre_ok;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] rd_ok;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] wr_ok;

  // verilator lint_off PINCONNECTEMPTY
  fly_sched_timing dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .tim       (tim),
      .derate    (derate),
      .idle_close(10'd0),
      .cmd_valid (cmd_valid),
      .cmd       (cmd),
      .fwd_valid (1'b0),
      .act_ok    (act_ok),
      .pre_ok    (pre_ok),
      .rd_ok     (rd_ok),
      .wr_ok     (wr_ok),
      .mwr_ok    (),
      .refpb_ok  (),
      .preab_ok  (),
      .refab_ok  (),
      .sre_ok    (),
      .pde_ok    (),
      .pdx_ok    (),
      .srx_ok    (),
      .mrr_ok    (),
      .mrw_ok    (),
      .zqlatch_ok(),
      .fwd_ok    (),
      .bank_open (),
      .bank_row  (),
      .bank_idle (),
      .rank_pd   (),
      .rank_sr   (),
      .rank_pd_q (),
      .rank_sr_q (),
      .xfer_idle (),
      .rfc_busy  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors;
  int cycle;
  int checked;

  // what each cycle saw, sampled away from the edges
  logic ok_log     [int];
  logic derate_log [int];
  rule_e rule_now;

  always @(posedge clk) cycle++;

  always @(negedge clk) begin
    ok_log[cycle]     = ok_of(rule_now);
    derate_log[cycle] = derate;
  end

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  function automatic phy_cmd_t make_cmd(cmd_e code, int bank);
    phy_cmd_t c;
    c      = '0;
    c.cmd  = code;
    c.cs   = NUM_RANKS'(1);
    c.bank = BANK_W'(bank);
    return c;
  endfunction

  function automatic timing_t profile();
    timing_t t;
    t         = '0;
    t.rcd     = 8'(RCD);
    t.rp_pb   = 8'(RP_PB);
    t.rp_ab   = 8'(RP_AB);
    t.ras     = 8'(RAS);
    t.rc      = 8'(RC);
    t.rrd     = 8'(RRD);
    t.faw     = 8'(16);
    t.rtp     = 8'(4);
    t.wtp     = 8'(16);
    t.ccd     = 8'(2);
    t.ccdmw   = 8'(8);
    t.pbr2pbr = 8'(8);
    t.pbr2act = 8'(2);
    t.xp      = 8'(4);
    t.cke     = 8'(4);
    t.mrr     = 8'(4);
    t.mrw     = 8'(5);
    t.rfc_ab  = 10'(40);
    t.rfc_pb  = 10'(20);
    t.xsr     = 10'(44);
    t.zqcal   = 10'(50);
    t.zqlat   = 8'(8);
    t.d_rcd   = 4'(D_RCD);
    t.d_ras   = 4'(D_RAS);
    t.d_rp    = 4'(D_RP);
    t.d_rc    = 4'(D_RC);
    t.d_rrd   = 4'(D_RRD);
    return t;
  endfunction

  function automatic logic ok_of(rule_e rule);
    case (rule)
      RULE_RCD: return rd_ok[0][0];
      RULE_RAS: return pre_ok[0][0];
      RULE_RRD: return act_ok[0][1];
      default: return act_ok[0][0];
    endcase
  endfunction

  task automatic reset_dut();
    rst_n     = 1'b0;
    derate    = 1'b0;
    cmd_valid = 1'b0;
    cmd       = '0;
    tim       = profile();
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
  endtask

  // The first command of the pair is on the PHY output in cycle first, and derating
  // turns on in cycle first + offset. The MRR that reads the hotter code can be on the
  // output two cycles after the turn-on at the earliest, so a second command from three
  // cycles after it must keep base + adder from the first. An ok flag seen in cycle c
  // allows the command in cycle c + 2.
  task automatic run_case(rule_e rule, int offset);
    int first;
    int rise;
    int base;
    int adder;
    int stretch;
    int last;
    int earliest;
    int need;
    int slot;
    reset_dut();
    rule_now = rule;
    base     = RAS;
    adder    = D_RAS;
    stretch  = D_RAS;
    case (rule)
      RULE_RCD: begin
        base    = RCD;
        adder   = D_RCD;
        stretch = D_RCD;
      end
      RULE_RP: begin
        base    = RP_PB;
        adder   = D_RP;
        stretch = (D_RC > D_RP) ? D_RC : D_RP;
      end
      RULE_RP_AB: begin
        base    = RP_AB;
        adder   = D_RP;
        stretch = (D_RC > D_RP) ? D_RC : D_RP;
      end
      RULE_RC: begin
        base      = RC;
        adder     = D_RC;
        stretch   = (D_RC > D_RP) ? D_RC : D_RP;
        tim.rp_pb = 8'd3;
      end
      RULE_RRD: begin
        base    = RRD;
        adder   = D_RRD;
        stretch = D_RRD;
      end
      default: ;
    endcase

    // a precharge pair needs an open bank
    if (rule inside {RULE_RP, RULE_RP_AB}) begin
      cmd_valid = 1'b1;
      cmd       = make_cmd(CMD_ACT, 0);
      cycles(1);
      cmd_valid = 1'b0;
      cycles(60);
    end

    first = cycle + 6;
    rise  = first + offset;
    last  = first + base + adder + 3 * stretch + 20;
    while (cycle <= last) begin
      cmd_valid = 1'b0;
      cmd       = '0;
      if (cycle == rise) derate = 1'b1;
      if (cycle == first) begin
        cmd_valid = 1'b1;
        case (rule)
          RULE_RP: cmd = make_cmd(CMD_PRE, 0);
          RULE_RP_AB: cmd = make_cmd(CMD_PREAB, 0);
          default: cmd = make_cmd(CMD_ACT, 0);
        endcase
      end
      // rc needs the bank closed again by a legal PRE
      if (rule == RULE_RC && cycle == first + RAS + D_RAS) begin
        cmd_valid = 1'b1;
        cmd       = make_cmd(CMD_PRE, 0);
      end
      cycles(1);
    end

    earliest = -1;
    for (int c = first; c + 2 <= last; c++) begin
      if (ok_log[c]) begin
        slot = c + 2;
        need = base + ((slot >= rise + 3) ? adder : 0);
        if (earliest < 0) earliest = slot;
        if (slot - first < need) begin
          $error("%s, derating on at %0d: slot %0d after the first command, %0d needed",
                 rule.name(), offset, slot - first, need);
          errors++;
        end
        checked++;
      end
    end
    if (earliest < 0) begin
      $error("%s, derating on at %0d: no legal slot", rule.name(), offset);
      errors++;
    end else if (earliest > ((first + base > rise + 3) ? first + base : rise + 3) + stretch) begin
      $error("%s, derating on at %0d: first slot %0d after the first command, more than %0d late",
             rule.name(), offset, earliest - first, stretch);
      errors++;
    end
  endtask

  initial begin
    string test;
    errors  = 0;
    checked = 0;
    cycle   = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "derate_pairs";
    for (int r = RULE_RCD; r <= RULE_RRD; r++) begin
      for (int offset = -4; offset <= 40; offset++) begin
        run_case(rule_e'(r), offset);
      end
    end
    $display("%0d legal slots checked", checked);
    if (errors == 0 && checked > 0) begin
      $display("TEST %s PASSED", test);
    end else begin
      $error("TEST %s FAILED with %0d errors", test, errors);
    end
    $finish;
  end

endmodule
