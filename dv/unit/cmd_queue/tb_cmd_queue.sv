module tb_cmd_queue;
  import fly_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int LANE_BE = 0;
  localparam int LANE_HP = 1;
  localparam int RDQ_BE_LIMIT = RDQ_DEPTH - RDQ_HP_RSV;
  localparam int POOL = 6;
  localparam int DRAIN_LIMIT = 4000;

  localparam int W_FILL = 0;
  localparam int W_QUEUED = 1;
  localparam int W_ISSUED = 2;

  localparam int KIND_FULL = 0;
  localparam int KIND_PARTIAL = 1;
  localparam int KIND_HALF = 2;
  localparam int KIND_NARROW = 3;
  localparam int KIND_REVERSE = 4;
  localparam int KINDS = 5;

  typedef logic [CHUNK_W-1:0] chunk_data_t;
  typedef logic [CHUNK_STRB_W-1:0] chunk_strb_t;

  typedef struct {
    int          id;
    int          port;
    dram_addr_t  addr;
    chunk_data_t data;
    chunk_strb_t strb;
    int          entry;
    int          state;
    int          seq;
    int          enter_cycle;
    bit          checked;
    bit          expect_blocked;
  } wr_rec_t;

  typedef struct {
    int          key;
    int          port;
    int          slot;
    bit          hp;
    dram_addr_t  addr;
    int          seq;
    int          enter_cycle;
    chunk_data_t expect_data;
    bit          expect_fwd;
    int          expect_src;
    bit          expect_blocked;
    bit          checked;
    int          idx;
  } rd_rec_t;

  typedef struct {
    bit        active;
    int        key;
    rd_chunk_t chunk;
  } lane_req_t;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #HALF_PERIOD clk = ~clk;

  fly_cfg_if cfg_if ();
  fly_chunk_if chunk_if[NUM_PORTS] ();
  fly_grant_if grant_if ();
  fly_wbuf_if wbuf_if ();
  fly_qs_if qs_if ();
  fly_status_if status_if ();

  fly_cmd_queue #(
    .CH(0)
  ) dut (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg_if),
    .chunk (chunk_if),
    .grant (grant_if),
    .wbuf  (wbuf_if),
    .qs    (qs_if),
    .status(status_if)
  );

  // port drive
  logic [NUM_PORTS-1:0][NUM_LANES-1:0] drv_rd_valid;
  rd_chunk_t [NUM_PORTS-1:0][NUM_LANES-1:0] drv_rd_chunk;
  logic [NUM_PORTS-1:0] drv_wr_valid;
  wr_beat_t [NUM_PORTS-1:0] drv_wr_beat;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign chunk_if[p].rd_valid = drv_rd_valid[p];
    assign chunk_if[p].rd_chunk = drv_rd_chunk[p];
    assign chunk_if[p].rd_hold  = 1'b1;
    assign chunk_if[p].wr_valid = drv_wr_valid[p];
    assign chunk_if[p].wr_beat  = drv_wr_beat[p];
  end

  // run state
  int unsigned prng;
  int cycle;
  int errors;
  int next_write_id;
  int next_seq;
  string test_name;

  // traffic knobs
  bit auto_reads;
  bit auto_writes;
  bit auto_sched;
  int read_rate;
  int write_rate;
  int issue_rate;
  int other_ch_rate;
  int hp_rate;

  // directed scheduler commands for the next cycle
  int force_rd_idx;
  int force_wr_idx;

  // pending cycles of the next write buffer holds, random when negative
  int pend_write;
  int pend_forward;

  // front end model
  lane_req_t lane[NUM_PORTS][NUM_LANES];
  wr_beat_t fe_beats[NUM_PORTS][$];
  int fe_beat_id[NUM_PORTS][$];
  bit [SLOTS-1:0] slot_used[NUM_PORTS];

  // queue model
  wr_rec_t writes[int];
  rd_rec_t reads[int];
  int wr_order[$];
  int rd_order[$];
  chunk_data_t logical[dram_addr_t];
  chunk_data_t phys[dram_addr_t];
  dram_addr_t pool[POOL];

  // write buffer model
  chunk_data_t buf_data[WRQ_DEPTH];
  chunk_strb_t buf_strb[WRQ_DEPTH];
  int buf_owner[WRQ_DEPTH];
  int buf_busy_until[WRQ_DEPTH];
  int buf_pend_start[WRQ_DEPTH][$];
  int buf_pend_end[WRQ_DEPTH][$];

  // traffic statistics
  int stat_reads;
  int stat_writes;
  int stat_forwards;
  int stat_read_waits;
  int stat_write_waits;
  int stat_same_edge;
  int stat_issue_collisions;
  int stat_reserve_waits;
  int stat_full_waits;

  // issues reach the occupancy counts one cycle late
  bit late_rd_drop;
  bit late_rd_drop_be;
  bit late_wr_drop;

  // round robin reference
  int last_hp_port;
  int last_be_port;
  int last_wr_port;

  // sampled in the cycle, applied after the edge
  logic [NUM_PORTS-1:0][NUM_LANES-1:0] smp_rd_grant;
  logic [NUM_PORTS-1:0] smp_wr_grant;
  bit smp_rd_issue;
  int smp_rd_issue_idx;
  rdq_entry_t smp_rd_issue_entry;
  bit smp_wr_issue;
  int smp_wr_issue_idx;
  bit smp_buf_valid;
  int smp_buf_idx;
  logic smp_buf_half;
  logic smp_buf_first;
  logic [AXI_DATA_W-1:0] smp_buf_data;
  logic [AXI_STRB_W-1:0] smp_buf_strb;

  // helpers
  function automatic int unsigned rnd();
    prng ^= prng << 13;
    prng ^= prng >> 17;
    prng ^= prng << 5;
    return prng;
  endfunction

  function automatic int pick(int n);
    return int'(rnd() % n);
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  function automatic logic [7:0] byte_of(int tag, int b);
    logic [31:0] h;
    h = tag * 32'h9e37_79b1 + b * 32'h85eb_ca6b + 32'h5a5a;
    h = h ^ (h >> 15);
    h = h * 32'h2c1b_3c6d;
    return h[23:16];
  endfunction

  function automatic chunk_data_t fill_data(int tag);
    chunk_data_t d;
    for (int b = 0; b < CHUNK_BYTES; b++) begin
      d[8*b+:8] = byte_of(tag, b);
    end
    return d;
  endfunction

  function automatic chunk_data_t initial_data(dram_addr_t a);
    return fill_data(-1 - int'(a[15:0]) - int'(a[27:16]) * 3);
  endfunction

  function automatic chunk_data_t merge(chunk_data_t old, chunk_data_t d, chunk_strb_t s);
    chunk_data_t r;
    r = old;
    for (int b = 0; b < CHUNK_BYTES; b++) begin
      if (s[b]) begin
        r[8*b+:8] = d[8*b+:8];
      end
    end
    return r;
  endfunction

  function automatic chunk_data_t logical_of(dram_addr_t a);
    if (!logical.exists(a)) begin
      logical[a] = initial_data(a);
    end
    return logical[a];
  endfunction

  function automatic chunk_data_t phys_of(dram_addr_t a);
    if (!phys.exists(a)) begin
      phys[a] = initial_data(a);
    end
    return phys[a];
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic dram_addr_t random_addr();
    dram_addr_t a;
    if (chance(85)) begin
      return pool[pick(POOL)];
    end
    a.rank = RANK_W'(pick(2));
    a.bank = BANK_W'(pick(NUM_BANKS));
    a.row  = ROW_W'(rnd());
    a.col  = COL_W'(rnd());
    return a;
  endfunction

  // address pool: each neighbour differs from the first in one field only
  function automatic void build_pool();
    pool[0] = '{rank: 1'b0, bank: 3'd2, row: 18'h0_1234, col: 6'h10};
    pool[1] = pool[0];
    pool[1].col = 6'h11;
    pool[2] = pool[0];
    pool[2].bank = 3'd3;
    pool[3] = pool[0];
    pool[3].rank = 1'b1;
    pool[4] = pool[0];
    pool[4].row[ROW_W-1] = 1'b1;
    pool[5] = pool[0];
    pool[5].row = 18'h0_1235;
  endfunction

  // front end generators
  function automatic int free_slot(int port);
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_used[port][s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic bit put_read(int port, int ln, dram_addr_t a, bit other_ch = 1'b0);
    rd_rec_t r;
    int slot;
    if (lane[port][ln].active) begin
      return 1'b0;
    end
    lane[port][ln].chunk      = '0;
    lane[port][ln].chunk.addr = a;
    lane[port][ln].chunk.hp   = ln == LANE_HP;
    if (other_ch) begin
      lane[port][ln].chunk.ch   = 1'b1;
      lane[port][ln].chunk.slot = SLOT_W'(pick(SLOTS));
      lane[port][ln].key        = -1;
      lane[port][ln].active     = 1'b1;
      return 1'b1;
    end
    slot = free_slot(port);
    if (slot < 0) begin
      return 1'b0;
    end
    slot_used[port][slot]     = 1'b1;
    lane[port][ln].chunk.slot = SLOT_W'(slot);
    lane[port][ln].key        = port * SLOTS + slot;
    lane[port][ln].active     = 1'b1;
    r.key                     = lane[port][ln].key;
    r.port                    = port;
    r.slot                    = slot;
    r.hp                      = ln == LANE_HP;
    r.addr                    = a;
    r.checked                 = 1'b0;
    r.idx                     = -1;
    reads[r.key]              = r;
    return 1'b1;
  endfunction

  function automatic int put_write(int port, dram_addr_t a, int kind, bit other_ch = 1'b0);
    wr_rec_t w;
    wr_beat_t bt;
    chunk_data_t d;
    chunk_strb_t s;
    int id;
    int nbeats;
    logic [1:0][AXI_STRB_W-1:0] hs;
    id = next_write_id++;
    d = fill_data(id);
    bt = '0;
    bt.ch = other_ch ? 1'b1 : 1'b0;
    bt.addr = a;
    s = '0;
    case (kind)
      KIND_FULL, KIND_REVERSE: begin
        hs = '1;
        for (int h = 0; h < 2; h++) begin
          bt.half  = (kind == KIND_REVERSE) ? 1'(1 - h) : 1'(h);
          bt.first = h == 0;
          bt.last  = h == 1;
          bt.strb  = hs[bt.half];
          bt.data  = d[AXI_DATA_W*bt.half+:AXI_DATA_W];
          fe_beats[port].push_back(bt);
        end
        s = '1;
      end
      KIND_PARTIAL: begin
        hs[0] = AXI_STRB_W'(rnd()) | 16'h0101;
        hs[1] = AXI_STRB_W'(rnd()) & 16'hfeff;
        for (int h = 0; h < 2; h++) begin
          bt.half  = 1'(h);
          bt.first = h == 0;
          bt.last  = h == 1;
          bt.strb  = hs[h];
          bt.data  = d[AXI_DATA_W*h+:AXI_DATA_W];
          fe_beats[port].push_back(bt);
        end
        s = {hs[1], hs[0]};
      end
      KIND_HALF: begin
        bt.half  = 1'(pick(2));
        bt.first = 1'b1;
        bt.last  = 1'b1;
        bt.strb  = chance(50) ? '1 : AXI_STRB_W'(rnd());
        bt.data  = d[AXI_DATA_W*bt.half+:AXI_DATA_W];
        fe_beats[port].push_back(bt);
        s[AXI_STRB_W*bt.half+:AXI_STRB_W] = bt.strb;
      end
      default: begin
        nbeats = 8;
        for (int n = 0; n < nbeats; n++) begin
          bt.half  = 1'(n / 4);
          bt.first = n == 0;
          bt.last  = n == nbeats - 1;
          bt.strb  = AXI_STRB_W'(16'hf << (4 * (n % 4)));
          bt.data  = d[AXI_DATA_W*bt.half+:AXI_DATA_W];
          fe_beats[port].push_back(bt);
          s[AXI_STRB_W*bt.half+:AXI_STRB_W] |= bt.strb;
        end
      end
    endcase
    nbeats = (kind == KIND_HALF) ? 1 : (kind == KIND_NARROW) ? 8 : 2;
    for (int n = 0; n < nbeats; n++) begin
      fe_beat_id[port].push_back(other_ch ? -1 : id);
    end
    if (!other_ch) begin
      w.id       = id;
      w.port     = port;
      w.addr     = a;
      w.data     = d;
      w.strb     = s;
      w.entry    = -1;
      w.state    = -1;
      w.checked  = 1'b0;
      writes[id] = w;
    end
    return id;
  endfunction

  // scheduler model
  function automatic int choose(logic [31:0] ready, int n, bit oldest, bit is_read);
    int count;
    int which;
    count = 0;
    for (int i = 0; i < n; i++) begin
      count += int'(ready[i]);
    end
    if (count == 0) begin
      return -1;
    end
    if (oldest) begin
      for (int i = 0; i < n; i++) begin
        bit is_oldest;
        if (!ready[i]) begin
          continue;
        end
        is_oldest = 1'b1;
        for (int j = 0; j < n; j++) begin
          if (j != i && ready[j]) begin
            if (is_read ? qs_if.rd_older[i][j] : qs_if.wr_older[i][j]) begin
              is_oldest = 1'b0;
            end
          end
        end
        if (is_oldest) begin
          return i;
        end
      end
      fail("no oldest entry among the ready ones");
    end
    which = pick(count);
    for (int i = 0; i < n; i++) begin
      if (ready[i]) begin
        if (which == 0) begin
          return i;
        end
        which--;
      end
    end
    return -1;
  endfunction

  task automatic drive();
    logic [31:0] rd_ready;
    logic [31:0] wr_ready;
    int rd_pick;
    int wr_pick;

    // new front end traffic
    if (auto_reads) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (!lane[p][l].active && chance(read_rate) && (l == LANE_BE || chance(hp_rate))) begin
            void'(put_read(p, l, random_addr(), chance(other_ch_rate)));
          end
        end
      end
    end
    if (auto_writes) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fe_beats[p].size() == 0 && chance(write_rate)) begin
          void'(put_write(p, random_addr(), pick(KINDS), chance(other_ch_rate)));
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        drv_rd_valid[p][l] = lane[p][l].active;
        drv_rd_chunk[p][l] = lane[p][l].active ? lane[p][l].chunk : rd_chunk_t'(rnd());
      end
      drv_wr_valid[p] = fe_beats[p].size() != 0;
      drv_wr_beat[p]  = drv_wr_valid[p] ? fe_beats[p][0] : wr_beat_t'({8{rnd()}});
    end

    // issue choice from the registered queue state
    rd_ready = '0;
    wr_ready = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_ready[i] = qs_if.rd_valid[i] && !qs_if.rd_entry[i].blocked;
    end
    for (int k = 0; k < WRQ_DEPTH; k++) begin
      wr_ready[k] = qs_if.wr_valid[k] && !qs_if.wr_entry[k].blocked;
    end
    rd_pick = -1;
    wr_pick = -1;
    if (auto_sched && chance(issue_rate)) begin
      bit oldest;
      oldest = chance(50);
      if (chance(50)) begin
        rd_pick = choose(rd_ready, RDQ_DEPTH, oldest, 1'b1);
        if (rd_pick < 0 || chance(10)) begin
          wr_pick = choose(wr_ready, WRQ_DEPTH, oldest, 1'b0);
        end
      end else begin
        wr_pick = choose(wr_ready, WRQ_DEPTH, oldest, 1'b0);
        if (wr_pick < 0 || chance(10)) begin
          rd_pick = choose(rd_ready, RDQ_DEPTH, oldest, 1'b1);
        end
      end
    end
    if (force_rd_idx >= 0) begin
      rd_pick = force_rd_idx;
    end
    if (force_wr_idx >= 0) begin
      wr_pick = force_wr_idx;
    end
    force_rd_idx       = -1;
    force_wr_idx       = -1;
    qs_if.rd_issue     = rd_pick >= 0;
    qs_if.rd_issue_idx = RDQ_IDX_W'(rd_pick >= 0 ? rd_pick : pick(RDQ_DEPTH));
    qs_if.wr_issue     = wr_pick >= 0;
    qs_if.wr_issue_idx = WRQ_IDX_W'(wr_pick >= 0 ? wr_pick : pick(WRQ_DEPTH));
  endtask

  // reference arbitration, compared with the grants of the cycle
  function automatic int rr_next(int last, logic [NUM_PORTS-1:0] req);
    for (int offset = 1; offset <= NUM_PORTS; offset++) begin
      int p;
      p = (last + offset) % NUM_PORTS;
      if (req[p]) begin
        return p;
      end
    end
    return -1;
  endfunction

  task automatic check_grants();
    logic [NUM_PORTS-1:0] hp_req;
    logic [NUM_PORTS-1:0] be_req;
    logic [NUM_PORTS-1:0] wr_req;
    logic [NUM_PORTS-1:0][NUM_LANES-1:0] expect_rd;
    logic [NUM_PORTS-1:0] expect_wr;
    int be_used;
    int winner;
    bit room;

    be_used = int'(late_rd_drop_be);
    foreach (rd_order[n]) begin
      be_used += int'(!reads[rd_order[n]].hp);
    end
    room = rd_order.size() + int'(late_rd_drop) < RDQ_DEPTH;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hp_req[p] = lane[p][LANE_HP].active && lane[p][LANE_HP].key >= 0 && room;
      be_req[p] = lane[p][LANE_BE].active && lane[p][LANE_BE].key >= 0 && room
                  && be_used < RDQ_BE_LIMIT;
      wr_req[p] = fe_beats[p].size() != 0 && fe_beats[p][0].ch == 1'b0
                  && (!fe_beats[p][0].first || status_if.wrq_count < WRQ_DEPTH);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lane[p][LANE_BE].active && lane[p][LANE_BE].key >= 0 && !be_req[p]) begin
        stat_reserve_waits++;
      end
      if (fe_beats[p].size() != 0 && fe_beats[p][0].ch == 1'b0 && !wr_req[p]) begin
        stat_full_waits++;
      end
    end
    expect_rd = '0;
    expect_wr = '0;
    winner = rr_next(last_hp_port, hp_req);
    if (winner >= 0) begin
      expect_rd[winner][LANE_HP] = 1'b1;
      last_hp_port = winner;
    end else begin
      winner = rr_next(last_be_port, be_req);
      if (winner >= 0) begin
        expect_rd[winner][LANE_BE] = 1'b1;
        last_be_port = winner;
      end
    end
    winner = rr_next(last_wr_port, wr_req);
    if (winner >= 0) begin
      expect_wr[winner] = 1'b1;
      last_wr_port = winner;
    end
    if (grant_if.rd_grant !== expect_rd) begin
      fail($sformatf("read grant %b, expected %b", grant_if.rd_grant, expect_rd));
    end
    if (grant_if.wr_grant !== expect_wr) begin
      fail($sformatf("write grant %b, expected %b", grant_if.wr_grant, expect_wr));
    end
  endtask

  task automatic sample ();
    if (rst_n) begin
      check_grants();
    end else if (grant_if.rd_grant != '0 || grant_if.wr_grant != '0) begin
      fail("grant during reset");
    end
    smp_rd_grant       = grant_if.rd_grant;
    smp_wr_grant       = grant_if.wr_grant;
    smp_rd_issue       = qs_if.rd_issue;
    smp_rd_issue_idx   = int'(qs_if.rd_issue_idx);
    smp_rd_issue_entry = qs_if.rd_entry[qs_if.rd_issue_idx];
    smp_wr_issue       = qs_if.wr_issue;
    smp_wr_issue_idx   = int'(qs_if.wr_issue_idx);
    smp_buf_valid      = wbuf_if.wr_valid;
    smp_buf_idx        = int'(wbuf_if.wr_idx);
    smp_buf_half       = wbuf_if.wr_half;
    smp_buf_first      = wbuf_if.wr_first;
    smp_buf_data       = wbuf_if.wr_data;
    smp_buf_strb       = wbuf_if.wr_strb;
  endtask

  // model update after the clock edge
  function automatic bit fwd_user_of(int id);
    foreach (rd_order[n]) begin
      if (reads[rd_order[n]].expect_fwd && reads[rd_order[n]].expect_src == id) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic apply_beat(output int entered_id);
    int port;
    int id;
    wr_beat_t bt;
    entered_id = -1;
    port = -1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (smp_wr_grant[p]) begin
        port = p;
      end
    end
    if (port < 0) begin
      if (smp_buf_valid) begin
        fail("write buffer beat without a grant");
      end
      return;
    end
    bt = fe_beats[port].pop_front();
    id = fe_beat_id[port].pop_front();
    if (!smp_buf_valid || smp_buf_half !== bt.half || smp_buf_first !== bt.first
        || smp_buf_data !== bt.data || smp_buf_strb !== bt.strb) begin
      fail($sformatf("beat of write %0d reached the write buffer altered", id));
    end
    if (bt.first) begin
      int e;
      e = smp_buf_idx;
      if (buf_owner[e] >= 0) begin
        int prev;
        prev = buf_owner[e];
        if (writes[prev].state != W_ISSUED) begin
          fail($sformatf("entry %0d reused while write %0d is unissued", e, prev));
        end
        if (cycle <= buf_busy_until[e] + 1) begin
          fail($sformatf("entry %0d reused while its data is still pending", e));
        end
        if (fwd_user_of(prev)) begin
          fail($sformatf("entry %0d reused while a read forwards from write %0d", e, prev));
        end
      end
      buf_owner[e] = id;
      buf_strb[e] = '0;
      writes[id].entry = e;
      writes[id].state = W_FILL;
    end else if (smp_buf_idx != writes[id].entry) begin
      fail($sformatf(
           "beat of write %0d went to entry %0d, not %0d", id, smp_buf_idx, writes[id].entry));
    end
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (bt.strb[b]) begin
        buf_data[smp_buf_idx][8*(AXI_STRB_W*bt.half+b)+:8] = bt.data[8*b+:8];
        buf_strb[smp_buf_idx][AXI_STRB_W*bt.half+b] = 1'b1;
      end
    end
    if (bt.last) begin
      entered_id = id;
    end
  endtask

  // The command reaches the write buffer a cycle after the issue, so its entry is pending
  // from the second cycle after the issue on.
  function automatic void hold_buffer(int e, int delay);
    buf_pend_start[e].push_back(cycle + 1);
    buf_pend_end[e].push_back(cycle + 1 + delay);
    if (buf_busy_until[e] < cycle + 1 + delay) begin
      buf_busy_until[e] = cycle + 1 + delay;
    end
  endfunction

  function automatic int pend_cycles(int fixed);
    return (fixed >= 0) ? fixed : 2 + pick(8);
  endfunction

  task automatic apply_issues();
    int delay;
    late_rd_drop    = 1'b0;
    late_rd_drop_be = 1'b0;
    late_wr_drop    = 1'b0;
    if (smp_rd_issue) begin
      int key;
      int pos;
      rd_rec_t r;
      chunk_data_t seen;
      key = int'(smp_rd_issue_entry.port) * SLOTS + int'(smp_rd_issue_entry.slot);
      pos = -1;
      foreach (rd_order[n]) begin
        if (rd_order[n] == key) begin
          pos = n;
        end
      end
      if (pos < 0) begin
        fail($sformatf("read issue of entry %0d matches no queued read", smp_rd_issue_idx));
      end else begin
        r = reads[key];
        if (smp_rd_issue_entry.fwd !== r.expect_fwd) begin
          fail($sformatf("read %0d issued with forward %b", key, smp_rd_issue_entry.fwd));
        end
        if (smp_rd_issue_entry.fwd) begin
          int e;
          e = int'(smp_rd_issue_entry.fwd_idx);
          if (buf_strb[e] !== '1) begin
            fail($sformatf("read %0d forwarded from entry %0d with strobes %h", key, e, buf_strb[e]
                 ));
          end
          seen  = buf_data[e];
          delay = pend_cycles(pend_forward);
          hold_buffer(e, delay);
        end else begin
          seen = phys_of(r.addr);
          foreach (wr_order[n]) begin
            if (writes[wr_order[n]].addr == r.addr && writes[wr_order[n]].seq < r.seq) begin
              fail($sformatf("read %0d issued before older write %0d", key, wr_order[n]));
            end
          end
        end
        if (seen !== r.expect_data) begin
          fail($sformatf("read %0d of %h returned %h, expected %h", key, r.addr, seen, r.expect_data
               ));
        end
        rd_order.delete(pos);
        late_rd_drop    = 1'b1;
        late_rd_drop_be = !r.hp;
        slot_used[r.port][r.slot] = 1'b0;
        reads.delete(key);
      end
    end
    if (smp_wr_issue) begin
      int id;
      int pos;
      int e;
      e   = smp_wr_issue_idx;
      id  = buf_owner[e];
      pos = -1;
      foreach (wr_order[n]) begin
        if (wr_order[n] == id) begin
          pos = n;
        end
      end
      if (id < 0 || pos < 0) begin
        fail($sformatf("write issue of entry %0d matches no queued write", e));
      end else begin
        foreach (wr_order[n]) begin
          if (n < pos && writes[wr_order[n]].addr == writes[id].addr) begin
            fail($sformatf("write %0d issued before older write %0d", id, wr_order[n]));
          end
        end
        foreach (rd_order[n]) begin
          rd_rec_t r;
          r = reads[rd_order[n]];
          if (r.addr == writes[id].addr && !r.expect_fwd && r.seq < writes[id].seq) begin
            fail($sformatf("write %0d issued before older read %0d", id, r.key));
          end
        end
        if (qs_if.wr_entry[e].full !== (buf_strb[e] == '1)) begin
          fail($sformatf("write %0d full flag disagrees with its strobes", id));
        end
        phys[writes[id].addr] = merge(phys_of(writes[id].addr), buf_data[e], buf_strb[e]);
        writes[id].state = W_ISSUED;
        wr_order.delete(pos);
        late_wr_drop = 1'b1;
        delay = pend_cycles(pend_write);
        hold_buffer(e, delay);
      end
    end
  endtask

  task automatic apply_enter_write(int id);
    wr_rec_t w;
    bit blocked;
    if (id < 0) begin
      return;
    end
    w = writes[id];
    blocked = 1'b0;
    foreach (wr_order[n]) begin
      if (writes[wr_order[n]].addr == w.addr) begin
        blocked = 1'b1;
      end
    end
    foreach (rd_order[n]) begin
      if (reads[rd_order[n]].addr == w.addr && !reads[rd_order[n]].expect_fwd) begin
        blocked = 1'b1;
      end
    end
    stat_writes++;
    stat_write_waits += int'(blocked);
    writes[id].state          = W_QUEUED;
    writes[id].seq            = next_seq++;
    writes[id].enter_cycle    = cycle;
    writes[id].expect_blocked = blocked;
    wr_order.push_back(id);
    logical[w.addr] = merge(logical_of(w.addr), w.data, w.strb);
  endtask

  task automatic apply_enter_read();
    int key;
    int src;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (smp_rd_grant[p][l]) begin
          if (!lane[p][l].active || lane[p][l].key < 0) begin
            fail($sformatf("grant to port %0d lane %0d without a request", p, l));
            continue;
          end
          key = lane[p][l].key;
          lane[p][l].active = 1'b0;
          src = -1;
          foreach (wr_order[n]) begin
            if (writes[wr_order[n]].addr == reads[key].addr) begin
              src = wr_order[n];
            end
          end
          stat_reads++;
          if (src >= 0 && writes[src].enter_cycle == cycle) begin
            stat_same_edge++;
          end
          if (smp_wr_issue && buf_owner[smp_wr_issue_idx] >= 0
              && writes[buf_owner[smp_wr_issue_idx]].addr == reads[key].addr) begin
            stat_issue_collisions++;
          end
          reads[key].seq            = next_seq++;
          reads[key].enter_cycle    = cycle;
          reads[key].expect_data    = logical_of(reads[key].addr);
          reads[key].expect_src     = src;
          reads[key].expect_fwd     = src >= 0 && writes[src].strb == '1;
          reads[key].expect_blocked = src >= 0 && writes[src].strb != '1;
          stat_forwards += int'(reads[key].expect_fwd);
          stat_read_waits += int'(reads[key].expect_blocked);
          rd_order.push_back(key);
        end
      end
    end
  endtask

  task automatic other_channel();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane[p][l].active && lane[p][l].key < 0 && chance(50)) begin
          lane[p][l].active = 1'b0;
        end
      end
      if (fe_beats[p].size() != 0 && fe_beats[p][0].ch == 1'b1 && chance(50)) begin
        void'(fe_beats[p].pop_front());
        void'(fe_beat_id[p].pop_front());
      end
    end
  endtask

  function automatic int age_limit();
    return (cfg_if.cfg.age_cap == 0) ? 1 : int'(cfg_if.cfg.age_cap);
  endfunction

  task automatic check_state();
    int be_used;

    // entries that entered at this edge
    foreach (rd_order[n]) begin
      rd_rec_t r;
      r = reads[rd_order[n]];
      if (!r.checked) begin
        int found;
        found = -1;
        for (int i = 0; i < RDQ_DEPTH; i++) begin
          if (qs_if.rd_valid[i] && int'(qs_if.rd_entry[i].port) == r.port
              && int'(qs_if.rd_entry[i].slot) == r.slot) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("read %0d did not enter the queue", r.key));
        end else begin
          rdq_entry_t e;
          e                    = qs_if.rd_entry[found];
          reads[r.key].idx     = found;
          reads[r.key].checked = 1'b1;
          if (e.addr !== r.addr || e.hp !== r.hp) begin
            fail($sformatf("read %0d entered with address %h class %b", r.key, e.addr, e.hp));
          end
          if (e.fwd !== r.expect_fwd || e.blocked !== r.expect_blocked) begin
            fail($sformatf(
                 "read %0d entered with forward %b blocked %b, expected %b %b",
                 r.key,
                 e.fwd,
                 e.blocked,
                 r.expect_fwd,
                 r.expect_blocked
                 ));
          end
          if (r.expect_fwd && int'(e.fwd_idx) != writes[r.expect_src].entry) begin
            fail($sformatf(
                 "read %0d forwards from entry %0d, expected %0d",
                 r.key,
                 e.fwd_idx,
                 writes[r.expect_src].entry
                 ));
          end
        end
      end
    end
    foreach (wr_order[n]) begin
      wr_rec_t w;
      w = writes[wr_order[n]];
      if (!w.checked) begin
        writes[w.id].checked = 1'b1;
        if (!qs_if.wr_valid[w.entry] || qs_if.wr_entry[w.entry].addr !== w.addr) begin
          fail($sformatf("write %0d did not enter the queue at entry %0d", w.id, w.entry));
        end else if (qs_if.wr_entry[w.entry].blocked !== w.expect_blocked) begin
          fail($sformatf(
               "write %0d entered with blocked %b, expected %b",
               w.id,
               qs_if.wr_entry[w.entry].blocked,
               w.expect_blocked
               ));
        end else if (qs_if.wr_entry[w.entry].full !== (w.strb == '1)) begin
          fail($sformatf("write %0d entered with full %b", w.id, qs_if.wr_entry[w.entry].full));
        end
      end
    end

    // occupancy and ages
    be_used = 0;
    foreach (rd_order[n]) begin
      rd_rec_t r;
      r = reads[rd_order[n]];
      be_used += int'(!r.hp);
      if (r.idx >= 0 && qs_if.rd_entry[r.idx].old !== ((cycle - r.enter_cycle) >= age_limit()))
          begin
        fail($sformatf(
             "read %0d old flag %b after %0d cycles",
             r.key,
             qs_if.rd_entry[r.idx].old,
             cycle - r.enter_cycle
             ));
      end
    end
    foreach (wr_order[n]) begin
      wr_rec_t w;
      w = writes[wr_order[n]];
      if (qs_if.wr_entry[w.entry].old !== ((cycle - w.enter_cycle) >= age_limit())) begin
        fail($sformatf(
             "write %0d old flag %b after %0d cycles",
             w.id,
             qs_if.wr_entry[w.entry].old,
             cycle - w.enter_cycle
             ));
      end
    end
    if (int'(status_if.rdq_count) != rd_order.size() + int'(late_rd_drop)) begin
      fail($sformatf("read count %0d, model %0d", status_if.rdq_count, rd_order.size()));
    end
    if (int'(qs_if.wr_count) != wr_order.size() + int'(late_wr_drop)) begin
      fail($sformatf("write count %0d, model %0d", qs_if.wr_count, wr_order.size()));
    end
    if (be_used > RDQ_BE_LIMIT) begin
      fail($sformatf("%0d best-effort reads queued", be_used));
    end
  endtask

  task automatic update_buffer_outputs();
    for (int e = 0; e < WRQ_DEPTH; e++) begin
      wbuf_if.pending[e] = 1'b0;
      for (int n = buf_pend_start[e].size() - 1; n >= 0; n--) begin
        if (cycle >= buf_pend_end[e][n]) begin
          buf_pend_start[e].delete(n);
          buf_pend_end[e].delete(n);
        end else if (cycle >= buf_pend_start[e][n]) begin
          wbuf_if.pending[e] = 1'b1;
        end
      end
      wbuf_if.strb_full[e] = buf_strb[e] == '1;
    end
  endtask

  // one controller cycle: drive, sample before the edge, update the model after it
  task automatic step();
    int entered_id;
    drive();
    #(HALF_PERIOD - 2);
    sample ();
    @(negedge clk);
    cycle++;
    if (!rst_n) begin
      #1;
      return;
    end
    apply_beat(entered_id);
    apply_issues();
    apply_enter_write(entered_id);
    apply_enter_read();
    other_channel();
    update_buffer_outputs();
    #1;
    check_state();
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      step();
    end
  endtask

  function automatic bit model_empty();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fe_beats[p].size() != 0 || lane[p][LANE_BE].active || lane[p][LANE_HP].active) begin
        return 1'b0;
      end
    end
    return rd_order.size() == 0 && wr_order.size() == 0 && status_if.wrq_count == 0;
  endfunction

  task automatic drain();
    int waited;
    auto_reads = 1'b0;
    auto_writes = 1'b0;
    auto_sched = 1'b1;
    issue_rate = 100;
    waited = 0;
    while (!model_empty() && waited < DRAIN_LIMIT) begin
      step();
      waited++;
    end
    if (!model_empty()) begin
      fail($sformatf(
           "queue did not drain: %0d reads, %0d writes, %0d write entries busy",
           rd_order.size(),
           wr_order.size(),
           status_if.wrq_count
           ));
    end
  endtask

  function automatic void clear_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane[p][l].active = 1'b0;
      end
      fe_beats[p].delete();
      fe_beat_id[p].delete();
      slot_used[p] = '0;
    end
    for (int e = 0; e < WRQ_DEPTH; e++) begin
      buf_owner[e]      = -1;
      buf_busy_until[e] = 0;
      buf_pend_start[e].delete();
      buf_pend_end[e].delete();
      buf_strb[e] = '0;
      buf_data[e] = '0;
    end
    writes.delete();
    reads.delete();
    wr_order.delete();
    rd_order.delete();
    logical.delete();
    foreach (phys[a]) begin
      logical[a] = phys[a];
    end
    late_rd_drop    = 1'b0;
    late_rd_drop_be = 1'b0;
    late_wr_drop    = 1'b0;
    last_hp_port = NUM_PORTS - 1;
    last_be_port = NUM_PORTS - 1;
    last_wr_port = NUM_PORTS - 1;
  endfunction

  task automatic reset_dut(int cycles);
    rst_n = 1'b0;
    manual();
    force_rd_idx = -1;
    force_wr_idx = -1;
    clear_model();
    update_buffer_outputs();
    repeat (cycles) begin
      step();
    end
    rst_n = 1'b1;
  endtask

  // directed helpers
  task automatic wait_write_queued(int id);
    int waited;
    waited = 0;
    while (writes[id].state != W_QUEUED && waited < 50) begin
      step();
      waited++;
    end
    if (writes[id].state != W_QUEUED) begin
      fail($sformatf("write %0d never entered", id));
    end
  endtask

  task automatic wait_read_queued(int key);
    int waited;
    waited = 0;
    while (!(reads.exists(
        key
    ) && reads[key].checked) && waited < 50) begin
      step();
      waited++;
    end
    if (!reads[key].checked) begin
      fail($sformatf("read %0d never entered", key));
    end
  endtask

  function automatic int key_of(int port, int ln);
    return lane[port][ln].key;
  endfunction

  function automatic void expect_that(bit condition, string msg);
    if (!condition) begin
      fail(msg);
    end
  endfunction

  function automatic void manual();
    auto_reads  = 1'b0;
    auto_writes = 1'b0;
    auto_sched  = 1'b0;
  endfunction

  // a partial write issues in the cycle a read of its chunk enters
  task automatic test_r2_raw();
    int w;
    int r;
    manual();
    w = put_write(0, pool[0], KIND_PARTIAL);
    wait_write_queued(w);
    void'(put_read(1, LANE_BE, pool[0]));
    r = key_of(1, LANE_BE);
    force_wr_idx = writes[w].entry;
    step();
    expect_that(reads[r].checked && writes[w].state == W_ISSUED,
                "raw collision: read and write issue not in one cycle");
    expect_that(!reads[r].expect_blocked && !reads[r].expect_fwd,
                "raw collision: model expects a wait");
    drain();
  endtask

  // a read issues in the cycle a write to its chunk enters
  task automatic test_r2_war();
    int w;
    int r;
    manual();
    void'(put_read(1, LANE_BE, pool[0]));
    r = key_of(1, LANE_BE);
    wait_read_queued(r);
    w = put_write(0, pool[0], KIND_FULL);
    step();
    force_rd_idx = reads[r].idx;
    step();
    expect_that(writes[w].state == W_QUEUED && !reads.exists(r),
                "war collision: read issue and write entry not in one cycle");
    expect_that(!writes[w].expect_blocked, "war collision: model expects a wait");
    drain();
  endtask

  // an older write issues in the cycle a newer write to its chunk enters
  task automatic test_r2_waw();
    int w1;
    int w2;
    manual();
    w1 = put_write(0, pool[0], KIND_PARTIAL);
    wait_write_queued(w1);
    w2 = put_write(1, pool[0], KIND_PARTIAL);
    step();
    force_wr_idx = writes[w1].entry;
    step();
    expect_that(writes[w1].state == W_ISSUED && writes[w2].state == W_QUEUED,
                "waw collision: issue and entry not in one cycle");
    expect_that(!writes[w2].expect_blocked, "waw collision: model expects a wait");
    drain();
  endtask

  // A full write issues in the cycle a read of its chunk enters, then its entry is reused.
  // A second write is released in the cycle a read of its chunk enters.
  task automatic test_r2_forward_free();
    int w;
    int w2;
    int w3;
    int r;
    int r2;
    int e;
    manual();
    w = put_write(0, pool[0], KIND_FULL);
    wait_write_queued(w);
    void'(put_read(1, LANE_HP, pool[0]));
    r = key_of(1, LANE_HP);
    force_wr_idx = writes[w].entry;
    step();
    expect_that(reads[r].checked && !reads[r].expect_fwd,
                "forward collision: read entered with a forward");
    run(12);
    w2 = put_write(2, pool[1], KIND_FULL);
    wait_write_queued(w2);
    expect_that(writes[w2].entry == writes[w].entry, "forward collision: entry not reused");

    w3 = put_write(0, pool[2], KIND_FULL);
    wait_write_queued(w3);
    e = writes[w3].entry;
    force_wr_idx = e;
    step();
    while (cycle < buf_busy_until[e]) begin
      step();
    end
    expect_that(status_if.wrq_count == 2, "free collision: entry released early");
    void'(put_read(2, LANE_BE, pool[2]));
    r2 = key_of(2, LANE_BE);
    step();
    expect_that(reads[r2].checked && !reads[r2].expect_fwd, "free collision: read not entered");
    expect_that(status_if.wrq_count == 1, "free collision: entry not released with the entry");
    drain();
  endtask

  // A read forwards from a write that a newer write then supersedes. Both writes issue while
  // the older one is kept for the forward, and a later read must go to the DRAM.
  task automatic test_stale_forward();
    int w1;
    int w2;
    int w3;
    int r1;
    int r2;
    int r3;
    manual();
    w1 = put_write(0, pool[0], KIND_FULL);
    wait_write_queued(w1);
    void'(put_read(1, LANE_BE, pool[0]));
    r1 = key_of(1, LANE_BE);
    wait_read_queued(r1);
    expect_that(reads[r1].expect_fwd && reads[r1].expect_src == w1,
                "stale forward: first read does not forward");
    w2 = put_write(2, pool[0], KIND_FULL);
    wait_write_queued(w2);
    force_wr_idx = writes[w1].entry;
    step();
    step();
    force_wr_idx = writes[w2].entry;
    step();
    run(14);
    expect_that(writes[w2].state == W_ISSUED && status_if.wrq_count == 1,
                "stale forward: newer write not gone while the older one is kept");
    void'(put_read(2, LANE_HP, pool[0]));
    r2 = key_of(2, LANE_HP);
    wait_read_queued(r2);
    expect_that(!reads[r2].expect_fwd && !reads[r2].expect_blocked,
                "stale forward: model expects a forward from the kept write");

    // a read and a full write of the chunk enter together while an older write is live
    w1 = put_write(0, pool[0], KIND_FULL);
    wait_write_queued(w1);
    w2 = put_write(1, pool[0], KIND_REVERSE);
    step();
    void'(put_read(2, LANE_BE, pool[0]));
    r3 = key_of(2, LANE_BE);
    step();
    expect_that(writes[w2].state == W_QUEUED && reads[r3].checked,
                "stale forward: read and write did not enter together");
    expect_that(reads[r3].expect_src == w2 && reads[r3].expect_fwd,
                "stale forward: model picked the older write");
    w3 = put_write(0, pool[0], KIND_PARTIAL);
    wait_write_queued(w3);
    void'(put_read(1, LANE_HP, pool[0]));
    wait_read_queued(key_of(1, LANE_HP));
    drain();
  endtask

  // three ports write one channel at once, with chunks for the other channel in between
  task automatic test_r3_three_ports();
    manual();
    auto_sched = 1'b1;
    issue_rate = 40;
    for (int n = 0; n < 8; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        void'(put_write(p, pool[(n+p)%3], (n % 2 == 0) ? KIND_FULL : KIND_NARROW));
        if (n % 3 == p) begin
          void'(put_write(p, pool[0], KIND_FULL, 1'b1));
        end
      end
    end
    run(150);
    for (int a = 0; a < 3; a++) begin
      void'(put_read(a, LANE_BE, pool[a]));
    end
    drain();
  endtask

  // best-effort reads stop at the reserve, high-priority reads fill the rest
  task automatic test_reserve();
    int granted;
    manual();
    for (int n = 0; n < 40; n++) begin
      void'(put_read(n % NUM_PORTS, LANE_BE, pool[n%POOL]));
      step();
    end
    expect_that(rd_order.size() == RDQ_BE_LIMIT, "reserve: best-effort reads past the limit");
    for (int n = 0; n < 12; n++) begin
      void'(put_read(n % NUM_PORTS, LANE_HP, pool[n%POOL]));
      step();
    end
    granted = rd_order.size();
    expect_that(granted == RDQ_DEPTH, $sformatf("reserve: %0d reads queued", granted));
    expect_that(int'(status_if.rdq_count) == RDQ_DEPTH, "reserve: count not full");
    drain();
  endtask

  // a waiting high-priority read promotes the writes before it and, through them, the older read
  task automatic test_promote();
    int r0;
    int w1;
    int w2;
    int r;
    manual();
    void'(put_read(0, LANE_BE, pool[0]));
    r0 = key_of(0, LANE_BE);
    wait_read_queued(r0);
    w1 = put_write(1, pool[0], KIND_PARTIAL);
    wait_write_queued(w1);
    w2 = put_write(1, pool[0], KIND_HALF);
    wait_write_queued(w2);
    run(4);
    expect_that(
        !qs_if.wr_entry[writes[w1].entry].hp && !qs_if.wr_entry[writes[w2].entry].hp
                && !qs_if.rd_entry[reads[r0].idx].hp,
        "promote: promoted without a waiter");
    void'(put_read(2, LANE_HP, pool[0]));
    r = key_of(2, LANE_HP);
    wait_read_queued(r);
    expect_that(qs_if.rd_entry[reads[r].idx].blocked, "promote: high-priority read not waiting");
    step();
    expect_that(qs_if.wr_entry[writes[w2].entry].hp, "promote: write not promoted");
    step();
    expect_that(qs_if.wr_entry[writes[w1].entry].hp, "promote: older write not promoted");
    expect_that(qs_if.rd_entry[reads[r0].idx].hp, "promote: older read not promoted");
    drain();
  endtask

  // chunks apart from the pool and from each other
  function automatic dram_addr_t spare_addr(int n);
    dram_addr_t a;
    a.rank = RANK_W'(n % 2);
    a.bank = BANK_W'(n % NUM_BANKS);
    a.row  = ROW_W'(n) | (ROW_W'(1) << (ROW_W - 1));
    a.col  = COL_W'(n);
    return a;
  endfunction

  // The entry may be freed from the second cycle after its write issues, in a cycle with
  // pending low, and not in the cycle after a forward from it issues. A first beat takes it
  // in the cycle after the free.
  function automatic int free_grant_cycle(int issue, int write_pend, int fwd_issue, int fwd_pend);
    int free;
    bit pend;
    free = issue + 2;
    if (fwd_issue >= 0 && free < fwd_issue + 2) begin
      free = fwd_issue + 2;
    end
    do begin
      pend = free >= issue + 2 && free < issue + 2 + write_pend;
      if (fwd_issue >= 0 && free >= fwd_issue + 2 && free < fwd_issue + 2 + fwd_pend) begin
        pend = 1'b1;
      end
      if (pend) begin
        free++;
      end
    end while (pend);
    return free + 1;
  endfunction

  // A queued write issues while a first beat waits in a full queue, and a read can issue a
  // given number of cycles after it. The write buffer model raises pending two cycles after
  // each issue, for the given number of cycles.
  task automatic free_case(string what, int victim, int write_pend, int read_key, int read_offset,
                           int fwd_pend, ref int spare);
    int waiting;
    int e;
    int issue;
    int read_at;
    int fwd_issue;
    int expected;
    int granted;
    e = writes[victim].entry;
    expect_that(wr_order.size() == WRQ_DEPTH && writes[victim].state == W_QUEUED, $sformatf(
                "free timing, %s: queue not full", what));
    waiting = put_write(2, spare_addr(spare++), KIND_FULL);
    step();
    expect_that(writes[waiting].entry < 0, $sformatf(
                "free timing, %s: first beat granted in a full queue", what));

    pend_write   = write_pend;
    pend_forward = fwd_pend;
    issue        = cycle;
    force_wr_idx = e;
    step();

    read_at   = (read_key >= 0) ? issue + read_offset : -1;
    fwd_issue = -1;
    if (read_key >= 0 && reads[read_key].expect_fwd && reads[read_key].expect_src == victim) begin
      fwd_issue = read_at;
    end
    expected = free_grant_cycle(issue, write_pend, fwd_issue, fwd_pend);
    granted  = -1;
    while (granted < 0 && cycle <= expected + 8) begin
      if (cycle == read_at) begin
        force_rd_idx = reads[read_key].idx;
      end
      step();
      if (writes[waiting].entry >= 0) begin
        granted = cycle - 1;
      end
    end
    if (read_at >= 0 && read_at < granted) begin
      expect_that(!reads.exists(read_key), $sformatf("free timing, %s: read did not issue", what));
    end

    $display("free timing, %s: write issued in cycle %0d, read in %0d, entry %0d granted in %0d",
             what, issue, read_at, e, granted);
    if (granted != expected) begin
      fail($sformatf(
           "free timing, %s: entry %0d granted in cycle %0d, expected %0d (issue + %0d)",
           what,
           e,
           granted,
           expected,
           expected - issue
           ));
    end else begin
      expect_that(
          writes[waiting].entry == e, $sformatf(
          "free timing, %s: first beat took entry %0d, not %0d", what, writes[waiting].entry, e));
    end
    wait_write_queued(waiting);
    pend_write   = -1;
    pend_forward = -1;
  endtask

  // one entry at a time is freed and retaken while the queue stays full
  task automatic test_free_timing();
    int filler[WRQ_DEPTH];
    int spare;
    int r;
    manual();
    spare = 0;
    for (int n = 0; n < WRQ_DEPTH; n++) begin
      filler[n] = put_write(n % NUM_PORTS, spare_addr(spare++), KIND_FULL);
    end
    for (int n = 0; n < WRQ_DEPTH; n++) begin
      wait_write_queued(filler[n]);
    end

    // no read activity
    free_case("no read, shortest pending", filler[0], 1, -1, 0, 0, spare);
    free_case("no read", filler[1], 3, -1, 0, 0, spare);

    // unrelated reads around the free
    for (int n = 0; n < 3; n++) begin
      int write_pend;
      int offset;
      string what;
      write_pend = (n == 2) ? 1 : 2;
      offset = (n == 1) ? write_pend + 2 : write_pend + 1;
      what = (n == 1) ? "unrelated read in the free cycle" :
          "unrelated read in the cycle before the free";
      void'(put_read(0, LANE_BE, spare_addr(spare++)));
      r = key_of(0, LANE_BE);
      wait_read_queued(r);
      expect_that(!reads[r].expect_fwd && !reads[r].expect_blocked,
                  "free timing: unrelated read waits or forwards");
      free_case(what, filler[2+n], write_pend, r, offset, 0, spare);
    end

    // forward sources
    for (int n = 0; n < 4; n++) begin
      int write_pend;
      int offset;
      int fwd_pend;
      int victim;
      victim     = filler[5+n];
      write_pend = (n == 2) ? 4 : (n == 3) ? 1 : 2;
      offset     = (n == 2) ? 3 : (n == 3) ? 1 : 6;
      fwd_pend   = (n == 1) ? 3 : (n == 2) ? 2 : 1;
      void'(put_read(1, LANE_HP, writes[victim].addr));
      r = key_of(1, LANE_HP);
      wait_read_queued(r);
      expect_that(reads[r].expect_fwd && reads[r].expect_src == victim,
                  "free timing: read does not forward from its source");
      free_case($sformatf("forward source, forward pending %0d", fwd_pend), victim, write_pend, r,
                offset, fwd_pend, spare);
    end
    drain();
  endtask

  task automatic random_traffic(int cycles);
    auto_reads    = 1'b1;
    auto_writes   = 1'b1;
    auto_sched    = 1'b1;
    other_ch_rate = 15;
    for (int phase = 0; phase < cycles / 200; phase++) begin
      read_rate  = 10 + pick(80);
      write_rate = 10 + pick(80);
      hp_rate    = pick(60);
      issue_rate = chance(20) ? pick(20) : 30 + pick(70);
      run(200);
    end
  endtask

  // reset in mid-traffic, then a read in the first cycle after it
  task automatic test_reset();
    int r;
    random_traffic(1200);
    reset_dut(3);
    manual();
    void'(put_read(1, LANE_BE, pool[2]));
    r = key_of(1, LANE_BE);
    step();
    expect_that(reads[r].checked, "reset: read not taken in the first cycle after reset");
    random_traffic(1200);
    drain();
  endtask

  initial begin
    int seed;
    int age;
    string test_case;

    // the seed comes from the simulator unless +seed= names one
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = int'($urandom());
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "cmdq_random";
    end
    test_case = test_name.substr(0, 4) == "cmdq_" ? test_name.substr(5, test_name.len() - 1) :
        test_name;
    prng = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
    if (prng == 0) begin
      prng = 1;
    end
    repeat (16) begin
      void'(rnd());
    end
    build_pool();
    cycle = 0;
    errors = 0;
    next_write_id = 0;
    next_seq = 0;
    force_rd_idx = -1;
    force_wr_idx = -1;
    pend_write = -1;
    pend_forward = -1;
    manual();
    read_rate = 50;
    write_rate = 50;
    issue_rate = 60;
    other_ch_rate = 0;
    hp_rate = 30;
    cfg_if.cfg = '0;
    cfg_if.tim = '0;
    cfg_if.active_sp = '0;
    age = pick(4);
    cfg_if.cfg.age_cap = (age == 0) ? 10'd0 : (age == 1) ? 10'd7 : (age == 2) ? 10'd60 : 10'd1023;
    qs_if.rd_issue = 1'b0;
    qs_if.wr_issue = 1'b0;
    @(negedge clk);
    reset_dut(4);

    case (test_case)
      "r2_raw": test_r2_raw();
      "r2_war": test_r2_war();
      "r2_waw": test_r2_waw();
      "r2_forward_free": test_r2_forward_free();
      "stale_forward": test_stale_forward();
      "r3_three_ports": test_r3_three_ports();
      "reserve": test_reserve();
      "promote": test_promote();
      "reset": test_reset();
      "free_timing": test_free_timing();
      "random": begin
        random_traffic(6000);
        drain();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s seed %0d: %0d reads (%0d forwarded, %0d waited), %0d writes (%0d waited)",
             test_name, seed, stat_reads, stat_forwards, stat_read_waits, stat_writes,
             stat_write_waits);
    $display("%s seed %0d: %0d same-edge read and write, %0d read entries at a write issue",
             test_name, seed, stat_same_edge, stat_issue_collisions);
    $display("%s seed %0d: %0d best-effort reads held for room, %0d first beats held for an entry",
             test_name, seed, stat_reserve_waits, stat_full_waits);
    $display("%s seed %0d: age cap %0d", test_name, seed, cfg_if.cfg.age_cap);
    $display("%s seed %0d: %0d model errors in %0d cycles", test_name, seed, errors, cycle);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED", test_name);
    end
    $finish;
  end

endmodule
