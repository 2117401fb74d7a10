module tb_trn_regs;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  import "DPI-C" function int unsigned fly_trn_header(
    input string name,
    input int unsigned a,
    input int unsigned b
  );

  // register map of the specification: offset, defined bits and reset value of every read-write word
  typedef struct {
    string       name;
    logic [11:0] offset;
    logic [31:0] mask;
    logic [31:0] reset;
  } word_t;

  // a field of the specification, as the header names its mask, and the configuration member it drives
  typedef struct {
    string       reg_name;
    string       field;
    logic [31:0] mask;
    int          index;
  } field_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     psel = 1'b0;
  logic                     penable = 1'b0;
  logic                     pwrite = 1'b0;
  logic [APB_ADDR_W-1:0]    paddr = '0;
  logic [APB_DATA_W-1:0]    pwdata = '0;
  logic [APB_DATA_W-1:0]    prdata;
  logic                     pready;
  logic                     pslverr;
  logic                     irq;

  fly_trn_cfg_if  u_cfg ();
  fly_trn_stat_if u_stat ();
  fly_trn_win_if  u_win ();

  int errors = 0;
  word_t words[$];
  field_t fields[$];

  // store model
  logic [STORE_DATA_W-1:0] store_mem [STORE_DEPTH];
  int                      store_delay = 0;
  logic                    store_busy = 1'b0;
  logic                    store_done = 1'b0;
  int                      store_accesses = 0;
  int                      max_delay = 6;

  always #5 clk = !clk;

  fly_trn_regs u_dut (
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
    .irq    (irq),
    .cfg    (u_cfg.regs),
    .stat   (u_stat.regs),
    .win    (u_win.regs)
  );

  // the store answers each window request after a random delay and then waits for the request to fall
  always @(posedge clk) begin
    store_done <= 1'b0;
    if (!rst_n) begin
      store_busy <= 1'b0;
    end else if (store_busy && !u_win.req) begin
      store_busy <= 1'b0;
    end else if (u_win.req && !store_busy) begin
      store_busy  <= 1'b1;
      store_delay <= $urandom_range(max_delay, 0);
    end else if (store_busy && store_delay > 0) begin
      store_delay <= store_delay - 1;
    end else if (store_busy && store_delay == 0 && !store_done && u_win.req) begin
      store_done     <= 1'b1;
      store_delay    <= -1;
      store_accesses <= store_accesses + 1;
      if (u_win.write) store_mem[u_win.addr] <= u_win.wdata;
    end
  end

  assign u_win.done  = store_done;
  assign u_win.rdata = store_done ? store_mem[u_win.addr] : {STORE_DATA_W{1'bx}};

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  function automatic logic [31:0] hdr(input string name, input int unsigned a = 0, input int unsigned b = 0);
    return fly_trn_header(name, a, b);
  endfunction

  // apb master
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [31:0] addr, input logic [31:0] data, input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, 12'(addr), data, rdata, err);
    if (err !== expect_err) fail($sformatf("write %h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic rd(input logic [31:0] addr, output logic [31:0] data, input logic expect_err = 1'b0);
    logic err;
    apb(1'b0, 12'(addr), 32'd0, data, err);
    if (err !== expect_err) fail($sformatf("read %h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic expect_rd(input logic [31:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== value) fail($sformatf("%s at %h reads %h, expected %h", what, addr, data, value));
  endtask

  // configuration member by name
  function automatic logic [31:0] cfg_value(input string field, input int index);
    trn_cfg_t c;
    c = u_cfg.cfg;
    case (field)
      "TRAIN_STEPS":        return 32'(c.steps);
      "TRAIN_SP":           return 32'(c.target_sp);
      "TRAIN_RANKS":        return 32'(c.start_ranks);
      "TRAIN_CHS":          return 32'(c.start_chs);
      "TRAIN_WIN_PER_STEP": return 32'(c.win_per_step);
      "DEV_RANKS":          return 32'(c.ranks);
      "DEV_BYTE_MODE":      return 32'(c.byte_mode);
      "TRK_OSC_EN":         return 32'(c.osc_en);
      "TRK_OSC_TIMER":      return 32'(c.osc_timer);
      "TRK_RD_EN":          return 32'(c.rd_en);
      "TRK_GATE_EN":        return 32'(c.gate_en);
      "TRK_AFTER_SWITCH":   return 32'(c.trk_after_switch);
      "TRK_RECENTER_AFTER": return 32'(c.recenter_after_switch);
      "TRK_SPAN":           return 32'(c.recenter_span);
      "TRN_DEADLINE_F":     return 32'(c.trn_deadline);
      "TRK_DEADLINE_F":     return 32'(c.trk_deadline);
      "TIMEOUT":            return 32'(c.timeout);
      "OSC_THRESHOLD":      return 32'(c.osc_threshold);
      "OSC_LIMIT_F":        return 32'(c.osc_limit);
      "VOTE_THRESHOLD":     return 32'(c.vote_threshold);
      "GATE_THRESHOLD":     return 32'(c.gate_threshold);
      "GAP_TIMEOUT":        return 32'(c.gap_timeout);
      "MR13":               return 32'(c.mr13);
      "MR15":               return 32'(c.mr15);
      "MR20":               return 32'(c.mr20);
      "MR32":               return 32'(c.mr32);
      "MR40":               return 32'(c.mr40);
      "CBT_PAT0":           return 32'(c.cbt_pat0);
      "CBT_PAT1":           return 32'(c.cbt_pat1);
      "LFSR_SEED_F":        return c.lfsr_seed;
      "DEF_CA":             return 32'(c.def_ca);
      "DEF_CS":             return 32'(c.def_cs);
      "DEF_WR_DQS":         return 32'(c.def_wr_dqs);
      "DEF_GATE":           return 32'(c.def_gate);
      "DEF_RD_DQS":         return 32'(c.def_rd_dqs);
      "DEF_DQ":             return 32'(c.def_dq);
      "DEF_RD_VREF":        return 32'(c.def_rd_vref);
      "DEF_VREF_DQ":        return 32'(c.def_vref_dq);
      "DEF_VREF_CA":        return 32'(c.def_vref_ca);
      "SW_CODE_START":      return 32'(c.sweep[index].code_start);
      "SW_CODE_END":        return 32'(c.sweep[index].code_end);
      "SW_CODE_STEP":       return 32'(c.sweep[index].code_step);
      "SW_REPEATS":         return 32'(c.sweep[index].repeats);
      "SW_VREF_START":      return 32'(c.sweep[index].vref_start);
      "SW_VREF_END":        return 32'(c.sweep[index].vref_end);
      "SW_VREF_STEP":       return 32'(c.sweep[index].vref_step);
      "SW_VREF_EN":         return 32'(c.sweep[index].vref_en);
      "SW_MIN_WIDTH":       return 32'(c.sweep[index].min_width);
      "SW_EDGE_ZEROS":      return 32'(c.sweep[index].edge_zeros);
      "SW_EDGE_OFFSET":     return 32'(c.sweep[index].edge_offset);
      "SP_WRLAT":           return 32'(c.sp[index].wrlat);
      "SP_RDDATA_EN":       return 32'(c.sp[index].rddata_en);
      "SP_RDLAT":           return 32'(c.sp[index].rdlat);
      "SP_MR2":             return 32'(c.sp[index].mr2);
      "SP_T_MRW":           return 32'(c.sp[index].t_mrw);
      "SP_T_MRR":           return 32'(c.sp[index].t_mrr);
      "SP_T_CMD":           return 32'(c.sp[index].t_cmd);
      "SP_T_WR_RD":         return 32'(c.sp[index].t_wr_rd);
      "SP_T_VREF":          return 32'(c.sp[index].t_vref);
      "SP_T_CBT":           return 32'(c.sp[index].t_cbt);
      "SP_T_WL":            return 32'(c.sp[index].t_wl);
      "SP_T_OSCO":          return 32'(c.sp[index].t_osco);
      "SP_GUARD_F":         return 32'(c.sp[index].guard);
      "SP_OSC_RUN":         return 32'(c.sp[index].osc_run);
      "SP_INTERVAL":        return 32'(c.sp[index].osc_interval);
      "SP_FSP":             return 32'(c.sp[index].fsp);
      "SP_OSC_PS_F":        return 32'(c.sp[index].osc_ps);
      "SP_CODE_SCALE":      return 32'(c.sp[index].code_scale);
      "SP_CODE_PS":         return 32'(c.sp[index].code_ps);
      default: begin
        $error("no member for %s", field);
        errors++;
        return 32'hdead_beef;
      end
    endcase
  endfunction

  function automatic int lsb_of(input logic [31:0] mask);
    for (int b = 0; b < 32; b++) begin
      if (mask[b]) return b;
    end
    return 0;
  endfunction

  // the tables of the specification
  function automatic void add_word(input string name, input logic [11:0] offset, input logic [31:0] mask,
                                   input logic [31:0] reset);
    word_t w;
    w.name   = name;
    w.offset = offset;
    w.mask   = mask;
    w.reset  = reset;
    words.push_back(w);
  endfunction

  function automatic void add_field(input string reg_name, input string field, input logic [31:0] mask,
                                    input int index = 0);
    field_t f;
    f.reg_name = reg_name;
    f.field    = field;
    f.mask     = mask;
    f.index    = index;
    fields.push_back(f);
  endfunction

  function automatic void build_tables();
    int lat [3][3] = '{'{5, 8, 4}, '{3, 4, 3}, '{2, 2, 2}};
    int mr2 [3] = '{'h3f, 'h1b, 'h09};
    int gap0 [3][4] = '{'{5, 4, 5, 16}, '{3, 2, 3, 8}, '{2, 1, 2, 4}};
    int gap1 [3][4] = '{'{134, 134, 16, 22}, '{67, 67, 8, 11}, '{34, 34, 4, 6}};
    int guard [3] = '{168, 84, 43};
    int run [3] = '{512, 256, 128};
    int fsp [3] = '{0, 1, 1};
    int code_scale [3] = '{1119, 560, 280};
    int code_ps [3] = '{59, 117, 234};
    add_word("TRAIN", 12'h004, 32'h0013_333f, {11'd0, 1'b1, 2'd0, 2'd3, 2'd0, 2'd3, 2'd0, 2'd0, 2'd0, 6'h3f});
    add_word("DEV", 12'h008, 32'h0000_0013, {27'd0, 1'b0, 2'd0, 2'd1});
    add_word("TRK_CTRL", 12'h00c, 32'h0000_ff3f, {16'd0, 8'd32, 2'd0, 6'd0});
    add_word("TRN_DEADLINE", 12'h010, 32'hffff_ffff, 32'h0100_0000);
    add_word("TRK_DEADLINE", 12'h014, 32'h00ff_ffff, {8'd0, 8'd64, 16'd4096});
    add_word("OSC_LIMIT", 12'h018, 32'h0fff_0fff, {4'd0, 12'd20, 4'd0, 12'd1});
    add_word("VOTE", 12'h01c, 32'hffff_ffff, {16'd1024, 8'd16, 8'd16});
    add_word("MR_A", 12'h020, 32'hffff_ffff, {8'h5a, 8'h55, 8'h55, 8'h00});
    add_word("MR_B", 12'h024, 32'h003f_3fff, {10'd0, 6'h15, 2'd0, 6'h2a, 8'h3c});
    add_word("LFSR_SEED", 12'h028, 32'hffff_ffff, 32'h1357_9bdf);
    add_word("DEF0", 12'h030, 32'hffff_ffff, {8'h40, 8'h40, 8'h40, 8'h40});
    add_word("DEF1", 12'h034, 32'hffff_ffff, {8'h4d, 8'h80, 8'h20, 8'h40});
    add_word("DEF2", 12'h038, 32'h0000_00ff, 32'h0000_004d);
    add_word("IRQ_ENABLE", 12'h048, 32'h0007_03ff, 32'd0);
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      add_word($sformatf("SWEEP%0d_CODE", s), 12'h100 + 12'(16 * s), 32'h0fff_ffff,
               {4'd0, 4'd1, 8'd1, 8'd255, 8'd0});
      add_word($sformatf("SWEEP%0d_VREF", s), 12'h104 + 12'(16 * s), 32'h80ff_ffff,
               {1'b0, 7'd0, 8'd1, 8'd0, 8'd0});
      add_word($sformatf("SWEEP%0d_RULE", s), 12'h108 + 12'(16 * s), 32'h00ff_ffff,
               {8'd0, 8'd0, 8'd4, 8'd8});
    end
    for (int p = 0; p < NUM_SP; p++) begin
      add_word($sformatf("SP%0d_LAT", p), 12'h200 + 12'(32 * p), 32'hffff_ffff,
               {8'(mr2[p]), 8'(lat[p][2]), 8'(lat[p][1]), 8'(lat[p][0])});
      add_word($sformatf("SP%0d_GAP0", p), 12'h204 + 12'(32 * p), 32'hffff_ffff,
               {8'(gap0[p][3]), 8'(gap0[p][2]), 8'(gap0[p][1]), 8'(gap0[p][0])});
      add_word($sformatf("SP%0d_GAP1", p), 12'h208 + 12'(32 * p), 32'hffff_ffff,
               {8'(gap1[p][3]), 8'(gap1[p][2]), 8'(gap1[p][1]), 8'(gap1[p][0])});
      add_word($sformatf("SP%0d_GUARD", p), 12'h20c + 12'(32 * p), 32'hffff_ffff,
               {16'(run[p]), 16'(guard[p])});
      add_word($sformatf("SP%0d_OSC", p), 12'h210 + 12'(32 * p), 32'h0001_ffff,
               {15'd0, 1'(fsp[p]), 16'd0});
      add_word($sformatf("SP%0d_OSC_PS", p), 12'h214 + 12'(32 * p), 32'h00ff_ffff, 32'd960000);
      add_word($sformatf("SP%0d_SCALE", p), 12'h218 + 12'(32 * p), 32'hffff_ffff,
               {16'(code_ps[p]), 16'(code_scale[p])});
    end

    add_field("TRAIN", "TRAIN_STEPS", 32'h0000_003f);
    add_field("TRAIN", "TRAIN_SP", 32'h0000_0300);
    add_field("TRAIN", "TRAIN_RANKS", 32'h0000_3000);
    add_field("TRAIN", "TRAIN_CHS", 32'h0003_0000);
    add_field("TRAIN", "TRAIN_WIN_PER_STEP", 32'h0010_0000);
    add_field("DEV", "DEV_RANKS", 32'h0000_0003);
    add_field("DEV", "DEV_BYTE_MODE", 32'h0000_0010);
    add_field("TRK_CTRL", "TRK_OSC_EN", 32'h0000_0001);
    add_field("TRK_CTRL", "TRK_OSC_TIMER", 32'h0000_0002);
    add_field("TRK_CTRL", "TRK_RD_EN", 32'h0000_0004);
    add_field("TRK_CTRL", "TRK_GATE_EN", 32'h0000_0008);
    add_field("TRK_CTRL", "TRK_AFTER_SWITCH", 32'h0000_0010);
    add_field("TRK_CTRL", "TRK_RECENTER_AFTER", 32'h0000_0020);
    add_field("TRK_CTRL", "TRK_SPAN", 32'h0000_ff00);
    add_field("TRN_DEADLINE", "TRN_DEADLINE_F", 32'hffff_ffff);
    add_field("TRK_DEADLINE", "TRK_DEADLINE_F", 32'h0000_ffff);
    add_field("TRK_DEADLINE", "TIMEOUT", 32'h00ff_0000);
    add_field("OSC_LIMIT", "OSC_THRESHOLD", 32'h0000_0fff);
    add_field("OSC_LIMIT", "OSC_LIMIT_F", 32'h0fff_0000);
    add_field("VOTE", "VOTE_THRESHOLD", 32'h0000_00ff);
    add_field("VOTE", "GATE_THRESHOLD", 32'h0000_ff00);
    add_field("VOTE", "GAP_TIMEOUT", 32'hffff_0000);
    add_field("MR_A", "MR13", 32'h0000_00ff);
    add_field("MR_A", "MR15", 32'h0000_ff00);
    add_field("MR_A", "MR20", 32'h00ff_0000);
    add_field("MR_A", "MR32", 32'hff00_0000);
    add_field("MR_B", "MR40", 32'h0000_00ff);
    add_field("MR_B", "CBT_PAT0", 32'h0000_3f00);
    add_field("MR_B", "CBT_PAT1", 32'h003f_0000);
    add_field("LFSR_SEED", "LFSR_SEED_F", 32'hffff_ffff);
    add_field("DEF0", "DEF_CA", 32'h0000_00ff);
    add_field("DEF0", "DEF_CS", 32'h0000_ff00);
    add_field("DEF0", "DEF_WR_DQS", 32'h00ff_0000);
    add_field("DEF0", "DEF_GATE", 32'hff00_0000);
    add_field("DEF1", "DEF_RD_DQS", 32'h0000_00ff);
    add_field("DEF1", "DEF_DQ", 32'h0000_ff00);
    add_field("DEF1", "DEF_RD_VREF", 32'h00ff_0000);
    add_field("DEF1", "DEF_VREF_DQ", 32'hff00_0000);
    add_field("DEF2", "DEF_VREF_CA", 32'h0000_00ff);
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      add_field($sformatf("SWEEP%0d_CODE", s), "SW_CODE_START", 32'h0000_00ff, s);
      add_field($sformatf("SWEEP%0d_CODE", s), "SW_CODE_END", 32'h0000_ff00, s);
      add_field($sformatf("SWEEP%0d_CODE", s), "SW_CODE_STEP", 32'h00ff_0000, s);
      add_field($sformatf("SWEEP%0d_CODE", s), "SW_REPEATS", 32'h0f00_0000, s);
      add_field($sformatf("SWEEP%0d_VREF", s), "SW_VREF_START", 32'h0000_00ff, s);
      add_field($sformatf("SWEEP%0d_VREF", s), "SW_VREF_END", 32'h0000_ff00, s);
      add_field($sformatf("SWEEP%0d_VREF", s), "SW_VREF_STEP", 32'h00ff_0000, s);
      add_field($sformatf("SWEEP%0d_VREF", s), "SW_VREF_EN", 32'h8000_0000, s);
      add_field($sformatf("SWEEP%0d_RULE", s), "SW_MIN_WIDTH", 32'h0000_00ff, s);
      add_field($sformatf("SWEEP%0d_RULE", s), "SW_EDGE_ZEROS", 32'h0000_ff00, s);
      add_field($sformatf("SWEEP%0d_RULE", s), "SW_EDGE_OFFSET", 32'h00ff_0000, s);
    end
    for (int p = 0; p < NUM_SP; p++) begin
      add_field($sformatf("SP%0d_LAT", p), "SP_WRLAT", 32'h0000_00ff, p);
      add_field($sformatf("SP%0d_LAT", p), "SP_RDDATA_EN", 32'h0000_ff00, p);
      add_field($sformatf("SP%0d_LAT", p), "SP_RDLAT", 32'h00ff_0000, p);
      add_field($sformatf("SP%0d_LAT", p), "SP_MR2", 32'hff00_0000, p);
      add_field($sformatf("SP%0d_GAP0", p), "SP_T_MRW", 32'h0000_00ff, p);
      add_field($sformatf("SP%0d_GAP0", p), "SP_T_MRR", 32'h0000_ff00, p);
      add_field($sformatf("SP%0d_GAP0", p), "SP_T_CMD", 32'h00ff_0000, p);
      add_field($sformatf("SP%0d_GAP0", p), "SP_T_WR_RD", 32'hff00_0000, p);
      add_field($sformatf("SP%0d_GAP1", p), "SP_T_VREF", 32'h0000_00ff, p);
      add_field($sformatf("SP%0d_GAP1", p), "SP_T_CBT", 32'h0000_ff00, p);
      add_field($sformatf("SP%0d_GAP1", p), "SP_T_WL", 32'h00ff_0000, p);
      add_field($sformatf("SP%0d_GAP1", p), "SP_T_OSCO", 32'hff00_0000, p);
      add_field($sformatf("SP%0d_GUARD", p), "SP_GUARD_F", 32'h0000_ffff, p);
      add_field($sformatf("SP%0d_GUARD", p), "SP_OSC_RUN", 32'hffff_0000, p);
      add_field($sformatf("SP%0d_OSC", p), "SP_INTERVAL", 32'h0000_ffff, p);
      add_field($sformatf("SP%0d_OSC", p), "SP_FSP", 32'h0001_0000, p);
      add_field($sformatf("SP%0d_OSC_PS", p), "SP_OSC_PS_F", 32'h00ff_ffff, p);
      add_field($sformatf("SP%0d_SCALE", p), "SP_CODE_SCALE", 32'h0000_ffff, p);
      add_field($sformatf("SP%0d_SCALE", p), "SP_CODE_PS", 32'hffff_0000, p);
    end
  endfunction

  function automatic logic [11:0] word_offset(input string name);
    foreach (words[i]) begin
      if (words[i].name == name) return words[i].offset;
    end
    return 12'hfff;
  endfunction

  // header offsets against the specification
  task automatic check_offsets();
    string plain [$] = '{"TRAIN", "DEV", "TRK_CTRL", "TRN_DEADLINE", "TRK_DEADLINE", "OSC_LIMIT", "VOTE",
                         "MR_A", "MR_B", "LFSR_SEED", "DEF0", "DEF1", "DEF2", "IRQ_ENABLE"};
    foreach (plain[i]) begin
      if (hdr(plain[i]) !== 32'(word_offset(plain[i]))) begin
        fail($sformatf("header offset of %s is %h", plain[i], hdr(plain[i])));
      end
    end
    if (hdr("CMD") !== 32'h000) fail("header offset of CMD");
    if (hdr("STATUS") !== 32'h040) fail("header offset of STATUS");
    if (hdr("IRQ_STATUS") !== 32'h044) fail("header offset of IRQ_STATUS");
    if (hdr("LANE_ERR") !== 32'h04c) fail("header offset of LANE_ERR");
    if (hdr("EYE_WIDTH") !== 32'h050) fail("header offset of EYE_WIDTH");
    if (hdr("EYE_VREF") !== 32'h054) fail("header offset of EYE_VREF");
    if (hdr("ID") !== 32'h05c) fail("header offset of ID");
    if (hdr("WIN_ADDR") !== 32'h080) fail("header offset of WIN_ADDR");
    if (hdr("WIN_CMD") !== 32'h084) fail("header offset of WIN_CMD");
    if (hdr("WIN_DATA_LO") !== 32'h088) fail("header offset of WIN_DATA_LO");
    if (hdr("WIN_DATA_HI") !== 32'h08c) fail("header offset of WIN_DATA_HI");
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (hdr("OSC_COUNT", c, r) !== 32'(12'h060 + 12'(8 * c + 4 * r))) fail("header offset of OSC_COUNT");
      end
    end
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      if (hdr("SWEEP", s, hdr("SW_CODE")) !== 32'(word_offset($sformatf("SWEEP%0d_CODE", s)))
          || hdr("SWEEP", s, hdr("SW_VREF")) !== 32'(word_offset($sformatf("SWEEP%0d_VREF", s)))
          || hdr("SWEEP", s, hdr("SW_RULE")) !== 32'(word_offset($sformatf("SWEEP%0d_RULE", s)))) begin
        fail($sformatf("header offsets of sweep %0d", s));
      end
    end
    for (int p = 0; p < NUM_SP; p++) begin
      if (hdr("SP", p, hdr("SP_LAT")) !== 32'(word_offset($sformatf("SP%0d_LAT", p)))
          || hdr("SP", p, hdr("SP_GAP0")) !== 32'(word_offset($sformatf("SP%0d_GAP0", p)))
          || hdr("SP", p, hdr("SP_GAP1")) !== 32'(word_offset($sformatf("SP%0d_GAP1", p)))
          || hdr("SP", p, hdr("SP_GUARD")) !== 32'(word_offset($sformatf("SP%0d_GUARD", p)))
          || hdr("SP", p, hdr("SP_OSC")) !== 32'(word_offset($sformatf("SP%0d_OSC", p)))
          || hdr("SP", p, hdr("SP_OSC_PS")) !== 32'(word_offset($sformatf("SP%0d_OSC_PS", p)))
          || hdr("SP", p, hdr("SP_SCALE")) !== 32'(word_offset($sformatf("SP%0d_SCALE", p)))) begin
        fail($sformatf("header offsets of set point %0d", p));
      end
    end
    if (hdr("ID_VALUE") !== 32'h464c_5401) fail("header ID value");
  endtask

  // fixed-point formats and the reference words of the code store
  task automatic check_store_layout();
    if (hdr("CODE_SCALE_FRAC") !== 32'd12) fail("header CODE_SCALE fraction bits");
    if (hdr("CODE_PS_FRAC") !== 32'd4) fail("header CODE_PS fraction bits");
    if (hdr("PS_FRAC") !== 32'd4) fail("header fraction bits of d0 and e0");
    if (hdr("REF_MASK") !== 32'h0000_ffff) fail("header mask of d0 and e0");
    if (hdr("WORD_REF") !== 32'd6) fail("header word of d0 and e0_rd");
    if (hdr("WORD_CA") !== 32'd7) fail("header word of ca, cs, vref_ca and e0_gate");
    for (int l = 0; l < LANES; l++) begin
      if (hdr("REF_D0_SHIFT", l) !== 32'(16 * l)) fail($sformatf("header d0 of lane %0d", l));
      if (hdr("REF_E0_RD_SHIFT", l) !== 32'(32 + 16 * l)) fail($sformatf("header e0_rd of lane %0d", l));
      if (hdr("CA_E0_GATE_SHIFT", l) !== 32'(24 + 16 * l)) fail($sformatf("header e0_gate of lane %0d", l));
    end
    if (hdr("CA_CODE_SHIFT") !== 32'd0 || hdr("CA_CS_SHIFT") !== 32'd8 || hdr("CA_VREF_SHIFT") !== 32'd16) begin
      fail("header ca, cs and vref_ca of the CA word");
    end
  endtask

  // reset values, then every field through the header's mask into its configuration member
  task automatic check_words();
    logic [31:0] value;
    logic [31:0] data;
    foreach (words[i]) begin
      expect_rd(words[i].offset, words[i].reset, {words[i].name, " reset"});
    end
    foreach (fields[i]) begin
      if (hdr(fields[i].field) !== fields[i].mask) begin
        fail($sformatf("header mask of %s is %h, the specification gives %h", fields[i].field,
                       hdr(fields[i].field), fields[i].mask));
      end
      data = (word_reset(fields[i].reg_name) & fields[i].mask) >> lsb_of(fields[i].mask);
      if (cfg_value(fields[i].field, fields[i].index) !== data) begin
        fail($sformatf("%s[%0d] after reset is %h", fields[i].field, fields[i].index,
                       cfg_value(fields[i].field, fields[i].index)));
      end
    end
    repeat (4) begin
      foreach (words[i]) begin
        value = $urandom();
        wr(words[i].offset, value);
        expect_rd(words[i].offset, value & words[i].mask, words[i].name);
        foreach (fields[f]) begin
          if (fields[f].reg_name == words[i].name) begin
            data = (value & fields[f].mask) >> lsb_of(fields[f].mask);
            if (cfg_value(fields[f].field, fields[f].index) !== data) begin
              fail($sformatf("%s[%0d] is %h after writing %h, expected %h", fields[f].field,
                             fields[f].index, cfg_value(fields[f].field, fields[f].index), value, data));
            end
          end
        end
      end
    end
  endtask

  function automatic logic [31:0] word_reset(input string name);
    foreach (words[i]) begin
      if (words[i].name == name) return words[i].reset;
    end
    return 32'hdead_beef;
  endfunction

  // pslverr cases
  task automatic check_errors();
    logic [31:0] data;
    logic [31:0] saved [$];
    logic [11:0] unmapped [$] = '{12'h02c, 12'h03c, 12'h058, 12'h070, 12'h090, 12'h0fc, 12'h10c, 12'h14c,
                                  12'h150, 12'h21c, 12'h23c, 12'h25c, 12'h260, 12'h400, 12'hffc};
    foreach (words[i]) begin
      rd(words[i].offset, data);
      saved.push_back(data);
    end
    foreach (unmapped[i]) begin
      wr(unmapped[i], 32'hffff_ffff, 1'b1);
      rd(unmapped[i], data, 1'b1);
      if (data !== '0) fail("unmapped read returned data");
    end
    wr(12'h005, 32'd1, 1'b1);
    rd(12'h006, data, 1'b1);
    rd(12'h05f, data, 1'b1);
    foreach (words[i]) begin
      wr(words[i].offset + 12'd2, 32'h0, 1'b1);
    end
    wr(hdr("STATUS"), 32'd0, 1'b1);
    wr(hdr("EYE_WIDTH"), 32'd0, 1'b1);
    wr(hdr("EYE_VREF"), 32'd0, 1'b1);
    wr(hdr("ID"), 32'd0, 1'b1);
    wr(hdr("OSC_COUNT", 1, 1), 32'd0, 1'b1);
    expect_rd(hdr("ID"), hdr("ID_VALUE"), "ID");
    expect_rd(hdr("CMD"), 32'd0, "CMD");
    expect_rd(hdr("WIN_CMD"), 32'd0, "WIN_CMD");
    foreach (words[i]) begin
      expect_rd(words[i].offset, saved[i], {words[i].name, " after refused writes"});
    end
  endtask

  // one-cycle command pulses, in the cycle after the access
  task automatic check_commands();
    string names [5] = '{"CMD_START", "CMD_ABORT", "CMD_FILL", "CMD_RECENTER", "CMD_OSC_NOW"};
    logic [4:0] seen;
    for (int n = 0; n < 5; n++) begin
      fork
        wr(hdr("CMD"), hdr(names[n]));
        begin
          @(posedge clk iff (psel && !penable));
          #1;
          seen = {u_cfg.osc_now, u_cfg.recenter, u_cfg.fill, u_cfg.abort, u_cfg.start};
          if (seen !== 5'd0) fail("command pulse in the access cycle");
          @(posedge clk);
          #1;
          seen = {u_cfg.osc_now, u_cfg.recenter, u_cfg.fill, u_cfg.abort, u_cfg.start};
          if (seen !== 5'(1 << n)) fail($sformatf("%s pulses %b", names[n], seen));
          @(posedge clk);
          #1;
          seen = {u_cfg.osc_now, u_cfg.recenter, u_cfg.fill, u_cfg.abort, u_cfg.start};
          if (seen !== 5'd0) fail("command pulse longer than a cycle");
        end
      join
    end
    wr(hdr("CMD"), 32'd0);
  endtask

  task automatic pulse_stat(input logic [NUM_ERR-1:0] ctl_err, input logic [NUM_ERR-1:0] eye_err,
                            input logic [NUM_ERR-1:0] trk_err, input logic [NUM_EV-1:0] ctl_ev,
                            input logic [NUM_EV-1:0] trk_ev, input logic [3:0] lanes);
    @(negedge clk);
    u_stat.ctl_err      = ctl_err;
    u_stat.eye_err      = eye_err;
    u_stat.trk_err      = trk_err;
    u_stat.ctl_ev       = ctl_ev;
    u_stat.trk_ev       = trk_ev;
    u_stat.eye_err_lane = lanes;
    @(negedge clk);
    u_stat.ctl_err      = '0;
    u_stat.eye_err      = '0;
    u_stat.trk_err      = '0;
    u_stat.ctl_ev       = '0;
    u_stat.trk_ev       = '0;
    u_stat.eye_err_lane = 4'b1111;
  endtask

  task automatic check_irq();
    string errs [NUM_ERR] = '{"IRQ_EYE", "IRQ_EDGE", "IRQ_TIMEOUT", "IRQ_DEADLINE", "IRQ_WITHDRAW", "IRQ_START",
                              "IRQ_OSC_LIMIT", "IRQ_OSC_COUNT", "IRQ_CLAMP", "IRQ_SR_SKIP"};
    string evs [NUM_EV] = '{"IRQ_DONE", "IRQ_ROUND", "IRQ_SWITCH"};
    logic [31:0] data;
    logic [NUM_ERR-1:0] cause;
    wr(hdr("IRQ_ENABLE"), 32'd0);
    wr(hdr("IRQ_STATUS"), 32'hffff_ffff);
    expect_rd(hdr("IRQ_STATUS"), 32'd0, "IRQ_STATUS cleared");
    for (int e = 0; e < NUM_ERR; e++) begin
      if (hdr(errs[e]) !== (32'd1 << e)) fail($sformatf("header %s", errs[e]));
      cause = NUM_ERR'(1 << e);
      pulse_stat((e % 3 == 0) ? cause : '0, (e % 3 == 1) ? cause : '0, (e % 3 == 2) ? cause : '0, '0, '0,
                 4'd0);
      expect_rd(hdr("IRQ_STATUS"), hdr(errs[e]), errs[e]);
      if (irq !== 1'b0) fail("irq without enable");
      wr(hdr("IRQ_ENABLE"), hdr(errs[e]));
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("no irq for %s", errs[e]));
      wr(hdr("IRQ_STATUS"), ~hdr(errs[e]));
      expect_rd(hdr("IRQ_STATUS"), hdr(errs[e]), "IRQ_STATUS after clearing other bits");
      wr(hdr("IRQ_STATUS"), hdr(errs[e]));
      @(negedge clk);
      if (irq !== 1'b0) fail("irq after clear");
      expect_rd(hdr("IRQ_STATUS"), 32'd0, "IRQ_STATUS after clear");
    end
    for (int v = 0; v < NUM_EV; v++) begin
      if (hdr(evs[v]) !== (32'd1 << (16 + v))) fail($sformatf("header %s", evs[v]));
      pulse_stat('0, '0, '0, NUM_EV'(v == 1 ? 0 : 1 << v), NUM_EV'(v == 1 ? 1 << v : 0), 4'd0);
      expect_rd(hdr("IRQ_STATUS"), hdr(evs[v]), evs[v]);
      wr(hdr("IRQ_ENABLE"), hdr(evs[v]));
      @(negedge clk);
      if (irq !== 1'b1) fail($sformatf("no irq for %s", evs[v]));
      wr(hdr("IRQ_STATUS"), hdr(evs[v]));
    end

    // set and clear in one cycle leave the bit set
    pulse_stat(NUM_ERR'(1 << ERR_CLAMP), '0, '0, '0, '0, 4'd0);
    @(negedge clk);
    psel           = 1'b1;
    penable        = 1'b0;
    pwrite         = 1'b1;
    paddr          = hdr("IRQ_STATUS");
    pwdata         = hdr("IRQ_CLAMP");
    @(negedge clk);
    penable        = 1'b1;
    u_stat.trk_err = NUM_ERR'(1 << ERR_CLAMP);
    @(negedge clk);
    u_stat.trk_err = '0;
    psel           = 1'b0;
    penable        = 1'b0;
    expect_rd(hdr("IRQ_STATUS"), hdr("IRQ_CLAMP"), "set wins over clear");
    wr(hdr("IRQ_STATUS"), 32'hffff_ffff);
    wr(hdr("IRQ_ENABLE"), 32'd0);

    // lane errors take the lanes of the eye finder's pulse
    pulse_stat('0, NUM_ERR'(1 << ERR_EYE), '0, '0, '0, 4'b0101);
    pulse_stat('0, NUM_ERR'(1 << ERR_EDGE), '0, '0, '0, 4'b1000);
    data = hdr("LANE_ERR_EYE", 0, 0) | hdr("LANE_ERR_EYE", 1, 0) | hdr("LANE_ERR_EDGE", 1, 1);
    expect_rd(hdr("LANE_ERR"), data, "LANE_ERR");
    expect_rd(hdr("IRQ_STATUS"), hdr("IRQ_EYE") | hdr("IRQ_EDGE"), "IRQ_STATUS with lane errors");
    wr(hdr("LANE_ERR"), hdr("LANE_ERR_EYE", 1, 0));
    expect_rd(hdr("LANE_ERR"), data & ~hdr("LANE_ERR_EYE", 1, 0), "LANE_ERR after clear");
    wr(hdr("LANE_ERR"), 32'hffff_ffff);
    wr(hdr("IRQ_STATUS"), 32'hffff_ffff);
    expect_rd(hdr("LANE_ERR"), 32'd0, "LANE_ERR cleared");
  endtask

  // status and results through the header's fields
  task automatic check_status();
    logic [31:0] expected;
    for (int n = 0; n < 8; n++) begin
      @(negedge clk);
      u_stat.busy      = $urandom();
      u_stat.trk_busy  = $urandom();
      u_stat.window    = $urandom();
      u_stat.fc_busy   = $urandom();
      u_stat.fill_busy = $urandom();
      u_stat.active_sp = 2'($urandom_range(2));
      u_stat.step      = step_e'($urandom_range(5));
      u_stat.rank      = $urandom();
      u_stat.trk_sr    = $urandom();
      u_stat.eye_width = $urandom();
      u_stat.eye_vref  = $urandom();
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int l = 0; l < LANES; l++) u_stat.trk_count[c][r][l] = $urandom();
        end
      end
      expected = (u_stat.busy ? hdr("STATUS_BUSY") : 0) | (u_stat.trk_busy ? hdr("STATUS_TRK_BUSY") : 0)
          | (u_stat.window ? hdr("STATUS_WINDOW") : 0) | (u_stat.fc_busy ? hdr("STATUS_FC_BUSY") : 0)
          | (u_stat.fill_busy ? hdr("STATUS_FILL_BUSY") : 0)
          | ((32'(u_stat.active_sp) << lsb_of(hdr("STATUS_SP"))) & hdr("STATUS_SP"))
          | ((32'(u_stat.step) << lsb_of(hdr("STATUS_STEP"))) & hdr("STATUS_STEP"))
          | (u_stat.rank ? hdr("STATUS_RANK") : 0);
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          if (u_stat.trk_sr[c][r]) expected |= hdr("STATUS_SR", c, r);
        end
      end
      expect_rd(hdr("STATUS"), expected, "STATUS");
      expected = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int l = 0; l < LANES; l++) expected |= 32'(u_stat.eye_width[c][l]) << hdr("EYE_SHIFT", c, l);
      end
      expect_rd(hdr("EYE_WIDTH"), expected, "EYE_WIDTH");
      expected = '0;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int l = 0; l < LANES; l++) expected |= 32'(u_stat.eye_vref[c][l]) << hdr("EYE_SHIFT", c, l);
      end
      expect_rd(hdr("EYE_VREF"), expected, "EYE_VREF");
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          expected = '0;
          for (int l = 0; l < LANES; l++) begin
            expected |= 32'(u_stat.trk_count[c][r][l]) << hdr("OSC_COUNT_SHIFT", l);
          end
          expect_rd(hdr("OSC_COUNT", c, r), expected, "OSC_COUNT");
        end
      end
    end
    @(negedge clk);
    u_stat.busy      = 1'b0;
    u_stat.trk_busy  = 1'b0;
    u_stat.window    = 1'b0;
    u_stat.fc_busy   = 1'b0;
    u_stat.fill_busy = 1'b0;
  endtask

  task automatic wait_window();
    logic [31:0] data;
    int polls = 0;
    do begin
      rd(hdr("STATUS"), data);
      polls++;
    end while ((data & hdr("STATUS_WIN_BUSY")) != 0 && polls < 100);
    if (polls >= 100) fail("WIN_BUSY stuck");
  endtask

  // code window against the store model
  task automatic check_window();
    logic [63:0] model [STORE_DEPTH];
    logic [63:0] value;
    logic [31:0] data;
    logic [6:0] addr;
    int accesses;
    for (int a = 0; a < STORE_DEPTH; a++) begin
      store_mem[a] = {$urandom(), $urandom()};
      model[a]     = store_mem[a];
    end
    if (hdr("WIN_READ") !== 32'd1 || hdr("WIN_WRITE") !== 32'd2) fail("header window commands");
    for (int n = 0; n < 60; n++) begin
      addr = 7'($urandom_range(95));
      if (hdr("WIN_ADDRESS", 32'(addr[6:3]), 32'(addr[2:0])) !== 32'(addr)) begin
        fail($sformatf("header window address of %h", addr));
      end
      wr(hdr("WIN_ADDR"), 32'(addr));
      expect_rd(hdr("WIN_ADDR"), 32'(addr), "WIN_ADDR");
      if ($urandom_range(1)) begin
        value = {$urandom(), $urandom()};
        wr(hdr("WIN_DATA_LO"), value[31:0]);
        wr(hdr("WIN_DATA_HI"), value[63:32]);
        wr(hdr("WIN_CMD"), hdr("WIN_WRITE"));
        model[addr] = value;
        wait_window();
      end else begin
        wr(hdr("WIN_CMD"), hdr("WIN_READ"));
        wait_window();
        expect_rd(hdr("WIN_DATA_LO"), model[addr][31:0], "window read low");
        expect_rd(hdr("WIN_DATA_HI"), model[addr][63:32], "window read high");
      end
    end
    for (int a = 0; a < 96; a++) begin
      if (store_mem[a] !== model[a]) fail($sformatf("store word %h is %h, expected %h", a, store_mem[a], model[a]));
    end

    // refused window accesses change nothing
    accesses = store_accesses;
    wr(hdr("WIN_ADDR"), 32'h60, 1'b1);
    wr(hdr("WIN_ADDR"), 32'h7f, 1'b1);
    expect_rd(hdr("WIN_ADDR"), 32'(addr), "WIN_ADDR after refused sp 3");
    wr(hdr("WIN_CMD"), 32'd3, 1'b1);
    wr(hdr("WIN_CMD"), 32'd0);
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      u_stat.busy     = (k == 0);
      u_stat.trk_busy = (k == 1);
      u_stat.window   = (k == 2);
      u_stat.fc_busy  = (k == 3);
      wr(hdr("WIN_CMD"), hdr("WIN_WRITE"), 1'b1);
      wr(hdr("WIN_CMD"), hdr("WIN_READ"));
      wait_window();
    end
    @(negedge clk);
    u_stat.busy     = 1'b0;
    u_stat.trk_busy = 1'b0;
    u_stat.window   = 1'b0;
    u_stat.fc_busy  = 1'b0;
    if (store_accesses != accesses + 4) fail("refused window write reached the store");

    // while an access waits, the window registers refuse writes and STATUS shows it
    max_delay = 40;
    store_mem[addr] = 64'h0123_4567_89ab_cdef;
    wr(hdr("WIN_CMD"), hdr("WIN_READ"));
    rd(hdr("STATUS"), data);
    if ((data & hdr("STATUS_WIN_BUSY")) == 0) fail("no WIN_BUSY while the window waits");
    wr(hdr("WIN_DATA_LO"), 32'd1, 1'b1);
    wr(hdr("WIN_DATA_HI"), 32'd1, 1'b1);
    wr(hdr("WIN_ADDR"), 32'd1, 1'b1);
    wr(hdr("WIN_CMD"), hdr("WIN_READ"), 1'b1);
    wait_window();
    expect_rd(hdr("WIN_DATA_LO"), 32'h89ab_cdef, "window read after refusals");
    expect_rd(hdr("WIN_DATA_HI"), 32'h0123_4567, "window read after refusals");
    max_delay = 6;
  endtask

  // reset in mid-access, and an access whose access phase is the first cycle after reset
  task automatic check_reset();
    logic [31:0] data;
    max_delay = 30;
    wr(hdr("TRAIN"), 32'h0000_0001);
    wr(hdr("IRQ_ENABLE"), 32'h0007_03ff);
    pulse_stat(NUM_ERR'(1), '0, '0, '0, '0, 4'd0);
    wr(hdr("WIN_CMD"), hdr("WIN_READ"));
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    if (pready !== 1'b0 || irq !== 1'b0 || prdata !== '0 || pslverr !== 1'b0) fail("outputs active in reset");
    @(negedge clk);
    if (u_win.req !== 1'b0) fail("window request kept through reset");

    // setup in the last reset cycle
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = hdr("TRAIN");
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) fail("no pready in the first cycle after reset");
    if (prdata !== word_reset("TRAIN") || pslverr !== 1'b0) fail("first read after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_rd(hdr("IRQ_STATUS"), 32'd0, "IRQ_STATUS after reset");
    expect_rd(hdr("IRQ_ENABLE"), 32'd0, "IRQ_ENABLE after reset");
    rd(hdr("STATUS"), data);
    if (data & hdr("STATUS_WIN_BUSY")) fail("WIN_BUSY after reset");
    max_delay = 6;
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trn_regs";

    u_stat.busy         = 1'b0;
    u_stat.trk_busy     = 1'b0;
    u_stat.window       = 1'b0;
    u_stat.fc_busy      = 1'b0;
    u_stat.fill_busy    = 1'b0;
    u_stat.step         = STEP_CBT;
    u_stat.rank         = '0;
    u_stat.ctl_err      = '0;
    u_stat.ctl_ev       = '0;
    u_stat.eye_err      = '0;
    u_stat.eye_err_lane = 4'b1111;
    u_stat.eye_width    = '0;
    u_stat.eye_vref     = '0;
    u_stat.trk_err      = '0;
    u_stat.trk_ev       = '0;
    u_stat.trk_count    = '0;
    u_stat.trk_sr       = '0;
    u_stat.active_sp    = '0;

    build_tables();
    repeat (3) @(negedge clk);
    if (pready !== 1'b0) fail("pready in reset");
    rst_n = 1'b1;

    check_offsets();
    check_store_layout();
    check_words();
    check_errors();
    check_commands();
    check_irq();
    check_status();
    check_window();
    check_reset();

    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
