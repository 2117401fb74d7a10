module tb_trn_store;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int WORDS = 8;
  localparam int BYTES = 8;
  localparam int LD_LIMIT = 40;
  localparam int FILL_LIMIT = 100;
  localparam int WIN_LIMIT = 2000;

  logic   clk;
  logic   rst_n;
  int     errors;
  int     checks;
  string  test_name;
  longint cycle;

  fly_trn_cfg_if   u_cfg_if ();
  fly_trn_stat_if  u_stat_if ();
  fly_trn_win_if   u_win_if ();
  fly_trn_code_if  u_eye_if ();
  fly_trn_code_if  u_trk_if ();
  fly_trn_trial_if u_trial_if ();
  fly_trn_ld_if    u_ld_if ();
  fly_trn_codes_if u_codes_if ();

  fly_trn_store u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg     (u_cfg_if.sink),
    .eye_code(u_eye_if.store),
    .trk_code(u_trk_if.store),
    .win     (u_win_if.store),
    .trial   (u_trial_if.store),
    .ld      (u_ld_if.store),
    .codes   (u_codes_if.store),
    .stat    (u_stat_if.store)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // reference: byte images of the ram and of the active registers, from the word map
  logic [7:0] m_ram[NUM_SP][NUM_CH][NUM_RANKS][WORDS][BYTES];
  logic [7:0] m_act[NUM_CH][NUM_RANKS][WORDS][BYTES];
  int         m_asp;

  // word and byte of one code, and whether it is a 16-bit value
  function automatic void locate(field_e field, int index, output int word, output int byte_pos,
                                 output bit wide);
    int lane;
    int bit_pos;
    wide = 0;
    lane = index / 9;
    bit_pos = index % 9;
    case (field)
      F_RD_DQ: begin
        if (bit_pos < 8) begin
          word = lane;
          byte_pos = bit_pos;
        end else begin
          word = 4;
          byte_pos = lane;
        end
      end
      F_WR_DQ: begin
        if (bit_pos < 8) begin
          word = 2 + lane;
          byte_pos = bit_pos;
        end else begin
          word = 4;
          byte_pos = 2 + lane;
        end
      end
      F_WR_DQS: begin word = 4; byte_pos = 4 + index; end
      F_GATE: begin word = 4; byte_pos = 6 + index; end
      F_RD_DQS: begin word = 5; byte_pos = index; end
      F_RD_VREF: begin word = 5; byte_pos = 2 + index; end
      F_VREF_DQ: begin word = 5; byte_pos = 4; end
      F_BASE: begin word = 6; byte_pos = 4 * index; wide = 1; end
      F_K: begin word = 6; byte_pos = 4 * index + 2; wide = 1; end
      F_CA: begin word = 7; byte_pos = 0; end
      F_CS: begin word = 7; byte_pos = 1; end
      default: begin word = 7; byte_pos = 2; end
    endcase
  endfunction

  function automatic logic [7:0] act_code(int ch, int rank, field_e field, int index);
    int  word;
    int  byte_pos;
    bit  wide;
    locate(field, index, word, byte_pos, wide);
    return m_act[ch][rank][word][byte_pos];
  endfunction

  function automatic logic [15:0] act_wide(int ch, int rank, field_e field, int lane);
    int  word;
    int  byte_pos;
    bit  wide;
    locate(field, lane, word, byte_pos, wide);
    return {m_act[ch][rank][word][byte_pos+1], m_act[ch][rank][word][byte_pos]};
  endfunction

  function automatic rank_codes_t expect_active(int ch, int rank);
    rank_codes_t codes;
    codes.ca      = act_code(ch, rank, F_CA, 0);
    codes.cs      = act_code(ch, rank, F_CS, 0);
    codes.vref_ca = act_code(ch, rank, F_VREF_CA, 0);
    codes.vref_dq = act_code(ch, rank, F_VREF_DQ, 0);
    for (int l = 0; l < LANES; l++) begin
      codes.wr_dqs[l]  = act_code(ch, rank, F_WR_DQS, l);
      codes.gate[l]    = act_code(ch, rank, F_GATE, l);
      codes.rd_dqs[l]  = act_code(ch, rank, F_RD_DQS, l);
      codes.rd_vref[l] = act_code(ch, rank, F_RD_VREF, l);
      codes.base[l]    = act_wide(ch, rank, F_BASE, l);
      codes.k[l]       = act_wide(ch, rank, F_K, l);
      codes.osc_applied[l] = {m_act[ch][rank][7][4+2*l], m_act[ch][rank][7][3+2*l]};
      for (int b = 0; b < 9; b++) begin
        codes.rd_dq[l][b] = act_code(ch, rank, F_RD_DQ, 9 * l + b);
        codes.wr_dq[l][b] = act_code(ch, rank, F_WR_DQ, 9 * l + b);
      end
    end
    return codes;
  endfunction

  function automatic logic [63:0] model_word(int sp, int ch, int rank, int word);
    logic [63:0] data;
    for (int b = 0; b < BYTES; b++) begin
      data[8*b+:8] = (sp == m_asp) ? m_act[ch][rank][word][b] : m_ram[sp][ch][rank][word][b];
    end
    return data;
  endfunction

  // bytes that hold no code read as zero
  function automatic bit reserved(int word, int byte_pos);
    return (word == 5 && byte_pos >= 5) || (word == 7 && byte_pos == 7);
  endfunction

  task automatic model_word_write(int sp, int ch, int rank, int word, logic [63:0] data);
    for (int b = 0; b < BYTES; b++) begin
      if (sp == m_asp) begin
        m_act[ch][rank][word][b] = reserved(word, b) ? 8'h00 : data[8*b+:8];
      end else begin
        m_ram[sp][ch][rank][word][b] = reserved(word, b) ? 8'h00 : data[8*b+:8];
      end
    end
  endtask

  // applied sum of a lane in word 7: bytes 3 and 4 for lane 0, 5 and 6 for lane 1
  task automatic set_applied(int ch, int rank, int lane, int value);
    if (value > 32767) value = 32767;
    if (value < -32768) value = -32768;
    m_act[ch][rank][7][3+2*lane] = value[7:0];
    m_act[ch][rank][7][4+2*lane] = value[15:8];
  endtask

  function automatic int get_applied(int ch, int rank, int lane);
    return int'($signed({m_act[ch][rank][7][4+2*lane], m_act[ch][rank][7][3+2*lane]}));
  endfunction

  // one code write; returns whether a change saturated
  function automatic bit model_code(int sp, int ch, int rank, field_e field, int index, bit delta,
                                    logic [15:0] value);
    int  word;
    int  byte_pos;
    bit  wide;
    bit  clamped;
    int  change;
    int  codes[$];
    clamped = 0;
    if (delta) begin
      change = $signed(value[11:0]);
      if (field == F_WR_DQ) set_applied(ch, rank, index, get_applied(ch, rank, index) + change);
      if (field == F_RD_DQ || field == F_WR_DQ) begin
        for (int b = 0; b < 9; b++) codes.push_back(9 * index + b);
      end else begin
        codes.push_back(index);
      end
      foreach (codes[i]) begin
        int moved;
        locate(field, codes[i], word, byte_pos, wide);
        moved = int'(m_act[ch][rank][word][byte_pos]) + change;
        if (moved < 0) begin
          moved = 0;
          clamped = 1;
        end else if (moved > 255) begin
          moved = 255;
          clamped = 1;
        end
        m_act[ch][rank][word][byte_pos] = moved[7:0];
      end
      return clamped;
    end
    locate(field, index, word, byte_pos, wide);
    if (sp == m_asp && field == F_WR_DQ) set_applied(ch, rank, index / 9, 0);
    if (sp == m_asp && field == F_BASE) set_applied(ch, rank, index, 0);
    if (sp == m_asp) begin
      m_act[ch][rank][word][byte_pos] = value[7:0];
      if (wide) m_act[ch][rank][word][byte_pos+1] = value[15:8];
    end else begin
      m_ram[sp][ch][rank][word][byte_pos] = value[7:0];
      if (wide) m_ram[sp][ch][rank][word][byte_pos+1] = value[15:8];
    end
    return 0;
  endfunction

  task automatic model_fill();
    trn_cfg_t cfg;
    cfg = u_cfg_if.cfg;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        logic [7:0] image[WORDS][BYTES];
        foreach (image[w, b]) image[w][b] = 8'h00;
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < 8; b++) begin
            image[l][b]     = cfg.def_dq;
            image[2 + l][b] = cfg.def_dq;
          end
          image[4][l]     = cfg.def_dq;
          image[4][2 + l] = cfg.def_dq;
          image[4][4 + l] = cfg.def_wr_dqs;
          image[4][6 + l] = cfg.def_gate;
          image[5][l]     = cfg.def_rd_dqs;
          image[5][2 + l] = cfg.def_rd_vref;
        end
        image[5][4] = cfg.def_vref_dq;
        image[7][0] = cfg.def_ca;
        image[7][1] = cfg.def_cs;
        image[7][2] = cfg.def_vref_ca;
        m_act[c][r] = image;
        for (int s = 0; s < NUM_SP; s++) m_ram[s][c][r] = image;
      end
    end
    m_asp = 0;
  endtask

  // stimulus state
  bit        filled;
  bit        ld_running;
  bit        fill_running;
  bit        deltas_on;
  bit        active_only;
  bit        eye_on;
  bit        trk_on;
  bit        win_on;
  bit        trial_on;
  bit        eye_clamp_due;
  bit        trk_clamp_due;
  int        eye_writes;
  int        trk_writes;
  int        win_reads;
  int        win_writes;
  int        loads;
  int        clamps;

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // compare the active registers and the drive codes with the reference
  task automatic check_codes();
    rank_codes_t expected;
    rank_codes_t drive;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        expected = expect_active(c, r);
        checks++;
        if (u_codes_if.active[c][r] !== expected) begin
          fail($sformatf("active codes ch%0d rank%0d differ: got %h expected %h", c, r,
                         u_codes_if.active[c][r], expected));
        end
        drive = expected;
        if (u_trial_if.valid && u_trial_if.rank == r) begin
          case (u_trial_if.field)
            F_CA: drive.ca = u_trial_if.code;
            F_CS: drive.cs = u_trial_if.code;
            F_WR_DQS: for (int l = 0; l < LANES; l++) drive.wr_dqs[l] = u_trial_if.code;
            F_GATE: for (int l = 0; l < LANES; l++) drive.gate[l] = u_trial_if.code;
            F_RD_DQ: begin
              for (int l = 0; l < LANES; l++) begin
                drive.rd_dqs[l] = 8'h00;
                for (int b = 0; b < 9; b++) drive.rd_dq[l][b] = u_trial_if.code;
              end
            end
            F_WR_DQ: begin
              for (int l = 0; l < LANES; l++) begin
                for (int b = 0; b < 9; b++) drive.wr_dq[l][b] = u_trial_if.code;
              end
            end
            default: ;
          endcase
        end
        if (u_trial_if.vref_valid && u_trial_if.rank == r) begin
          for (int l = 0; l < LANES; l++) drive.rd_vref[l] = u_trial_if.vref;
        end
        if (u_trial_if.ca_hold && u_trial_if.rank == r) drive.ca = u_trial_if.ca_code[c];
        if (u_codes_if.drive[c][r] !== drive) begin
          fail($sformatf("drive codes ch%0d rank%0d differ", c, r));
        end
      end
    end
    if (u_codes_if.active_sp !== 2'(m_asp) || u_stat_if.active_sp !== 2'(m_asp)) begin
      fail($sformatf("active set point %0d, expected %0d", u_codes_if.active_sp, m_asp));
    end
  endtask

  // every cycle, between the edges: outputs of this cycle against the reference, then the accepted writes
  always @(negedge clk) begin
    if (rst_n) begin
      if (filled && !ld_running && !fill_running) check_codes();
      if (u_eye_if.clamped !== eye_clamp_due) fail("eye clamped pulse wrong");
      if (u_trk_if.clamped !== trk_clamp_due) fail("tracker clamped pulse wrong");
      eye_clamp_due = 0;
      trk_clamp_due = 0;
      if (u_eye_if.valid && u_eye_if.ready) begin
        eye_clamp_due = model_code(u_eye_if.sp, u_eye_if.ch, u_eye_if.rank, u_eye_if.field,
                                   u_eye_if.index, u_eye_if.delta, u_eye_if.value)
            && u_eye_if.delta;
        clamps += eye_clamp_due;
        eye_writes++;
      end
      if (u_trk_if.valid && u_trk_if.ready) begin
        if (u_eye_if.valid) fail("tracker taken while the eye finder waits");
        trk_clamp_due = model_code(u_trk_if.sp, u_trk_if.ch, u_trk_if.rank, u_trk_if.field,
                                   u_trk_if.index, u_trk_if.delta, u_trk_if.value)
            && u_trk_if.delta;
        clamps += trk_clamp_due;
        trk_writes++;
      end
    end else begin
      eye_clamp_due = 0;
      trk_clamp_due = 0;
    end
  end

  // random code writers, each holding a write until it is taken
  task automatic code_writer(bit eye, ref bit on);
    forever begin
      @(posedge clk);
      #1;
      if (eye) u_eye_if.valid = 1'b0;
      else u_trk_if.valid = 1'b0;
      if (!on || !rst_n || $urandom_range(0, 2) == 0) continue;
      begin
        logic [SP_W-1:0]      sp;
        logic [CH_W-1:0]      ch;
        logic [RANK_W-1:0]    rank;
        field_e               field;
        logic [BIT_IDX_W-1:0] index;
        logic                 delta;
        logic [VALUE_W-1:0]   value;
        field_e               fields[12] = '{F_CA, F_CS, F_WR_DQS, F_GATE, F_RD_DQS, F_RD_VREF,
                                            F_RD_DQ, F_WR_DQ, F_VREF_CA, F_VREF_DQ, F_BASE, F_K};
        field = fields[$urandom_range(0, 11)];
        // trained wr_dq and base codes belong to the active set point, which a switch may move
        if (!deltas_on && field inside {F_WR_DQ, F_BASE}) field = F_CA;
        ch    = $urandom_range(0, 1);
        rank  = $urandom_range(0, 1);
        delta = deltas_on && !(field inside {F_BASE, F_K}) && $urandom_range(0, 1);
        sp    = (delta || active_only || field inside {F_WR_DQ, F_BASE}) ? 2'(m_asp) : 2'($urandom_range(0, 2));
        value = $urandom;
        if (field inside {F_RD_DQ, F_WR_DQ}) index = delta ? $urandom_range(0, 1) : $urandom_range(0, 17);
        else index = $urandom_range(0, 1);
        // changes mostly small, some far past the code range
        if (delta) value = ($urandom_range(0, 3) == 0) ? 16'($signed(12'($urandom))) : 16'($urandom_range(0, 20) - 10);
        if (eye) begin
          {u_eye_if.sp, u_eye_if.ch, u_eye_if.rank, u_eye_if.field} = {sp, ch, rank, field};
          {u_eye_if.index, u_eye_if.delta, u_eye_if.value} = {index, delta, value};
          u_eye_if.valid = 1'b1;
          while (1) begin
            @(negedge clk);
            if (u_eye_if.ready || !rst_n) break;
          end
        end else begin
          {u_trk_if.sp, u_trk_if.ch, u_trk_if.rank, u_trk_if.field} = {sp, ch, rank, field};
          {u_trk_if.index, u_trk_if.delta, u_trk_if.value} = {index, delta, value};
          u_trk_if.valid = 1'b1;
          while (1) begin
            @(negedge clk);
            if (u_trk_if.ready || !rst_n) break;
          end
        end
      end
    end
  endtask

  // the random accesses and the directed reads share the window
  semaphore win_port = new(1);

  // one window access, checked at done
  task automatic win_access(bit write, int sp, int ch, int rank, int word, logic [63:0] data);
    logic [63:0] expected;
    int          waited;
    win_port.get(1);
    @(posedge clk);
    #1;
    u_win_if.req   = 1'b1;
    u_win_if.write = write;
    u_win_if.addr  = {2'(sp), 1'(ch), 1'(rank), 3'(word)};
    u_win_if.wdata = data;
    waited         = 0;
    while (1) begin
      @(negedge clk);
      if (u_win_if.done) break;
      if (++waited > WIN_LIMIT) begin
        fail("window access never finished");
        break;
      end
    end
    if (write) begin
      model_word_write(sp, ch, rank, word, data);
      win_writes++;
    end else begin
      expected = model_word(sp, ch, rank, word);
      checks++;
      if (u_win_if.rdata !== expected) begin
        fail($sformatf("window read sp%0d ch%0d rank%0d word%0d: got %h expected %h", sp, ch, rank,
                       word, u_win_if.rdata, expected));
      end
      win_reads++;
    end
    @(posedge clk);
    #1;
    u_win_if.req = 1'b0;
    if (!write) begin
      @(negedge clk);
      if (u_win_if.rdata !== expected) fail("window read data not held after done");
    end
    win_port.put(1);
  endtask

  task automatic win_random();
    forever begin
      @(posedge clk);
      if (!win_on || $urandom_range(0, 3) != 0) continue;
      win_access($urandom_range(0, 1), $urandom_range(0, 2), $urandom_range(0, 1),
                 $urandom_range(0, 1), $urandom_range(0, 7), {$urandom, $urandom});
    end
  endtask

  task automatic trial_random();
    forever begin
      @(posedge clk);
      #1;
      u_trial_if.valid = trial_on && $urandom_range(0, 1);
      u_trial_if.rank = $urandom_range(0, 1);
      u_trial_if.field = field_e'($urandom_range(0, 9));
      u_trial_if.code = $urandom;
      u_trial_if.vref_valid = trial_on && $urandom_range(0, 1);
      u_trial_if.ca_hold = trial_on && $urandom_range(0, 1);
      u_trial_if.ca_code = $urandom;
      u_trial_if.vref = $urandom;
    end
  endtask

  // load or write-back, timed from the request
  task automatic load(bit writeback, int sp);
    int waited;
    @(posedge clk);
    #1;
    u_ld_if.req       = 1'b1;
    u_ld_if.writeback = writeback;
    u_ld_if.sp        = sp;
    ld_running        = 1;
    waited            = 0;
    while (1) begin
      @(negedge clk);
      waited++;
      if (u_ld_if.done) break;
      if (waited > LD_LIMIT + 20) begin
        fail("load or write-back never finished");
        break;
      end
    end
    if (waited > LD_LIMIT) fail($sformatf("load or write-back took %0d cycles", waited));
    if (writeback) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) m_ram[sp][c][r] = m_act[c][r];
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) m_act[c][r] = m_ram[sp][c][r];
      end
      m_asp = sp;
    end
    loads++;
    @(posedge clk);
    #1;
    u_ld_if.req = 1'b0;
    ld_running  = 0;
  endtask

  task automatic switch_to(int sp);
    checks++;
    if (u_ld_if.partial !== 1'b0) fail("a load shown as cut off before a switch");
    load(1, m_asp);
    load(0, sp);
  endtask

  task automatic fill();
    int waited;
    @(posedge clk);
    #1;
    u_cfg_if.fill = 1'b1;
    fill_running  = 1;
    @(posedge clk);
    #1;
    u_cfg_if.fill = 1'b0;
    waited = 0;
    while (1) begin
      @(negedge clk);
      waited++;
      if (!u_stat_if.fill_busy) break;
      if (waited > FILL_LIMIT + 20) begin
        fail("fill never finished");
        break;
      end
    end
    if (waited > FILL_LIMIT) fail($sformatf("fill took %0d cycles", waited));
    model_fill();
    filled = 1;
    fill_running = 0;
  endtask

  task automatic read_all();
    for (int s = 0; s < NUM_SP; s++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int w = 0; w < WORDS; w++) win_access(0, s, c, r, w, '0);
        end
      end
    end
  endtask

  task automatic idle_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // a change still waiting would land in the set point after the switch
  task automatic wait_no_delta();
    do begin
      @(negedge clk);
    end while ((u_eye_if.valid && (u_eye_if.delta || u_eye_if.field inside {F_WR_DQ, F_BASE}))
               || (u_trk_if.valid && (u_trk_if.delta || u_trk_if.field inside {F_WR_DQ, F_BASE})));
    idle_cycles(4);
  endtask

  task automatic quiet();
    eye_on = 0;
    trk_on = 0;
    win_on = 0;
    do begin
      @(negedge clk);
    end while (u_eye_if.valid || u_trk_if.valid);
    idle_cycles(4);
  endtask

  task automatic randomize_defaults();
    trn_cfg_t cfg;
    cfg = '0;
    cfg.def_ca      = $urandom;
    cfg.def_cs      = $urandom;
    cfg.def_wr_dqs  = $urandom;
    cfg.def_gate    = $urandom;
    cfg.def_rd_dqs  = $urandom;
    cfg.def_dq      = $urandom;
    cfg.def_rd_vref = $urandom;
    cfg.def_vref_dq = $urandom;
    cfg.def_vref_ca = $urandom;
    u_cfg_if.cfg    = cfg;
  endtask

  // tests
  task automatic test_fill();
    fill();
    check_codes();
    read_all();
    randomize_defaults();
    fill();
    read_all();
  endtask

  task automatic test_random();
    fill();
    deltas_on = 1;
    trial_on  = 1;
    for (int round = 0; round < 12; round++) begin
      eye_on = 1;
      trk_on = 1;
      win_on = 1;
      idle_cycles(400);
      // loads with writers still pushing absolute writes
      deltas_on = 0;
      win_on = 0;
      wait_no_delta();
      switch_to((m_asp + 1 + $urandom_range(0, 1)) % NUM_SP);
      quiet();
      deltas_on = 1;
    end
    quiet();
    read_all();
  endtask

  // back-to-back writes to the active set point, one a cycle
  task automatic test_burst();
    int first;
    int taken;
    fill();
    first = eye_writes;
    for (int i = 0; i < 36; i++) begin
      @(posedge clk);
      #1;
      u_eye_if.valid = 1'b1;
      u_eye_if.sp    = 2'(m_asp);
      u_eye_if.ch    = i / 18;
      u_eye_if.rank  = i % 2;
      u_eye_if.field = F_RD_DQ;
      u_eye_if.index = i % 18;
      u_eye_if.delta = 1'b0;
      u_eye_if.value = i * 7;
    end
    @(posedge clk);
    #1;
    u_eye_if.valid = 1'b0;
    taken = eye_writes - first;
    if (taken != 36) fail($sformatf("%0d of 36 back-to-back writes taken", taken));
    // one write into another set point holds ready low for its read and write
    @(posedge clk);
    #1;
    u_eye_if.valid = 1'b1;
    u_eye_if.sp    = 2'((m_asp + 1) % NUM_SP);
    u_eye_if.field = F_CA;
    u_eye_if.value = 16'h5a;
    @(negedge clk);
    if (!u_eye_if.ready) fail("write to another set point not taken at once");
    @(posedge clk);
    #1;
    u_eye_if.valid = 1'b0;
    @(negedge clk);
    if (u_eye_if.ready || u_trk_if.ready) fail("ready high during a read-modify-write");
    read_all();
  endtask

  // a reset of the store alone keeps codes and set point, and the first cycle after it takes a write
  task automatic test_reset();
    fill();
    deltas_on = 1;
    trial_on  = 1;
    eye_on = 1;
    trk_on = 1;
    win_on = 1;
    idle_cycles(300);
    deltas_on = 0;
    wait_no_delta();
    quiet();
    switch_to(2);
    deltas_on = 1;
    for (int i = 0; i < 4; i++) begin
      @(posedge clk);
      #1;
      rst_n = 1'b0;
      idle_cycles($urandom_range(1, 5));
      #1;
      rst_n = 1'b1;
      u_eye_if.valid = 1'b1;
      u_eye_if.sp    = 2'(m_asp);
      u_eye_if.ch    = 1;
      u_eye_if.rank  = 1;
      u_eye_if.field = F_GATE;
      u_eye_if.index = 1;
      u_eye_if.delta = 1'b0;
      u_eye_if.value = 16'(i + 40);
      @(negedge clk);
      if (!u_eye_if.ready) fail("no write taken in the first cycle after reset");
      @(posedge clk);
      #1;
      u_eye_if.valid = 1'b0;
      idle_cycles(2);
      read_all();
      eye_on = 1;
      trk_on = 1;
      win_on = 1;
      idle_cycles(100);
      quiet();
    end
    // resets under traffic; a write into another set point could be cut in its read-modify-write, so
    // the writers keep to the active set point here
    active_only = 1;
    eye_on = 1;
    trk_on = 1;
    win_on = 1;
    for (int i = 0; i < 6; i++) begin
      idle_cycles($urandom_range(20, 80));
      #1;
      rst_n = 1'b0;
      idle_cycles($urandom_range(1, 3));
      #1;
      rst_n = 1'b1;
    end
    quiet();
    active_only = 0;
    read_all();

    // a reset cuts the load of a switch: the store shows the cut-off load, and a reload of the active
    // set point, or a load of another one, makes the registers whole again
    for (int i = 0; i < 9; i++) begin
      int target;
      int cut;
      target = (m_asp + 1 + $urandom_range(0, 1)) % NUM_SP;
      cut = $urandom_range(1, 33);
      load(1, m_asp);
      @(posedge clk);
      #1;
      u_ld_if.req       = 1'b1;
      u_ld_if.writeback = 1'b0;
      u_ld_if.sp        = target;
      ld_running        = 1;
      idle_cycles(cut);
      #1;
      rst_n = 1'b0;
      u_ld_if.req = 1'b0;
      idle_cycles($urandom_range(1, 3));
      #1;
      rst_n = 1'b1;
      @(negedge clk);
      checks++;
      if (u_ld_if.partial !== 1'b1) fail("cut-off load not shown");
      if (i % 3 == 0) begin
        load(0, m_asp);
        read_all();
      end else if (i % 3 == 1) begin
        idle_cycles($urandom_range(0, 4));
        load(0, m_asp);
        switch_to(target);
        read_all();
      end else begin
        idle_cycles($urandom_range(0, 20));
        load(0, target);
        read_all();
      end
    end

    // a reset cuts a fill, which then runs again
    @(posedge clk);
    #1;
    u_cfg_if.fill = 1'b1;
    @(posedge clk);
    #1;
    u_cfg_if.fill = 1'b0;
    fill_running = 1;
    idle_cycles(20);
    #1;
    rst_n = 1'b0;
    idle_cycles(2);
    #1;
    rst_n = 1'b1;
    if (u_stat_if.fill_busy !== 1'b0) fail("fill busy after reset");
    fill();
    read_all();
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    {eye_on, trk_on, win_on, trial_on, deltas_on, active_only, ld_running, fill_running, filled} = '0;
    u_cfg_if.fill = 1'b0;
    u_cfg_if.start = 1'b0;
    u_cfg_if.abort = 1'b0;
    u_cfg_if.recenter = 1'b0;
    u_cfg_if.osc_now = 1'b0;
    u_eye_if.valid = 1'b0;
    u_trk_if.valid = 1'b0;
    u_win_if.req = 1'b0;
    u_win_if.write = 1'b0;
    u_win_if.addr = '0;
    u_win_if.wdata = '0;
    u_ld_if.req = 1'b0;
    u_ld_if.writeback = 1'b0;
    u_ld_if.sp = '0;
    u_trial_if.valid = 1'b0;
    u_trial_if.vref_valid = 1'b0;
    u_trial_if.rank = '0;
    u_trial_if.field = F_NONE;
    u_trial_if.code = '0;
    u_trial_if.vref = '0;
    u_trial_if.ca_hold = 1'b0;
    u_trial_if.ca_code = '0;
    randomize_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trn_store_random";
    idle_cycles(3);
    #1;
    rst_n = 1'b1;
    fork
      code_writer(1, eye_on);
      code_writer(0, trk_on);
      win_random();
      trial_random();
    join_none
    case (test_name)
      "trn_store_fill": test_fill();
      "trn_store_burst": test_burst();
      "trn_store_reset": test_reset();
      default: test_random();
    endcase
    idle_cycles(4);
    $display("eye writes %0d, tracker writes %0d, window reads %0d, writes %0d, loads %0d, clamps %0d, checks %0d",
             eye_writes, trk_writes, win_reads, win_writes, loads, clamps, checks);
    if (errors == 0 && checks > 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
