module tb_axi_fe;
  import fly_pkg::*;

  localparam int IDS = 2 ** AXI_ID_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // run shape, set by plusargs
  int unsigned n_reads = 400;
  int unsigned n_writes = 300;
  int unsigned grant_pct = 70;
  int unsigned ready_pct = 80;
  int unsigned valid_pct = 80;
  int unsigned err_pct = 8;
  int unsigned hp_pct = 25;
  int unsigned max_cycles = 200000;
  int unsigned reset_every = 0;
  int unsigned read_ids = 6;
  int unsigned be_block = 0;
  logic sparse = 1'b0;
  logic hold_valid = 1'b0;
  logic directed = 1'b0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // axi signals
  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid = 1'b0;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid = 1'b0;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready = 1'b0;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arqos;
  logic                  arlock;
  logic                  arvalid = 1'b0;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready = 1'b0;

  fly_cfg_if u_cfg ();
  fly_chunk_if u_chunk ();
  fly_grant_if u_grant[NUM_CH] ();
  fly_rret_if u_rret ();

  fly_axi_fe #(
    .PORT(0)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_awid   (awid),
    .s_axi_awaddr (awaddr),
    .s_axi_awlen  (awlen),
    .s_axi_awsize (awsize),
    .s_axi_awburst(awburst),
    .s_axi_awlock (1'b0),
    .s_axi_awcache(4'd0),
    .s_axi_awprot (3'd0),
    .s_axi_awqos  (4'd0),
    .s_axi_awvalid(awvalid),
    .s_axi_awready(awready),
    .s_axi_wdata  (wdata),
    .s_axi_wstrb  (wstrb),
    .s_axi_wlast  (wlast),
    .s_axi_wvalid (wvalid),
    .s_axi_wready (wready),
    .s_axi_bid    (bid),
    .s_axi_bresp  (bresp),
    .s_axi_bvalid (bvalid),
    .s_axi_bready (bready),
    .s_axi_arid   (arid),
    .s_axi_araddr (araddr),
    .s_axi_arlen  (arlen),
    .s_axi_arsize (arsize),
    .s_axi_arburst(arburst),
    .s_axi_arlock (arlock),
    .s_axi_arcache(4'd0),
    .s_axi_arprot (3'd0),
    .s_axi_arqos  (arqos),
    .s_axi_arvalid(arvalid),
    .s_axi_arready(arready),
    .s_axi_rid    (rid),
    .s_axi_rdata  (rdata),
    .s_axi_rresp  (rresp),
    .s_axi_rlast  (rlast),
    .s_axi_rvalid (rvalid),
    .s_axi_rready (rready),
    .cfg          (u_cfg),
    .chunk        (u_chunk),
    .grant        (u_grant),
    .rret         (u_rret)
  );

  // configuration: the reset map with two ranks and 18 row bits is one to one
  initial begin
    u_cfg.cfg = '0;
    u_cfg.cfg.two_ranks = 1'b1;
    u_cfg.cfg.row_bits = 5'd18;
    u_cfg.cfg.capacity_mb = 15'h0800;
    u_cfg.cfg.qos_thr = 4'd12;
    u_cfg.cfg.map_sel[MAP_CH] = 5'd0;
    for (int k = 0; k < COL_W; k++) u_cfg.cfg.map_sel[MAP_COL0+k] = 5'(1 + k);
    for (int k = 0; k < BANK_W; k++) u_cfg.cfg.map_sel[MAP_BANK0+k] = 5'(7 + k);
    u_cfg.cfg.map_sel[MAP_RANK] = 5'd10;
    for (int k = 0; k < ROW_W; k++) u_cfg.cfg.map_sel[MAP_ROW0+k] = 5'(11 + k);
    u_cfg.tim = '0;
    u_cfg.active_sp = '0;
  end

  int errors = 0;
  string test_name;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [CHUNK_ADDR_W-1:0] unmap(logic [CH_W-1:0] ch, dram_addr_t d);
    logic [CHUNK_ADDR_W-1:0] c;
    c[0] = ch;
    c[6:1] = d.col;
    c[9:7] = d.bank;
    c[10] = d.rank;
    c[28:11] = d.row;
    return c;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(logic [CHUNK_ADDR_W-1:0] c, logic half);
    logic [AXI_DATA_W-1:0] d;
    for (int k = 0; k < 4; k++) d[32*k+:32] = {2'(k), c, half} ^ 32'h5a5a_0000;
    return d;
  endfunction

  // beat addresses per the axi rules
  function automatic void beat_addrs(logic [AXI_ADDR_W-1:0] a, int len, int size, int burst,
                                     ref logic [AXI_ADDR_W-1:0] q[$]);
    longint bytes = 1 << size;
    longint aligned = (a / bytes) * bytes;
    longint window = bytes * (len + 1);
    longint lower = (a / window) * window;
    longint cur = a;
    q.delete();
    for (int n = 0; n <= len; n++) begin
      q.push_back(cur);
      if (burst == 2) begin
        cur = aligned + (n + 1) * bytes;
        if (cur >= lower + window) cur = cur - window;
      end else begin
        cur = aligned + (n + 1) * bytes;
      end
    end
  endfunction

  function automatic logic [1:0] expect_resp(logic [AXI_ADDR_W-1:0] a, int len, int size,
                                             int burst);
    longint last;
    if (a[AXI_ADDR_W-1:20] >= u_cfg.cfg.capacity_mb) return RESP_DECERR;
    last = ((a >> size) << size) + ((len + 1) << size) - 1;
    if (burst == 1 && (last >> 20) >= u_cfg.cfg.capacity_mb) return RESP_DECERR;
    if (burst == 0 || burst == 3 || size > 4) return RESP_SLVERR;
    if (burst == 2 && !(len == 1 || len == 3 || len == 7 || len == 15)) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // random legal burst within one 4 KB page
  task automatic pick_burst(output logic [AXI_ADDR_W-1:0] a, output int len, output int size,
                            output int burst);
    automatic int kind = $urandom_range(0, 99);
    size = $urandom_range(0, 4);
    if ($urandom_range(0, 3) == 0) size = 4;
    if (kind < int'(err_pct) / 2) begin
      burst = 0;
      len   = $urandom_range(0, 7);
    end else if (kind < 25) begin
      burst = 2;
      len   = (1 << $urandom_range(1, 4)) - 1;
    end else begin
      burst = 1;
      len   = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 7);
    end
    a = {$urandom_range(0, 3), $urandom(), $urandom()};
    a[AXI_ADDR_W-1:31] = '0;
    if (kind >= int'(err_pct) / 2 && kind < int'(err_pct)) a[AXI_ADDR_W-1:31] = 3'b001;
    // narrow the address range so bursts meet on chunks and ids
    a[30:14] = 17'($urandom_range(0, 3));
    if (burst == 2) a = (a >> size) << size;
    if (burst == 1) begin
      while ((((a & 12'hfff) >> size << size) + ((len + 1) << size)) > 4096) len = len / 2;
    end
  endtask

  // address map
  cfg_t                    map_cfg;
  map_cfg_t                map_held;
  logic [AXI_ADDR_W-1:0]   map_addr;
  logic [CH_W-1:0]         map_ch;
  dram_addr_t              map_daddr;
  logic                    map_out;

  fly_addr_map u_map (
    .map         (map_held),
    .addr        (map_addr),
    .ch          (map_ch),
    .daddr       (map_daddr),
    .out_of_range(map_out)
  );

  function automatic logic pick_bit(logic [CHUNK_ADDR_W-1:0] c, logic [4:0] sel);
    return (sel < CHUNK_ADDR_W) ? c[sel] : 1'b0;
  endfunction

  task automatic map_check();
    int bad = 0;
    for (int n = 0; n < 2000; n++) begin
      logic [CHUNK_ADDR_W-1:0] c;
      dram_addr_t want;
      logic want_ch;
      map_cfg = '0;
      for (int f = 0; f < MAP_FIELDS; f++) map_cfg.map_sel[f] = 5'($urandom());
      map_cfg.row_bits = 5'($urandom_range(12, 20));
      map_cfg.two_ranks = 1'($urandom());
      map_cfg.xor_en = 3'($urandom());
      for (int b = 0; b < BANK_W; b++) map_cfg.xor_row[b] = 5'($urandom_range(0, 20));
      map_cfg.capacity_mb = 15'($urandom_range(0, 20000));
      map_addr = {$urandom(), $urandom()};
      map_held = map_decode(map_cfg);
      c = map_addr[AXI_ADDR_W-1:5];
      want_ch = pick_bit(c, map_cfg.map_sel[MAP_CH]);
      want.rank = map_cfg.two_ranks && pick_bit(c, map_cfg.map_sel[MAP_RANK]);
      for (int k = 0; k < COL_W; k++) want.col[k] = pick_bit(c, map_cfg.map_sel[MAP_COL0+k]);
      for (int k = 0; k < ROW_W; k++) begin
        want.row[k] = (k < map_cfg.row_bits) && pick_bit(c, map_cfg.map_sel[MAP_ROW0+k]);
      end
      for (int b = 0; b < BANK_W; b++) begin
        want.bank[b] = pick_bit(c, map_cfg.map_sel[MAP_BANK0+b]);
        if (map_cfg.xor_en[b] && map_cfg.xor_row[b] < ROW_W) want.bank[b] ^= want.row[map_cfg.xor_row[b]];
      end
      #1;
      if (map_ch !== want_ch || map_daddr !== want
          || map_out !== ((map_addr >> 20) >= map_cfg.capacity_mb)) begin
        bad++;
        if (bad < 5) $error("address map of %h: %0d %h %0d, want %0d %h", map_addr, map_ch, map_daddr,
                            map_out, want_ch, want);
      end
    end
    errors += bad;
  endtask

  // reads
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [1:0]            resp;
    logic                  last;
    logic                  hp;
  } rbeat_t;

  rbeat_t r_expect[IDS][$];
  int reads_sent = 0;
  int ar_latency_checks = 0;
  int r_latency_checks = 0;
  int reads_done = 0;
  int r_beats = 0;
  int hp_done_blocked = 0;
  logic [AXI_ADDR_W-1:0] ar_first;
  longint ar_cycle;
  logic ar_lane;
  logic ar_clean;

  // in sparse mode a burst starts only when no read is outstanding
  function automatic logic ar_may_start();
    if (directed || reads_sent >= int'(n_reads)) return 1'b0;
    if (sparse && reads_sent != reads_done) return 1'b0;
    return ($urandom_range(0, 99) < valid_pct);
  endfunction

  task automatic drive_ar();
    logic [AXI_ADDR_W-1:0] a;
    int len;
    int size;
    int burst;
    pick_burst(a, len, size, burst);
    arid <= 4'($urandom_range(0, read_ids - 1));
    araddr <= a;
    arlen <= 8'(len);
    arsize <= 3'(size);
    arburst <= 2'(burst);
    arqos <= ($urandom_range(0, 99) < hp_pct) ? 4'd15 : 4'd0;
    arvalid <= 1'b1;
    arlock <= 1'($urandom());
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!hold_valid) arvalid <= 1'b0;
      else if (!arvalid && reads_sent < int'(n_reads)) drive_ar();
    end else if (arvalid && arready) begin
      automatic logic [AXI_ADDR_W-1:0] q[$];
      automatic logic [1:0] resp = expect_resp(araddr, arlen, arsize, arburst);
      beat_addrs(araddr, arlen, arsize, arburst, q);
      foreach (q[n]) begin
        automatic rbeat_t b;
        b.addr = q[n];
        b.resp = resp;
        b.last = (n == arlen);
        b.hp   = (arqos >= 4'd12);
        r_expect[arid].push_back(b);
      end
      ar_first <= q[0];
      ar_cycle <= cycle;
      ar_lane  <= (arqos >= 4'd12);
      ar_clean <= (resp == RESP_OKAY);
      reads_sent++;
      arvalid <= 1'b0;
      if (!sparse && ar_may_start()) drive_ar();
    end else if (!arvalid && ar_may_start()) begin
      drive_ar();
    end
  end

  // in sparse mode the first chunk is in its register one edge after the ar handshake
  always @(posedge clk) begin
    if (rst_n && sparse && ar_clean && cycle == ar_cycle + 1) begin
      ar_latency_checks++;
      if (!u_chunk.rd_valid[ar_lane]) begin
        $error("no chunk in lane %0d one edge after the ar handshake", ar_lane);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    rready <= ($urandom_range(0, 99) < ready_pct);
    if (rst_n && rvalid && rready) begin
      if (r_expect[rid].size() == 0) begin
        $error("r beat for id %0d with nothing outstanding", rid);
        errors++;
      end else begin
        automatic rbeat_t b = r_expect[rid].pop_front();
        automatic
        logic [AXI_DATA_W-1:0]
        want = (b.resp == RESP_OKAY) ? pattern(
            b.addr[AXI_ADDR_W-1:5], b.addr[4]
        ) : '0;
        if (rdata !== want || rresp !== b.resp || rlast !== b.last) begin
          $error("r id %0d addr %h: data %h resp %0d last %0d, want %h %0d %0d", rid, b.addr,
                 rdata, rresp, rlast, want, b.resp, b.last);
          errors++;
        end
        r_beats++;
        if (b.last) reads_done++;
        if (b.last && b.hp && cycle < be_block) hp_done_blocked++;
      end
    end
  end

  // writes
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  err;
    logic                  first;
    logic                  last;
    logic                  burst_last;
  } wbeat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } bexp_t;

  wbeat_t w_plan[$];
  wbeat_t w_expect[$];
  bexp_t b_expect[$];
  int writes_sent = 0;
  int writes_done = 0;
  int w_beats_in = 0;
  int w_bursts_in = 0;

  logic rst_q = 1'b1;
  logic [1:0] aw_resp_q;
  always @(posedge clk) rst_q <= rst_n;

  // the beats are planned when the aw is driven, so w may run ahead of aw
  task automatic drive_aw();
    logic [AXI_ADDR_W-1:0] a;
    logic [AXI_ADDR_W-1:0] q[$];
    logic [1:0] resp;
    int len;
    int size;
    int burst;
    pick_burst(a, len, size, burst);
    resp = expect_resp(a, len, size, burst);
    awid <= 4'($urandom_range(0, 15));
    awaddr <= a;
    awlen <= 8'(len);
    awsize <= 3'(size);
    awburst <= 2'(burst);
    awvalid <= 1'b1;
    aw_resp_q <= resp;
    beat_addrs(a, len, size, burst, q);
    foreach (q[n]) begin
      wbeat_t b;
      b.addr = q[n];
      b.err = (resp != RESP_OKAY);
      b.first = (n == 0) || (q[n-1][AXI_ADDR_W-1:5] != q[n][AXI_ADDR_W-1:5]);
      b.last = (n == len) || (q[n+1][AXI_ADDR_W-1:5] != q[n][AXI_ADDR_W-1:5]);
      b.burst_last = (n == len);
      w_plan.push_back(b);
    end
  endtask

  function automatic logic aw_may_start();
    return (writes_sent < int'(n_writes)) && ($urandom_range(0, 99) < valid_pct);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rst_q) begin
        awvalid <= 1'b0;
        w_plan.delete();
        w_expect.delete();
        b_expect.delete();
        for (int i = 0; i < IDS; i++) r_expect[i].delete();
        reads_sent  = reads_done;
        writes_sent = writes_done;
        w_bursts_in = writes_done;
      end else if (hold_valid && !awvalid && writes_sent < int'(n_writes)) begin
        drive_aw();
      end
    end else if (awvalid && awready) begin
      automatic bexp_t e;
      e.id   = awid;
      e.resp = aw_resp_q;
      b_expect.push_back(e);
      writes_sent++;
      awvalid <= 1'b0;
      if (aw_may_start()) drive_aw();
    end else if (!awvalid && aw_may_start()) begin
      drive_aw();
    end
  end

  task automatic drive_w();
    wbeat_t b = w_plan.pop_front();
    wdata  <= {$urandom(), $urandom(), $urandom(), $urandom()};
    wstrb  <= 16'($urandom());
    wlast  <= b.burst_last;
    wvalid <= 1'b1;
    w_expect.push_back(b);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else if (wvalid && wready) begin
      wvalid <= 1'b0;
      if (w_plan.size() > 0 && $urandom_range(0, 99) < valid_pct) drive_w();
    end else if (!wvalid && w_plan.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
      drive_w();
    end
  end

  always @(posedge clk) begin
    bready <= ($urandom_range(0, 99) < ready_pct);
    if (rst_n && wvalid && wready) begin
      automatic wbeat_t b = w_expect.pop_front();
      w_beats_in++;
      if (b.err) begin
        if (u_chunk.wr_valid) begin
          $error("beat of an error burst offered to a queue");
          errors++;
        end
      end else if (!u_chunk.wr_valid) begin
        $error("w beat taken without being offered");
        errors++;
      end else begin
        if (unmap(
                u_chunk.wr_beat.ch, u_chunk.wr_beat.addr
            ) != b.addr[AXI_ADDR_W-1:5] || u_chunk.wr_beat.half != b.addr[4] ||
                u_chunk.wr_beat.first != b.first || u_chunk.wr_beat.last != b.last ||
                u_chunk.wr_beat.data !== wdata || u_chunk.wr_beat.strb !== wstrb) begin
          $error("w beat addr %h: chunk %h half %0d first %0d last %0d, want first %0d last %0d",
                 b.addr, unmap(u_chunk.wr_beat.ch, u_chunk.wr_beat.addr), u_chunk.wr_beat.half,
                 u_chunk.wr_beat.first, u_chunk.wr_beat.last, b.first, b.last);
          errors++;
        end
      end
      if (b.burst_last) w_bursts_in++;
    end
    if (rst_n && bvalid && bready) begin
      automatic bexp_t e = b_expect.pop_front();
      if (bid !== e.id || bresp !== e.resp) begin
        $error("b id %0d resp %0d, want %0d %0d", bid, bresp, e.id, e.resp);
        errors++;
      end
      if (writes_done >= w_bursts_in) begin
        $error("b before the last w beat of its burst");
        errors++;
      end
      writes_done++;
    end
  end

  // queues and data path
  typedef struct {
    logic [CHUNK_ADDR_W-1:0] chunk;
    logic [SLOT_W-1:0]       slot;
    longint                  due;
  } ret_t;

  ret_t                                           ret_q              [NUM_CH][    $];
  logic   [    NUM_CH-1:0][       SLOTS-1:0]      slot_busy;
  logic   [    NUM_CH-1:0][       SLOTS-1:0][1:0] stored;
  logic   [AXI_DATA_W-1:0]                        store_data         [NUM_CH][SLOTS] [2];
  logic   [    NUM_CH-1:0]                        wr_now;
  logic   [    NUM_CH-1:0][      SLOT_W-1:0]      wr_slot;
  logic   [    NUM_CH-1:0]                        wr_half;
  logic   [    NUM_CH-1:0][  AXI_DATA_W-1:0]      wr_data;
  logic   [    NUM_CH-1:0][CHUNK_ADDR_W-1:0]      wr_chunk;
  logic   [    NUM_CH-1:0]                        rnd_rd;
  logic   [    NUM_CH-1:0]                        rnd_wr;
  int                                             chunks_granted = 0;
  longint                                         half_cycle         [NUM_CH][SLOTS] [2];
  logic                                           first_seen = 1'b0;
  logic   [      CH_W-1:0]                        first_ch;
  logic   [    SLOT_W-1:0]                        first_slot;
  logic                                           r_seen = 1'b0;

  // in sparse mode r follows the read data by two edges, the third of the budget being the data path's
  always @(posedge clk) begin
    if (rst_n && sparse && arvalid && arready) begin
      first_seen = 1'b0;
      r_seen = 1'b0;
    end
    if (rst_n && sparse && rvalid && !r_seen && ar_clean && first_seen) begin
      r_seen = 1'b1;
      r_latency_checks++;
      if (cycle != half_cycle[first_ch][first_slot][ar_first[4]] + 2) begin
        $error("r valid %0d cycles after its data",
               cycle - half_cycle[first_ch][first_slot][ar_first[4]]);
        errors++;
      end
    end
  end

  logic [NUM_CH-1:0][NUM_LANES-1:0] rd_granted;
  logic [NUM_CH-1:0]                wr_granted;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      automatic logic taken = 1'b0;
      rd_granted[c] = '0;
      for (int l = NUM_LANES - 1; l >= 0; l--) begin
        if (u_chunk.rd_valid[l] && u_chunk.rd_chunk[l].ch == CH_W'(c) && rnd_rd[c] && !taken
            && (l != 0 || cycle >= be_block)) begin
          rd_granted[c][l] = 1'b1;
          taken = 1'b1;
        end
      end
      wr_granted[c] = u_chunk.wr_valid && u_chunk.wr_beat.ch == CH_W'(c) && rnd_wr[c];
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    always_comb begin
      u_grant[c].rd_grant = '0;
      u_grant[c].wr_grant = '0;
      u_grant[c].rd_grant[0] = rd_granted[c];
      u_grant[c].wr_grant[0] = wr_granted[c];
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      rnd_rd[c] <= ($urandom_range(0, 99) < grant_pct);
      rnd_wr[c] <= ($urandom_range(0, 99) < grant_pct);
    end
  end

  // the half in flight this cycle is visible as valid, as the data path does
  always_comb begin
    u_rret.half_valid = stored;
    for (int c = 0; c < NUM_CH; c++) begin
      if (wr_now[c]) u_rret.half_valid[c][wr_slot[c]][wr_half[c]] = 1'b1;
    end
    if (stored[u_rret.rd_ch][u_rret.rd_slot][u_rret.rd_half]) begin
      u_rret.rd_data = store_data[u_rret.rd_ch][u_rret.rd_slot][u_rret.rd_half];
    end else if (wr_now[u_rret.rd_ch] && wr_slot[u_rret.rd_ch] == u_rret.rd_slot
                 && wr_half[u_rret.rd_ch] == u_rret.rd_half) begin
      u_rret.rd_data = wr_data[u_rret.rd_ch];
    end else begin
      u_rret.rd_data = 'x;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      stored <= '0;
      wr_now <= '0;
      for (int c = 0; c < NUM_CH; c++) ret_q[c].delete();
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (rd_granted[c][l]) begin
            ret_t r;
            r.chunk = unmap(CH_W'(c), u_chunk.rd_chunk[l].addr);
            r.slot  = u_chunk.rd_chunk[l].slot;
            r.due   = cycle + $urandom_range(2, 25);
            if (slot_busy[c][r.slot]) begin
              $error("slot %0d of channel %0d given out twice", r.slot, c);
              errors++;
            end
            if (u_chunk.rd_chunk[l].hp != (l == 1)) begin
              $error("chunk class does not match its lane");
              errors++;
            end
            slot_busy[c][r.slot] <= 1'b1;
            if (sparse && !first_seen) begin
              first_seen = 1'b1;
              first_ch   = CH_W'(c);
              first_slot = r.slot;
            end
            ret_q[c].push_back(r);
            chunks_granted++;
          end
        end
        // commit the half written in this cycle, then choose the next
        if (wr_now[c]) begin
          half_cycle[c][wr_slot[c]][wr_half[c]] = cycle;
          stored[c][wr_slot[c]][wr_half[c]] <= 1'b1;
          store_data[c][wr_slot[c]][wr_half[c]] <= wr_data[c];
        end
        if (wr_now[c] && !wr_half[c]) begin
          wr_half[c] <= 1'b1;
          wr_data[c] <= pattern(wr_chunk[c], 1'b1);
        end else if (ret_q[c].size() > 0 && ret_q[c][0].due <= cycle) begin
          automatic ret_t r = ret_q[c].pop_front();
          wr_now[c]   <= 1'b1;
          wr_slot[c]  <= r.slot;
          wr_half[c]  <= 1'b0;
          wr_chunk[c] <= r.chunk;
          wr_data[c]  <= pattern(r.chunk, 1'b0);
        end else begin
          wr_now[c] <= 1'b0;
        end
      end
      if (u_rret.release_valid) begin
        if (stored[u_rret.release_ch][u_rret.release_slot] != 2'b11) begin
          $error("slot %0d released before both halves landed", u_rret.release_slot);
          errors++;
        end
        slot_busy[u_rret.release_ch][u_rret.release_slot] <= 1'b0;
        stored[u_rret.release_ch][u_rret.release_slot] <= 2'b00;
      end
    end
  end

  // one directed read of four 16-byte beats, two chunks, driven between edges
  task automatic send_read(input int n, input logic [3:0] qos, input int wait_limit, output int waited);
    int sent = reads_sent;
    @(negedge clk);
    arid = 4'(n % read_ids);
    araddr = 34'h0100_0000 + AXI_ADDR_W'(n) * 34'h1040;
    arlen = 8'd3;
    arsize = 3'd4;
    arburst = 2'd1;
    arqos = qos;
    arlock = 1'b0;
    arvalid = 1'b1;
    waited = 0;
    while (waited < wait_limit) begin
      @(negedge clk);
      if (reads_sent != sent) return;
      waited++;
    end
  endtask

  task automatic expect_taken(input int n, input logic [3:0] qos, input int wait_limit, input string what);
    int waited;
    send_read(n, qos, wait_limit, waited);
    if (waited >= wait_limit) begin
      $error("%s: read %0d not accepted within %0d cycles", what, n, wait_limit);
      errors++;
    end
  endtask

  task automatic expect_held(input int n, input logic [3:0] qos, input int hold, input string what);
    int waited;
    send_read(n, qos, hold, waited);
    if (waited < hold) begin
      $error("%s: read %0d accepted after %0d cycles", what, n, waited);
      errors++;
    end
  endtask

  task automatic drain_reads();
    ready_pct = 100;
    while ((arvalid || reads_done != reads_sent) && cycle < max_cycles) @(negedge clk);
    ready_pct = 0;
  endtask

  // a port with R held takes exactly AR_DEPTH best-effort reads, and high-priority reads on top of them
  task automatic outstanding_check();
    int n = 0;
    ready_pct = 0;
    repeat (4) @(negedge clk);

    for (int k = 0; k < AR_DEPTH; k++) expect_taken(n++, 4'd0, 8, "best effort below the limit");
    repeat (50) @(negedge clk);
    expect_held(n++, 4'd0, 300, "best effort over the limit");
    drain_reads();

    for (int k = 0; k < AR_DEPTH; k++) expect_taken(n++, 4'd0, 8, "best effort below the limit");
    repeat (50) @(negedge clk);
    for (int k = 0; k < AR_HP_RSV; k++) begin
      expect_taken(n++, 4'd15, 1, "high priority over a full best-effort share");
      @(negedge clk);
    end
    expect_held(n++, 4'd15, 300, "high priority over a full table");
    drain_reads();

    // mixed classes below the limit are always taken
    for (int k = 0; k < AR_DEPTH; k++) expect_taken(n++, (k % 3 == 0) ? 4'd15 : 4'd0, 8, "mixed");
    drain_reads();
    if (reads_sent != n) begin
      $error("%0d reads sent, %0d accepted", n, reads_sent);
      errors++;
    end
    n_reads = n;
  endtask

  // run
  initial begin
    void'($value$plusargs("reads=%d", n_reads));
    void'($value$plusargs("writes=%d", n_writes));
    void'($value$plusargs("grant=%d", grant_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("valid=%d", valid_pct));
    void'($value$plusargs("hp=%d", hp_pct));
    void'($value$plusargs("reset_every=%d", reset_every));
    void'($value$plusargs("be_block=%d", be_block));
    void'($value$plusargs("ids=%d", read_ids));
    void'($value$plusargs("err=%d", err_pct));
    map_check();
    sparse = $test$plusargs("sparse");
    hold_valid = $test$plusargs("hold_valid");
    directed = $test$plusargs("outstanding");
    if (directed) begin
      n_reads  = 1000000;
      n_writes = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (directed) outstanding_check();
    while ((reads_done < int'(n_reads) || writes_done < int'(n_writes)) && cycle < max_cycles) begin
      @(posedge clk);
      if (reset_every != 0 && cycle % reset_every == 0) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(2, 4)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    if (be_block != 0 && hp_done_blocked == 0) begin
      $error("no high-priority read completed while best effort was blocked");
      errors++;
    end
    repeat (20) @(posedge clk);
    if (reads_done != int'(n_reads) || writes_done != int'(n_writes)) begin
      $error("hang: %0d of %0d reads, %0d of %0d writes after %0d cycles", reads_done, n_reads,
             writes_done, n_writes, cycle);
      errors++;
    end
    if (slot_busy != '0) begin
      $error("slots still held at the end: %h", slot_busy);
      errors++;
    end
    $display("reads %0d (%0d beats, %0d chunks), writes %0d (%0d beats), %0d cycles", reads_done,
             r_beats, chunks_granted, writes_done, w_beats_in, cycle);
    if (sparse)
      $display(
          "latency checks: %0d ar to chunk, %0d data to r", ar_latency_checks, r_latency_checks
      );
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "axi_fe";
    $display("TEST %s %s", test_name, (errors == 0) ? "PASSED" : "FAILED");
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
