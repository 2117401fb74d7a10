module trn_tb_mc
  import fly_pkg::*;
  import fly_trn_pkg::*;
  import fly_tb_pkg::profile;
  import fly_tb_pkg::PERIOD_PS;
(
  input  logic                                  clk,
  input  logic                                  mc_rst_n,

  output logic [NUM_CH-1:0]                     mc_cmd_valid,
  output logic [NUM_CH-1:0][3:0]                mc_cmd,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]      mc_cs,
  output logic [NUM_CH-1:0][BANK_W-1:0]         mc_bank,
  output logic [NUM_CH-1:0][ROW_W-1:0]          mc_row,
  output logic [NUM_CH-1:0][COL_W-1:0]          mc_col,
  output logic [NUM_CH-1:0][MA_W-1:0]           mc_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]           mc_op,
  output logic [NUM_CH-1:0]                     mc_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]     mc_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0]     mc_wrdata_mask,
  output logic [NUM_CH-1:0]                     mc_rddata_en,
  input  logic [NUM_CH-1:0]                     mc_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]     mc_rddata,

  output logic                                  mc_init_start,
  output logic [SP_W-1:0]                       mc_init_freq,
  input  logic                                  mc_init_complete,
  input  logic                                  mc_phyupd_req,
  output logic                                  mc_phyupd_ack
);

  typedef struct {
    longint                cycle;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] mask;
  } wr_beat_t;

  typedef struct {
    longint                cycle;
    bit                    check;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] valid_bytes;
    string                 what;
  } rd_beat_t;

  // set point the controller runs at, and the devices it talks to
  int                   sp = 0;
  logic [NUM_RANKS-1:0] ranks = 2'b01;
  bit                   byte_mode = 0;
  logic [NUM_RANKS-1:0] in_sr[NUM_CH];
  bit                   refresh_on = 0;
  bit                   traffic_on = 0;
  int                   traffic_gap = 8;
  int                   write_percent = 50;
  int                   row_span = 4;
  int                   burst_len = 0;
  int                   write_burst_len = 0;

  // phy-update script knobs
  int  upd_delay_max = 0;
  int  upd_release_max = 0;
  bit  upd_refab = 0;
  bit  upd_preab = 0;
  int  upd_withdraw_after = -1;
  bit  upd_withdraw_now = 0;
  int  upd_ack_after = -1;

  // the script ends with the largest gap of the set point, as the unit's last command may still be in its gap
  int  upd_end_wait[NUM_SP] = '{134, 67, 34};

  // frequency-change knobs
  int  fc_delay_max = 0;
  int  fc_withdraw_after = -1;
  int  fc_timeout = 20000;

  // results
  longint edge_n = 0;
  int     errors = 0;
  int     reads_checked = 0;
  int     writes_done = 0;
  int     windows = 0;
  int     withdrawals = 0;
  longint last_ack_rise;
  longint last_window_len;
  longint window_lens[$];
  int     max_read_lag = 0;
  int     drop_reads_until = 0;
  bit     trace = 0;

  initial if ($test$plusargs("TRACE")) trace = 1;

  wr_beat_t wr_q[NUM_CH][$];
  longint   rd_en_q[NUM_CH][$];
  rd_beat_t rd_exp_q[NUM_CH][$];
  longint   last_rd_cmd[NUM_CH];
  longint   last_wr_cmd[NUM_CH];
  logic [CHUNK_W-1:0] mem[longint];
  longint   written_keys[NUM_CH][$];

  semaphore chan_lock[NUM_CH];
  semaphore script_lock = new(1);

  initial begin
    for (int c = 0; c < NUM_CH; c++) begin
      chan_lock[c] = new(1);
      in_sr[c] = '0;
      last_rd_cmd[c] = -1000;
      last_wr_cmd[c] = -1000;
    end
    mc_cmd_valid = '0;
    mc_cmd = '0;
    mc_cs = '0;
    mc_bank = '0;
    mc_row = '0;
    mc_col = '0;
    mc_ma = '0;
    mc_op = '0;
    mc_wrdata_en = '0;
    mc_wrdata = '0;
    mc_wrdata_mask = '0;
    mc_rddata_en = '0;
    mc_init_start = 0;
    mc_init_freq = '0;
    mc_phyupd_ack = 0;
  end

  always @(posedge clk) edge_n <= edge_n + 1;

  function automatic timing_t tim();
    return profile(sp);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("mc: %s", msg);
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // one command in the next cycle; the caller holds the channel
  task automatic send(int ch, cmd_e cmd, logic [NUM_RANKS-1:0] cs, logic [BANK_W-1:0] bank = '0,
                      logic [ROW_W-1:0] row = '0, logic [COL_W-1:0] col = '0, logic [MA_W-1:0] ma = '0,
                      logic [OP_W-1:0] op = '0);
    timing_t t;
    longint issue;
    while (mc_rst_n !== 1'b1) @(posedge clk);
    t = tim();
    issue = edge_n + 1;
    mc_cmd_valid[ch] <= 1'b1;
    mc_cmd[ch] <= cmd;
    mc_cs[ch] <= cs;
    mc_bank[ch] <= bank;
    mc_row[ch] <= row;
    mc_col[ch] <= col;
    mc_ma[ch] <= ma;
    mc_op[ch] <= op;
    if (cmd inside {CMD_RD, CMD_MRR}) begin
      rd_en_q[ch].push_back(issue + t.rddata_en);
      rd_en_q[ch].push_back(issue + t.rddata_en + 1);
      last_rd_cmd[ch] = issue;
    end
    if (cmd inside {CMD_WR, CMD_MWR}) last_wr_cmd[ch] = issue;
    @(posedge clk);
    mc_cmd_valid[ch] <= 1'b0;
    mc_cmd[ch] <= CMD_NOP;
  endtask

  // read and write data drivers, one cycle ahead of the edge that samples them
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (!mc_rst_n) begin
        wr_q[c].delete();
        rd_en_q[c].delete();
        mc_wrdata_en[c] <= 1'b0;
        mc_rddata_en[c] <= 1'b0;
      end else begin
        if (wr_q[c].size() > 0 && wr_q[c][0].cycle == edge_n + 1) begin
          mc_wrdata_en[c] <= 1'b1;
          mc_wrdata[c] <= wr_q[c][0].data;
          mc_wrdata_mask[c] <= wr_q[c][0].mask;
          void'(wr_q[c].pop_front());
        end else begin
          mc_wrdata_en[c] <= 1'b0;
          mc_wrdata[c] <= 'x;
          mc_wrdata_mask[c] <= 'x;
        end
        if (rd_en_q[c].size() > 0 && rd_en_q[c][0] == edge_n + 1) begin
          mc_rddata_en[c] <= 1'b1;
          void'(rd_en_q[c].pop_front());
        end else begin
          mc_rddata_en[c] <= 1'b0;
        end
      end
    end
  end

  // read data against the expected beats, which are due exactly rdlat after their enables
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (!mc_rst_n) begin
        rd_exp_q[c].delete();
      end else begin
        if (mc_rddata_valid[c] === 1'b1) begin
          if (edge_n < drop_reads_until) begin
            // data of reads issued before a controller reset
          end else if (rd_exp_q[c].size() == 0) begin
            fail($sformatf("ch%0d: read data with no read outstanding at cycle %0d", c, edge_n));
          end else begin
            rd_beat_t beat;
            beat = rd_exp_q[c].pop_front();
            if (edge_n - beat.cycle > max_read_lag) max_read_lag = int'(edge_n - beat.cycle);
            if (beat.cycle != edge_n) begin
              fail($sformatf("ch%0d: %s beat at cycle %0d, due at %0d", c, beat.what, edge_n, beat.cycle));
            end
            if (beat.check) begin
              for (int b = 0; b < AXI_STRB_W; b++) begin
                if (beat.valid_bytes[b] && mc_rddata[c][8*b+:8] !== beat.data[8*b+:8]) begin
                  fail($sformatf("ch%0d: %s byte %0d read %h, expected %h", c, beat.what, b,
                                 mc_rddata[c][8*b+:8], beat.data[8*b+:8]));
                  break;
                end
              end
              reads_checked++;
            end
          end
        end
        if (rd_exp_q[c].size() > 0 && rd_exp_q[c][0].cycle < edge_n - 4) begin
          fail($sformatf("ch%0d: %s beat due at %0d never returned", c, rd_exp_q[c][0].what,
                         rd_exp_q[c][0].cycle));
          void'(rd_exp_q[c].pop_front());
        end
      end
    end
  end

  // controller reset clears the outputs and every pending transfer
  always @(posedge clk) begin
    if (!mc_rst_n) begin
      mc_cmd_valid <= '0;
      mc_init_start <= 1'b0;
      mc_init_freq <= '0;
      mc_phyupd_ack <= 1'b0;
      drop_reads_until = int'(edge_n) + 64;
    end
  end

  function automatic longint key(int ch, int rank, int bank, int row, int col);
    return (longint'(ch) << 40) | (longint'(rank) << 36) | (longint'(bank) << 32) | (longint'(row) << 8) |
           longint'(col);
  endfunction

  function automatic logic [NUM_RANKS-1:0] awake(int ch);
    return ranks & ~in_sr[ch];
  endfunction

  // data transfers of the channel finished, as the controller's quiesce requires
  task automatic drain(int ch);
    timing_t t;
    t = tim();
    while (edge_n < last_rd_cmd[ch] + int'(t.rddata_en) + int'(t.rdlat) + 4 || edge_n < last_wr_cmd[ch] + int'(t.wrlat) + 3
           || rd_exp_q[ch].size() > 0)
      @(posedge clk);
  endtask

  // closed-page access: act, one cas, pre
  task automatic access(int ch, int rank, bit write, int bank, int row, int col);
    timing_t t;
    longint act_at;
    longint cas_at;
    longint k;
    logic [CHUNK_W-1:0] chunk;
    t = tim();
    k = key(ch, rank, bank, row, col);
    send(ch, CMD_ACT, NUM_RANKS'(1 << rank), BANK_W'(bank), ROW_W'(row));
    act_at = edge_n;
    wait_cycles(t.rcd - 1);
    if (write) begin
      logic [AXI_STRB_W-1:0] mask0;
      logic [AXI_STRB_W-1:0] mask1;
      bit masked;
      wr_beat_t beat;
      for (int w = 0; w < CHUNK_W / 32; w++) chunk[32*w+:32] = $urandom();
      masked = mem.exists(k) && ($urandom_range(3) == 0);
      mask0 = masked ? AXI_STRB_W'($urandom()) : '0;
      mask1 = masked ? AXI_STRB_W'($urandom()) : '0;
      send(ch, masked ? CMD_MWR : CMD_WR, NUM_RANKS'(1 << rank), BANK_W'(bank), '0, COL_W'(col));
      cas_at = edge_n;
      beat.cycle = cas_at + t.wrlat;
      beat.data = chunk[127:0];
      beat.mask = mask0;
      wr_q[ch].push_back(beat);
      beat.cycle = cas_at + t.wrlat + 1;
      beat.data = chunk[255:128];
      beat.mask = mask1;
      wr_q[ch].push_back(beat);
      if (!mem.exists(k)) begin
        mem[k] = chunk;
        written_keys[ch].push_back(k);
      end else begin
        for (int b = 0; b < 32; b++) begin
          if (!(b < 16 ? mask0[b] : mask1[b-16])) mem[k][8*b+:8] = chunk[8*b+:8];
        end
      end
      writes_done++;
      while (edge_n < cas_at + t.wrlat + 2 + t.wtp || edge_n < act_at + t.ras) @(posedge clk);
    end else begin
      rd_beat_t beat;
      send(ch, CMD_RD, NUM_RANKS'(1 << rank), BANK_W'(bank), '0, COL_W'(col));
      cas_at = edge_n;
      beat.check = mem.exists(k);
      beat.valid_bytes = '1;
      beat.what = $sformatf("RD r%0d b%0d row %0d col %0d", rank, bank, row, col);
      beat.cycle = cas_at + t.rddata_en + t.rdlat;
      beat.data = mem.exists(k) ? mem[k][127:0] : '0;
      rd_exp_q[ch].push_back(beat);
      beat.cycle = cas_at + t.rddata_en + 1 + t.rdlat;
      beat.data = mem.exists(k) ? mem[k][255:128] : '0;
      rd_exp_q[ch].push_back(beat);
      while (edge_n < cas_at + t.rtp || edge_n < act_at + t.ras) @(posedge clk);
    end
    send(ch, CMD_PRE, NUM_RANKS'(1 << rank), BANK_W'(bank));
    wait_cycles(t.rp_pb);
  endtask

  // one row: writes of a few columns, then a long run of reads at ccd with no gap on the channel
  task automatic access_burst(int ch, int rank, int bank, int row, int n);
    timing_t t;
    longint act_at;
    longint last_cas;
    int cols[4];
    t = tim();
    send(ch, CMD_ACT, NUM_RANKS'(1 << rank), BANK_W'(bank), ROW_W'(row));
    act_at = edge_n;
    wait_cycles(int'(t.rcd) - 1);
    for (int i = 0; i < 4; i++) begin
      logic [CHUNK_W-1:0] chunk;
      wr_beat_t beat;
      longint k;
      cols[i] = 8 * i + $urandom_range(7);
      k = key(ch, rank, bank, row, cols[i]);
      for (int w = 0; w < CHUNK_W / 32; w++) chunk[32*w+:32] = $urandom();
      send(ch, CMD_WR, NUM_RANKS'(1 << rank), BANK_W'(bank), '0, COL_W'(cols[i]));
      beat.cycle = edge_n + int'(t.wrlat);
      beat.data = chunk[127:0];
      beat.mask = '0;
      wr_q[ch].push_back(beat);
      beat.cycle = edge_n + int'(t.wrlat) + 1;
      beat.data = chunk[255:128];
      wr_q[ch].push_back(beat);
      if (!mem.exists(k)) written_keys[ch].push_back(k);
      mem[k] = chunk;
      writes_done++;
      last_cas = edge_n;
      wait_cycles(int'(t.ccd) - 1);
    end
    while (edge_n < last_cas + int'(t.wrlat) + 2 + int'(t.wtr)) @(posedge clk);
    for (int i = 0; i < n; i++) begin
      rd_beat_t beat;
      longint k;
      k = key(ch, rank, bank, row, cols[i % 4]);
      send(ch, CMD_RD, NUM_RANKS'(1 << rank), BANK_W'(bank), '0, COL_W'(cols[i % 4]));
      beat.check = 1;
      beat.valid_bytes = '1;
      beat.what = $sformatf("burst RD r%0d b%0d row %0d col %0d", rank, bank, row, cols[i % 4]);
      beat.cycle = edge_n + int'(t.rddata_en) + int'(t.rdlat);
      beat.data = mem[k][127:0];
      rd_exp_q[ch].push_back(beat);
      beat.cycle = edge_n + int'(t.rddata_en) + 1 + int'(t.rdlat);
      beat.data = mem[k][255:128];
      rd_exp_q[ch].push_back(beat);
      last_cas = edge_n;
      wait_cycles(int'(t.ccd) - 1);
    end
    while (edge_n < last_cas + int'(t.rtp) || edge_n < act_at + int'(t.ras)) @(posedge clk);
    send(ch, CMD_PRE, NUM_RANKS'(1 << rank), BANK_W'(bank));
    wait_cycles(int'(t.rp_pb));
  endtask

  // one row: back-to-back writes at ccd, so that write data runs with no gap on the channel
  task automatic write_burst(int ch, int rank, int bank, int row, int n);
    timing_t t;
    longint act_at;
    longint last_cas;
    t = tim();
    send(ch, CMD_ACT, NUM_RANKS'(1 << rank), BANK_W'(bank), ROW_W'(row));
    act_at = edge_n;
    wait_cycles(int'(t.rcd) - 1);
    for (int i = 0; i < n; i++) begin
      logic [CHUNK_W-1:0] chunk;
      wr_beat_t beat;
      longint k;
      int col;
      col = (8 * i + $urandom_range(7)) % 64;
      k = key(ch, rank, bank, row, col);
      for (int w = 0; w < CHUNK_W / 32; w++) chunk[32*w+:32] = $urandom();
      send(ch, CMD_WR, NUM_RANKS'(1 << rank), BANK_W'(bank), '0, COL_W'(col));
      beat.cycle = edge_n + int'(t.wrlat);
      beat.data = chunk[127:0];
      beat.mask = '0;
      wr_q[ch].push_back(beat);
      beat.cycle = edge_n + int'(t.wrlat) + 1;
      beat.data = chunk[255:128];
      wr_q[ch].push_back(beat);
      if (!mem.exists(k)) written_keys[ch].push_back(k);
      mem[k] = chunk;
      writes_done++;
      last_cas = edge_n;
      wait_cycles(int'(t.ccd) - 1);
    end
    while (edge_n < last_cas + int'(t.wrlat) + 2 + int'(t.wtp) || edge_n < act_at + int'(t.ras)) @(posedge clk);
    send(ch, CMD_PRE, NUM_RANKS'(1 << rank), BANK_W'(bank));
    wait_cycles(int'(t.rp_pb));
  endtask

  // random traffic on one channel while traffic_on
  task automatic traffic(int ch);
    forever begin
      int rank;
      logic [NUM_RANKS-1:0] can;
      wait (traffic_on && mc_rst_n === 1'b1);
      repeat ($urandom_range(traffic_gap)) @(posedge clk);
      chan_lock[ch].get();
      can = awake(ch);
      if (can != '0 && traffic_on && mc_rst_n === 1'b1) begin
        do rank = $urandom_range(NUM_RANKS - 1); while (!can[rank]);
        if (burst_len > 0) begin
          access_burst(ch, rank, $urandom_range(NUM_BANKS - 1), $urandom_range(row_span - 1), burst_len);
        end else if (write_burst_len > 0 && $urandom_range(99) < write_percent) begin
          write_burst(ch, rank, $urandom_range(NUM_BANKS - 1), $urandom_range(row_span - 1), write_burst_len);
        end else if (written_keys[ch].size() > 0 && $urandom_range(99) >= write_percent) begin
          longint k;
          k = written_keys[ch][$urandom_range(written_keys[ch].size() - 1)];
          if (can[(k >> 36) & 1]) begin
            access(ch, int'((k >> 36) & 1), 0, int'((k >> 32) & 7), int'((k >> 8) & 32'hffff), int'(k & 8'hff));
          end
        end else begin
          access(ch, rank, 1, $urandom_range(NUM_BANKS - 1), $urandom_range(row_span - 1), $urandom_range(63));
        end
      end
      chan_lock[ch].put();
    end
  endtask

  // all-bank refresh of every awake rank at the set point's interval
  task automatic refresher(int ch);
    forever begin
      timing_t t;
      wait (refresh_on && mc_rst_n === 1'b1);
      t = tim();
      wait_cycles(t.refi / 2);
      chan_lock[ch].get();
      t = tim();
      if (refresh_on && awake(ch) != '0 && mc_rst_n === 1'b1) begin
        send(ch, CMD_REFAB, awake(ch));
        wait_cycles(t.rfc_ab);
      end
      chan_lock[ch].put();
    end
  endtask

  // One open row with a write or a read every stream_every cycles, so that a burst is always in flight. The row
  // stays open through the unit's windows and closes when the stream stops, which also pays the refreshes owed.
  bit     stream_on = 0;
  bit     stream_reads = 0;
  int     stream_every = 3;
  longint stream_refreshed[NUM_CH] = '{-1, -1};

  task automatic stream(int ch);
    forever begin
      timing_t t;
      longint act_at;
      longint last_cas;
      int bank;
      int row;
      int cols[4];
      wait (stream_on && mc_rst_n === 1'b1 && mc_phyupd_req !== 1'b1);
      chan_lock[ch].get();
      t = tim();
      bank = $urandom_range(NUM_BANKS - 1);
      row = $urandom_range(row_span - 1);
      send(ch, CMD_ACT, NUM_RANKS'(1), BANK_W'(bank), ROW_W'(row));
      act_at = edge_n;
      last_cas = edge_n;
      if (stream_refreshed[ch] < 0) stream_refreshed[ch] = edge_n;
      wait_cycles(int'(t.rcd) - 1);

      // reads need data of their own first
      for (int i = 0; i < 4 && stream_reads; i++) begin
        logic [CHUNK_W-1:0] chunk;
        wr_beat_t beat;
        longint k;
        cols[i] = 8 * i + $urandom_range(7);
        k = key(ch, 0, bank, row, cols[i]);
        for (int w = 0; w < CHUNK_W / 32; w++) chunk[32*w+:32] = $urandom();
        send(ch, CMD_WR, NUM_RANKS'(1), BANK_W'(bank), '0, COL_W'(cols[i]));
        beat.cycle = edge_n + int'(t.wrlat);
        beat.data = chunk[127:0];
        beat.mask = '0;
        wr_q[ch].push_back(beat);
        beat.cycle = edge_n + int'(t.wrlat) + 1;
        beat.data = chunk[255:128];
        wr_q[ch].push_back(beat);
        if (!mem.exists(k)) written_keys[ch].push_back(k);
        mem[k] = chunk;
        writes_done++;
        last_cas = edge_n;
        wait_cycles(int'(t.ccd) - 1);
      end
      if (stream_reads) while (edge_n < last_cas + int'(t.wrlat) + 2 + int'(t.wtr)) @(posedge clk);

      for (int i = 0; stream_on && mc_rst_n === 1'b1; i++) begin
        logic [CHUNK_W-1:0] chunk;
        longint k;

        // hand the bus over with the row open; the unit's windows need no idle bank
        if (mc_phyupd_req === 1'b1) begin
          chan_lock[ch].put();
          wait (mc_phyupd_req !== 1'b1);
          chan_lock[ch].get();
          continue;
        end

        if (stream_reads) begin
          rd_beat_t beat;
          k = key(ch, 0, bank, row, cols[i % 4]);
          send(ch, CMD_RD, NUM_RANKS'(1), BANK_W'(bank), '0, COL_W'(cols[i % 4]));
          beat.check = 1;
          beat.valid_bytes = '1;
          beat.what = $sformatf("stream RD b%0d row %0d col %0d", bank, row, cols[i % 4]);
          beat.cycle = edge_n + int'(t.rddata_en) + int'(t.rdlat);
          beat.data = mem[k][127:0];
          rd_exp_q[ch].push_back(beat);
          beat.cycle = edge_n + int'(t.rddata_en) + 1 + int'(t.rdlat);
          beat.data = mem[k][255:128];
          rd_exp_q[ch].push_back(beat);
          last_rd_cmd[ch] = edge_n;
        end else begin
          wr_beat_t beat;
          int col;
          col = $urandom_range(63);
          k = key(ch, 0, bank, row, col);
          for (int w = 0; w < CHUNK_W / 32; w++) chunk[32*w+:32] = $urandom();
          send(ch, CMD_WR, NUM_RANKS'(1), BANK_W'(bank), '0, COL_W'(col));
          beat.cycle = edge_n + int'(t.wrlat);
          beat.data = chunk[127:0];
          beat.mask = '0;
          wr_q[ch].push_back(beat);
          beat.cycle = edge_n + int'(t.wrlat) + 1;
          beat.data = chunk[255:128];
          wr_q[ch].push_back(beat);
          if (!mem.exists(k)) written_keys[ch].push_back(k);
          mem[k] = chunk;
          writes_done++;
        end
        last_cas = edge_n;
        wait_cycles(stream_every - 1);
      end

      // close the row and pay the refreshes owed since the last stop
      while (edge_n < last_cas + int'(t.wrlat) + 2 + int'(t.wtp) || edge_n < last_cas + int'(t.rtp)
             || edge_n < act_at + int'(t.ras))
        @(posedge clk);
      send(ch, CMD_PRE, NUM_RANKS'(1), BANK_W'(bank));
      wait_cycles(int'(t.rp_pb));
      while (edge_n - stream_refreshed[ch] >= longint'(t.refi)) begin
        send(ch, CMD_REFAB, NUM_RANKS'(1));
        wait_cycles(int'(t.rfc_ab));
        stream_refreshed[ch] += longint'(t.refi);
      end
      chan_lock[ch].put();
    end
  endtask

  initial begin
    for (int c = 0; c < NUM_CH; c++) begin
      automatic int ch = c;
      fork
        traffic(ch);
        refresher(ch);
        stream(ch);
      join_none
    end
  end

  // both channels at rest, held by the caller until release
  task automatic quiesce();
    for (int c = 0; c < NUM_CH; c++) chan_lock[c].get();
    for (int c = 0; c < NUM_CH; c++) drain(c);
  endtask

  task automatic release_bus();
    for (int c = 0; c < NUM_CH; c++) chan_lock[c].put();
  endtask

  // zq calibration after the dram reset
  task automatic zq_init();
    timing_t t;
    t = tim();
    quiesce();
    for (int c = 0; c < NUM_CH; c++) send(c, CMD_MPC, ranks, '0, '0, '0, '0, MPC_ZQCAL_START);
    wait_cycles(t.zqcal);
    for (int c = 0; c < NUM_CH; c++) send(c, CMD_MPC, ranks, '0, '0, '0, '0, MPC_ZQCAL_LATCH);
    wait_cycles(t.zqlat);
    release_bus();
  endtask

  task automatic self_refresh_enter(int ch, int rank);
    timing_t t;
    chan_lock[ch].get();
    drain(ch);
    t = tim();
    send(ch, CMD_SRE, NUM_RANKS'(1 << rank));
    in_sr[ch][rank] = 1'b1;
    wait_cycles(t.cke);
    chan_lock[ch].put();
  endtask

  task automatic self_refresh_exit(int ch, int rank);
    timing_t t;
    chan_lock[ch].get();
    t = tim();
    send(ch, CMD_SRX, NUM_RANKS'(1 << rank));
    wait_cycles(t.xsr);
    in_sr[ch][rank] = 1'b0;
    chan_lock[ch].put();
  endtask

  // the script's last commands before its acknowledge, so that the unit's guard must cover them
  task automatic refresh_before_ack(int ch);
    timing_t t;
    t = tim();
    if (awake(ch) == '0) return;
    if (upd_preab) begin
      send(ch, CMD_PREAB, awake(ch));
      if (upd_refab) wait_cycles(t.rp_ab - 1);
    end
    if (upd_refab) send(ch, CMD_REFAB, awake(ch));
  endtask

  // a write and read-back to one rank, its act in the next cycle; the caller makes sure that no script or
  // traffic drives the channel meanwhile, so the lock is not taken
  task automatic first_cycle_access(int rank, bit data);
    if (data) begin
      access(0, rank, 1, 7, 5, 9);
      access(0, rank, 0, 7, 5, 9);
    end else begin
      send(0, CMD_MRW, NUM_RANKS'(1 << rank), '0, '0, '0, MR_FSP, 8'h00);
      wait_cycles(int'(tim().mrw));
    end
  endtask

  // phy-update script: quiesce, acknowledge, hold until the request falls
  initial begin
    forever begin
      @(posedge clk);
      if (mc_rst_n === 1'b1 && mc_phyupd_req === 1'b1 && !mc_phyupd_ack) begin
        script_lock.get();
        if (upd_ack_after >= 0) begin
          // a fixed delay with no drain: the unit waits for the data in flight before it takes the bus
          longint seen_at;
          seen_at = edge_n;
          for (int c = 0; c < NUM_CH; c++) chan_lock[c].get();
          while (edge_n < seen_at + upd_ack_after - 1) @(posedge clk);
        end else begin
          repeat ((upd_delay_max > 0) ? $urandom_range(upd_delay_max) : 0) @(posedge clk);
          quiesce();
        end
        if (upd_refab || upd_preab) begin
          for (int c = 0; c < NUM_CH; c++) begin
            automatic int ch = c;
            fork
              refresh_before_ack(ch);
            join_none
          end
          wait fork;
        end
        if (mc_phyupd_req === 1'b1 && mc_rst_n === 1'b1) begin
          mc_phyupd_ack <= 1'b1;
          @(posedge clk);
          last_ack_rise = edge_n;
          windows++;
          while (mc_phyupd_req === 1'b1 && mc_rst_n === 1'b1) begin
            if (upd_withdraw_after >= 0 && edge_n - last_ack_rise >= upd_withdraw_after) break;
            if (upd_withdraw_now) break;
            @(posedge clk);
          end
          last_window_len = edge_n - last_ack_rise;
          window_lens.push_back(last_window_len);
          if (mc_phyupd_req === 1'b1) withdrawals++;
          repeat ((upd_release_max > 0) ? $urandom_range(upd_release_max) : 0) @(posedge clk);
          mc_phyupd_ack <= 1'b0;
          @(posedge clk);
          wait_cycles(upd_end_wait[sp]);
          // a withdrawn request stays up, so wait for it to fall before serving another
          while (mc_phyupd_req === 1'b1 && (upd_withdraw_after >= 0 || upd_withdraw_now) && mc_rst_n === 1'b1)
            @(posedge clk);
        end
        release_bus();
        script_lock.put();
      end
    end
  end

  // frequency change to a set point; returns whether it completed
  task automatic switch_to(int target, output bit done);
    longint start_at;
    script_lock.get();
    done = 0;
    if (trace) $display("mc: switch to %0d requested at cycle %0d", target, edge_n);
    quiesce();
    if (trace) $display("mc: quiesced at cycle %0d", edge_n);
    repeat ((fc_delay_max > 0) ? $urandom_range(fc_delay_max) : 0) @(posedge clk);
    while (mc_init_complete !== 1'b1) @(posedge clk);
    mc_init_freq <= SP_W'(target);
    mc_init_start <= 1'b1;
    @(posedge clk);
    start_at = edge_n;
    while (mc_init_complete === 1'b1 && edge_n - start_at < fc_timeout) @(posedge clk);
    if (mc_init_complete === 1'b1) begin
      fail($sformatf("switch to %0d: init_complete never fell", target));
      mc_init_start <= 1'b0;
    end else begin
      if (fc_withdraw_after >= 0) begin
        repeat (fc_withdraw_after) begin
          @(posedge clk);
          if (mc_init_complete === 1'b1) break;
        end
      end
      if (fc_withdraw_after >= 0 && mc_init_complete !== 1'b1) begin
        mc_init_start <= 1'b0;
        withdrawals++;
        while (mc_init_complete !== 1'b1 && edge_n - start_at < fc_timeout) @(posedge clk);
        if (mc_init_complete !== 1'b1) fail($sformatf("withdrawn switch to %0d never completed", target));
      end else begin
        while (mc_init_complete !== 1'b1 && edge_n - start_at < fc_timeout) @(posedge clk);
        if (mc_init_complete !== 1'b1) begin
          fail($sformatf("switch to %0d: init_complete never rose", target));
        end else begin
          done = 1;
          sp = target;
        end
        repeat ((fc_delay_max > 0) ? $urandom_range(fc_delay_max) : 0) @(posedge clk);
        mc_init_start <= 1'b0;
        @(posedge clk);
      end
    end
    release_bus();
    script_lock.put();
  endtask

endmodule
