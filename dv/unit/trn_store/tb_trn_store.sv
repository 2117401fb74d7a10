module tb_trn_store;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  localparam int WORDS = 8;
  localparam int BYTES = 8;
  localparam int LD_LIMIT = 64;
  localparam int WB_LIMIT = 34;
  localparam int FILL_LIMIT = 100;
  localparam int WIN_LIMIT = 2000;
  localparam int KINDS = 3;
  localparam int K_WR = 0;
  localparam int K_RD = 1;
  localparam int K_GT = 2;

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
  fly_trn_drift_if u_drift_if ();
  fly_trn_mon_if   u_mon_if ();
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
    .drift   (u_drift_if.store),
    .mon     (u_mon_if.sink),
    .codes   (u_codes_if.store),
    .stat    (u_stat_if.store)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // reference: byte images of the ram and of the active registers, offsets, dirty words
  logic [7:0] m_ram[NUM_SP][NUM_CH][NUM_RANKS][WORDS][BYTES];
  logic [7:0] m_act[NUM_CH][NUM_RANKS][WORDS][BYTES];
  int         m_off[NUM_CH][NUM_RANKS][LANES][KINDS];
  bit         m_dirty[NUM_CH][NUM_RANKS][WORDS];
  bit         m_cut;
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
      F_D0: begin word = 6; byte_pos = 2 * index; wide = 1; end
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

  // references: d0 in word 6 bytes 0 to 3, e0_rd in word 6 bytes 4 to 7, e0_gate in word 7 bytes 3 to 6
  function automatic logic [15:0] get_ref(int ch, int rank, int kind, int lane);
    int word;
    int pos;
    word = (kind == K_GT) ? 7 : 6;
    pos  = (kind == K_WR) ? 2 * lane : (kind == K_RD) ? 4 + 2 * lane : 3 + 2 * lane;
    return {m_act[ch][rank][word][pos+1], m_act[ch][rank][word][pos]};
  endfunction

  function automatic void set_ref(int ch, int rank, int kind, int lane, logic [15:0] value);
    int word;
    int pos;
    word = (kind == K_GT) ? 7 : 6;
    pos  = (kind == K_WR) ? 2 * lane : (kind == K_RD) ? 4 + 2 * lane : 3 + 2 * lane;
    m_act[ch][rank][word][pos]   = value[7:0];
    m_act[ch][rank][word][pos+1] = value[15:8];
    m_dirty[ch][rank][word]      = 1;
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
      codes.d0[l]      = get_ref(ch, rank, K_WR, l);
      codes.e0_rd[l]   = get_ref(ch, rank, K_RD, l);
      codes.e0_gate[l] = get_ref(ch, rank, K_GT, l);
      for (int b = 0; b < 9; b++) begin
        codes.rd_dq[l][b] = act_code(ch, rank, F_RD_DQ, 9 * l + b);
        codes.wr_dq[l][b] = act_code(ch, rank, F_WR_DQ, 9 * l + b);
      end
    end
    return codes;
  endfunction

  function automatic logic [7:0] clamp(int code, int offset);
    int sum;
    sum = code + offset;
    if (sum < 0) return 8'd0;
    if (sum > 255) return 8'd255;
    return sum[7:0];
  endfunction

  function automatic rank_offs_t expect_offs(int ch, int rank);
    rank_offs_t offs;
    for (int l = 0; l < LANES; l++) begin
      offs.wr_dq[l]  = 9'(m_off[ch][rank][l][K_WR]);
      offs.rd_dqs[l] = 9'(m_off[ch][rank][l][K_RD]);
      offs.gate[l]   = 9'(m_off[ch][rank][l][K_GT]);
    end
    return offs;
  endfunction

  function automatic rank_codes_t clamped_sum(rank_codes_t trained, rank_offs_t offs);
    rank_codes_t codes;
    codes = trained;
    for (int l = 0; l < LANES; l++) begin
      codes.rd_dqs[l] = clamp(trained.rd_dqs[l], int'($signed(offs.rd_dqs[l])));
      codes.gate[l]   = clamp(trained.gate[l], int'($signed(offs.gate[l])));
      for (int b = 0; b < 9; b++) codes.wr_dq[l][b] = clamp(trained.wr_dq[l][b], int'($signed(offs.wr_dq[l])));
    end
    return codes;
  endfunction

  function automatic rank_codes_t expect_sum(int ch, int rank);
    return clamped_sum(expect_active(ch, rank), expect_offs(ch, rank));
  endfunction

  // read codes keep their last value under a read burst, write dq codes under a write burst
  function automatic rank_codes_t hold_view(rank_codes_t sum, rank_codes_t last, bit read, bit write);
    rank_codes_t codes;
    codes = sum;
    if (read) begin
      codes.rd_dqs  = last.rd_dqs;
      codes.gate    = last.gate;
      codes.rd_vref = last.rd_vref;
      codes.rd_dq   = last.rd_dq;
    end
    if (write) codes.wr_dq = last.wr_dq;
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
    if (sp == m_asp) m_dirty[ch][rank][word] = 1;
  endtask

  // offset of a load: scale times drift since the reference, rounded half up, in plain integers
  function automatic int expect_offset(int scale, int value, int reference);
    longint product;
    longint whole;
    product = longint'(scale) * longint'(value - reference) + 64'sd32768;
    whole   = product / 65536;
    if (product < 0 && whole * 65536 != product) whole = whole - 1;
    if (whole > 255) return 255;
    if (whole < -256) return -256;
    return int'(whole);
  endfunction

  function automatic int signed16(logic [15:0] value);
    return int'($signed(value));
  endfunction

  task automatic model_load_offsets(int sp);
    int scale;
    scale = u_cfg_if.cfg.sp[sp].code_scale;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          logic [15:0] d0;
          d0 = get_ref(c, r, K_WR, l);
          m_off[c][r][l][K_WR] = (d0 == 0) ? 0 : expect_offset(scale, int'(u_drift_if.d[c][r][l]), int'(d0));
          m_off[c][r][l][K_RD] = expect_offset(scale, signed16(u_drift_if.e_rd[c][r][l]),
                                               signed16(get_ref(c, r, K_RD, l)));
          m_off[c][r][l][K_GT] = expect_offset(scale, signed16(u_drift_if.e_gate[c][r][l]),
                                               signed16(get_ref(c, r, K_GT, l)));
        end
      end
    end
  endtask

  // expected pulses of the cycle after a write
  bit  eye_clamp_due;
  bit  trk_clamp_due;
  bit  move_due;
  int  move_due_ch;
  int  move_due_rank;
  int  move_due_lane;
  bit  move_due_gate;
  int  move_due_value;
  int  moves;
  int  refused;
  int  clamps;

  function automatic void expect_move(int ch, int rank, int lane, bit gate, int value);
    move_due       = 1;
    move_due_ch    = ch;
    move_due_rank  = rank;
    move_due_lane  = lane;
    move_due_gate  = gate;
    move_due_value = value;
  endfunction

  // one code write; returns whether it is reported clamped
  function automatic bit model_code(int sp, int ch, int rank, field_e field, int index, bit delta,
                                    logic [15:0] value);
    int  word;
    int  byte_pos;
    bit  wide;
    int  lane;
    bit  clamped;
    clamped = 0;
    lane = index % 2;
    if (sp != m_asp) begin
      if (!delta && !(field inside {F_WR_OFF, F_RD_OFF, F_GATE_OFF, F_RD_MOVE, F_NONE})) begin
        locate(field, index, word, byte_pos, wide);
        m_ram[sp][ch][rank][word][byte_pos] = value[7:0];
        if (wide) m_ram[sp][ch][rank][word][byte_pos+1] = value[15:8];
      end
      return 0;
    end
    case (field)
      F_WR_OFF: begin
        m_off[ch][rank][lane][K_WR] = int'($signed(value[8:0]));
        for (int b = 0; b < 9; b++) begin
          int sum;
          sum = int'(act_code(ch, rank, F_WR_DQ, 9 * lane + b)) + m_off[ch][rank][lane][K_WR];
          if (sum < 0 || sum > 255) clamped = 1;
        end
      end
      F_RD_OFF, F_GATE_OFF: begin
        int kind;
        int step;
        int code;
        kind = (field == F_GATE_OFF) ? K_GT : K_RD;
        step = value[15] ? -1 : 1;
        code = int'(act_code(ch, rank, (kind == K_GT) ? F_GATE : F_RD_DQS, lane))
            + m_off[ch][rank][lane][kind];
        if ((step > 0 && (code >= 255 || m_off[ch][rank][lane][kind] == 255))
            || (step < 0 && (code <= 0 || m_off[ch][rank][lane][kind] == -256))) begin
          clamped = 1;
          refused++;
        end else begin
          m_off[ch][rank][lane][kind] += step;
          expect_move(ch, rank, lane, kind == K_GT, step);
        end
      end
      F_RD_MOVE: begin
        int position;
        int change;
        position = int'(value[7:0]) - int'(act_code(ch, rank, F_RD_DQS, lane));
        change   = position - m_off[ch][rank][lane][K_RD];
        m_off[ch][rank][lane][K_RD] = position;
        if (change != 0) expect_move(ch, rank, lane, 0, change);
      end
      F_NONE: ;
      default: begin
        locate(field, index, word, byte_pos, wide);
        m_act[ch][rank][word][byte_pos] = value[7:0];
        if (wide) m_act[ch][rank][word][byte_pos+1] = value[15:8];
        m_dirty[ch][rank][word] = 1;
        case (field)
          F_WR_DQ: begin
            set_ref(ch, rank, K_WR, index / 9, u_drift_if.d[ch][rank][index/9]);
            m_off[ch][rank][index/9][K_WR] = 0;
          end
          F_RD_DQS: begin
            set_ref(ch, rank, K_RD, lane, u_drift_if.e_rd[ch][rank][lane]);
            m_off[ch][rank][lane][K_RD] = 0;
          end
          F_GATE: begin
            set_ref(ch, rank, K_GT, lane, u_drift_if.e_gate[ch][rank][lane]);
            m_off[ch][rank][lane][K_GT] = 0;
          end
          F_D0: m_off[ch][rank][lane][K_WR] = 0;
          default: ;
        endcase
      end
    endcase
    return clamped;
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
        for (int l = 0; l < LANES; l++) begin
          for (int k = 0; k < KINDS; k++) m_off[c][r][l][k] = 0;
        end
        for (int w = 0; w < WORDS; w++) m_dirty[c][r][w] = 0;
      end
    end
    m_asp = 0;
    m_cut = 0;
  endtask

  // stimulus state
  bit        filled;
  bit        ld_running;
  bit        fill_running;
  bit        track_on;
  bit        active_only;
  bit        eye_on;
  bit        trk_on;
  bit        win_on;
  bit        trial_on;
  bit        drift_on;
  int        eye_writes;
  int        trk_writes;
  int        win_reads;
  int        win_writes;
  int        loads;
  int        wb_words;
  int        mon_level;
  int        held_cycles;

  // tracked codes of this cycle, and of the next from this cycle's registers and bursts
  rank_codes_t m_track[NUM_CH][NUM_RANKS];
  rank_codes_t m_track_next[NUM_CH][NUM_RANKS];

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // compare the codes, offsets and drive codes with the reference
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
        if (u_codes_if.offs[c][r] !== expect_offs(c, r)) begin
          fail($sformatf("offsets ch%0d rank%0d differ: got %h expected %h", c, r, u_codes_if.offs[c][r],
                         expect_offs(c, r)));
        end
        expected = m_track[c][r];
        if (u_codes_if.tracked[c][r] !== expected) begin
          fail($sformatf("tracked codes ch%0d rank%0d differ: got %h expected %h", c, r,
                         u_codes_if.tracked[c][r], expected));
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

  task automatic check_pulses();
    if (u_eye_if.clamped !== eye_clamp_due) fail("eye clamped pulse wrong");
    if (u_trk_if.clamped !== trk_clamp_due) fail($sformatf("tracker clamped pulse %b, expected %b",
                                                           u_trk_if.clamped, trk_clamp_due));
    if (u_drift_if.move_valid !== move_due) begin
      fail($sformatf("move pulse %b, expected %b", u_drift_if.move_valid, move_due));
    end else if (move_due) begin
      moves++;
      if (u_drift_if.move_ch !== 1'(move_due_ch) || u_drift_if.move_rank !== 1'(move_due_rank)
          || u_drift_if.move_lane !== 1'(move_due_lane) || u_drift_if.move_gate !== move_due_gate
          || int'($signed(u_drift_if.move)) != move_due_value) begin
        fail($sformatf("move ch%0d rank%0d lane%0d gate%0d %0d, expected ch%0d rank%0d lane%0d gate%0d %0d",
                       u_drift_if.move_ch, u_drift_if.move_rank, u_drift_if.move_lane, u_drift_if.move_gate,
                       $signed(u_drift_if.move), move_due_ch, move_due_rank, move_due_lane, move_due_gate,
                       move_due_value));
      end
    end
  endtask

  // The reference follows the registers only between loads and fills, so the sums are taken from the
  // store's own registers while one runs. Those registers are checked against the reference after it.
  function automatic void model_track();
    bit exact;
    bit read;
    bit write;
    exact = filled && !ld_running && !fill_running && !m_cut;
    for (int c = 0; c < NUM_CH; c++) begin
      read  = u_mon_if.rd_inflight[c] || u_mon_if.rd_cmd[c];
      write = u_mon_if.wr_inflight[c] || u_mon_if.wr_cmd[c];
      held_cycles += read || write;
      for (int r = 0; r < NUM_RANKS; r++) begin
        m_track_next[c][r] = hold_view(exact ? expect_sum(c, r)
                                             : clamped_sum(u_codes_if.active[c][r], u_codes_if.offs[c][r]),
                                       m_track[c][r], read, write);
      end
    end
  endfunction

  always @(posedge clk) m_track = m_track_next;

  // every cycle, between the edges: outputs of this cycle against the reference, then the accepted writes
  always @(negedge clk) begin
    model_track();
    if (rst_n) begin
      if (filled && !ld_running && !fill_running && !m_cut) check_codes();
      check_pulses();
      eye_clamp_due = 0;
      trk_clamp_due = 0;
      move_due = 0;
      if (u_eye_if.valid && u_eye_if.ready) begin
        eye_clamp_due = model_code(u_eye_if.sp, u_eye_if.ch, u_eye_if.rank, u_eye_if.field,
                                   u_eye_if.index, u_eye_if.delta, u_eye_if.value);
        eye_writes++;
      end
      if (u_trk_if.valid && u_trk_if.ready) begin
        if (u_eye_if.valid) fail("tracker taken while the eye finder waits");
        trk_clamp_due = model_code(u_trk_if.sp, u_trk_if.ch, u_trk_if.rank, u_trk_if.field,
                                   u_trk_if.index, u_trk_if.delta, u_trk_if.value);
        clamps += trk_clamp_due;
        trk_writes++;
      end
    end else begin
      eye_clamp_due = 0;
      trk_clamp_due = 0;
      move_due = 0;
      foreach (m_dirty[c, r, w]) m_dirty[c][r][w] = 1;
    end
  end

  // drift state of the tracker: moderate values around a base, sometimes far away
  task automatic random_drift(bit far);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          if (far) begin
            u_drift_if.d[c][r][l]      = $urandom;
            u_drift_if.e_rd[c][r][l]   = $urandom;
            u_drift_if.e_gate[c][r][l] = $urandom;
          end else begin
            u_drift_if.d[c][r][l]      = 16'(6000 + $urandom_range(0, 1600) - 800);
            u_drift_if.e_rd[c][r][l]   = 16'($urandom_range(0, 4000) - 2000);
            u_drift_if.e_gate[c][r][l] = 16'($urandom_range(0, 4000) - 2000);
          end
        end
      end
    end
  endtask

  task automatic drift_random();
    forever begin
      @(posedge clk);
      #1;
      if (drift_on && !ld_running && $urandom_range(0, 40) == 0) random_drift($urandom_range(0, 9) == 0);
    end
  endtask

  // random code writers, each holding a write until it is taken
  task automatic code_writer(bit eye, ref bit on);
    bit mine;
    mine = 0;
    forever begin
      @(posedge clk);
      #1;
      if (mine && eye) u_eye_if.valid = 1'b0;
      if (mine && !eye) u_trk_if.valid = 1'b0;
      mine = 0;
      if (!on || !rst_n || $urandom_range(0, 2) == 0) continue;
      mine = 1;
      begin
        logic [SP_W-1:0]      sp;
        logic [CH_W-1:0]      ch;
        logic [RANK_W-1:0]    rank;
        field_e               field;
        logic [BIT_IDX_W-1:0] index;
        logic                 delta;
        logic [VALUE_W-1:0]   value;
        field_e               codes[10] = '{F_CA, F_CS, F_WR_DQS, F_GATE, F_RD_DQS, F_RD_VREF,
                                            F_RD_DQ, F_WR_DQ, F_VREF_CA, F_VREF_DQ};
        field_e               trackers[4] = '{F_D0, F_WR_OFF, F_RD_OFF, F_GATE_OFF};
        field = codes[$urandom_range(0, 9)];
        if (track_on && eye && $urandom_range(0, 4) == 0) field = F_RD_MOVE;
        if (track_on && !eye && $urandom_range(0, 2) != 0) field = trackers[$urandom_range(0, 3)];
        ch    = $urandom_range(0, 1);
        rank  = $urandom_range(0, 1);
        delta = field inside {F_RD_OFF, F_GATE_OFF};
        sp    = (active_only || field inside {F_D0, F_WR_OFF, F_RD_OFF, F_GATE_OFF, F_RD_MOVE})
            ? 2'(m_asp) : 2'($urandom_range(0, 2));
        value = $urandom;
        if (field inside {F_RD_DQ, F_WR_DQ}) index = $urandom_range(0, 17);
        else index = $urandom_range(0, 1);
        if (field == F_WR_OFF && $urandom_range(0, 3) != 0) value = 16'($urandom_range(0, 40) - 20);
        if (delta) value = $urandom_range(0, 1) ? 16'h0001 : 16'hffff;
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

  // one directed code write, taken at once
  task automatic write_code(bit eye, field_e field, int ch, int rank, int index, int value, int sp = -1);
    @(posedge clk);
    #1;
    if (eye) begin
      u_eye_if.sp    = 2'((sp < 0) ? m_asp : sp);
      u_eye_if.ch    = 1'(ch);
      u_eye_if.rank  = 1'(rank);
      u_eye_if.field = field;
      u_eye_if.index = 5'(index);
      u_eye_if.delta = 1'b0;
      u_eye_if.value = 16'(value);
      u_eye_if.valid = 1'b1;
    end else begin
      u_trk_if.sp    = 2'((sp < 0) ? m_asp : sp);
      u_trk_if.ch    = 1'(ch);
      u_trk_if.rank  = 1'(rank);
      u_trk_if.field = field;
      u_trk_if.index = 5'(index);
      u_trk_if.delta = field inside {F_RD_OFF, F_GATE_OFF};
      u_trk_if.value = 16'(value);
      u_trk_if.valid = 1'b1;
    end
    do @(negedge clk); while (!(eye ? u_eye_if.ready : u_trk_if.ready));
    @(posedge clk);
    #1;
    u_eye_if.valid = 1'b0;
    u_trk_if.valid = 1'b0;
    do @(negedge clk); while (!u_eye_if.ready);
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

  // read and write bursts of each channel: a command, then data some cycles later
  task automatic mon_random();
    logic [31:0] rd_due[NUM_CH];
    logic [31:0] wr_due[NUM_CH];
    int          chance;
    foreach (rd_due[c]) rd_due[c] = '0;
    foreach (wr_due[c]) wr_due[c] = '0;
    forever begin
      @(posedge clk);
      #1;
      if (mon_level == 0) continue;
      chance = (mon_level == 1) ? 80 : 12;
      for (int c = 0; c < NUM_CH; c++) begin
        u_mon_if.rd_inflight[c] = rd_due[c][0];
        u_mon_if.wr_inflight[c] = wr_due[c][0];
        rd_due[c] = rd_due[c] >> 1;
        wr_due[c] = wr_due[c] >> 1;
        u_mon_if.rd_cmd[c] = ($urandom_range(0, chance) == 0);
        u_mon_if.wr_cmd[c] = !u_mon_if.rd_cmd[c] && ($urandom_range(0, chance) == 0);
        if (u_mon_if.rd_cmd[c]) rd_due[c] |= ((32'd1 << $urandom_range(2, 8)) - 1) << $urandom_range(1, 6);
        if (u_mon_if.wr_cmd[c]) wr_due[c] |= ((32'd1 << $urandom_range(2, 8)) - 1) << $urandom_range(0, 4);
      end
    end
  endtask

  task automatic mon_idle();
    u_mon_if.rd_cmd      = '0;
    u_mon_if.rd_inflight = '0;
    u_mon_if.wr_cmd      = '0;
    u_mon_if.wr_inflight = '0;
  endtask

  // ram words written during a write-back, as addresses
  bit wb_seen[NUM_CH*NUM_RANKS*WORDS];
  int wb_count;

  always @(negedge clk) begin
    if (u_dut.u_ram.en && u_dut.u_ram.we && u_dut.ram_writeback) begin
      wb_seen[u_dut.u_ram.addr[4:0]] = 1;
      wb_count++;
    end
  end

  // load or write-back, timed from the request; returns the cycles to done
  task automatic load(bit writeback, int sp, output int waited);
    int taken_at;
    @(posedge clk);
    #1;
    u_ld_if.req       = 1'b1;
    u_ld_if.writeback = writeback;
    u_ld_if.sp        = sp;
    ld_running        = 1;
    waited            = 0;
    foreach (wb_seen[i]) wb_seen[i] = 0;
    wb_count          = 0;
    taken_at = -1;
    while (1) begin
      @(negedge clk);
      waited++;
      if (u_dut.ld_go) taken_at = waited;
      if (u_ld_if.done) break;
      if (waited > LD_LIMIT + 20) begin
        fail("load or write-back never finished");
        break;
      end
    end
    if (writeback) begin
      int dirty;
      dirty = 0;
      checks++;
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          for (int w = 0; w < WORDS; w++) begin
            bit due;
            due = m_dirty[c][r][w] && !m_cut;
            dirty += due;
            if (wb_seen[8 * (2 * c + r) + w] != due) begin
              fail($sformatf("write-back of ch%0d rank%0d word%0d %s", c, r, w,
                             due ? "missing" : "of a clean word"));
            end
          end
          if (!m_cut) m_ram[sp][c][r] = m_act[c][r];
          for (int w = 0; w < WORDS; w++) m_dirty[c][r][w] = 0;
        end
      end
      if (wb_count != dirty) fail($sformatf("write-back wrote %0d words for %0d dirty", wb_count, dirty));
      // the store may finish a code or window access first
      if (waited - taken_at > dirty + 1) begin
        fail($sformatf("write-back of %0d words took %0d cycles", dirty, waited - taken_at + 1));
      end
      if (waited > WB_LIMIT) fail($sformatf("write-back took %0d cycles", waited));
      wb_words += dirty;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          m_act[c][r] = m_ram[sp][c][r];
          for (int w = 0; w < WORDS; w++) m_dirty[c][r][w] = 0;
        end
      end
      m_asp = sp;
      m_cut = 0;
      model_load_offsets(sp);
      // the bound counts the cycles after the request, as the checker does
      if (waited - 1 > LD_LIMIT) fail($sformatf("load done %0d cycles after the request", waited - 1));
    end
    loads++;
    @(posedge clk);
    #1;
    u_ld_if.req = 1'b0;
    ld_running  = 0;
  endtask

  task automatic switch_to(int sp);
    int waited;
    checks++;
    if (u_ld_if.partial !== 1'b0) fail("a load shown as cut off before a switch");
    load(1, m_asp, waited);
    load(0, sp, waited);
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

  // tracking writes belong to the active set point, which a switch moves
  task automatic wait_no_track();
    do begin
      @(negedge clk);
    end while ((u_eye_if.valid && u_eye_if.field == F_RD_MOVE)
               || (u_trk_if.valid && u_trk_if.field inside {F_D0, F_WR_OFF, F_RD_OFF, F_GATE_OFF}));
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
    cfg.sp[0].code_scale = 16'd1119;
    cfg.sp[1].code_scale = 16'd560;
    cfg.sp[2].code_scale = 16'd280;
    u_cfg_if.cfg    = cfg;
  endtask

  task automatic expect_code(string what, logic [7:0] got, int expected);
    checks++;
    if (got !== 8'(expected)) fail($sformatf("%s: %0d, expected %0d", what, got, expected));
  endtask

  task automatic expect_pulse(string what, logic got, bit expected);
    checks++;
    if (got !== expected) fail($sformatf("%s: %b, expected %b", what, got, expected));
  endtask

  // a write reaches the tracked codes a cycle after the registers
  task automatic settle();
    @(negedge clk);
  endtask

  // tests
  task automatic test_fill();
    fill();
    check_codes();
    read_all();
    // offsets and references of a trained set point go back to zero with the fill
    random_drift(0);
    track_on = 1;
    eye_on = 1;
    trk_on = 1;
    idle_cycles(300);
    quiet();
    randomize_defaults();
    fill();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        checks++;
        if (u_codes_if.offs[c][r] !== '0) fail("offset left by the fill");
      end
    end
    read_all();
  endtask

  task automatic test_random();
    fill();
    random_drift(0);
    drift_on = 1;
    track_on = 1;
    trial_on = 1;
    for (int round = 0; round < 12; round++) begin
      eye_on = 1;
      trk_on = 1;
      win_on = 1;
      idle_cycles(400);
      // loads with writers still pushing absolute writes
      track_on = 0;
      win_on = 0;
      wait_no_track();
      switch_to((m_asp + 1 + $urandom_range(0, 1)) % NUM_SP);
      quiet();
      track_on = 1;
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

  // offsets that push codes past 0 and 255 and back; a clamp loses nothing
  task automatic test_clamp();
    fill();
    random_drift(0);
    // lane 1 of ch1 rank0: wr_dq codes from 0 to 255, read and gate codes near the ends
    for (int b = 0; b < 9; b++) write_code(1, F_WR_DQ, 1, 0, 9 + b, (b == 0) ? 0 : (b == 8) ? 255 : 30 * b);
    write_code(1, F_RD_DQS, 1, 0, 1, 253);
    write_code(1, F_GATE, 1, 0, 1, 2);

    // write offsets up, down and back
    write_code(0, F_WR_OFF, 1, 0, 1, 20);
    expect_pulse("clamp at +20", u_trk_if.clamped, 1);
    settle();
    expect_code("wr_dq 255 at +20", u_codes_if.tracked[1][0].wr_dq[1][8], 255);
    expect_code("wr_dq 210 at +20", u_codes_if.tracked[1][0].wr_dq[1][7], 230);
    write_code(0, F_WR_OFF, 1, 0, 1, 255);
    expect_pulse("clamp at +255", u_trk_if.clamped, 1);
    settle();
    expect_code("wr_dq 0 at +255", u_codes_if.tracked[1][0].wr_dq[1][0], 255);
    write_code(0, F_WR_OFF, 1, 0, 1, -256);
    expect_pulse("clamp at -256", u_trk_if.clamped, 1);
    settle();
    expect_code("wr_dq 255 at -256", u_codes_if.tracked[1][0].wr_dq[1][8], 0);
    write_code(0, F_WR_OFF, 1, 0, 1, -10);
    settle();
    expect_code("wr_dq 30 at -10", u_codes_if.tracked[1][0].wr_dq[1][1], 20);
    write_code(0, F_WR_OFF, 1, 0, 1, 0);
    expect_pulse("no clamp at 0", u_trk_if.clamped, 0);
    settle();
    for (int b = 0; b < 9; b++) begin
      expect_code("wr_dq back", u_codes_if.tracked[1][0].wr_dq[1][b], (b == 0) ? 0 : (b == 8) ? 255 : 30 * b);
    end
    // an offset of one lane leaves the other lane alone
    write_code(0, F_WR_OFF, 1, 0, 0, -5);
    settle();
    expect_code("lane 1 untouched", u_codes_if.tracked[1][0].wr_dq[1][3], 90);

    // read steps up to the clamp, refused there, then back down
    write_code(0, F_RD_OFF, 1, 0, 1, 1);
    write_code(0, F_RD_OFF, 1, 0, 1, 1);
    settle();
    expect_code("rd_dqs at 255", u_codes_if.tracked[1][0].rd_dqs[1], 255);
    for (int i = 0; i < 3; i++) begin
      write_code(0, F_RD_OFF, 1, 0, 1, 1);
      expect_pulse("step up at 255 refused", u_trk_if.clamped, 1);
    end
    checks++;
    if (u_codes_if.offs[1][0].rd_dqs[1] !== 9'd2) fail("read offset moved past the clamp");
    write_code(0, F_RD_OFF, 1, 0, 1, -1);
    expect_pulse("step down applied", u_trk_if.clamped, 0);
    settle();
    expect_code("rd_dqs back to 254", u_codes_if.tracked[1][0].rd_dqs[1], 254);

    // gate steps down to 0 and refused there
    write_code(0, F_GATE_OFF, 1, 0, 1, -1);
    write_code(0, F_GATE_OFF, 1, 0, 1, -1);
    settle();
    expect_code("gate at 0", u_codes_if.tracked[1][0].gate[1], 0);
    write_code(0, F_GATE_OFF, 1, 0, 1, -1);
    expect_pulse("step down at 0 refused", u_trk_if.clamped, 1);
    write_code(0, F_GATE_OFF, 1, 0, 1, 1);
    settle();
    expect_code("gate back to 1", u_codes_if.tracked[1][0].gate[1], 1);

    // codes written through the window under a clamping offset come out clamped, and back
    write_code(0, F_WR_OFF, 1, 0, 1, 100);
    win_access(1, m_asp, 1, 0, 3, {8{8'hf0}});
    settle();
    expect_code("wr_dq 0xf0 at +100", u_codes_if.tracked[1][0].wr_dq[1][5], 255);
    write_code(0, F_WR_OFF, 1, 0, 1, 0);
    settle();
    expect_code("wr_dq 0xf0 back", u_codes_if.tracked[1][0].wr_dq[1][5], 240);

    // random steps near both ends
    for (int i = 0; i < 400; i++) begin
      int lane;
      int near_end;
      lane = $urandom_range(0, 1);
      near_end = $urandom_range(0, 1) ? $urandom_range(0, 3) : $urandom_range(252, 255);
      if (i % 100 == 0) begin
        write_code(1, F_RD_DQS, i % 2, 1, lane, near_end);
        write_code(1, F_GATE, i % 2, 1, lane, 255 - near_end);
      end
      write_code(0, $urandom_range(0, 1) ? F_RD_OFF : F_GATE_OFF, i % 2, 1, lane,
                 $urandom_range(0, 1) ? 1 : -1);
    end
    if (refused == 0) fail("no step refused");
  endtask

  // training results take the references from the drift state and clear the offsets
  task automatic test_refs();
    fill();
    random_drift(0);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          write_code(0, F_WR_OFF, c, r, l, 7 - c - 2 * r - 4 * l);
          write_code(0, F_RD_OFF, c, r, l, 1);
          write_code(0, F_GATE_OFF, c, r, l, -1);
        end
      end
    end
    for (int i = 0; i < 60; i++) begin
      int c;
      int r;
      int l;
      c = $urandom_range(0, 1);
      r = $urandom_range(0, 1);
      l = $urandom_range(0, 1);
      random_drift($urandom_range(0, 3) == 0);
      case (i % 4)
        0: write_code(1, F_WR_DQ, c, r, 9 * l + $urandom_range(0, 8), $urandom);
        1: write_code(1, F_RD_DQS, c, r, l, $urandom);
        2: write_code(1, F_GATE, c, r, l, $urandom);
        default: write_code(0, F_D0, c, r, l, $urandom);
      endcase
      checks++;
      case (i % 4)
        0: if (u_codes_if.active[c][r].d0[l] !== u_drift_if.d[c][r][l]) fail("d0 not taken from D");
        1: if (u_codes_if.active[c][r].e0_rd[l] !== u_drift_if.e_rd[c][r][l]) fail("e0_rd not taken");
        2: if (u_codes_if.active[c][r].e0_gate[l] !== u_drift_if.e_gate[c][r][l]) fail("e0_gate not taken");
        default: ;
      endcase
      if (i % 10 == 0) win_access(0, m_asp, c, r, 6 + (i % 2), '0);
    end
    // results of another set point take nothing
    write_code(1, F_WR_DQ, 0, 0, 3, 99, 2);
    write_code(1, F_GATE, 0, 1, 1, 98, 1);
    write_code(1, F_CA, 1, 1, 0, 97, 1);
    // a window write of the references leaves the offsets in use
    write_code(0, F_WR_OFF, 1, 1, 0, 12);
    win_access(1, m_asp, 1, 1, 6, {$urandom, $urandom});
    win_access(1, m_asp, 1, 1, 7, {$urandom, $urandom});
    checks++;
    if (u_codes_if.offs[1][1].wr_dq[0] !== 9'd12) fail("window write of word 6 changed an offset");
    read_all();
  endtask

  // re-centring results: the read offset becomes position less trained code, with a move
  task automatic test_move();
    fill();
    random_drift(0);
    for (int i = 0; i < 200; i++) begin
      int c;
      int r;
      int l;
      c = $urandom_range(0, 1);
      r = $urandom_range(0, 1);
      l = $urandom_range(0, 1);
      if (i % 25 == 0) write_code(1, F_RD_DQS, c, r, l, (i % 50 == 0) ? 255 : $urandom_range(0, 255));
      case ($urandom_range(0, 3))
        0: write_code(1, F_RD_MOVE, c, r, l, int'(u_codes_if.active[c][r].rd_dqs[l])
                                              + int'($signed(u_codes_if.offs[c][r].rd_dqs[l])));
        1: write_code(1, F_RD_MOVE, c, r, l, $urandom_range(0, 1) ? 0 : 255);
        2: write_code(0, F_RD_OFF, c, r, l, $urandom_range(0, 1) ? 1 : -1);
        default: write_code(1, F_RD_MOVE, c, r, l, $urandom_range(0, 255));
      endcase
    end
    if (moves < 100) fail($sformatf("only %0d moves", moves));
  endtask

  // offsets of a load against the bench's own arithmetic, and a withdrawn change
  task automatic test_load();
    int waited;
    fill();
    random_drift(0);
    for (int s = 0; s < NUM_SP; s++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          logic [63:0] refs;
          refs = {$urandom, $urandom};
          for (int l = 0; l < LANES; l++) begin
            refs[16*l+:16] = ($urandom_range(0, 4) == 0) ? 16'h0 : 16'(6000 + $urandom_range(0, 1600) - 800);
            refs[32+16*l+:16] = 16'($urandom_range(0, 4000) - 2000);
          end
          if (s != m_asp) win_access(1, s, c, r, 6, refs);
          if (s != m_asp) win_access(1, s, c, r, 7, {8'h00, 16'($urandom_range(0, 4000) - 2000),
                                                     16'($urandom_range(0, 4000) - 2000), 24'($urandom)});
        end
      end
    end
    for (int i = 0; i < 24; i++) begin
      int target;
      int old;
      target = (m_asp + 1 + $urandom_range(0, 1)) % NUM_SP;
      old = m_asp;
      if (i % 6 == 5) begin
        randomize_defaults();
        u_cfg_if.cfg.sp[target].code_scale = $urandom;
      end
      random_drift(i % 4 == 3);
      load(1, m_asp, waited);
      load(0, target, waited);
      $display("load of set point %0d: %0d cycles to done", target, waited);
      // the withdrawn change loads the old set point from the same drift state
      if (i % 3 == 0) load(0, old, waited);
    end
    read_all();
  endtask

  // only the words changed since the load are written back
  task automatic test_dirty();
    int waited;
    fill();
    random_drift(0);
    load(1, m_asp, waited);
    load(0, 1, waited);
    for (int i = 0; i < 20; i++) begin
      int c;
      int r;
      c = $urandom_range(0, 1);
      r = $urandom_range(0, 1);
      case (i % 5)
        0: ;
        1: write_code(1, F_WR_DQ, c, r, $urandom_range(0, 17), $urandom);
        2: begin
          write_code(0, F_WR_OFF, c, r, $urandom_range(0, 1), $urandom_range(0, 9));
          write_code(0, F_RD_OFF, c, r, $urandom_range(0, 1), 1);
        end
        3: win_access(1, m_asp, c, r, $urandom_range(0, 7), {$urandom, $urandom});
        default: begin
          write_code(1, F_GATE, c, r, $urandom_range(0, 1), $urandom);
          write_code(0, F_D0, c, r, $urandom_range(0, 1), $urandom);
          write_code(1, F_CA, c, r, 0, $urandom, (m_asp + 1) % NUM_SP);
        end
      endcase
      load(1, m_asp, waited);
      $display("write-back of %0d words: %0d cycles to done", wb_count, waited);
      if (i % 2 == 0) load(0, (m_asp + 1 + $urandom_range(0, 1)) % NUM_SP, waited);
    end
    // a reset of the unit makes every word dirty
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_cycles(2);
    #1;
    rst_n = 1'b1;
    load(1, m_asp, waited);
    if (wb_count != 32) fail($sformatf("write-back after a reset wrote %0d words", wb_count));
    // the fill leaves nothing dirty
    fill();
    load(1, m_asp, waited);
    if (wb_count != 0) fail("write-back after the fill wrote words");
    read_all();
  endtask

  // tracked codes of one channel against what they should show, both ranks
  task automatic expect_tracked(string what, int ch, rank_codes_t want[NUM_CH][NUM_RANKS]);
    for (int r = 0; r < NUM_RANKS; r++) begin
      checks++;
      if (u_codes_if.tracked[ch][r] !== want[ch][r]) begin
        fail($sformatf("%s, ch%0d rank%0d: got %h expected %h", what, ch, r, u_codes_if.tracked[ch][r],
                       want[ch][r]));
      end
    end
  endtask

  // the reference's sums, with the groups of one channel kept from a copy
  function automatic void held_sums(rank_codes_t kept[NUM_CH][NUM_RANKS], int ch, bit read, bit write,
                                    output rank_codes_t want[NUM_CH][NUM_RANKS]);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        want[c][r] = hold_view(expect_sum(c, r), kept[c][r], read && c == ch, write && c == ch);
      end
    end
  endfunction

  task automatic copy_tracked(output rank_codes_t kept[NUM_CH][NUM_RANKS]);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) kept[c][r] = u_codes_if.tracked[c][r];
    end
  endtask

  // bursts in flight hold the read or write codes of their channel, which move at the first free cycle
  task automatic test_hold();
    rank_codes_t kept[NUM_CH][NUM_RANKS];
    rank_codes_t want[NUM_CH][NUM_RANKS];
    fill();
    random_drift(0);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int l = 0; l < LANES; l++) begin
          write_code(0, F_WR_OFF, c, r, l, 3 + l);
          write_code(0, F_GATE_OFF, c, r, l, 1);
        end
      end
    end
    settle();

    // read data of ch0 in flight: its read codes hold, its other codes and ch1 move
    @(posedge clk);
    #1;
    u_mon_if.rd_inflight[0] = 1'b1;
    copy_tracked(kept);
    write_code(1, F_RD_DQS, 0, 0, 0, 77);
    write_code(1, F_GATE, 0, 1, 1, 66);
    write_code(1, F_RD_DQ, 0, 1, 12, 55);
    write_code(1, F_RD_VREF, 0, 0, 1, 44);
    write_code(0, F_GATE_OFF, 0, 0, 0, -1);
    write_code(1, F_WR_DQ, 0, 0, 4, 33);
    write_code(1, F_CA, 0, 1, 0, 22);
    write_code(1, F_WR_DQS, 0, 0, 1, 11);
    write_code(1, F_VREF_DQ, 0, 1, 0, 99);
    write_code(1, F_RD_DQS, 1, 0, 1, 88);
    settle();
    held_sums(kept, 0, 1, 0, want);
    expect_tracked("under a read of ch0", 0, want);
    expect_tracked("ch1 under a read of ch0", 1, want);

    // the first free cycle still shows the held codes and takes the sums
    @(posedge clk);
    #1;
    u_mon_if.rd_inflight[0] = 1'b0;
    @(negedge clk);
    expect_tracked("first free cycle after a read", 0, want);
    @(negedge clk);
    held_sums(kept, 0, 0, 0, want);
    expect_tracked("cycle after the first free one", 0, want);

    // a write taken just ahead of a read command moves only in the free cycle before its data
    copy_tracked(kept);
    @(posedge clk);
    #1;
    u_eye_if.valid = 1'b1;
    u_eye_if.sp    = 2'(m_asp);
    u_eye_if.ch    = 1'b0;
    u_eye_if.rank  = 1'b1;
    u_eye_if.field = F_RD_DQS;
    u_eye_if.index = 5'd0;
    u_eye_if.delta = 1'b0;
    u_eye_if.value = 16'd150;
    @(posedge clk);
    #1;
    u_eye_if.valid     = 1'b0;
    u_mon_if.rd_cmd[0] = 1'b1;
    @(posedge clk);
    #1;
    u_mon_if.rd_cmd[0] = 1'b0;
    @(negedge clk);
    held_sums(kept, 0, 1, 0, want);
    expect_tracked("free cycle after the command", 0, want);
    @(posedge clk);
    #1;
    u_mon_if.rd_inflight[0] = 1'b1;
    @(negedge clk);
    held_sums(kept, 0, 0, 0, want);
    expect_tracked("data after a free cycle", 0, want);
    repeat (3) @(posedge clk);
    #1;
    u_mon_if.rd_inflight[0] = 1'b0;
    @(negedge clk);
    expect_tracked("end of the data", 0, want);

    // write data of ch1 in flight: only its write dq codes hold
    @(posedge clk);
    #1;
    u_mon_if.wr_cmd[1] = 1'b1;
    copy_tracked(kept);
    @(posedge clk);
    #1;
    u_mon_if.wr_cmd[1]      = 1'b0;
    u_mon_if.wr_inflight[1] = 1'b1;
    write_code(0, F_WR_OFF, 1, 0, 0, -9);
    write_code(1, F_WR_DQ, 1, 1, 17, 200);
    write_code(1, F_WR_DQ, 0, 1, 2, 201);
    write_code(0, F_D0, 1, 1, 1, 4000);
    write_code(1, F_RD_DQS, 1, 1, 0, 5);
    write_code(1, F_RD_VREF, 1, 0, 0, 6);
    settle();
    held_sums(kept, 1, 0, 1, want);
    expect_tracked("ch0 under a write of ch1", 0, want);
    expect_tracked("under a write of ch1", 1, want);
    @(posedge clk);
    #1;
    u_mon_if.wr_inflight[1] = 1'b0;
    @(negedge clk);
    expect_tracked("first free cycle after a write", 1, want);
    @(negedge clk);
    held_sums(kept, 1, 0, 0, want);
    expect_tracked("cycle after the first free one", 1, want);

    // reads and writes of one channel overlap; each group moves when its own burst ends
    @(posedge clk);
    #1;
    u_mon_if.rd_inflight[1] = 1'b1;
    u_mon_if.wr_inflight[1] = 1'b1;
    copy_tracked(kept);
    write_code(1, F_GATE, 1, 0, 0, 123);
    write_code(1, F_WR_DQ, 1, 0, 1, 124);
    settle();
    held_sums(kept, 1, 1, 1, want);
    expect_tracked("under a read and a write of ch1", 1, want);
    @(posedge clk);
    #1;
    u_mon_if.wr_inflight[1] = 1'b0;
    repeat (2) @(negedge clk);
    held_sums(kept, 1, 1, 0, want);
    expect_tracked("write over, read on", 1, want);
    @(posedge clk);
    #1;
    u_mon_if.rd_inflight[1] = 1'b0;
    repeat (2) @(negedge clk);
    held_sums(kept, 1, 0, 0, want);
    expect_tracked("both over", 1, want);

    // busy traffic under random writers, trials and steps, against the reference every cycle
    mon_level = 2;
    track_on = 1;
    trial_on = 1;
    drift_on = 1;
    eye_on = 1;
    trk_on = 1;
    win_on = 1;
    idle_cycles(3000);
    quiet();
    mon_level = 0;
    @(posedge clk);
    #1;
    mon_idle();
    read_all();
    if (held_cycles < 1000) fail($sformatf("bursts held the codes in only %0d channel cycles", held_cycles));
  endtask

  // a reset of the store alone keeps codes and set point, and the first cycle after it takes a write
  task automatic test_reset();
    int waited;
    fill();
    random_drift(0);
    track_on = 1;
    trial_on = 1;
    drift_on = 1;
    eye_on = 1;
    trk_on = 1;
    win_on = 1;
    idle_cycles(300);
    track_on = 0;
    wait_no_track();
    quiet();
    switch_to(2);
    track_on = 1;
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
    track_on = 0;
    wait_no_track();
    quiet();
    active_only = 0;
    read_all();

    // a reset cuts the load of a switch: the store shows the cut-off load and writes nothing back
    // until a load makes the registers whole again
    for (int i = 0; i < 12; i++) begin
      int target;
      int cut;
      target = (m_asp + 1 + $urandom_range(0, 1)) % NUM_SP;
      cut = $urandom_range(1, 62);
      load(1, m_asp, waited);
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
      // the set point changes with the last word, ahead of the offsets
      if (cut > 36 && u_codes_if.active_sp !== 2'(target)) fail("active set point not moved by the words");
      if (cut < 33 && u_codes_if.active_sp !== 2'(m_asp)) fail("active set point moved before the words");
      m_asp = u_codes_if.active_sp;
      m_cut = 1;
      if (i % 4 == 0) begin
        load(1, m_asp, waited);
        load(0, m_asp, waited);
        read_all();
      end else if (i % 4 == 1) begin
        idle_cycles($urandom_range(0, 4));
        load(0, m_asp, waited);
        switch_to(target);
        read_all();
      end else if (i % 4 == 2) begin
        idle_cycles($urandom_range(0, 20));
        load(0, target, waited);
        read_all();
      end else begin
        load(0, m_asp, waited);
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
    {eye_on, trk_on, win_on, trial_on, track_on, active_only, ld_running, fill_running, filled} = '0;
    drift_on = 0;
    m_cut = 0;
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
    u_drift_if.d = '0;
    u_drift_if.e_rd = '0;
    u_drift_if.e_gate = '0;
    u_mon_if.mc_cmd_valid = '0;
    u_mon_if.mc_cmd = cmd_e'('0);
    u_mon_if.mc_cs = '0;
    u_mon_if.owner = 1'b0;
    mon_idle();
    held_cycles = 0;
    randomize_defaults();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trn_store_random";
    mon_level = (test_name inside {"trn_store_clamp", "trn_store_hold"}) ? 0 : 1;
    idle_cycles(3);
    #1;
    rst_n = 1'b1;
    fork
      code_writer(1, eye_on);
      code_writer(0, trk_on);
      win_random();
      trial_random();
      drift_random();
      mon_random();
    join_none
    case (test_name)
      "trn_store_fill": test_fill();
      "trn_store_burst": test_burst();
      "trn_store_reset": test_reset();
      "trn_store_clamp": test_clamp();
      "trn_store_refs": test_refs();
      "trn_store_move": test_move();
      "trn_store_load": test_load();
      "trn_store_dirty": test_dirty();
      "trn_store_hold": test_hold();
      default: test_random();
    endcase
    idle_cycles(4);
    $display("eye writes %0d, tracker writes %0d, window reads %0d, writes %0d, loads %0d, written back %0d",
             eye_writes, trk_writes, win_reads, win_writes, loads, wb_words);
    $display("moves %0d, refused steps %0d, write offset clamps %0d, held channel cycles %0d, checks %0d",
             moves, refused, clamps, held_cycles, checks);
    if (errors == 0 && checks > 0) $display("TEST %s PASSED", test_name);
    else $error("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

endmodule
