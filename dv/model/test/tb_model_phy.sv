module tb_model_phy;
  timeunit 1ns; timeprecision 1ps;

  import fly_pkg::*;

  localparam int CHANNELS = 2;
  localparam int RANKS = 2;

  logic                                         clk;
  logic                                         rst_n;
  logic                                         ctrl_rst_n;

  logic        [  NUM_SP-1:0][             7:0] sp_wrlat;
  logic        [  NUM_SP-1:0][             7:0] sp_rddata_en;
  logic        [  NUM_SP-1:0][             7:0] sp_rdlat;

  logic        [CHANNELS-1:0]                   phy_cmd_valid;
  logic        [CHANNELS-1:0][             3:0] phy_cmd;
  logic        [CHANNELS-1:0][       RANKS-1:0] phy_cs;
  logic        [CHANNELS-1:0][      BANK_W-1:0] phy_bank;
  logic        [CHANNELS-1:0][       ROW_W-1:0] phy_row;
  logic        [CHANNELS-1:0][       COL_W-1:0] phy_col;
  logic        [CHANNELS-1:0][        MA_W-1:0] phy_ma;
  logic        [CHANNELS-1:0][        OP_W-1:0] phy_op;
  logic        [CHANNELS-1:0]                   phy_wrdata_en;
  logic        [CHANNELS-1:0][  AXI_DATA_W-1:0] phy_wrdata;
  logic        [CHANNELS-1:0][  AXI_STRB_W-1:0] phy_wrdata_mask;
  logic        [CHANNELS-1:0]                   phy_rddata_en;
  logic        [CHANNELS-1:0]                   phy_rddata_valid;
  logic        [CHANNELS-1:0][  AXI_DATA_W-1:0] phy_rddata;
  logic                                         phy_init_start;
  logic        [    SP_W-1:0]                   phy_init_freq;
  logic                                         phy_init_complete;
  logic                                         phy_ctrlupd_req;
  logic                                         phy_ctrlupd_ack;
  logic                                         phy_phyupd_req;
  logic                                         phy_phyupd_ack;

  logic        [CHANNELS-1:0]                   dev_cmd_valid;
  logic        [CHANNELS-1:0][             3:0] dev_cmd;
  logic        [CHANNELS-1:0][       RANKS-1:0] dev_cs;
  logic        [CHANNELS-1:0][      BANK_W-1:0] dev_bank;
  logic        [CHANNELS-1:0][       ROW_W-1:0] dev_row;
  logic        [CHANNELS-1:0][       COL_W-1:0] dev_col;
  logic        [CHANNELS-1:0][        MA_W-1:0] dev_ma;
  logic        [CHANNELS-1:0][        OP_W-1:0] dev_op;
  logic        [CHANNELS-1:0]                   dev_wr_valid;
  logic        [CHANNELS-1:0][     CHUNK_W-1:0] dev_wr_data;
  logic        [CHANNELS-1:0][CHUNK_STRB_W-1:0] dev_wr_mask;
  logic        [CHANNELS-1:0]                   dev_rd_valid;
  logic        [CHANNELS-1:0][     CHUNK_W-1:0] dev_rd_data;

  logic        [    SP_W-1:0]                   sp;
  logic        [    SP_W-1:0]                   clock_sp;
  logic        [        15:0]                   init_cycles;
  logic                                         init_no_answer;
  logic                                         init_no_finish;
  logic        [        15:0]                   ctrlupd_cycles;
  logic                                         ctrlupd_no_answer;
  logic                                         phyupd_request;
  logic        [        15:0]                   phyupd_cycles;
  logic                                         phyupd_stuck;
  int unsigned                                  violations;

  phy_model #(
      .CHANNELS (CHANNELS),
      .RANKS    (RANKS),
      .SELF_TEST(1'b1)
  ) u_phy (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl_rst_n       (ctrl_rst_n),
      .sp_wrlat         (sp_wrlat),
      .sp_rddata_en     (sp_rddata_en),
      .sp_rdlat         (sp_rdlat),
      .phy_cmd_valid    (phy_cmd_valid),
      .phy_cmd          (phy_cmd),
      .phy_cs           (phy_cs),
      .phy_bank         (phy_bank),
      .phy_row          (phy_row),
      .phy_col          (phy_col),
      .phy_ma           (phy_ma),
      .phy_op           (phy_op),
      .phy_wrdata_en    (phy_wrdata_en),
      .phy_wrdata       (phy_wrdata),
      .phy_wrdata_mask  (phy_wrdata_mask),
      .phy_rddata_en    (phy_rddata_en),
      .phy_rddata_valid (phy_rddata_valid),
      .phy_rddata       (phy_rddata),
      .phy_init_start   (phy_init_start),
      .phy_init_freq    (phy_init_freq),
      .phy_init_complete(phy_init_complete),
      .phy_ctrlupd_req  (phy_ctrlupd_req),
      .phy_ctrlupd_ack  (phy_ctrlupd_ack),
      .phy_phyupd_req   (phy_phyupd_req),
      .phy_phyupd_ack   (phy_phyupd_ack),
      .dev_cmd_valid    (dev_cmd_valid),
      .dev_cmd          (dev_cmd),
      .dev_cs           (dev_cs),
      .dev_bank         (dev_bank),
      .dev_row          (dev_row),
      .dev_col          (dev_col),
      .dev_ma           (dev_ma),
      .dev_op           (dev_op),
      .dev_wr_valid     (dev_wr_valid),
      .dev_wr_data      (dev_wr_data),
      .dev_wr_mask      (dev_wr_mask),
      .dev_rd_valid     (dev_rd_valid),
      .dev_rd_data      (dev_rd_data),
      .sp               (sp),
      .clock_sp         (clock_sp),
      .init_cycles      (init_cycles),
      .init_no_answer   (init_no_answer),
      .init_no_finish   (init_no_finish),
      .ctrlupd_cycles   (ctrlupd_cycles),
      .ctrlupd_no_answer(ctrlupd_no_answer),
      .phyupd_request   (phyupd_request),
      .phyupd_cycles    (phyupd_cycles),
      .phyupd_stuck     (phyupd_stuck),
      .violations       (violations)
  );

  // the clock follows the set point the phy asks for
  real half_period[NUM_SP] = '{0.9375, 1.875, 3.75};

  initial begin
    clk = 1'b0;
    forever begin
      #(half_period[clock_sp==='x?0 : clock_sp]) clk = 1'b1;
      #(half_period[clock_sp==='x?0 : clock_sp]) clk = 1'b0;
    end
  end

  // device stand-in: one numbered burst per read, a cycle after the command
  int burst_number[CHANNELS];
  bit drop_burst;

  function automatic logic [CHUNK_W-1:0] burst_pattern(int channel, int number);
    return {8{32'(channel << 24 | number)}};
  endfunction

  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      dev_rd_valid[c] <= 1'b0;
      if (dev_cmd_valid[c] && (dev_cmd[c] == CMD_RD || dev_cmd[c] == CMD_MRR) && !drop_burst) begin
        dev_rd_valid[c] <= 1'b1;
        dev_rd_data[c]  <= burst_pattern(c, burst_number[c]);
        burst_number[c]++;
      end
    end
  end

  // controller stand-in: data enables from the command stream, with plantable offsets
  int                      wr_offset;
  int                      rd_offset;
  bit                      extra_wrdata_en;
  bit                      extra_rddata_en;
  bit   [            63:0] rd_slots        [CHANNELS];
  bit   [            63:0] wr_slots        [CHANNELS];
  logic [     CHUNK_W-1:0] wr_chunk        [CHANNELS] [$];
  logic [CHUNK_STRB_W-1:0] wr_chunk_mask   [CHANNELS] [$];
  logic [     CHUNK_W-1:0] wr_current      [CHANNELS];
  logic [CHUNK_STRB_W-1:0] wr_current_mask [CHANNELS];
  int                      wr_beat         [CHANNELS];

  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      rd_slots[c] = rd_slots[c] >> 1;
      wr_slots[c] = wr_slots[c] >> 1;
      if (phy_cmd_valid[c] && (phy_cmd[c] == CMD_RD || phy_cmd[c] == CMD_MRR)) begin
        rd_slots[c][int'(sp_rddata_en[sp])+rd_offset-1] = 1'b1;
        rd_slots[c][int'(sp_rddata_en[sp])+rd_offset]   = 1'b1;
      end
      if (phy_cmd_valid[c] && (phy_cmd[c] == CMD_WR || phy_cmd[c] == CMD_MWR)) begin
        wr_slots[c][int'(sp_wrlat[sp])+wr_offset-1] = 1'b1;
        wr_slots[c][int'(sp_wrlat[sp])+wr_offset]   = 1'b1;
      end
      // a controller in reset drops what it had issued
      if (!ctrl_rst_n) begin
        rd_slots[c] = '0;
        wr_slots[c] = '0;
      end
      phy_rddata_en[c] <= rd_slots[c][0] | extra_rddata_en;
      phy_wrdata_en[c] <= wr_slots[c][0] | extra_wrdata_en;
      if (wr_slots[c][0]) begin
        if (wr_beat[c] == 0) begin
          wr_current[c] = wr_chunk[c].size() != 0 ? wr_chunk[c].pop_front() : '0;
          wr_current_mask[c] = wr_chunk_mask[c].size() != 0 ? wr_chunk_mask[c].pop_front() : '0;
        end
        phy_wrdata[c] <= wr_current[c][AXI_DATA_W*wr_beat[c]+:AXI_DATA_W];
        phy_wrdata_mask[c] <= wr_current_mask[c][AXI_STRB_W*wr_beat[c]+:AXI_STRB_W];
        wr_beat[c] = 1 - wr_beat[c];
      end
    end
  end

  // observed outputs
  longint cycle;
  longint rd_valid_cycles[CHANNELS][$];
  logic [AXI_DATA_W-1:0] rd_valid_data[CHANNELS][$];
  logic [CHUNK_W-1:0] dev_writes[CHANNELS][$];
  logic [CHUNK_STRB_W-1:0] dev_write_masks[CHANNELS][$];

  always @(posedge clk) begin
    cycle++;
    for (int c = 0; c < CHANNELS; c++) begin
      if (phy_rddata_valid[c]) begin
        rd_valid_cycles[c].push_back(cycle);
        rd_valid_data[c].push_back(phy_rddata[c]);
      end
      if (dev_wr_valid[c]) begin
        dev_writes[c].push_back(dev_wr_data[c]);
        dev_write_masks[c].push_back(dev_wr_mask[c]);
      end
    end
  end

  task automatic tick();
    @(negedge clk);
    phy_cmd_valid = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  task automatic send(int channel, logic [3:0] code);
    phy_cmd_valid[channel] = 1'b1;
    phy_cmd[channel] = code;
    phy_cs[channel] = 2'b01;
    tick();
  endtask

  int passed;
  int failed;

  function automatic void verdict(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  task automatic restart();
    wait_cycles(40);
    rst_n = 1'b0;
    ctrl_rst_n = 1'b0;
    wr_offset = 0;
    rd_offset = 0;
    extra_wrdata_en = 1'b0;
    extra_rddata_en = 1'b0;
    phy_init_start = 1'b0;
    phy_init_freq = '0;
    phy_ctrlupd_req = 1'b0;
    phy_phyupd_ack = 1'b0;
    init_no_answer = 1'b0;
    init_no_finish = 1'b0;
    ctrlupd_no_answer = 1'b0;
    phyupd_request = 1'b0;
    phyupd_stuck = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      rd_slots[c] = '0;
      wr_slots[c] = '0;
      wr_beat[c]  = 0;
      wr_chunk[c].delete();
      wr_chunk_mask[c].delete();
      rd_valid_cycles[c].delete();
      rd_valid_data[c].delete();
      dev_writes[c].delete();
      dev_write_masks[c].delete();
    end
    wait_cycles(3);
    rst_n = 1'b1;
    ctrl_rst_n = 1'b1;
    wait_cycles(2);
    u_phy.clear_counts();
  endtask

  function automatic void expect_rule(string rule);
    verdict(u_phy.count_of(rule) > 0, $sformatf("%s planted: missed", rule));
    $display("case %s: phy %0d", rule, u_phy.count_of(rule));
  endfunction

  function automatic void expect_clean(string what);
    verdict(u_phy.violations == 0, $sformatf("%s: %0d violations", what, u_phy.violations));
  endfunction

  function automatic logic [CHUNK_W-1:0] chunk_pattern(int seed);
    logic [CHUNK_W-1:0] value;
    for (int i = 0; i < CHUNK_BYTES; i++) value[8*i+:8] = 8'(seed * 37 + i);
    return value;
  endfunction

  // write and read data through the phy at one set point
  task automatic data_cases(int set_point);
    longint               read_cycle;
    longint               latency;
    logic   [CHUNK_W-1:0] first;
    logic   [CHUNK_W-1:0] second;
    restart();
    if (set_point != 0) begin
      phy_init_freq  = SP_W'(set_point);
      phy_init_start = 1'b1;
      wait (phy_init_complete == 1'b0);
      wait (phy_init_complete == 1'b1);
      tick();
      phy_init_start = 1'b0;
      wait_cycles(2);
      u_phy.clear_counts();
    end
    verdict(sp == SP_W'(set_point), $sformatf("phy at set point %0d", set_point));

    wr_chunk[0].push_back(chunk_pattern(1));
    wr_chunk_mask[0].push_back('0);
    wr_chunk[1].push_back(chunk_pattern(2));
    wr_chunk_mask[1].push_back(32'h0000_ff0f);
    send(0, CMD_WR);
    send(1, CMD_MWR);
    wait_cycles(20);
    verdict(dev_writes[0].size() == 1 && dev_writes[0][0] == chunk_pattern(1
            ) && dev_write_masks[0][0] == '0, $sformatf(
            "sp%0d: WR data reaches the device", set_point));
    verdict(dev_writes[1].size() == 1 && dev_writes[1][0] == chunk_pattern(2
            ) && dev_write_masks[1][0] == 32'h0000_ff0f, $sformatf(
            "sp%0d: MWR data and mask reach the device", set_point));

    // two reads back to back at the burst rate
    burst_number[0] = 0;
    read_cycle = cycle + 1;
    send(0, CMD_RD);
    tick();
    send(0, CMD_MRR);
    wait_cycles(30);
    latency = longint'(sp_rddata_en[set_point]) + longint'(sp_rdlat[set_point]);
    verdict(rd_valid_cycles[0].size() == 4, $sformatf("sp%0d: four read data cycles", set_point));
    if (rd_valid_cycles[0].size() == 4) begin
      verdict(
          rd_valid_cycles[0][0] == read_cycle + latency &&
          rd_valid_cycles[0][1] == read_cycle + latency + 1 &&
          rd_valid_cycles[0][2] == read_cycle + latency + 2 &&
          rd_valid_cycles[0][3] == read_cycle + latency + 3,
          $sformatf("sp%0d: read data %0d cycles after the command", set_point, latency));
      first  = burst_pattern(0, 0);
      second = burst_pattern(0, 1);
      verdict(
          rd_valid_data[0][0] == first[127:0] && rd_valid_data[0][1] == first[255:128] &&
              rd_valid_data[0][2] == second[127:0] && rd_valid_data[0][3] == second[255:128],
          $sformatf("sp%0d: read data in order", set_point));
    end
    expect_clean($sformatf("sp%0d data cases", set_point));
  endtask

  task automatic planted_data_cases();
    restart();
    wr_offset = 1;
    send(0, CMD_WR);
    wait_cycles(20);
    expect_rule("wrdata_en_missing");
    expect_rule("wrdata_en_extra");

    restart();
    wr_chunk[1].push_back(chunk_pattern(3));
    wr_chunk_mask[1].push_back(32'h1);
    send(1, CMD_WR);
    wait_cycles(20);
    expect_rule("wr_mask");

    restart();
    send(0, CMD_WR);
    send(0, CMD_WR);
    wait_cycles(20);
    expect_rule("wrdata_overlap");

    restart();
    rd_offset = -1;
    send(1, CMD_RD);
    wait_cycles(30);
    expect_rule("rddata_en_missing");
    expect_rule("rddata_en_extra");

    restart();
    send(0, CMD_RD);
    send(0, CMD_RD);
    wait_cycles(30);
    expect_rule("rddata_overlap");

    restart();
    extra_rddata_en = 1'b1;
    tick();
    extra_rddata_en = 1'b0;
    wait_cycles(10);
    expect_rule("rddata_en_extra");
    verdict(rd_valid_cycles[0].size() == 1, "a stray rddata_en still gets its data cycle");

    restart();
    drop_burst = 1'b1;
    send(1, CMD_MRR);
    drop_burst = 1'b0;
    wait_cycles(30);
    expect_rule("read_data_missing");

    // a controller reset drops the transfers in flight
    restart();
    send(0, CMD_RD);
    send(1, CMD_WR);
    ctrl_rst_n = 1'b0;
    wait_cycles(3);
    ctrl_rst_n = 1'b1;
    wait_cycles(30);
    expect_clean("controller reset with transfers in flight");
  endtask

  task automatic handshake_cases();
    // frequency change, clean
    restart();
    init_cycles = 12;
    phy_init_freq = 2'd1;
    phy_init_start = 1'b1;
    tick();
    tick();
    verdict(phy_init_complete == 1'b0 && clock_sp == 2'd1, "request taken, clock may change");
    wait (phy_init_complete == 1'b1);
    verdict(sp == 2'd1, "phy latencies follow the new set point");
    tick();
    phy_init_start = 1'b0;
    wait_cycles(5);
    expect_clean("frequency change");

    // the phy never answers, then the request is withdrawn
    restart();
    init_no_answer = 1'b1;
    phy_init_freq  = 2'd2;
    phy_init_start = 1'b1;
    wait_cycles(50);
    verdict(phy_init_complete == 1'b1 && clock_sp == 2'd0, "no answer keeps complete high");
    phy_init_start = 1'b0;
    wait_cycles(5);
    expect_clean("frequency change without an answer");

    // taken but never finished, withdrawn, back at the old set point
    restart();
    init_no_finish = 1'b1;
    init_cycles = 8;
    phy_init_freq = 2'd2;
    phy_init_start = 1'b1;
    wait_cycles(50);
    verdict(phy_init_complete == 1'b0 && clock_sp == 2'd2, "unfinished change keeps complete low");
    phy_init_start = 1'b0;
    wait (phy_init_complete == 1'b1);
    verdict(sp == 2'd0 && clock_sp == 2'd0, "withdrawn change returns to the old set point");
    wait_cycles(5);
    expect_clean("withdrawn frequency change");

    // planted: traffic, set point change and a new request while busy
    restart();
    init_cycles = 20;
    phy_init_freq = 2'd1;
    phy_init_start = 1'b1;
    wait_cycles(4);
    send(0, CMD_PRE);
    wait (phy_init_complete == 1'b1);
    tick();
    phy_init_start = 1'b0;
    wait_cycles(3);
    expect_rule("bus_during_freq_change");

    restart();
    send(0, CMD_RD);
    phy_init_freq  = 2'd1;
    phy_init_start = 1'b1;
    tick();
    tick();
    phy_init_start = 1'b0;
    wait_cycles(40);
    expect_rule("bus_during_freq_change");

    restart();
    init_cycles = 20;
    phy_init_freq = 2'd1;
    phy_init_start = 1'b1;
    wait_cycles(4);
    phy_init_freq = 2'd2;
    wait_cycles(4);
    phy_init_start = 1'b0;
    tick();
    phy_init_start = 1'b1;
    wait_cycles(40);
    phy_init_start = 1'b0;
    wait_cycles(40);
    expect_rule("init_freq_changed");
    expect_rule("init_start_busy");

    // controller update
    restart();
    ctrlupd_cycles  = 3;
    phy_ctrlupd_req = 1'b1;
    wait (phy_ctrlupd_ack == 1'b1);
    tick();
    phy_ctrlupd_req = 1'b0;
    wait (phy_ctrlupd_ack == 1'b0);
    wait_cycles(2);
    expect_clean("controller update");

    restart();
    ctrlupd_no_answer = 1'b1;
    phy_ctrlupd_req   = 1'b1;
    wait_cycles(50);
    verdict(phy_ctrlupd_ack == 1'b0, "controller update without an answer");
    phy_ctrlupd_req = 1'b0;
    wait_cycles(5);
    expect_clean("controller update without an answer");

    restart();
    ctrlupd_cycles  = 0;
    phy_ctrlupd_req = 1'b1;
    wait (phy_ctrlupd_ack == 1'b1);
    tick();
    send(1, CMD_ACT);
    phy_ctrlupd_req = 1'b0;
    wait_cycles(5);
    expect_rule("bus_during_ctrlupd");

    // phy update
    restart();
    phyupd_cycles  = 6;
    phyupd_request = 1'b1;
    tick();
    phyupd_request = 1'b0;
    wait (phy_phyupd_req == 1'b1);
    wait_cycles(3);
    phy_phyupd_ack = 1'b1;
    wait (phy_phyupd_req == 1'b0);
    tick();
    phy_phyupd_ack = 1'b0;
    wait_cycles(5);
    expect_clean("phy update");

    restart();
    phyupd_stuck   = 1'b1;
    phyupd_request = 1'b1;
    tick();
    phyupd_request = 1'b0;
    wait (phy_phyupd_req == 1'b1);
    phy_phyupd_ack = 1'b1;
    wait_cycles(50);
    verdict(phy_phyupd_req == 1'b1, "stuck phy update keeps its request");
    phy_phyupd_ack = 1'b0;
    wait_cycles(5);
    expect_clean("stuck phy update withdrawn");

    restart();
    phy_phyupd_ack = 1'b1;
    wait_cycles(3);
    phy_phyupd_ack = 1'b0;
    wait_cycles(3);
    expect_rule("phyupd_ack_without_request");

    restart();
    phyupd_cycles  = 10;
    phyupd_request = 1'b1;
    tick();
    phyupd_request = 1'b0;
    wait (phy_phyupd_req == 1'b1);
    phy_phyupd_ack = 1'b1;
    wait_cycles(3);
    send(0, CMD_REFAB);
    wait (phy_phyupd_req == 1'b0);
    phy_phyupd_ack = 1'b0;
    wait_cycles(3);
    expect_rule("bus_during_phyupd");
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "model_phy";
    sp_wrlat = {8'd2, 8'd3, 8'd5};
    sp_rddata_en = {8'd2, 8'd4, 8'd8};
    sp_rdlat = {8'd2, 8'd3, 8'd4};
    init_cycles = 10;
    ctrlupd_cycles = 2;
    phyupd_cycles = 4;
    phy_cmd_valid = '0;
    phy_cmd = '0;
    phy_cs = '0;
    phy_bank = '0;
    phy_row = '0;
    phy_col = '0;
    phy_ma = '0;
    phy_op = '0;
    phy_wrdata = '0;
    phy_wrdata_mask = '0;
    for (int c = 0; c < CHANNELS; c++) burst_number[c] = 0;
    drop_burst = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    ctrl_rst_n = 1'b0;

    for (int s = 0; s < NUM_SP; s++) data_cases(s);
    planted_data_cases();
    handshake_cases();

    $display("model_phy: %0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED", test_name);
    $finish;
  end

endmodule
