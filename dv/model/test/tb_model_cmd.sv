module tb_model_cmd;
  timeunit 1ns; timeprecision 1ps;

  import fly_pkg::*;
  import timing_mon_pkg::*;

  localparam int RANKS = 2;
  localparam real TCK_NS = 1.875;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     dram_reset_n;
  logic                                     byte_mode;
  logic                                     ref_per_bank;
  logic                                     derate;
  timing_t                                  tim;
  logic        [       RANKS-1:0][1:0][7:0] mr4;

  logic                                     cmd_valid;
  logic        [             3:0]           cmd;
  logic        [       RANKS-1:0]           cs;
  logic        [      BANK_W-1:0]           bank;
  logic        [       ROW_W-1:0]           row;
  logic        [       COL_W-1:0]           col;
  logic        [        MA_W-1:0]           ma;
  logic        [        OP_W-1:0]           op;

  logic                                     wr_valid;
  logic        [     CHUNK_W-1:0]           wr_data;
  logic        [CHUNK_STRB_W-1:0]           wr_mask;
  logic                                     rd_valid;
  logic        [     CHUNK_W-1:0]           rd_data;
  logic        [       RANKS-1:0]           fsp_op;
  logic        [       RANKS-1:0]           fsp_wr;
  int unsigned                              dev_violations;

  logic                                     wrdata_en;
  logic                                     rddata_en;
  logic        [   MON_RULES-1:0]           rule_fail;
  logic        [            31:0]           mon_violations;

  lpddr4_dev #(
      .CHANNEL       (0),
      .RANKS         (RANKS),
      .CHECK_CAS_ROW (1'b1),
      .RETENTION_REFI(6.0),
      .SELF_TEST     (1'b1)
  ) u_dev (
      .clk         (clk),
      .dram_reset_n(dram_reset_n),
      .byte_mode   (byte_mode),
      .ref_per_bank(ref_per_bank),
      .tim         (tim),
      .tck_ns      (TCK_NS),
      .mr4         (mr4),
      .cmd_valid   (cmd_valid),
      .cmd         (cmd),
      .cs          (cs),
      .bank        (bank),
      .row         (row),
      .col         (col),
      .ma          (ma),
      .op          (op),
      .wr_valid    (wr_valid),
      .wr_data     (wr_data),
      .wr_mask     (wr_mask),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .rd_dmi      (),
      .prim_valid  (1'b0),
      .prim        (3'd0),
      .dqs2dq_fs   ('0),
      .echo_valid  (),
      .echo        (),
      .cbt_mode    (),
      .wl_mode     (),
      .vref_ca     (),
      .vref_dq     (),
      .fsp_op      (fsp_op),
      .fsp_wr      (fsp_wr),
      .violations  (dev_violations)
  );

  timing_mon #(
      .RANKS        (RANKS),
      .CHECK_CAS_ROW(1'b1),
      .SELF_TEST    (1'b1)
  ) u_mon (
      .clk         (clk),
      .rst_n       (rst_n),
      .tim         (tim),
      .derate      (derate),
      .dram_reset_n(dram_reset_n),
      .cmd_valid   (cmd_valid),
      .cmd         (cmd),
      .cs          (cs),
      .bank        (bank),
      .row         (row),
      .op          (op),
      .wrdata_en   (wrdata_en),
      .rddata_en   (rddata_en),
      .rule_fail   (rule_fail),
      .violations  (mon_violations)
  );

  // 1.875 ns split into two phases the 1 ps precision can hold
  initial begin
    clk = 1'b0;
    forever begin
      #0.937 clk = 1'b1;
      #0.938 clk = 1'b0;
    end
  end

  // test-plan profile at set point 0
  function automatic timing_t profile();
    timing_t t;
    t.rcd = 10;
    t.rp_pb = 10;
    t.rp_ab = 12;
    t.ras = 23;
    t.rc = 33;
    t.rrd = 4;
    t.faw = 22;
    t.rtp = 4;
    t.wtp = 16;
    t.wtr = 14;
    t.rtw = 10;
    t.ccd = 2;
    t.ccdmw = 8;
    t.rtrs = 3;
    t.pbr2pbr = 48;
    t.pbr2act = 4;
    t.xp = 4;
    t.cke = 4;
    t.mrr = 4;
    t.mrw = 5;
    t.rfc_ab = 150;
    t.rfc_pb = 75;
    t.xsr = 154;
    t.zqcal = 534;
    t.zqlat = 16;
    t.rddata_en = 8;
    t.wrlat = 5;
    t.rdlat = 4;
    t.refi = 2082;
    t.refi_pb = 260;
    t.d_rcd = 1;
    t.d_ras = 1;
    t.d_rp = 1;
    t.d_rc = 1;
    t.d_rrd = 1;
    return t;
  endfunction

  function automatic string mon_rule_name(int index);
    case (index)
      MON_RCD: return "rcd";
      MON_RP_PB: return "rp_pb";
      MON_RP_AB: return "rp_ab";
      MON_RAS: return "ras";
      MON_RC: return "rc";
      MON_RRD: return "rrd";
      MON_FAW: return "faw";
      MON_RTP: return "rtp";
      MON_WTP: return "wtp";
      MON_WTR: return "wtr";
      MON_RTW: return "rtw";
      MON_CCD: return "ccd";
      MON_CCDMW: return "ccdmw";
      MON_RTRS: return "rtrs";
      MON_PBR2PBR: return "pbr2pbr";
      MON_PBR2ACT: return "pbr2act";
      MON_RFC_AB: return "rfc_ab";
      MON_RFC_PB: return "rfc_pb";
      MON_XP: return "xp";
      MON_CKE: return "cke";
      MON_MRR: return "mrr";
      MON_MRW: return "mrw";
      MON_XSR: return "xsr";
      MON_ZQCAL: return "zqcal";
      MON_ZQLAT: return "zqlat";
      MON_WRLAT: return "wrlat";
      MON_RDDATA_EN: return "rddata_en";
      MON_ACT_OPEN: return "act_open";
      MON_CAS_CLOSED: return "cas_closed";
      MON_CAS_ROW: return "cas_row";
      MON_REFPB_OPEN: return "refpb_open";
      MON_REFAB_OPEN: return "refab_open";
      MON_SRE_OPEN: return "sre_open";
      MON_POWER_DOWN: return "power_down";
      MON_SELF_REFRESH: return "self_refresh";
      MON_PDX_STATE: return "pdx_state";
      MON_SRX_STATE: return "srx_state";
      MON_REFPB_ROUND: return "refpb_round";
      MON_DRAM_RESET: return "dram_reset";
      MON_ZQ_ORDER: return "zq_order";
      MON_BAD_COMMAND: return "bad_command";
      default: return "unknown";
    endcase
  endfunction

  // monitor hits per rule
  int mon_hits[string];

  always @(posedge clk) begin
    for (int i = 0; i < MON_RULES; i++) begin
      if (rule_fail[i] === 1'b1) begin
        if (mon_hits.exists(mon_rule_name(i))) mon_hits[mon_rule_name(i)]++;
        else mon_hits[mon_rule_name(i)] = 1;
      end
    end
  end

  // data enables follow the command stream, with an offset a case can plant
  int         en_offset;
  bit [255:0] rd_pending;
  bit [255:0] wr_pending;

  always @(posedge clk) begin
    rd_pending = rd_pending >> 1;
    wr_pending = wr_pending >> 1;
    if (cmd_valid === 1'b1 && (cmd == CMD_RD || cmd == CMD_MRR)) begin
      rd_pending[int'(tim.rddata_en)+en_offset-1] = 1'b1;
      rd_pending[int'(tim.rddata_en)+en_offset]   = 1'b1;
    end
    if (cmd_valid === 1'b1 && (cmd == CMD_WR || cmd == CMD_MWR)) begin
      wr_pending[int'(tim.wrlat)+en_offset-1] = 1'b1;
      wr_pending[int'(tim.wrlat)+en_offset]   = 1'b1;
    end
    rddata_en <= rd_pending[0];
    wrdata_en <= wr_pending[0];
  end

  // command driver, one command per cycle, driven at the falling edge
  longint cycle;
  longint last_cycle;

  task automatic tick();
    @(negedge clk);
    cycle++;
    cmd_valid = 1'b0;
    wr_valid  = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  // the command lands gap cycles after the previous one
  task automatic send(int gap, logic [3:0] code, logic [RANKS-1:0] rank_mask, int bank_index = 0,
                      int row_index = 0, int col_index = 0, int address = 0,
                      logic [OP_W-1:0] operand = '0);
    while (cycle < last_cycle + longint'(gap)) tick();
    cmd_valid = 1'b1;
    cmd = code;
    cs = rank_mask;
    bank = BANK_W'(bank_index);
    row = ROW_W'(row_index);
    col = COL_W'(col_index);
    ma = MA_W'(address);
    op = operand;
    last_cycle = cycle;
    tick();
  endtask

  task automatic send_data(logic [CHUNK_W-1:0] data, logic [CHUNK_STRB_W-1:0] mask);
    wr_valid = 1'b1;
    wr_data  = data;
    wr_mask  = mask;
    tick();
  endtask

  task automatic reset_models();
    rst_n = 1'b0;
    dram_reset_n = 1'b0;
    tim = profile();
    derate = 1'b0;
    byte_mode = 1'b0;
    ref_per_bank = 1'b0;
    en_offset = 0;
    for (int r = 0; r < RANKS; r++) begin
      mr4[r][0] = 8'h03;
      mr4[r][1] = 8'h03;
    end
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    u_dev.clear_counts();
    mon_hits.delete();
  endtask

  // reset release and zq calibration of both ranks
  task automatic init_dram();
    dram_reset_n = 1'b1;
    wait_cycles(2);
    send(1, CMD_MRW, 2'b11, 0, 0, 0, 13, 0);
    send(int'(tim.mrw), CMD_MPC, 2'b11, 0, 0, 0, 0, MPC_ZQCAL_START);
    send(int'(tim.zqcal), CMD_MPC, 2'b11, 0, 0, 0, 0, MPC_ZQCAL_LATCH);
    last_cycle = last_cycle + longint'(tim.zqlat) - 1;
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

  // one case: legal at the limit (delta 0) or one cycle short (delta -1)
  task automatic run_case(string rule, int delta, bit on_device = 1'b1, bit on_monitor = 1'b1);
    timing_t t;
    reset_models();
    t = tim;
    if (rule == "zq_order" || rule == "dram_reset") begin
      dram_reset_n = rule == "zq_order";
      wait_cycles(2);
    end else begin
      init_dram();
    end
    case (rule)
      "rcd": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd) + delta, CMD_RD, 2'b01, 0, 5);
      end
      "rcd_derated": begin
        mr4[0][0] = 8'h06;
        derate = 1'b1;
        send(1, CMD_MRR, 2'b01, 0, 0, 0, 4);
        send(int'(t.mrr), CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd) + int'(t.d_rcd) + delta, CMD_RD, 2'b01, 0, 5);
        rule = "rcd";
      end
      "rp_pb": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras) + 5, CMD_PRE, 2'b01, 0);
        send(int'(t.rp_pb) + delta, CMD_ACT, 2'b01, 0, 6);
      end
      "rp_ab": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras), CMD_PREAB, 2'b01);
        send(int'(t.rp_ab) + delta, CMD_ACT, 2'b01, 0, 6);
      end
      "ras": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras) + delta, CMD_PRE, 2'b01, 0);
      end
      "rc": begin
        tim.rp_pb = 2;
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras), CMD_PRE, 2'b01, 0);
        send(int'(t.rc) - int'(t.ras) + delta, CMD_ACT, 2'b01, 0, 6);
      end
      "rrd": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rrd) + delta, CMD_ACT, 2'b01, 1, 5);
      end
      "faw": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rrd), CMD_ACT, 2'b01, 1, 5);
        send(int'(t.rrd), CMD_ACT, 2'b01, 2, 5);
        send(int'(t.rrd), CMD_ACT, 2'b01, 3, 5);
        send(int'(t.faw) - 3 * int'(t.rrd) + delta, CMD_ACT, 2'b01, 4, 5);
      end
      "rtp": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras), CMD_RD, 2'b01, 0, 5);
        send(int'(t.rtp) + delta, CMD_PRE, 2'b01, 0);
      end
      "wtp": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras), CMD_WR, 2'b01, 0, 5);
        send(int'(t.wtp) + delta, CMD_PRE, 2'b01, 0);
      end
      "wtr": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_WR, 2'b01, 0, 5);
        send(int'(t.wtr) + delta, CMD_RD, 2'b01, 0, 5);
      end
      "rtw": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_RD, 2'b01, 0, 5);
        send(int'(t.rtw) + delta, CMD_WR, 2'b01, 0, 5);
      end
      "ccd": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_RD, 2'b01, 0, 5, 1);
        send(int'(t.ccd) + delta, CMD_RD, 2'b01, 0, 5, 2);
      end
      "ccd_write": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_WR, 2'b01, 0, 5, 1);
        send(int'(t.ccd) + delta, CMD_WR, 2'b01, 0, 5, 2);
        rule = "ccd";
      end
      "ccdmw": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_WR, 2'b01, 0, 5, 1);
        send(int'(t.ccdmw) + delta, CMD_MWR, 2'b01, 0, 5, 2);
      end
      "rtrs": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(1, CMD_ACT, 2'b10, 0, 5);
        send(int'(t.rcd), CMD_RD, 2'b01, 0, 5);
        send(int'(t.rtrs) + delta, CMD_RD, 2'b10, 0, 5);
      end
      "pbr2pbr": begin
        send(1, CMD_REFPB, 2'b01, 0);
        send(int'(t.pbr2pbr) + delta, CMD_REFPB, 2'b01, 1);
      end
      "pbr2act": begin
        send(1, CMD_REFPB, 2'b01, 0);
        send(int'(t.pbr2act) + delta, CMD_ACT, 2'b01, 1, 5);
      end
      "rfc_ab": begin
        send(1, CMD_REFAB, 2'b01);
        send(int'(t.rfc_ab) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "rfc_pb": begin
        send(1, CMD_REFPB, 2'b01, 3);
        send(int'(t.rfc_pb) + delta, CMD_ACT, 2'b01, 3, 5);
      end
      "xp": begin
        send(1, CMD_PDE, 2'b01);
        send(int'(t.cke), CMD_PDX, 2'b01);
        send(int'(t.xp) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "cke": begin
        send(1, CMD_PDE, 2'b01);
        send(int'(t.cke) + delta, CMD_PDX, 2'b01);
      end
      "cke_self_refresh": begin
        send(1, CMD_SRE, 2'b01);
        send(int'(t.cke) + delta, CMD_SRX, 2'b01);
        rule = "cke";
      end
      "mrr": begin
        send(1, CMD_MRR, 2'b01, 0, 0, 0, 4);
        send(int'(t.mrr) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "mrw": begin
        send(1, CMD_MRW, 2'b01, 0, 0, 0, 1, 8'h24);
        send(int'(t.mrw) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "xsr": begin
        send(1, CMD_SRE, 2'b01);
        send(int'(t.cke), CMD_SRX, 2'b01);
        send(int'(t.xsr) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "zqcal": begin
        send(1, CMD_MPC, 2'b01, 0, 0, 0, 0, MPC_ZQCAL_START);
        send(int'(t.zqcal) + delta, CMD_MPC, 2'b01, 0, 0, 0, 0, MPC_ZQCAL_LATCH);
      end
      "zqlat": begin
        send(1, CMD_MPC, 2'b01, 0, 0, 0, 0, MPC_ZQCAL_START);
        send(int'(t.zqcal), CMD_MPC, 2'b01, 0, 0, 0, 0, MPC_ZQCAL_LATCH);
        send(int'(t.zqlat) + delta, CMD_ACT, 2'b01, 0, 5);
      end
      "wrlat": begin
        en_offset = delta;
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_WR, 2'b01, 0, 5);
      end
      "rddata_en": begin
        en_offset = -delta;
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_RD, 2'b01, 0, 5);
      end

      // state rules, planted only
      "act_open": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rc), CMD_ACT, 2'b01, 0, 6);
      end
      "cas_closed": send(1, CMD_RD, 2'b01, 2);
      "cas_row": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.rcd), CMD_WR, 2'b01, 0, 6);
      end
      "refpb_open": begin
        send(1, CMD_ACT, 2'b01, 0, 5);
        send(int'(t.ras), CMD_REFPB, 2'b01, 0);
      end
      "refab_open": begin
        send(1, CMD_ACT, 2'b01, 7, 5);
        send(int'(t.ras), CMD_REFAB, 2'b01);
      end
      "refab_precharging": begin
        send(1, CMD_ACT, 2'b01, 7, 5);
        send(int'(t.ras), CMD_PRE, 2'b01, 7);
        send(int'(t.rp_pb) - 1, CMD_REFAB, 2'b01);
        rule = "rp_pb";
      end
      "sre_open": begin
        send(1, CMD_ACT, 2'b10, 2, 5);
        send(int'(t.ras), CMD_SRE, 2'b10);
      end
      "power_down": begin
        send(1, CMD_PDE, 2'b01);
        send(int'(t.cke), CMD_ACT, 2'b01, 0, 5);
      end
      "self_refresh": begin
        send(1, CMD_SRE, 2'b01);
        send(int'(t.cke), CMD_PDX, 2'b01);
      end
      "pdx_state": send(1, CMD_PDX, 2'b01);
      "srx_state": send(1, CMD_SRX, 2'b10);
      "refpb_round": begin
        send(1, CMD_REFPB, 2'b01, 4);
        send(int'(t.rfc_pb), CMD_REFPB, 2'b01, 4);
      end
      "dram_reset": send(1, CMD_MRW, 2'b01, 0, 0, 0, 1, 8'h24);
      "zq_order": send(1, CMD_ACT, 2'b01, 0, 5);
      "zq_latch_alone": begin
        send(1, CMD_MPC, 2'b01, 0, 0, 0, 0, MPC_ZQCAL_LATCH);
        rule = "zq_order";
      end
      "bad_command": begin
        send(1, CMD_ACT, 2'b11, 0, 5);
        send(int'(t.rcd), CMD_RD, 2'b11, 0, 5);
      end
      "bad_mpc": begin
        send(1, CMD_MPC, 2'b01, 0, 0, 0, 0, 8'h20);
        rule = "bad_command";
      end
      "write_data": send_data('0, '0);
      "unknown_field": send(1, 4'bx, 2'b01);
      default: $fatal(1, "no case %s", rule);
    endcase
    wait_cycles(20);
    check_case(rule, delta, on_device, on_monitor);
  endtask

  task automatic check_case(string rule, int delta, bit on_device, bit on_monitor);
    int dev_hits;
    int monitor_hits;
    dev_hits = u_dev.count_of(rule);
    monitor_hits = mon_hits.exists(rule) ? mon_hits[rule] : 0;
    if (delta >= 0) begin
      verdict(u_dev.violations == 0, $sformatf(
              "%s at its limit: device reported %0d", rule, u_dev.violations));
      verdict(mon_hits.size() == 0, $sformatf(
              "%s at its limit: monitor reported %0d rules", rule, mon_hits.size()));
    end else begin
      if (on_device) verdict(dev_hits > 0, $sformatf("%s planted: device missed it", rule));
      if (on_monitor) verdict(monitor_hits > 0, $sformatf("%s planted: monitor missed it", rule));
      $display("case %s: device %0d, monitor %0d", rule, dev_hits, monitor_hits);
    end
  endtask

  // refresh accounting, device only
  task automatic run_refresh(string name, bit per_bank, int rate_code, int period, int count);
    reset_models();
    tim.refi = 640;
    tim.refi_pb = 80;
    ref_per_bank = per_bank;
    init_dram();
    if (rate_code != 3) begin
      mr4[0][0] = 8'(rate_code);
      send(1, CMD_MRR, 2'b01, 0, 0, 0, 4);
    end
    for (int n = 0; n < count; n++) begin
      if (per_bank) send(n == 0 ? int'(tim.mrr) : period, CMD_REFPB, 2'b01, n % 8);
      else send(n == 0 ? int'(tim.mrr) : period, CMD_REFAB, 2'b01);
    end
    wait_cycles(200);
  endtask

  task automatic refresh_cases();
    // on time in both modes, and four times as often at code 5
    run_refresh("all-bank on time", 1'b0, 3, 640, 12);
    verdict(u_dev.violations == 0, $sformatf(
            "all-bank refresh on time: %0d violations", u_dev.violations));
    run_refresh("per-bank on time", 1'b1, 3, 80, 40);
    verdict(u_dev.violations == 0, $sformatf(
            "per-bank refresh on time: %0d violations", u_dev.violations));
    run_refresh("rate code 5", 1'b0, 5, 160, 40);
    verdict(u_dev.violations == 0, $sformatf("refresh at code 5: %0d violations", u_dev.violations
            ));

    // planted misses
    run_refresh("all-bank late", 1'b0, 3, 640 * 10, 2);
    verdict(u_dev.count_of("refresh_postponed") > 0, "all-bank postponement missed");
    $display("case refresh_postponed all-bank: device %0d", u_dev.count_of("refresh_postponed"));
    run_refresh("per-bank late", 1'b1, 3, 80 * 10, 2);
    verdict(u_dev.count_of("refresh_postponed") > 0, "per-bank postponement missed");
    verdict(u_dev.count_of("refresh_owed") > 0, "per-bank intervals owed missed");
    $display("case refresh_postponed per-bank: device %0d", u_dev.count_of("refresh_postponed"));
    run_refresh("rate code 5 at x1", 1'b0, 5, 640, 8);
    verdict(u_dev.count_of("refresh_postponed") > 0, "postponement at code 5 missed");
    verdict(u_dev.count_of("refresh_owed") > 0, "intervals owed at code 5 missed");
    $display("case refresh_postponed code 5: device %0d", u_dev.count_of("refresh_postponed"));
    run_refresh("retention", 1'b0, 3, 640 * 7, 2);
    verdict(u_dev.count_of("retention") > 0 && u_dev.count_of("refresh_postponed") == 0,
            "retention missed");
    $display("case retention: device %0d", u_dev.count_of("retention"));
    verdict(u_dev.count_of("refresh_owed") == 0, "refresh_owed raised at seven intervals");

    // whole intervals owed after a first REFab that pays one: eight is legal, nine is not
    run_owed("eight owed", 1'b0, 1'b0, 10 * 640);
    verdict(u_dev.count_of("refresh_owed") == 0, "refresh_owed raised at eight intervals owed");
    run_owed("nine owed", 1'b0, 1'b0, 10 * 640 + 1);
    verdict(u_dev.count_of("refresh_owed") == 1, "nine intervals owed missed");
    $display("case refresh_owed: device %0d", u_dev.count_of("refresh_owed"));

    // a set-point change ends the interval and owes one unit
    run_owed("switch", 1'b1, 1'b0, 9 * 640 + 201);
    verdict(u_dev.count_of("refresh_owed") == 1, "unit of a set-point change missed");
    $display("case refresh_owed switch: device %0d", u_dev.count_of("refresh_owed"));
    run_owed("no switch", 1'b0, 1'b0, 9 * 640 + 201);
    verdict(u_dev.count_of("refresh_owed") == 0, "refresh_owed raised without a set-point change");

    // no debt in self-refresh, and the exit's unit is not counted against the limit
    run_owed("self-refresh", 1'b0, 1'b1, 14 * 640);
    verdict(u_dev.count_of("refresh_owed") == 0, "debt counted in self-refresh");
  endtask

  // a REFab, an optional set-point change or self-refresh of 12 intervals, and a REFab gap cycles after the first
  task automatic run_owed(string name, bit switch_sp, bit self_refresh, int gap);
    longint first;
    reset_models();
    tim.refi = 640;
    init_dram();
    send(1, CMD_REFAB, 2'b01);
    first = last_cycle;
    if (switch_sp) send(200, CMD_MRW, 2'b01, 0, 0, 0, 13, 8'h80);
    if (self_refresh) begin
      send(int'(tim.rfc_ab), CMD_SRE, 2'b01);
      send(12 * 640, CMD_SRX, 2'b01);
      send(int'(tim.xsr), CMD_REFAB, 2'b01);
    end
    send(int'(first + longint'(gap) - last_cycle), CMD_REFAB, 2'b01);
    wait_cycles(100);
  endtask

  // data, mode registers and frequency set points
  task automatic function_cases();
    logic [CHUNK_W-1:0] pattern;
    logic [CHUNK_W-1:0] expected;
    reset_models();
    init_dram();

    // full write, masked write, read back
    for (int i = 0; i < CHUNK_BYTES; i++) pattern[8*i+:8] = 8'(i + 8'h40);
    send(1, CMD_ACT, 2'b10, 6, 300);
    send(int'(tim.rcd), CMD_WR, 2'b10, 6, 300, 9);
    send_data(pattern, '0);
    send(int'(tim.ccdmw), CMD_MWR, 2'b10, 6, 300, 9);
    send_data({CHUNK_BYTES{8'hee}}, {16'hffff, 16'hfff0});
    expected = pattern;
    expected[31:0] = {4{8'hee}};
    send(int'(tim.wtr), CMD_RD, 2'b10, 6, 300, 9);
    verdict(rd_valid && rd_data == expected, $sformatf("read back 0x%064h", rd_data));
    verdict(u_dev.peek(0, 6, 300, 9) == {CHUNK_BYTES{8'h00}}, "other rank untouched");

    // mode registers in both set points
    send(int'(tim.rtp) + 1, CMD_PREAB, 2'b11);
    send(int'(tim.rp_ab), CMD_MRW, 2'b01, 0, 0, 0, 13, 8'h00);
    send(int'(tim.mrw), CMD_MRW, 2'b01, 0, 0, 0, 1, 8'h11);
    send(int'(tim.mrw), CMD_MRW, 2'b01, 0, 0, 0, 13, 8'h40);
    send(int'(tim.mrw), CMD_MRW, 2'b01, 0, 0, 0, 1, 8'h22);
    send(int'(tim.mrw), CMD_MRR, 2'b01, 0, 0, 0, 1);
    verdict(rd_valid && rd_data[7:0] == 8'h22 && rd_data[15:8] == 8'hdd,
            "MRR reads the FSP-WR set");
    verdict(fsp_wr[0] == 1'b1 && fsp_op[0] == 1'b0, "FSP-WR 1, FSP-OP 0");
    send(int'(tim.mrr), CMD_MRW, 2'b01, 0, 0, 0, 13, 8'h80);
    send(int'(tim.mrw), CMD_MRR, 2'b01, 0, 0, 0, 1);
    verdict(rd_valid && rd_data[7:0] == 8'h11, "MRR after FSP-WR back to 0");
    verdict(fsp_op[0] == 1'b1 && u_dev.fsp_switch_count(0) == 1, "FSP-OP switched once");
    verdict(u_dev.mr_value(0, 1, 1) == 8'h22 && u_dev.mr_value(0, 0, 1) == 8'h11,
            "both MR1 sets kept");

    // byte mode: each die answers MR4 on its own byte
    byte_mode = 1'b1;
    mr4[1][0] = 8'h03;
    mr4[1][1] = 8'h04;
    send(int'(tim.mrr), CMD_MRR, 2'b10, 0, 0, 0, 4);
    verdict(rd_valid && rd_data[7:0] == 8'h03 && rd_data[15:8] == 8'h04,
            "byte-mode MR4 from both dies");
    wait_cycles(10);
    verdict(u_dev.violations == 0, $sformatf("function cases: %0d violations", u_dev.violations));
    verdict(mon_hits.size() == 0, "function cases: monitor quiet");
  endtask

  string spacing_rules[] = '{
      "rcd",
      "rcd_derated",
      "rp_pb",
      "rp_ab",
      "ras",
      "rc",
      "rrd",
      "faw",
      "rtp",
      "wtp",
      "wtr",
      "rtw",
      "ccd",
      "ccd_write",
      "ccdmw",
      "rtrs",
      "pbr2pbr",
      "pbr2act",
      "rfc_ab",
      "rfc_pb",
      "xp",
      "cke",
      "cke_self_refresh",
      "mrr",
      "mrw",
      "xsr",
      "zqcal",
      "zqlat"
  };
  string state_rules[] = '{
      "act_open",
      "cas_closed",
      "cas_row",
      "refpb_open",
      "refab_open",
      "refab_precharging",
      "sre_open",
      "power_down",
      "self_refresh",
      "pdx_state",
      "srx_state",
      "refpb_round",
      "dram_reset",
      "zq_order",
      "zq_latch_alone",
      "bad_command",
      "bad_mpc"
  };

  initial begin
    string test_name;
    logic  x_probe;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "model_cmd";
    cycle = 0;
    last_cycle = 0;
    cmd_valid = 1'b0;
    cmd = '0;
    cs = '0;
    bank = '0;
    row = '0;
    col = '0;
    ma = '0;
    op = '0;
    wr_valid = 1'b0;
    wr_data = '0;
    wr_mask = '0;
    rd_pending = '0;
    wr_pending = '0;

    foreach (spacing_rules[i]) begin
      run_case(spacing_rules[i], 0);
      run_case(spacing_rules[i], -1);
    end
    run_case("wrlat", 0, 1'b0, 1'b1);
    run_case("wrlat", -1, 1'b0, 1'b1);
    run_case("rddata_en", 0, 1'b0, 1'b1);
    run_case("rddata_en", -1, 1'b0, 1'b1);
    foreach (state_rules[i]) run_case(state_rules[i], -1);
    run_case("write_data", -1, 1'b1, 1'b0);
    // a two-state simulation has no X to plant
    x_probe = 1'bx;
    if ($isunknown(x_probe)) run_case("unknown_field", -1, 1'b1, 1'b0);
    else $display("case unknown_field: not run, the simulation has two states");
    refresh_cases();
    function_cases();

    $display("model_cmd: %0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED", test_name);
    $finish;
  end

endmodule
