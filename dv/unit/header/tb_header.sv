module tb_header;
  import fly_pkg::*;

  import "DPI-C" function int unsigned fly_header_value(input string name);

  int errors = 0;

  task automatic check(input string name, input logic [31:0] expected);
    logic [31:0] seen;
    seen = fly_header_value(name);
    if (seen !== expected) begin
      $error("header %s: %h, the register map gives %h", name, seen, expected);
      errors++;
    end
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "header";

    // offsets
    check("CTRL", 32'(REG_CTRL));
    check("DEV", 32'(REG_DEV));
    check("CAPACITY", 32'(REG_CAPACITY));
    check("MAP0", 32'(REG_MAP0));
    check("MAP1", 32'(REG_MAP1));
    check("MAP2", 32'(REG_MAP2));
    check("MAP3", 32'(REG_MAP3));
    check("MAP4", 32'(REG_MAP4));
    check("BANK_XOR", 32'(REG_BANK_XOR));
    check("SCHED0", 32'(REG_SCHED0));
    check("SCHED1", 32'(REG_SCHED1));
    check("REF", 32'(REG_REF));
    check("PWR", 32'(REG_PWR));
    check("PWR_CTRL", 32'(REG_PWR_CTRL));
    check("MR4_TABLE", 32'(REG_MR4_TABLE));
    check("SEQ_CTRL", 32'(REG_SEQ_CTRL));
    check("SEQ_START", 32'(REG_SEQ_START));
    check("SEQ_ENTRY01", 32'(REG_SEQ_ENTRY01));
    check("SEQ_ENTRY2U", 32'(REG_SEQ_ENTRY2U));
    check("UC_ADDR", 32'(REG_UC_ADDR));
    check("UC_DATA", 32'(REG_UC_DATA));
    check("STATUS", 32'(REG_STATUS));
    check("REF_STATUS", 32'(REG_REF_STATUS));
    check("SEQ_RESULT", 32'(REG_SEQ_RESULT));
    check("IRQ_STATUS", 32'(REG_IRQ_STATUS));
    check("IRQ_ENABLE", 32'(REG_IRQ_ENABLE));
    check("Q_STATUS", 32'(REG_Q_STATUS));
    check("ID", 32'(REG_ID));
    for (int n = 0; n < NUM_SP; n++) begin
      check($sformatf("TBANK%0d", n), 32'(REG_TBANK0) + 32'(n) * 32'(REG_TBANK_STEP));
    end
    check("TBANK_WORDS", TBANK_WORDS);
    check("ID_VALUE", FLY_ID);
    check("UC_DEPTH", UC_DEPTH);

    // interrupt bits
    check("IRQ_FC_DONE", 32'(1) << IRQ_FC_DONE);
    check("IRQ_FC_ABORT", 32'(1) << IRQ_FC_ABORT);
    check("IRQ_SEQ_FAULT", 32'(1) << IRQ_SEQ_FAULT);
    check("IRQ_OVERTEMP", 32'(1) << IRQ_OVERTEMP);
    check("IRQ_REF_OVERDUE", 32'(1) << IRQ_REF_OVERDUE);

    // instruction words from the encoding tables
    check("UC_MRW13", {OP_CMD, CMD_MRW, 2'd3, 2'd3, SWAP_TARGET, 3'd5, 6'd13, 1'b0, 8'hc0});
    check("UC_WAIT", {OP_WAIT, 4'd0, 24'h123456});
    check("UC_POLL", {OP_POLL, POLL_PHY, 8'h01, 8'h01, 10'h3a5});
    check("UC_PHY", {OP_PHY, PHY_CTRLUPD, 2'd1, 14'd0, 10'h155});
    check("UC_WREG", {OP_WREG, WREG_TIMEOUT, 24'habcdef});
    check("UC_BR", {OP_BR, COND_DERATE, 1'b1, 13'd0, 10'h2aa});
    check("UC_DJNZ", {OP_DJNZ, WREG_SCRATCH1, 14'd0, 10'h001});
    check("UC_END_ABORT", {OP_END, 27'd0, 1'b1});

    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
