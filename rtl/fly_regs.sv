module fly_regs
  import fly_pkg::*;
(
  input  logic                                   clk,
  input  logic                                   rst_n,
  input  logic                                   psel,
  input  logic                                   penable,
  input  logic                                   pwrite,
  input  logic                [  APB_ADDR_W-1:0] paddr,
  input  logic                [  APB_DATA_W-1:0] pwdata,
  input  logic                [APB_DATA_W/8-1:0] pstrb,
  input  logic                [             2:0] pprot,
  output logic                [  APB_DATA_W-1:0] prdata,
  output logic                                   pready,
  output logic                                   pslverr,
         fly_cfg_if.regs                         cfg,
         fly_seq_regs_if.regs                    seq,
         fly_status_if.sink                      status [NUM_CH],
  output logic                                   irq
);

  localparam int MAP_PER_WORD = 6;
  localparam int DEBT_W = 4;
  localparam int RDQ_CNT_W = RDQ_IDX_W + 1;
  localparam int WRQ_CNT_W = WRQ_IDX_W + 1;
  localparam int QS_RD_W = 6;
  localparam int QS_WR_W = 5;
  localparam logic [APB_ADDR_W-1:0] TBANK_END = REG_TBANK0 + APB_ADDR_W'(NUM_SP) * REG_TBANK_STEP;

  // reset map: COL0..5 = 1..6, BANK0..2 = 7..9, ROW0..15 = 10..25, RANK = 26, ROW16..17 = 27..28,
  // CH = 0. The rank bit sits above the 16 row bits of the reset ROW_BITS, so every chunk below a
  // capacity of 2 GiB (one rank) or 4 GiB (two ranks) has its own place.
  function automatic logic [MAP_SEL_W-1:0] map_reset(int field);
    logic [MAP_SEL_W-1:0] source;
    if (field < MAP_ROW0) begin
      source = MAP_SEL_W'(field + 1);
    end else if (field < MAP_ROW0 + 16) begin
      source = MAP_SEL_W'(field + 4);
    end else if (field < MAP_BANK0) begin
      source = MAP_SEL_W'(field + 5);
    end else if (field < MAP_RANK) begin
      source = MAP_SEL_W'(field - 17);
    end else if (field == MAP_RANK) begin
      source = MAP_SEL_W'(26);
    end else begin
      source = '0;
    end
    return source;
  endfunction

  // apb phases
  logic                                             access;
  logic                                             uc_data_sel;
  logic                                             uc_read_first;
  logic                                             uc_wait_q;
  logic                                             uc_read_ok_q;
  logic                                             setup;
  logic                                             uc_sel_q;
  logic                                             setup_error_q;
  logic                                             done;
  logic                                             wr;
  logic                                             rd_data_phase;
  logic                                             unmapped;
  logic                                             read_only;
  logic                                             uc_allowed;
  logic                                             refused;
  logic                                             error;
  logic                                             setup_read;
  logic [APB_DATA_W-1:0]                            read_data;
  logic [APB_DATA_W-1:0]                            rdata_q;

  // registers
  logic                                             traffic_en_q;
  logic                                             cfg_hold_q;
  logic                                             two_ranks_q;
  logic                                             byte_mode_q;
  logic                                             ref_per_bank_q;
  logic [           4:0]                            row_bits_q;
  logic [          14:0]                            capacity_q;
  logic [MAP_FIELDS-1:0][MAP_SEL_W-1:0]             map_q;
  logic [    BANK_W-1:0]                            xor_en_q;
  logic [    BANK_W-1:0][          4:0]             xor_row_q;
  logic [           9:0]                            age_cap_q;
  logic [           4:0]                            wr_hi_q;
  logic [           4:0]                            wr_lo_q;
  logic [           9:0]                            idle_close_q;
  logic [           3:0]                            qos_thr_q;
  logic [           3:0]                            postpone_max_q;
  logic [           3:0]                            pullin_max_q;
  logic [          15:0]                            mr4_interval_q;
  logic [           9:0]                            pd_idle_q;
  logic [          15:0]                            sr_idle_q;
  logic [ NUM_RANKS-1:0]                            sr_req_q;
  logic [          31:0]                            mr4_table_q;
  logic [ UC_ADDR_W-1:0]                            seq_start_q;
  logic [    NUM_SP-1:0][UC_ADDR_W-1:0]             fc_entry_q;
  logic [ UC_ADDR_W-1:0]                            phyupd_entry_q;
  logic [ UC_ADDR_W-1:0]                            uc_addr_q;
  logic [     IRQ_W-1:0]                            irq_status_q;
  logic [     IRQ_W-1:0]                            irq_enable_q;

  // load port and sequencer requests
  logic                                             uc_wr_q;
  logic [ UC_ADDR_W-1:0]                            uc_wr_addr_q;
  logic [      UC_W-1:0]                            uc_wdata_q;
  logic                                             sw_start_q;
  logic                                             fc_reg_req_q;
  logic [      SP_W-1:0]                            fc_reg_sp_q;

  // timing banks
  logic                                             tbank_sel;
  logic [      SP_W-1:0]                            tbank_index;
  logic [           3:0]                            tbank_word;
  logic [APB_DATA_W-1:0]                            tbank_rdata;
  logic                                             tbank_mapped;
  logic                                             tbank_refused;

  // status
  logic [    NUM_CH-1:0][NUM_RANKS-1:0][DEBT_W-1:0] debt;
  logic [    NUM_CH-1:0]                            derate;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0]             pd;
  logic [    NUM_CH-1:0][NUM_RANKS-1:0]             sr;
  logic [    NUM_CH-1:0][RDQ_CNT_W-1:0]             rdq_count;
  logic [    NUM_CH-1:0][WRQ_CNT_W-1:0]             wrq_count;
  logic [    NUM_CH-1:0]                            ev_overtemp;
  logic [    NUM_CH-1:0]                            ev_overdue;
  logic [     IRQ_W-1:0]                            irq_set;
  logic [     IRQ_W-1:0]                            irq_clear;

  // strobes and protection are ignored
  logic                                             unused_apb;

  assign unused_apb = ^{pstrb, pprot};

  // Q_STATUS fields keep their places at every queue depth
  if ((RDQ_CNT_W > QS_RD_W) || (WRQ_CNT_W > QS_WR_W)) begin : g_bad_queue_depth
    $error("fly_regs: a queue count does not fit its Q_STATUS field");
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_status
    assign debt[c]        = status[c].debt;
    assign derate[c]      = status[c].derate;
    assign pd[c]          = status[c].pd;
    assign sr[c]          = status[c].sr;
    assign rdq_count[c]   = status[c].rdq_count;
    assign wrq_count[c]   = status[c].wrq_count;
    assign ev_overtemp[c] = status[c].ev_overtemp;
    assign ev_overdue[c]  = status[c].ev_overdue;
  end

  // access decode
  // a UC_DATA read waits one cycle for the microcode ram
  assign setup         = psel && !penable;
  assign access        = psel && penable;
  assign uc_data_sel   = (paddr == REG_UC_DATA);
  assign uc_read_first = access && !pwrite && uc_sel_q && !uc_wait_q;
  assign rd_data_phase = access && !pwrite && uc_sel_q && uc_wait_q;
  assign done          = access && !uc_read_first && rst_n;
  assign wr            = done && pwrite && !error;
  assign uc_allowed    = cfg_hold_q && seq.idle;

  assign tbank_sel     = (paddr >= REG_TBANK0) && (paddr < TBANK_END);
  assign tbank_index   = SP_W'((paddr - REG_TBANK0) >> 6);
  assign tbank_word    = paddr[5:2];

  always_comb begin
    unmapped  = 1'b0;
    read_only = 1'b0;
    if (paddr[1:0] != 2'b00) begin
      unmapped = 1'b1;
    end else if (tbank_sel) begin
      unmapped = !tbank_mapped;
    end else begin
      unique case (paddr)
        REG_CTRL, REG_DEV, REG_CAPACITY, REG_MAP0, REG_MAP1, REG_MAP2, REG_MAP3, REG_MAP4,
        REG_BANK_XOR, REG_SCHED0, REG_SCHED1, REG_REF, REG_PWR, REG_PWR_CTRL, REG_MR4_TABLE,
        REG_SEQ_CTRL, REG_SEQ_START, REG_SEQ_ENTRY01, REG_SEQ_ENTRY2U, REG_UC_ADDR, REG_UC_DATA,
        REG_IRQ_STATUS, REG_IRQ_ENABLE: begin
          unmapped = 1'b0;
        end
        REG_STATUS, REG_REF_STATUS, REG_SEQ_RESULT, REG_Q_STATUS, REG_ID: begin
          read_only = 1'b1;
        end
        default: begin
          unmapped = 1'b1;
        end
      endcase
    end
  end

  // the address decode and the write rules are settled in the setup cycle, which keeps them off pslverr
  // they are taken in reset too, so an access phase in the first cycle after reset finds its decode
  assign refused = (tbank_sel && tbank_refused) || (uc_data_sel && pwrite && !uc_allowed);

  always_ff @(posedge clk) begin
    if (setup) begin
      uc_sel_q      <= uc_data_sel;
      setup_error_q <= unmapped || (pwrite && read_only) || refused;
    end
  end

  assign error = setup_error_q || (rd_data_phase && !uc_read_ok_q);

  // uc read wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_wait_q    <= 1'b0;
      uc_read_ok_q <= 1'b0;
    end else begin
      uc_wait_q    <= uc_read_first;
      uc_read_ok_q <= uc_read_first && uc_allowed;
    end
  end

  // read mux
  always_comb begin
    read_data = '0;
    if (tbank_sel) begin
      read_data = tbank_rdata;
    end else begin
      unique case (paddr)
        REG_CTRL: read_data = {30'd0, cfg_hold_q, traffic_en_q};
        REG_DEV: read_data = {19'd0, row_bits_q, 5'd0, ref_per_bank_q, byte_mode_q, two_ranks_q};
        REG_CAPACITY: read_data = {17'd0, capacity_q};
        REG_MAP0: read_data = {2'd0, map_q[5:0]};
        REG_MAP1: read_data = {2'd0, map_q[11:6]};
        REG_MAP2: read_data = {2'd0, map_q[17:12]};
        REG_MAP3: read_data = {2'd0, map_q[23:18]};
        REG_MAP4: read_data = {7'd0, map_q[28:24]};
        REG_BANK_XOR: begin
          for (int b = 0; b < BANK_W; b++) begin
            read_data[8*b+:8] = {xor_en_q[b], 2'd0, xor_row_q[b]};
          end
        end
        REG_SCHED0: read_data = {3'd0, wr_lo_q, 3'd0, wr_hi_q, 6'd0, age_cap_q};
        REG_SCHED1: read_data = {12'd0, qos_thr_q, 6'd0, idle_close_q};
        REG_REF: read_data = {mr4_interval_q, 8'd0, pullin_max_q, postpone_max_q};
        REG_PWR: read_data = {sr_idle_q, 6'd0, pd_idle_q};
        REG_PWR_CTRL: read_data = {30'd0, sr_req_q};
        REG_MR4_TABLE: read_data = mr4_table_q;
        REG_SEQ_START: read_data = {22'd0, seq_start_q};
        REG_SEQ_ENTRY01: read_data = {6'd0, fc_entry_q[1], 6'd0, fc_entry_q[0]};
        REG_SEQ_ENTRY2U: read_data = {6'd0, phyupd_entry_q, 6'd0, fc_entry_q[2]};
        REG_UC_ADDR: read_data = {22'd0, uc_addr_q};
        REG_STATUS: begin
          read_data = {6'd0, seq.pc, 11'd0, seq.owns_bus, seq.halted, seq.idle, cfg.active_sp};
        end
        REG_REF_STATUS: read_data = {6'd0, sr, pd, derate, debt};
        REG_SEQ_RESULT: read_data = seq.result;
        REG_IRQ_STATUS: read_data = {27'd0, irq_status_q};
        REG_IRQ_ENABLE: read_data = {27'd0, irq_enable_q};
        REG_Q_STATUS: begin
          read_data = {
            3'd0,
            QS_WR_W'(wrq_count[1]),
            3'd0,
            QS_WR_W'(wrq_count[0]),
            2'd0,
            QS_RD_W'(rdq_count[1]),
            2'd0,
            QS_RD_W'(rdq_count[0])
          };
        end
        REG_ID: read_data = FLY_ID;
        default: read_data = '0;
      endcase
    end
  end

  // read data is taken at the end of the setup phase, so the mux stays off the port paths, and it is cleared
  // after the access phase, which always follows
  assign setup_read = setup && !pwrite && !uc_data_sel;

  always_ff @(posedge clk) begin
    rdata_q <= (setup_read && !unmapped) ? read_data : '0;
  end

  assign prdata  = (rdata_q | (uc_read_ok_q ? seq.uc_rdata : '0)) & {APB_DATA_W{rst_n}};
  assign pready  = !uc_read_first && rst_n;
  assign pslverr = done && error;

  // control and configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      traffic_en_q   <= 1'b0;
      cfg_hold_q     <= 1'b0;
      two_ranks_q    <= 1'b0;
      byte_mode_q    <= 1'b0;
      ref_per_bank_q <= 1'b0;
      row_bits_q     <= 5'd16;
      capacity_q     <= 15'h0800;
      xor_en_q       <= '0;
      xor_row_q      <= '0;
      age_cap_q      <= 10'd256;
      wr_hi_q        <= 5'd12;
      wr_lo_q        <= 5'd4;
      idle_close_q   <= 10'd64;
      qos_thr_q      <= 4'd12;
      postpone_max_q <= 4'd8;
      pullin_max_q   <= 4'd2;
      mr4_interval_q <= '0;
      pd_idle_q      <= '0;
      sr_idle_q      <= '0;
      sr_req_q       <= '0;
      mr4_table_q    <= 32'hc401_2333;
      seq_start_q    <= '0;
      fc_entry_q     <= '0;
      phyupd_entry_q <= '0;
      irq_enable_q   <= '0;
    end else if (wr) begin
      unique case (paddr)
        REG_CTRL: begin
          traffic_en_q <= pwdata[0];
          cfg_hold_q   <= pwdata[1];
        end
        REG_DEV: begin
          two_ranks_q    <= pwdata[0];
          byte_mode_q    <= pwdata[1];
          ref_per_bank_q <= pwdata[2];
          row_bits_q     <= pwdata[12:8];
        end
        REG_CAPACITY:   capacity_q <= pwdata[14:0];
        REG_BANK_XOR: begin
          for (int b = 0; b < BANK_W; b++) begin
            xor_row_q[b] <= pwdata[8*b+:5];
            xor_en_q[b]  <= pwdata[8*b+7];
          end
        end
        REG_SCHED0: begin
          age_cap_q <= pwdata[9:0];
          wr_hi_q   <= pwdata[20:16];
          wr_lo_q   <= pwdata[28:24];
        end
        REG_SCHED1: begin
          idle_close_q <= pwdata[9:0];
          qos_thr_q    <= pwdata[19:16];
        end
        REG_REF: begin
          postpone_max_q <= pwdata[3:0];
          pullin_max_q   <= pwdata[7:4];
          mr4_interval_q <= pwdata[31:16];
        end
        REG_PWR: begin
          pd_idle_q <= pwdata[9:0];
          sr_idle_q <= pwdata[31:16];
        end
        REG_PWR_CTRL:   sr_req_q <= pwdata[NUM_RANKS-1:0];
        REG_MR4_TABLE:  mr4_table_q <= pwdata;
        REG_SEQ_START:  seq_start_q <= pwdata[UC_ADDR_W-1:0];
        REG_SEQ_ENTRY01: begin
          fc_entry_q[0] <= pwdata[UC_ADDR_W-1:0];
          fc_entry_q[1] <= pwdata[16+:UC_ADDR_W];
        end
        REG_SEQ_ENTRY2U: begin
          fc_entry_q[2]  <= pwdata[UC_ADDR_W-1:0];
          phyupd_entry_q <= pwdata[16+:UC_ADDR_W];
        end
        REG_IRQ_ENABLE: irq_enable_q <= pwdata[IRQ_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // address map fields
  for (genvar k = 0; k < MAP_FIELDS; k++) begin : g_map
    localparam logic [APB_ADDR_W-1:0] MAP_ADDR = REG_MAP0 + APB_ADDR_W'(4 * (k / MAP_PER_WORD));
    localparam int MAP_LSB = MAP_SEL_W * (k % MAP_PER_WORD);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        map_q[k] <= map_reset(k);
      end else if (wr && (paddr == MAP_ADDR)) begin
        map_q[k] <= pwdata[MAP_LSB+:MAP_SEL_W];
      end
    end
  end

  // microcode address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_addr_q <= '0;
    end else if (wr && (paddr == REG_UC_ADDR)) begin
      uc_addr_q <= pwdata[UC_ADDR_W-1:0];
    end else if ((wr && uc_data_sel) || (rd_data_phase && uc_read_ok_q)) begin
      uc_addr_q <= uc_addr_q + 1'b1;
    end
  end

  // microcode writes go to the ram a cycle after the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_wr_q <= 1'b0;
    end else begin
      uc_wr_q <= wr && uc_data_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_wr_addr_q <= '0;
      uc_wdata_q   <= '0;
    end else if (wr && uc_data_sel) begin
      uc_wr_addr_q <= uc_addr_q;
      uc_wdata_q   <= pwdata;
    end
  end

  // sequencer events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw_start_q   <= 1'b0;
      fc_reg_req_q <= 1'b0;
      fc_reg_sp_q  <= '0;
    end else begin
      sw_start_q   <= wr && (paddr == REG_SEQ_CTRL) && pwdata[0];
      fc_reg_req_q <= wr && (paddr == REG_SEQ_CTRL) && pwdata[1];
      if (wr && (paddr == REG_SEQ_CTRL) && pwdata[1]) begin
        fc_reg_sp_q <= pwdata[3:2];
      end
    end
  end

  // interrupts
  assign irq_set[IRQ_FC_DONE]     = seq.ev_fc_done;
  assign irq_set[IRQ_FC_ABORT]    = seq.ev_fc_abort;
  assign irq_set[IRQ_SEQ_FAULT]   = seq.ev_fault;
  assign irq_set[IRQ_OVERTEMP]    = |ev_overtemp;
  assign irq_set[IRQ_REF_OVERDUE] = |ev_overdue;
  assign irq_clear                = (wr && (paddr == REG_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq = (|(irq_status_q & irq_enable_q)) && rst_n;

  // timing banks
  fly_regs_tim u_tim (
    .clk       (clk),
    .rst_n     (rst_n),
    .access    (wr && tbank_sel),
    .write     (pwrite),
    .bank      (tbank_index),
    .word      (tbank_word),
    .wdata     (pwdata),
    .rdata     (tbank_rdata),
    .mapped    (tbank_mapped),
    .refused   (tbank_refused),
    .traffic_en(traffic_en_q),
    .cfg_hold  (cfg_hold_q),
    .seq_idle  (seq.idle),
    .swap_valid(seq.swap_valid),
    .swap_sp   (seq.swap_sp),
    .active_sp (cfg.active_sp),
    .tim       (cfg.tim)
  );

  // configuration to the units
  always_comb begin
    cfg.cfg              = '0;
    cfg.cfg.traffic_en   = traffic_en_q;
    cfg.cfg.cfg_hold     = cfg_hold_q;
    cfg.cfg.two_ranks    = two_ranks_q;
    cfg.cfg.byte_mode    = byte_mode_q;
    cfg.cfg.ref_per_bank = ref_per_bank_q;
    cfg.cfg.row_bits     = row_bits_q;
    cfg.cfg.map_sel      = map_q;
    cfg.cfg.xor_en       = xor_en_q;
    cfg.cfg.xor_row      = xor_row_q;
    cfg.cfg.capacity_mb  = capacity_q;
    cfg.cfg.age_cap      = age_cap_q;
    cfg.cfg.wr_hi        = wr_hi_q;
    cfg.cfg.wr_lo        = wr_lo_q;
    cfg.cfg.idle_close   = idle_close_q;
    cfg.cfg.qos_thr      = qos_thr_q;
    cfg.cfg.postpone_max = postpone_max_q;
    cfg.cfg.pullin_max   = pullin_max_q;
    cfg.cfg.mr4_interval = mr4_interval_q;
    cfg.cfg.pd_idle      = pd_idle_q;
    cfg.cfg.sr_idle      = sr_idle_q;
    cfg.cfg.sr_req       = sr_req_q;
    cfg.cfg.mr4_table    = mr4_table_q;
  end

  // sequencer port
  assign seq.uc_wr         = uc_wr_q;
  assign seq.uc_rd         = uc_read_first && uc_allowed;
  assign seq.uc_addr       = uc_wr_q ? uc_wr_addr_q : uc_addr_q;
  assign seq.uc_wdata      = uc_wdata_q;
  assign seq.sw_start      = sw_start_q;
  assign seq.sw_start_addr = seq_start_q;
  assign seq.fc_reg_req    = fc_reg_req_q;
  assign seq.fc_reg_sp     = fc_reg_sp_q;
  assign seq.fc_entry      = fc_entry_q;
  assign seq.phyupd_entry  = phyupd_entry_q;

endmodule
