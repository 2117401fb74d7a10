package fly_tb_pkg;

  import fly_pkg::*;

  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // clock period of each set point in ps
  localparam int PERIOD_PS[NUM_SP] = '{1875, 3750, 7500};

  // timing profile of the test plan, one row per set point
  typedef int profile_row_t[30];
  localparam profile_row_t PROFILE[NUM_SP] = '{
    '{10, 10, 12, 23, 33, 4, 22, 4, 16, 14, 10, 2, 8, 3, 48, 4, 4, 4, 4, 5, 150, 75, 154, 534, 16, 8, 5, 4,
      2082, 260},
    '{5, 5, 6, 12, 17, 2, 11, 2, 8, 7, 5, 2, 8, 2, 24, 2, 2, 2, 2, 3, 75, 38, 77, 267, 8, 4, 3, 3, 1041, 130},
    '{3, 3, 3, 6, 9, 1, 6, 1, 4, 4, 3, 2, 8, 1, 12, 1, 1, 1, 1, 2, 38, 19, 39, 134, 4, 2, 2, 2, 520, 65}
  };

  // class methods, so that the simulator compiles them once instead of at every call
  class fly_tb_timing;
    static function timing_t profile(int sp);
      timing_t t;
      profile_row_t v;
      v = PROFILE[sp];
      t.rcd = 8'(v[0]);
      t.rp_pb = 8'(v[1]);
      t.rp_ab = 8'(v[2]);
      t.ras = 8'(v[3]);
      t.rc = 8'(v[4]);
      t.rrd = 8'(v[5]);
      t.faw = 8'(v[6]);
      t.rtp = 8'(v[7]);
      t.wtp = 8'(v[8]);
      t.wtr = 8'(v[9]);
      t.rtw = 8'(v[10]);
      t.ccd = 8'(v[11]);
      t.ccdmw = 8'(v[12]);
      t.rtrs = 8'(v[13]);
      t.pbr2pbr = 8'(v[14]);
      t.pbr2act = 8'(v[15]);
      t.xp = 8'(v[16]);
      t.cke = 8'(v[17]);
      t.mrr = 8'(v[18]);
      t.mrw = 8'(v[19]);
      t.rfc_ab = 10'(v[20]);
      t.rfc_pb = 10'(v[21]);
      t.xsr = 10'(v[22]);
      t.zqcal = 10'(v[23]);
      t.zqlat = 8'(v[24]);
      t.rddata_en = 8'(v[25]);
      t.wrlat = 8'(v[26]);
      t.rdlat = 8'(v[27]);
      t.refi = 16'(v[28]);
      t.refi_pb = 16'(v[29]);
      t.d_rcd = 4'd1;
      t.d_ras = 4'd1;
      t.d_rp = 4'd1;
      t.d_rc = 4'd1;
      t.d_rrd = 4'd1;
      return t;
    endfunction

    // register words of one timing bank
    static function logic [TBANK_WORDS-1:0][31:0] tbank_words(timing_t t);
      logic [TBANK_WORDS-1:0][31:0] w;
      w[0] = {t.ras, t.rp_ab, t.rp_pb, t.rcd};
      w[1] = {t.rtp, t.faw, t.rrd, t.rc};
      w[2] = {t.ccd, t.rtw, t.wtr, t.wtp};
      w[3] = {t.pbr2act, t.pbr2pbr, t.rtrs, t.ccdmw};
      w[4] = {t.mrw, t.mrr, t.cke, t.xp};
      w[5] = {6'd0, t.rfc_pb, 6'd0, t.rfc_ab};
      w[6] = {6'd0, t.zqcal, 6'd0, t.xsr};
      w[7] = {t.rdlat, t.wrlat, t.rddata_en, t.zqlat};
      w[8] = {t.refi_pb, t.refi};
      w[9] = {12'd0, t.d_rrd, t.d_rc, t.d_rp, t.d_ras, t.d_rcd};
      return w;
    endfunction
  endclass

  function automatic timing_t profile(int sp);
    return fly_tb_timing::profile(sp);
  endfunction

  function automatic logic [TBANK_WORDS-1:0][31:0] tbank_words(timing_t t);
    return fly_tb_timing::tbank_words(t);
  endfunction

  // what the testbench has programmed, and the set point it expects to be active
  timing_t tim_bank[NUM_SP];
  int      active_sp;

  // phy model controls
  typedef struct {
    logic [15:0] init_cycles;
    logic        init_no_answer;
    logic        init_no_finish;
    logic [15:0] ctrlupd_cycles;
    logic        ctrlupd_no_answer;
    logic        phyupd_request;
    logic [15:0] phyupd_cycles;
    logic        phyupd_stuck;
  } phy_knobs_t;

  phy_knobs_t phy_knobs = '{16'd20, 1'b0, 1'b0, 16'd8, 1'b0, 1'b0, 16'd16, 1'b0};

  // device straps and temperature seen by the device models
  typedef struct {
    logic byte_mode;
    logic ref_per_bank;
  } dev_cfg_t;

  dev_cfg_t dev_cfg = '{1'b0, 1'b0};
  logic [NUM_RANKS-1:0][1:0][7:0] mr4_code = {NUM_RANKS * 2{8'h03}};
  logic [NUM_CH-1:0] mon_derate = '0;
  longint model_violations;

  // testbench time in controller cycles, advanced at the falling edge
  longint cycle;

  // messages printed per kind before they are only counted, so that a flood of data mismatches hides nothing else
  localparam int ERR_CHECK = 0;
  localparam int ERR_DATA = 1;
  int error_limit = 40;
  int errors;
  int errors_of_kind[2];

  class fly_tb_log;
    static function void error(string msg, int kind);
      errors++;
      errors_of_kind[kind]++;
      if (errors_of_kind[kind] <= error_limit) begin
        $error("%0d: %s", cycle, msg);
      end
    endfunction
  endclass

  function automatic void tb_error(string msg, int kind = ERR_CHECK);
    fly_tb_log::error(msg, kind);
  endfunction


  // mirror of the register fields that decide expected responses and aliasing
  typedef struct {
    logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0] map_sel;
    logic [BANK_W-1:0]                    xor_en;
    logic [BANK_W-1:0][4:0]               xor_row;
    int                                   row_bits;
    bit                                   two_ranks;
    longint                               capacity_bytes;
    int                                   qos_thr;
  } map_cfg_t;

  map_cfg_t map_cfg;

  function automatic void map_cfg_reset();
    for (int k = 0; k < COL_W; k++) map_cfg.map_sel[MAP_COL0+k] = MAP_SEL_W'(1 + k);
    for (int k = 0; k < ROW_W; k++) map_cfg.map_sel[MAP_ROW0+k] = MAP_SEL_W'(k < 16 ? 10 + k : 11 + k);
    for (int k = 0; k < BANK_W; k++) map_cfg.map_sel[MAP_BANK0+k] = MAP_SEL_W'(7 + k);
    map_cfg.map_sel[MAP_RANK] = MAP_SEL_W'(26);
    map_cfg.map_sel[MAP_CH] = MAP_SEL_W'(0);
    map_cfg.xor_en = '0;
    map_cfg.xor_row = '0;
    map_cfg.row_bits = 16;
    map_cfg.two_ranks = 0;
    map_cfg.capacity_bytes = longint'(2048) << 20;
    map_cfg.qos_thr = 12;
  endfunction

  // keep the address-map mirror in step with the registers
  class fly_tb_mirror;
    static function void write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
      int word;
      case (addr)
        REG_DEV: begin
          map_cfg.two_ranks = data[0];
          map_cfg.row_bits = int'(data[12:8]);
        end
        REG_CAPACITY: map_cfg.capacity_bytes = longint'(data[14:0]) << 20;
        REG_MAP0, REG_MAP1, REG_MAP2, REG_MAP3, REG_MAP4: begin
          word = int'((addr - REG_MAP0) >> 2);
          for (int k = 0; k < 6; k++) begin
            if (6 * word + k < MAP_FIELDS) map_cfg.map_sel[6*word+k] = data[5*k+:5];
          end
        end
        REG_BANK_XOR: begin
          for (int b = 0; b < BANK_W; b++) begin
            map_cfg.xor_row[b] = data[8*b+:5];
            map_cfg.xor_en[b] = data[8*b+7];
          end
        end
        REG_SCHED1: map_cfg.qos_thr = int'(data[19:16]);
        default: ;
      endcase
    endfunction
  endclass

  typedef struct packed {
    logic [CH_W-1:0] ch;
    dram_addr_t      addr;
  } dram_loc_t;

  // independent model of the address map
  function automatic dram_loc_t map_addr(logic [AXI_ADDR_W-1:0] axi_addr);
    logic [CHUNK_ADDR_W-1:0] chunk;
    dram_loc_t loc;
    chunk = axi_addr[AXI_ADDR_W-1:CHUNK_OFS_W];
    loc.ch = chunk[map_cfg.map_sel[MAP_CH]];
    loc.addr.rank = map_cfg.two_ranks ? chunk[map_cfg.map_sel[MAP_RANK]] : 1'b0;
    for (int k = 0; k < ROW_W; k++) begin
      loc.addr.row[k] = (k < map_cfg.row_bits) ? chunk[map_cfg.map_sel[MAP_ROW0+k]] : 1'b0;
    end
    for (int k = 0; k < COL_W; k++) loc.addr.col[k] = chunk[map_cfg.map_sel[MAP_COL0+k]];
    for (int b = 0; b < BANK_W; b++) begin
      loc.addr.bank[b] = chunk[map_cfg.map_sel[MAP_BANK0+b]];
      if (map_cfg.xor_en[b]) loc.addr.bank[b] ^= loc.addr.row[map_cfg.xor_row[b]];
    end
    return loc;
  endfunction

  // memory key: dram location of the chunk and the byte in it
  function automatic longint byte_key(logic [AXI_ADDR_W-1:0] axi_addr);
    dram_loc_t loc;
    loc = map_addr(axi_addr);
    return {loc, axi_addr[CHUNK_OFS_W-1:0]};
  endfunction

  class fly_tb_txn;
    int                    serial;
    int                    port;
    bit                    write;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    int                    size;
    logic [1:0]            burst;
    bit                    lock;
    logic [3:0]            qos;
    logic [AXI_DATA_W-1:0] data[];
    logic [AXI_STRB_W-1:0] strb[];
    int                    delay;

    // filled in by the bus-functional model and the reference model
    logic [1:0]            exp_resp;
    logic [1:0]            resp;
    int                    aw_seq;
    longint                present_cycle;
    longint                accept_cycle;
    longint                first_cycle;
    longint                done_cycle;
    bit                    done;
    int                    beats;

    // bytes a read returned, for the chunk check at its end; a wrap burst that starts inside a chunk
    // visits that chunk twice, and each visit is a read of its own
    logic [AXI_ADDR_W-1:0] seen_addr[$];
    logic [7:0]            seen_value[$];
    int                    seen_visit[$];
    int                    visit;

    // read beats as returned
    logic [AXI_DATA_W-1:0] rdata[$];

    function new();
      static int next_serial;
      serial = next_serial++;
      burst = BURST_INCR;
      size = 4;
      done_cycle = -1;
      first_cycle = -1;
    endfunction

    function automatic logic [AXI_ADDR_W-1:0] aligned_addr();
      return (addr >> size) << size;
    endfunction

    function automatic int bytes_total();
      return (len + 1) << size;
    endfunction

    // byte address of the lowest active lane of a beat
    function automatic logic [AXI_ADDR_W-1:0] beat_addr(int beat);
      logic [AXI_ADDR_W-1:0] aligned;
      logic [AXI_ADDR_W-1:0] wrap_lo;
      logic [AXI_ADDR_W-1:0] next;
      aligned = aligned_addr();
      if (burst == BURST_FIXED || beat == 0) return addr;
      next = aligned + (AXI_ADDR_W'(beat) << size);
      if (burst == BURST_WRAP) begin
        wrap_lo = (addr / bytes_total()) * bytes_total();
        if (next >= wrap_lo + bytes_total()) next -= bytes_total();
      end
      return next;
    endfunction

    // active byte lanes of a beat
    function automatic logic [AXI_STRB_W-1:0] beat_lanes(int beat);
      logic [AXI_ADDR_W-1:0] a;
      int lo;
      int hi;
      logic [AXI_STRB_W-1:0] lanes;
      a = beat_addr(beat);
      lo = int'(a % BEAT_BYTES);
      hi = int'(((a >> size) << size) % BEAT_BYTES) + (1 << size) - 1;
      if (hi >= BEAT_BYTES) hi = BEAT_BYTES - 1;
      lanes = '0;
      for (int i = lo; i <= hi; i++) lanes[i] = 1'b1;
      return lanes;
    endfunction

    function automatic bit wrap_legal();
      return (len == 1 || len == 3 || len == 7 || len == 15) && addr == aligned_addr();
    endfunction

    // last byte of the burst, counted without a 4 KB wrap
    function automatic longint last_byte();
      longint total;
      total = longint'(len + 1) << size;
      if (burst == BURST_FIXED) return longint'(aligned_addr()) + (longint'(1) << size) - 1;
      if (burst == BURST_WRAP && wrap_legal()) return longint'(addr) / total * total + total - 1;
      return longint'(aligned_addr()) + total - 1;
    endfunction

    function automatic logic [1:0] expected_resp();
      if (longint'(addr) >= map_cfg.capacity_bytes || last_byte() >= map_cfg.capacity_bytes) return RESP_DECERR;
      if (burst == BURST_FIXED || burst == 2'd3 || size > 4) return RESP_SLVERR;
      if (burst == BURST_WRAP && !wrap_legal()) return RESP_SLVERR;
      return RESP_OKAY;
    endfunction

    // beats and strobes for a write, strobes inside the active lanes only
    function automatic void fill(int strb_mode);
      data = new[len + 1];
      strb = new[len + 1];
      for (int b = 0; b <= len; b++) begin
        logic [AXI_STRB_W-1:0] lanes;
        lanes = beat_lanes(b);
        data[b] = {$urandom, $urandom, $urandom, $urandom};
        case (strb_mode)
          0: strb[b] = lanes;
          1: strb[b] = lanes & AXI_STRB_W'({$urandom, $urandom});
          default: strb[b] = ($urandom_range(3) == 0) ? lanes & AXI_STRB_W'($urandom) : lanes;
        endcase
      end
    endfunction

    static function fly_tb_txn create(int port, bit write, logic [AXI_ADDR_W-1:0] addr, int len, int size,
                                      logic [1:0] burst, int id, int qos);
      fly_tb_txn t;
      t = new();
      t.port = port;
      t.write = write;
      t.addr = addr;
      t.len = len;
      t.size = size;
      t.burst = burst;
      t.id = AXI_ID_W'(id);
      t.qos = 4'(qos);
      t.delay = 0;
      if (write) t.fill(0);
      return t;
    endfunction

    // a random legal burst inside [base, base + span), never crossing 4 KB
    static function fly_tb_txn random(int port, bit write, logic [AXI_ADDR_W-1:0] base, longint span, int max_len,
                                      bit kinds);
      fly_tb_txn t;
      int pick;
      longint bytes;
      longint page;
      longint offset;
      t = new();
      t.port = port;
      t.write = write;
      t.id = AXI_ID_W'($urandom);
      t.qos = 4'($urandom_range(0, 15));
      t.lock = ($urandom_range(15) == 0);
      t.delay = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : 0;
      t.size = ($urandom_range(3) == 0) ? $urandom_range(0, 3) : 4;
      pick = kinds ? $urandom_range(9) : 0;
      if (pick == 9) begin
        t.burst = BURST_WRAP;
        t.len = (2 << $urandom_range(0, 3)) - 1;
      end else begin
        t.burst = BURST_INCR;
        t.len = $urandom_range(0, max_len);
      end
      bytes = longint'(t.len + 1) << t.size;
      page = longint'(base) + ((longint'($urandom) * 4096) % span) / 4096 * 4096;
      if (t.burst == BURST_WRAP) begin
        offset = ((longint'($urandom) % 4096) >> t.size) << t.size;
      end else if ($urandom_range(3) == 0) begin
        offset = longint'($urandom) % (4096 - bytes + 1);
      end else begin
        offset = (((longint'($urandom) % (4096 - bytes + 1)) >> t.size) << t.size);
      end
      t.addr = AXI_ADDR_W'(page + offset);
      if (write) t.fill(2);
      return t;
    endfunction

    function automatic string describe();
      return $sformatf("%s p%0d id%0d addr %h len %0d size %0d burst %0d qos %0d #%0d", write ? "W" : "R",
                       port, id, addr, len, size, burst, qos, serial);
    endfunction
  endclass

  // requests waiting for each port's bus-functional model
  fly_tb_txn ar_req[NUM_PORTS][$];
  fly_tb_txn aw_req[NUM_PORTS][$];

  // handshake pacing in percent
  int rready_pct[NUM_PORTS] = '{100, 100, 100};
  int bready_pct[NUM_PORTS] = '{100, 100, 100};
  int wvalid_pct[NUM_PORTS] = '{100, 100, 100};

  class fly_tb_ref;
    // writes by serial, and the writes that touched each byte as {serial, value}
    fly_tb_txn writes[int];
    longint    hist[longint][$];

    // open reads per port and id, open writes per port in aw order
    fly_tb_txn rd_open[NUM_PORTS][1 << AXI_ID_W][$];
    fly_tb_txn wr_open[NUM_PORTS][$];
    int        aw_seq[NUM_PORTS];

    // last read that gave an r beat, per port
    fly_tb_txn r_last_txn[NUM_PORTS];

    int        reads_done;
    int        writes_done;
    longint    bytes_checked;
    longint    bytes_unknown;

    function new();
      reset();
    endfunction

    // reset drops every transaction and the dram contents
    function void reset();
      writes.delete();
      hist.delete();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < (1 << AXI_ID_W); i++) rd_open[p][i].delete();
        wr_open[p].delete();
        r_last_txn[p] = null;
      end
    endfunction

    function int open_reads();
      int n = 0;
      for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < (1 << AXI_ID_W); i++) n += rd_open[p][i].size();
      return n;
    endfunction

    function int open_writes();
      int n = 0;
      for (int p = 0; p < NUM_PORTS; p++) n += wr_open[p].size();
      return n;
    endfunction

    function longint oldest_open_read();
      longint oldest = cycle;
      for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < (1 << AXI_ID_W); i++)
      for (int k = 0; k < rd_open[p][i].size(); k++)
      if (rd_open[p][i][k].accept_cycle < oldest) oldest = rd_open[p][i][k].accept_cycle;
      return oldest;
    endfunction

    // write a is ordered before write b for certain
    function bit ordered_before(fly_tb_txn a, fly_tb_txn b);
      if (a.done && a.done_cycle < b.accept_cycle) return 1;
      return a.port == b.port && a.aw_seq < b.aw_seq;
    endfunction

    function void ar_accept(fly_tb_txn t);
      t.accept_cycle = cycle;
      t.exp_resp = t.expected_resp();
      t.beats = 0;
      rd_open[t.port][t.id].push_back(t);
    endfunction

    function void aw_accept(fly_tb_txn t);
      longint horizon;
      t.accept_cycle = cycle;
      t.exp_resp = t.expected_resp();
      t.aw_seq = aw_seq[t.port]++;
      wr_open[t.port].push_back(t);
      if (t.exp_resp != RESP_OKAY) return;
      writes[t.serial] = t;
      horizon = oldest_open_read();
      t.visit = 0;
      for (int b = 0; b <= t.len; b++) begin
        logic [AXI_ADDR_W-1:0] base;
        if (b > 0 && (t.beat_addr(b) >> CHUNK_OFS_W) != (t.beat_addr(b - 1) >> CHUNK_OFS_W)) t.visit++;
        base = (t.beat_addr(b) / BEAT_BYTES) * BEAT_BYTES;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if (t.strb[b][i]) begin
            longint key;
            key = byte_key(base + AXI_ADDR_W'(i));
            prune(key, horizon);
            hist[key].push_back({32'(t.serial), 24'(t.visit), t.data[b][8*i+:8]});
          end
        end
      end
    endfunction

    // drop writes that a completed later write hides from every open and future read
    function void prune(longint key, longint horizon);
      longint kept[$];
      if (!hist.exists(key)) return;
      for (int i = 0; i < hist[key].size(); i++) begin
        fly_tb_txn a;
        bit hidden;
        a = writes[int'(hist[key][i] >> 32)];
        hidden = 0;
        for (int j = 0; j < hist[key].size(); j++) begin
          fly_tb_txn b;
          b = writes[int'(hist[key][j] >> 32)];
          if (j != i && ordered_before(a, b) && b.done && b.done_cycle < horizon) hidden = 1;
        end
        if (!hidden) kept.push_back(hist[key][i]);
      end
      hist[key] = kept;
    endfunction

    // a read byte is legal if some write that is not hidden before the read gave it
    function bit byte_ok(longint key, logic [7:0] value, fly_tb_txn r, output bit known);
      bit seen_before;
      known = 0;
      if (!hist.exists(key)) return 1;
      seen_before = 0;
      for (int i = 0; i < hist[key].size(); i++) begin
        fly_tb_txn a;
        a = writes[int'(hist[key][i] >> 32)];
        if (a.done && a.done_cycle < r.accept_cycle) seen_before = 1;
      end
      if (!seen_before) return 1;
      known = 1;
      for (int i = 0; i < hist[key].size(); i++) begin
        fly_tb_txn a;
        bit hidden;
        if (hist[key][i][7:0] != value) continue;
        a = writes[int'(hist[key][i] >> 32)];
        hidden = 0;
        for (int j = 0; j < hist[key].size(); j++) begin
          fly_tb_txn b;
          b = writes[int'(hist[key][j] >> 32)];
          if (j != i && ordered_before(a, b) && b.done && b.done_cycle < r.accept_cycle) hidden = 1;
        end
        if (!hidden) return 1;
      end
      return 0;
    endfunction

    // writes that can explain a read byte
    function void explaining(longint key, logic [7:0] value, fly_tb_txn r, ref int found[$]);
      found.delete();
      if (!hist.exists(key)) return;
      for (int i = 0; i < hist[key].size(); i++) begin
        fly_tb_txn a;
        bit hidden;
        if (hist[key][i][7:0] != value) continue;
        a = writes[int'(hist[key][i] >> 32)];
        hidden = 0;
        for (int j = 0; j < hist[key].size(); j++) begin
          fly_tb_txn b;
          b = writes[int'(hist[key][j] >> 32)];
          if (j != i && ordered_before(a, b) && b.done && b.done_cycle < r.accept_cycle) hidden = 1;
        end
        if (!hidden) found.push_back(a.serial);
      end
    endfunction

    // the chunk visit of a write that gave a byte, or -1
    function int write_visit(int serial, longint key);
      if (!hist.exists(key)) return -1;
      for (int i = 0; i < hist[key].size(); i++) begin
        if (int'(hist[key][i] >> 32) == serial) return int'(hist[key][i][31:8]);
      end
      return -1;
    endfunction

    // a read sees a write on all bytes of a chunk or on none: a byte that only that write explains
    // makes every other byte of the write in the same chunk show it or something ordered after it.
    // bursts that visit a chunk twice (wrap) are compared visit by visit on both sides.
    function void check_chunks(fly_tb_txn r);
      int found[$];
      int other[$];
      for (int i = 0; i < r.seen_addr.size(); i++) begin
        longint key;
        fly_tb_txn w;
        key = byte_key(r.seen_addr[i]);
        explaining(key, r.seen_value[i], r, found);
        if (found.size() != 1) continue;
        w = writes[found[0]];
        for (int j = 0; j < r.seen_addr.size(); j++) begin
          longint other_key;
          bit ok;
          if (j == i || r.seen_visit[j] != r.seen_visit[i]) continue;
          other_key = byte_key(r.seen_addr[j]);
          if (write_visit(w.serial, other_key) != write_visit(w.serial, key)) continue;
          explaining(other_key, r.seen_value[j], r, other);
          if (other.size() == 0) continue;
          ok = 0;
          foreach (other[k]) if (other[k] == w.serial || !ordered_before(writes[other[k]], w)) ok = 1;
          if (!ok) begin
            tb_error($sformatf("%s: byte %h shows write #%0d but byte %h of the same chunk shows an older write",
                               r.describe(), r.seen_addr[i], w.serial, r.seen_addr[j]), ERR_DATA);
            return;
          end
        end
      end
    endfunction

    function string allowed_values(longint key, fly_tb_txn r);
      string s = "";
      if (!hist.exists(key)) return "any";
      for (int i = 0; i < hist[key].size(); i++) begin
        fly_tb_txn a;
        a = writes[int'(hist[key][i] >> 32)];
        s = {s, $sformatf(" %h(#%0d %0d..%0d)", hist[key][i][7:0], a.serial, a.accept_cycle,
                          a.done ? a.done_cycle : -1)};
      end
      return s;
    endfunction

    function void r_beat(int port, logic [AXI_ID_W-1:0] id, logic [AXI_DATA_W-1:0] data, logic [1:0] resp,
                         bit last);
      fly_tb_txn t;
      fly_tb_txn prev;
      if (rd_open[port][id].size() == 0) begin
        tb_error($sformatf("port %0d: R beat with id %0d and no open read", port, id));
        return;
      end
      t = rd_open[port][id][0];

      // interleaving only at chunk boundaries; error bursts read no chunks, so any beat of them is a boundary
      prev = r_last_txn[port];
      if (prev != null && prev != t && !prev.done && prev.beats > 0 && prev.exp_resp == RESP_OKAY) begin
        if ((prev.beat_addr(prev.beats - 1) >> CHUNK_OFS_W) == (prev.beat_addr(prev.beats) >> CHUNK_OFS_W)) begin
          tb_error($sformatf("port %0d: R of id %0d interleaved inside a chunk of %s", port, id, prev.describe()));
        end
      end
      r_last_txn[port] = t;

      if (t.beats == 0) t.first_cycle = cycle;
      t.rdata.push_back(data);
      if (resp != t.exp_resp) begin
        tb_error($sformatf("%s beat %0d: rresp %0d, expected %0d", t.describe(), t.beats, resp, t.exp_resp));
      end
      if (last != (t.beats == t.len)) begin
        tb_error($sformatf("%s beat %0d: rlast %0d", t.describe(), t.beats, last));
      end
      if (t.exp_resp == RESP_OKAY) check_read_data(t, t.beats, data);
      t.beats++;
      if (t.beats > t.len) begin
        t.done = 1;
        t.done_cycle = cycle;
        t.resp = resp;
        void'(rd_open[port][id].pop_front());
        reads_done++;
        check_chunks(t);
      end
    endfunction

    function void check_read_data(fly_tb_txn t, int beat, logic [AXI_DATA_W-1:0] data);
      logic [AXI_STRB_W-1:0] lanes;
      logic [AXI_ADDR_W-1:0] base;
      if (beat > 0 && (t.beat_addr(beat) >> CHUNK_OFS_W) != (t.beat_addr(beat - 1) >> CHUNK_OFS_W)) t.visit++;
      lanes = t.beat_lanes(beat);
      base = (t.beat_addr(beat) / BEAT_BYTES) * BEAT_BYTES;
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (lanes[i]) begin
          longint key;
          bit known;
          key = byte_key(base + AXI_ADDR_W'(i));
          if (!byte_ok(key, data[8*i+:8], t, known)) begin
            tb_error($sformatf("%s beat %0d byte %h: read %h, allowed%s", t.describe(), beat, base + AXI_ADDR_W'(i),
                               data[8*i+:8], allowed_values(key, t)), ERR_DATA);
          end
          if (known) begin
            bytes_checked++;
            t.seen_addr.push_back(base + AXI_ADDR_W'(i));
            t.seen_value.push_back(data[8*i+:8]);
            t.seen_visit.push_back(t.visit);
          end else begin
            bytes_unknown++;
          end
        end
      end
    endfunction

    function void b_resp(int port, logic [AXI_ID_W-1:0] id, logic [1:0] resp);
      fly_tb_txn t;
      if (wr_open[port].size() == 0) begin
        tb_error($sformatf("port %0d: B with id %0d and no open write", port, id));
        return;
      end
      t = wr_open[port].pop_front();
      if (t.id != id) begin
        tb_error($sformatf("port %0d: B with id %0d, expected AW order head %s", port, id, t.describe()));
      end
      if (resp != t.exp_resp) begin
        tb_error($sformatf("%s: bresp %0d, expected %0d", t.describe(), resp, t.exp_resp));
      end
      t.done = 1;
      t.done_cycle = cycle;
      t.resp = resp;
      writes_done++;
    endfunction

    function void report_open();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < (1 << AXI_ID_W); i++) begin
          for (int k = 0; k < rd_open[p][i].size(); k++) begin
            tb_error($sformatf("never completed: %s accepted at %0d, %0d beats", rd_open[p][i][k].describe(),
                               rd_open[p][i][k].accept_cycle, rd_open[p][i][k].beats));
          end
        end
        for (int k = 0; k < wr_open[p].size(); k++) begin
          tb_error($sformatf("never completed: %s accepted at %0d", wr_open[p][k].describe(),
                             wr_open[p][k].accept_cycle));
        end
      end
    endfunction
  endclass

  fly_tb_ref ref_model;

  // events seen on the ports, kept for the tests and the target figures
  longint ar_hs_cycle[NUM_PORTS];
  longint rvalid_first_cycle[NUM_PORTS];
  longint rddata_first_cycle[NUM_CH];
  longint act_cycle[NUM_CH];
  dram_loc_t act_loc[NUM_CH];
  longint last_traffic_cycle;
  longint refab_cycle = -1;
  longint refpb_cycle = -1;
  longint srx_cycle[NUM_CH] = '{-1, -1};
  longint first_traffic_after[NUM_CH];
  int     cmd_count[NUM_CH][16];
  int     rank1_act_count;
  longint rddata_cycles[NUM_CH];
  longint refresh_cycles[NUM_CH];
  bit     count_window;
  bit     window_open;
  longint window_cycles;
  longint window_last;
  longint refresh_last[NUM_CH];

endpackage
