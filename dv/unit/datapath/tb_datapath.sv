module tb_datapath;
  import fly_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int TAG_DEPTH = 16;

  typedef enum int {
    ENTRY_FREE,
    ENTRY_FILL,
    ENTRY_READY
  } entry_state_e;

  typedef struct {
    int unsigned           at;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] mask;
  } wr_expect_t;

  typedef struct {
    mrr_dst_e          dst;
    logic [RANK_W-1:0] rank;
    logic [15:0]       data;
  } mrr_expect_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  string test_name;

  // dut interfaces
  fly_cfg_if cfg_if ();
  fly_wbuf_if wbuf_if[NUM_CH] ();
  fly_issue_if issue_if[NUM_CH] ();
  fly_rret_if rret_if[NUM_PORTS] ();
  fly_mrr_if mrr_if[NUM_CH] ();

  logic      [   NUM_CH-1:0]                                 phy_wrdata_en;
  logic      [   NUM_CH-1:0][AXI_DATA_W-1:0]                 phy_wrdata;
  logic      [   NUM_CH-1:0][AXI_STRB_W-1:0]                 phy_wrdata_mask;
  logic      [   NUM_CH-1:0]                                 phy_rddata_en;
  logic      [   NUM_CH-1:0]                                 phy_rddata_valid;
  logic      [   NUM_CH-1:0][AXI_DATA_W-1:0]                 phy_rddata;

  // driven and sampled by the testbench
  logic      [   NUM_CH-1:0]                                 beat_valid;
  logic      [   NUM_CH-1:0][ WRQ_IDX_W-1:0]                 beat_idx;
  logic      [   NUM_CH-1:0]                                 beat_half;
  logic      [   NUM_CH-1:0]                                 beat_first;
  logic      [   NUM_CH-1:0][AXI_DATA_W-1:0]                 beat_data;
  logic      [   NUM_CH-1:0][AXI_STRB_W-1:0]                 beat_strb;
  logic      [   NUM_CH-1:0][ WRQ_DEPTH-1:0]                 strb_full;
  logic      [   NUM_CH-1:0][ WRQ_DEPTH-1:0]                 pending;

  logic      [   NUM_CH-1:0]                                 iss_valid;
  cmd_e      [   NUM_CH-1:0]                                 iss_cmd;
  tag_kind_e [   NUM_CH-1:0]                                 iss_kind;
  logic      [   NUM_CH-1:0][    PORT_W-1:0]                 iss_port;
  logic      [   NUM_CH-1:0][    SLOT_W-1:0]                 iss_slot;
  logic      [   NUM_CH-1:0][ WRQ_IDX_W-1:0]                 iss_widx;
  logic      [   NUM_CH-1:0][    RANK_W-1:0]                 iss_rank;
  mrr_dst_e  [   NUM_CH-1:0]                                 iss_mrr_dst;

  logic      [NUM_PORTS-1:0][    NUM_CH-1:0][SLOTS-1:0][1:0] half_valid;
  logic      [NUM_PORTS-1:0][      CH_W-1:0]                 rd_ch;
  logic      [NUM_PORTS-1:0][    SLOT_W-1:0]                 rd_slot;
  logic      [NUM_PORTS-1:0]                                 rd_half;
  logic      [NUM_PORTS-1:0][AXI_DATA_W-1:0]                 rd_data;
  logic      [NUM_PORTS-1:0]                                 rel_valid;
  logic      [NUM_PORTS-1:0][      CH_W-1:0]                 rel_ch;
  logic      [NUM_PORTS-1:0][    SLOT_W-1:0]                 rel_slot;
  logic      [NUM_PORTS-1:0]                                 rob_bypass;

  logic      [   NUM_CH-1:0]                                 mrr_valid;
  mrr_dst_e  [   NUM_CH-1:0]                                 mrr_dst;
  logic      [   NUM_CH-1:0][    RANK_W-1:0]                 mrr_rank;
  logic      [   NUM_CH-1:0][          15:0]                 mrr_data;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_if
    assign wbuf_if[c].wr_valid = beat_valid[c];
    assign wbuf_if[c].wr_idx = beat_idx[c];
    assign wbuf_if[c].wr_half = beat_half[c];
    assign wbuf_if[c].wr_first = beat_first[c];
    assign wbuf_if[c].wr_data = beat_data[c];
    assign wbuf_if[c].wr_strb = beat_strb[c];
    assign strb_full[c] = wbuf_if[c].strb_full;
    assign pending[c] = wbuf_if[c].pending;

    assign issue_if[c].valid = iss_valid[c];
    assign issue_if[c].cmd = iss_cmd[c];
    assign issue_if[c].kind = iss_kind[c];
    assign issue_if[c].port = iss_port[c];
    assign issue_if[c].slot = iss_slot[c];
    assign issue_if[c].widx = iss_widx[c];
    assign issue_if[c].rank = iss_rank[c];
    assign issue_if[c].mrr_dst = iss_mrr_dst[c];

    assign mrr_valid[c] = mrr_if[c].valid;
    assign mrr_dst[c] = mrr_if[c].dst;
    assign mrr_rank[c] = mrr_if[c].rank;
    assign mrr_data[c] = mrr_if[c].data;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_if
    assign half_valid[p] = rret_if[p].half_valid;
    assign rret_if[p].rd_ch = rd_ch[p];
    assign rret_if[p].rd_slot = rd_slot[p];
    assign rret_if[p].rd_half = rd_half[p];
    assign rd_data[p] = rret_if[p].rd_data;
    assign rret_if[p].release_valid = rel_valid[p];
    assign rret_if[p].release_ch = rel_ch[p];
    assign rret_if[p].release_slot = rel_slot[p];
    assign rob_bypass[p] = u_dut.g_port[p].u_rob.read_bypass;
  end

  fly_datapath u_dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg             (cfg_if),
    .wbuf            (wbuf_if),
    .issue           (issue_if),
    .rret            (rret_if),
    .mrr             (mrr_if),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata)
  );

  // write buffer shadow
  entry_state_e                    entry_state    [   NUM_CH] [WRQ_DEPTH];
  logic         [     CHUNK_W-1:0] entry_data     [   NUM_CH] [WRQ_DEPTH];
  logic         [CHUNK_STRB_W-1:0] entry_strb     [   NUM_CH] [WRQ_DEPTH];
  bit                              entry_issued   [   NUM_CH] [WRQ_DEPTH];
  int unsigned                     entry_last_use [   NUM_CH] [WRQ_DEPTH];
  int                              fill_entry     [   NUM_CH];
  int                              fill_beats_left[   NUM_CH];
  int                              fill_next_half [   NUM_CH];
  int unsigned                     last_write     [   NUM_CH];
  int unsigned                     last_read      [   NUM_CH];

  // reorder slot shadow
  bit                              slot_busy      [NUM_PORTS] [   NUM_CH] [SLOTS];
  logic         [     CHUNK_W-1:0] slot_data      [NUM_PORTS] [   NUM_CH] [SLOTS];
  bit           [             1:0] slot_checked   [NUM_PORTS] [   NUM_CH] [SLOTS];
  int unsigned                     slot_issued_at [NUM_PORTS] [   NUM_CH] [SLOTS];
  tag_kind_e                       slot_kind      [NUM_PORTS] [   NUM_CH] [SLOTS];

  // expectations
  wr_expect_t                      wr_expect      [   NUM_CH] [        $];
  logic         [  AXI_DATA_W-1:0] phy_return     [   NUM_CH] [        $];
  int unsigned                     phy_return_at  [   NUM_CH] [        $];
  // beats the phy still owes after a controller reset, since it keeps its own reset
  int unsigned                     phy_owed_at    [   NUM_CH] [        $];
  int unsigned                     n_owed;
  mrr_expect_t                     mrr_expect     [   NUM_CH] [        $];

  // settings of the running phase
  int                              traffic_on;
  int                              pct_write;
  int                              pct_read;
  int                              pct_beat;
  int                              pct_release;
  int unsigned                     errors;

  // coverage counts
  int unsigned                     n_wr;
  int unsigned                     n_mwr;
  int unsigned                     n_rd;
  int unsigned                     n_fwd;
  int unsigned                     n_mrr;
  int unsigned                     n_bypass;
  int unsigned                     n_fwd_after_wr;
  int unsigned                     n_reuse_fast;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_word();
    logic [AXI_DATA_W-1:0] w;
    for (int i = 0; i < AXI_DATA_W / 32; i++) begin
      w[i*32+:32] = $urandom;
    end
    return w;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic clear_model();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        entry_state[c][i] = ENTRY_FREE;
        entry_issued[c][i] = 1'b0;
        entry_last_use[c][i] = 0;
        entry_strb[c][i] = '0;
      end
      fill_entry[c] = -1;
      fill_beats_left[c] = 0;
      fill_next_half[c] = 0;
      last_write[c] = 0;
      last_read[c] = 0;
      wr_expect[c].delete();
      phy_return[c].delete();
      phy_return_at[c].delete();
      mrr_expect[c].delete();
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          slot_busy[p][c][s] = 1'b0;
          slot_checked[p][c][s] = 2'b00;
        end
      end
    end
  endtask

  task automatic idle_inputs();
    beat_valid = '0;
    beat_idx   = '0;
    beat_half  = '0;
    beat_first = '0;
    beat_data  = '0;
    beat_strb  = '0;
    iss_valid  = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      iss_cmd[c] = CMD_NOP;
      iss_kind[c] = TAG_READ;
      iss_mrr_dst[c] = MRR_TO_REFRESH;
    end
    iss_port = '0;
    iss_slot = '0;
    iss_widx = '0;
    iss_rank = '0;
    rd_ch = '0;
    rd_slot = '0;
    rd_half = '0;
    rel_valid = '0;
    rel_ch = '0;
    rel_slot = '0;
    phy_rddata_valid = '0;
    phy_rddata = '0;
  endtask

  // beats into the write buffer, one per channel and cycle
  task automatic drive_beat(int c);
    int e;
    int half;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
    beat_valid[c] = 1'b0;
    if (fill_entry[c] < 0) begin
      if (!traffic_on || !chance(pct_beat)) begin
        return;
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (entry_state[c][i] == ENTRY_FREE && fill_entry[c] < 0) begin
          fill_entry[c] = i;
        end
      end
      if (fill_entry[c] < 0) begin
        return;
      end
      e = fill_entry[c];
      entry_state[c][e] = ENTRY_FILL;
      entry_issued[c][e] = 1'b0;
      entry_strb[c][e] = '0;
      case ($urandom % 4)
        0: begin
          fill_beats_left[c] = 1;
          fill_next_half[c]  = 0;
        end
        1: begin
          fill_beats_left[c] = 1;
          fill_next_half[c]  = 1;
        end
        default: begin
          fill_beats_left[c] = 2;
          fill_next_half[c]  = 0;
        end
      endcase
      beat_first[c] = 1'b1;
    end else begin
      beat_first[c] = 1'b0;
    end
    e = fill_entry[c];
    half = fill_next_half[c];
    data = random_word();
    strb = chance(60) ? '1 : AXI_STRB_W'($urandom);
    beat_valid[c] = 1'b1;
    beat_idx[c] = WRQ_IDX_W'(e);
    beat_half[c] = half[0];
    beat_data[c] = data;
    beat_strb[c] = strb;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (strb[b]) begin
        entry_data[c][e][(half*AXI_STRB_W+b)*8+:8] = data[b*8+:8];
        entry_strb[c][e][half*AXI_STRB_W+b] = 1'b1;
      end
    end
    fill_beats_left[c]--;
    fill_next_half[c]++;
    if (fill_beats_left[c] == 0) begin
      fill_entry[c] = -1;
    end
  endtask

  // one command per channel and cycle: a write, or a read, forward or mrr
  task automatic drive_issue(int c);
    int pick;
    int p;
    int s;
    int found;
    logic [CHUNK_W-1:0] data;
    iss_valid[c] = 1'b0;
    if (!traffic_on) begin
      return;
    end

    if (cycle - last_write[c] >= 2 && chance(pct_write)) begin
      found = -1;
      pick  = $urandom % WRQ_DEPTH;
      for (int k = 0; k < WRQ_DEPTH; k++) begin
        int i = (pick + k) % WRQ_DEPTH;
        if (found < 0 && entry_state[c][i] == ENTRY_READY && !entry_issued[c][i]) begin
          found = i;
        end
      end
      if (found >= 0) begin
        iss_valid[c] = 1'b1;
        iss_cmd[c] = &entry_strb[c][found] ? CMD_WR : CMD_MWR;
        iss_kind[c] = TAG_READ;
        iss_widx[c] = WRQ_IDX_W'(found);
        entry_issued[c][found] = 1'b1;
        entry_last_use[c][found] = cycle;
        last_write[c] = cycle;
        if (&entry_strb[c][found]) n_wr++;
        else n_mwr++;
        for (int h = 0; h < 2; h++) begin
          wr_expect_t x;
          x.at   = cycle + cfg_if.tim.wrlat + h;
          x.data = entry_data[c][found][h*AXI_DATA_W+:AXI_DATA_W];
          x.mask = ~entry_strb[c][found][h*AXI_STRB_W+:AXI_STRB_W];
          wr_expect[c].push_back(x);
        end
        return;
      end
    end

    if (cycle - last_read[c] < 2 || !chance(pct_read)) begin
      return;
    end
    pick = $urandom % 10;

    // mrr
    if (pick == 0) begin
      mrr_expect_t m;
      data   = {random_word(), random_word()};
      m.dst  = mrr_dst_e'($urandom % 2);
      m.rank = RANK_W'($urandom);
      m.data = data[15:0];
      mrr_expect[c].push_back(m);
      phy_return[c].push_back(data[AXI_DATA_W-1:0]);
      phy_return[c].push_back(data[CHUNK_W-1:AXI_DATA_W]);
      iss_valid[c] = 1'b1;
      iss_cmd[c] = CMD_MRR;
      iss_kind[c] = TAG_MRR;
      iss_rank[c] = m.rank;
      iss_mrr_dst[c] = m.dst;
      last_read[c] = cycle;
      n_mrr++;
      return;
    end

    // reads and forwards need a free slot
    p = $urandom % NUM_PORTS;
    s = -1;
    pick = $urandom % SLOTS;
    for (int k = 0; k < SLOTS; k++) begin
      int j = (pick + k) % SLOTS;
      if (s < 0 && !slot_busy[p][c][j]) begin
        s = j;
      end
    end
    if (s < 0) begin
      return;
    end

    found = -1;
    if (chance(30)) begin
      pick = $urandom % WRQ_DEPTH;
      for (int k = 0; k < WRQ_DEPTH; k++) begin
        int i = (pick + k) % WRQ_DEPTH;
        if (found < 0 && entry_state[c][i] == ENTRY_READY && &entry_strb[c][i]) begin
          found = i;
        end
      end
    end

    iss_valid[c] = 1'b1;
    iss_cmd[c] = CMD_RD;
    iss_port[c] = PORT_W'(p);
    iss_slot[c] = SLOT_W'(s);
    last_read[c] = cycle;
    slot_busy[p][c][s] = 1'b1;
    slot_checked[p][c][s] = 2'b00;
    slot_issued_at[p][c][s] = cycle;
    if (found >= 0) begin
      iss_kind[c] = TAG_FWD;
      slot_kind[p][c][s] = TAG_FWD;
      iss_widx[c] = WRQ_IDX_W'(found);
      slot_data[p][c][s] = entry_data[c][found];
      entry_last_use[c][found] = cycle;
      n_fwd++;
      if (entry_issued[c][found]) n_fwd_after_wr++;
    end else begin
      iss_kind[c] = TAG_READ;
      slot_kind[p][c][s] = TAG_READ;
      data = {random_word(), random_word()};
      slot_data[p][c][s] = data;
      phy_return[c].push_back(data[AXI_DATA_W-1:0]);
      phy_return[c].push_back(data[CHUNK_W-1:AXI_DATA_W]);
      n_rd++;
    end
  endtask

  // entries come free as the queue would free them
  task automatic free_entries(int c);
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      if (entry_state[c][i] == ENTRY_FILL && fill_entry[c] != i) begin
        entry_state[c][i] = ENTRY_READY;
      end else if (entry_state[c][i] == ENTRY_READY && entry_issued[c][i] && !pending[c][i]
                   && cycle > entry_last_use[c][i]) begin
        entry_state[c][i] = ENTRY_FREE;
        if (cycle == entry_last_use[c][i] + cfg_if.tim.wrlat + 1) begin
          n_reuse_fast++;
        end
      end
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      if (entry_state[c][i] == ENTRY_READY && strb_full[c][i] !== &entry_strb[c][i]) begin
        fail($sformatf("ch%0d entry %0d strb_full %b", c, i, strb_full[c][i]));
      end
    end
  endtask

  // phy: write data check and read data return
  task automatic phy_model(int c);
    if (phy_wrdata_en[c]) begin
      if (wr_expect[c].size() == 0) begin
        fail($sformatf("ch%0d unexpected wrdata_en", c));
      end else begin
        wr_expect_t x = wr_expect[c].pop_front();
        if (x.at != cycle) begin
          fail($sformatf("ch%0d wrdata_en at %0d, expected %0d", c, cycle, x.at));
        end
        if (phy_wrdata_mask[c] !== x.mask) begin
          fail($sformatf("ch%0d wrdata_mask %h, expected %h", c, phy_wrdata_mask[c], x.mask));
        end
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (!x.mask[b] && phy_wrdata[c][b*8+:8] !== x.data[b*8+:8]) begin
            fail(
                $sformatf(
                "ch%0d wrdata byte %0d %h, expected %h", c, b, phy_wrdata[c][b*8+:8], x.data[b*8+:8]
                ));
          end
        end
      end
    end
    if (wr_expect[c].size() != 0 && wr_expect[c][0].at < cycle) begin
      fail($sformatf("ch%0d wrdata_en missing at %0d", c, wr_expect[c][0].at));
      void'(wr_expect[c].pop_front());
    end

    if (phy_rddata_en[c]) begin
      phy_return_at[c].push_back(cycle + cfg_if.tim.rdlat);
    end
    phy_rddata_valid[c] = 1'b0;
    phy_rddata[c] = random_word();
    if (phy_return_at[c].size() != 0 && phy_return_at[c][0] == cycle) begin
      void'(phy_return_at[c].pop_front());
      if (phy_return[c].size() == 0) begin
        fail($sformatf("ch%0d rddata_en with no read outstanding", c));
      end else begin
        phy_rddata_valid[c] = 1'b1;
        phy_rddata[c] = phy_return[c].pop_front();
      end
    end
  endtask

  task automatic phy_owed(int c);
    if (phy_owed_at[c].size() != 0 && phy_owed_at[c][0] == cycle) begin
      void'(phy_owed_at[c].pop_front());
      phy_rddata_valid[c] = 1'b1;
      phy_rddata[c] = random_word();
      if (rst_n) n_owed++;
    end
  endtask

  task automatic check_mrr(int c);
    if (mrr_valid[c]) begin
      if (mrr_expect[c].size() == 0) begin
        fail($sformatf("ch%0d unexpected mrr result", c));
      end else begin
        mrr_expect_t m = mrr_expect[c].pop_front();
        if (mrr_dst[c] !== m.dst || mrr_rank[c] !== m.rank || mrr_data[c] !== m.data) begin
          fail($sformatf(
               "ch%0d mrr %0d/%0d/%h, expected %0d/%0d/%h",
               c,
               mrr_dst[c],
               mrr_rank[c],
               mrr_data[c],
               m.dst,
               m.rank,
               m.data
               ));
        end
      end
    end
  endtask

  // front end: reads each valid half once, then releases the slot
  task automatic front_end(int p);
    int pick_c;
    int pick_s;
    int pick_h;
    rel_valid[p] = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!rel_valid[p] && slot_busy[p][c][s] && slot_checked[p][c][s] == 2'b11 && chance(
                pct_release
            )) begin
          rel_valid[p] = 1'b1;
          rel_ch[p] = CH_W'(c);
          rel_slot[p] = SLOT_W'(s);
          slot_busy[p][c][s] = 1'b0;
        end
      end
    end

    pick_c = -1;
    pick_s = 0;
    pick_h = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int h = 0; h < 2; h++) begin
          if (pick_c < 0 && slot_busy[p][c][s] && !slot_checked[p][c][s][h]
              && half_valid[p][c][s][h]) begin
            pick_c = c;
            pick_s = s;
            pick_h = h;
          end
        end
      end
    end
    if (pick_c < 0) begin
      return;
    end
    rd_ch[p]   = CH_W'(pick_c);
    rd_slot[p] = SLOT_W'(pick_s);
    rd_half[p] = pick_h[0];
    #1;
    if (rob_bypass[p]) begin
      n_bypass++;
    end
    if (rd_data[p] !== slot_data[p][pick_c][pick_s][pick_h*AXI_DATA_W+:AXI_DATA_W]) begin
      fail($sformatf(
           "port %0d ch%0d slot %0d half %0d (%s issued at %0d) data %h, expected %h",
           p,
           pick_c,
           pick_s,
           pick_h,
           slot_kind[p][pick_c][pick_s].name(),
           slot_issued_at[p][pick_c][pick_s],
           rd_data[p],
           slot_data[p][pick_c][pick_s][pick_h*AXI_DATA_W+:AXI_DATA_W]
           ));
    end
    slot_checked[p][pick_c][pick_s][pick_h] = 1'b1;
  endtask

  // stray halves: a valid half on a slot that holds no read
  task automatic check_half_valid();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (!slot_busy[p][c][s] && half_valid[p][c][s] != 2'b00
              && !(rel_valid[p] && rel_ch[p] == c && rel_slot[p] == s)) begin
            fail($sformatf("port %0d ch%0d slot %0d valid with no read", p, c, s));
          end
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        phy_rddata_valid[c] = 1'b0;
        phy_owed(c);
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        phy_model(c);
        phy_owed(c);
        check_mrr(c);
        free_entries(c);
        drive_beat(c);
        drive_issue(c);
      end
      check_half_valid();
      for (int p = 0; p < NUM_PORTS; p++) begin
        front_end(p);
      end
    end
  end

  function automatic bit drained();
    for (int c = 0; c < NUM_CH; c++) begin
      if (wr_expect[c].size() != 0 || phy_return[c].size() != 0 || mrr_expect[c].size() != 0) begin
        return 1'b0;
      end
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (entry_state[c][i] == ENTRY_READY && entry_issued[c][i]) begin
          return 1'b0;
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (slot_busy[p][c][s]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // reset moves just after a rising edge, away from the negedge driver
  task automatic do_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // reset with the phy out of it: the beats it owes for enables already raised still come
  task automatic reset_phy_kept(int cycles);
    @(posedge clk);
    #1;
    for (int c = 0; c < NUM_CH; c++) begin
      phy_owed_at[c] = phy_return_at[c];
    end
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  task automatic set_timing(int wrlat, int rddata_en, int rdlat);
    timing_t tim;
    tim = '0;
    tim.wrlat = 8'(wrlat);
    tim.rddata_en = 8'(rddata_en);
    tim.rdlat = 8'(rdlat);
    cfg_if.tim = tim;
  endtask

  // random traffic, then a drain in which every expectation must be met
  task automatic run_phase(string name, int cycles);
    int unsigned start = cycle;
    $display("phase %s starts at cycle %0d", name, cycle);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    while (!drained() && cycle - start < cycles + 2000) begin
      @(posedge clk);
    end
    if (!drained()) begin
      fail($sformatf("%s: not drained", name));
    end
    $display(
        "phase %s: wr %0d mwr %0d rd %0d fwd %0d (after wr %0d) mrr %0d bypass %0d fast reuse %0d",
        name, n_wr, n_mwr, n_rd, n_fwd, n_fwd_after_wr, n_mrr, n_bypass, n_reuse_fast);
  endtask

  initial begin
    cfg_if.cfg = '0;
    cfg_if.active_sp = '0;
    set_timing(5, 8, 4);
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "datapath";
    end
    cycle = 0;
    errors = 0;
    traffic_on = 0;
    n_owed = 0;
    pct_write = 40;
    pct_read = 60;
    pct_beat = 80;
    pct_release = 70;
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (test_name == "datapath_reset_owed") begin
      // reads in flight with long latencies, a two-cycle reset, and the owed beats after it
      set_timing(5, 4, 20);
      pct_write = 0;
      pct_read  = 100;
      traffic_on = 1;
      repeat (400) @(posedge clk);
      reset_phy_kept(2);
      traffic_on = 0;
      repeat (40) @(posedge clk);
      if (phy_owed_at[0].size() != 0 || phy_owed_at[1].size() != 0) fail("owed beats not returned");
      if (n_owed < 20) fail($sformatf("only %0d owed beats after the reset", n_owed));
      pct_write = 40;
      pct_read  = 60;
      run_phase("after_owed", 2000);
      if (errors == 0) $display("TEST %s PASSED", test_name);
      else $display("TEST %s FAILED with %0d errors", test_name, errors);
      $finish;
    end

    // test-plan profile
    run_phase("profile", 3000);

    // shortest latencies, bypassed wheels
    do_reset(3);
    set_timing(1, 1, 0);
    run_phase("short", 2000);

    // slower set points of the test plan
    do_reset(3);
    set_timing(3, 4, 3);
    run_phase("half_rate", 2000);

    do_reset(3);
    set_timing(2, 2, 2);
    run_phase("quarter_rate", 2000);

    // long write latency, deepest tag fifo in use
    do_reset(3);
    set_timing(255, 20, 10);
    run_phase("long", 3000);

    // reset in mid-traffic, then traffic in the first cycle after it
    set_timing(5, 8, 4);
    traffic_on = 1;
    repeat (200) @(posedge clk);
    do_reset(1);
    run_phase("after_reset", 2000);

    // slow front end, the reorder slots fill
    pct_release = 5;
    pct_read = 100;
    run_phase("slots_full", 2000);

    if (n_fwd == 0 || n_mrr == 0 || n_bypass == 0 || n_fwd_after_wr == 0 || n_reuse_fast == 0) begin
      fail("a case was never reached");
    end
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
    end else begin
      $display("TEST %s FAILED with %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
