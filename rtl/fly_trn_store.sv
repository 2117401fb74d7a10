module fly_trn_store
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,

  fly_trn_cfg_if.sink    cfg,
  fly_trn_code_if.store  eye_code,
  fly_trn_code_if.store  trk_code,
  fly_trn_win_if.store   win,
  fly_trn_trial_if.store trial,
  fly_trn_ld_if.store    ld,
  fly_trn_drift_if.store drift,
  fly_trn_mon_if.sink    mon,
  fly_trn_codes_if.store codes,
  fly_trn_stat_if.store  stat
);

  localparam int BYTES = STORE_DATA_W / 8;
  localparam int SP_WORDS = NUM_CH * NUM_RANKS * STORE_WORDS;
  localparam int SP_IDX_W = $clog2(SP_WORDS);
  localparam int FILL_WORDS = NUM_SP * SP_WORDS;
  localparam int STEP_W = $clog2(FILL_WORDS + 1);
  localparam int DIE_W = CH_W + RANK_W + LANE_W;
  localparam int LAST_DIE = NUM_CH * NUM_RANKS * LANES - 1;
  localparam int SUM_W = OFF_W + 1;
  localparam int KIND_W = 2;
  localparam int TAG_W = DIE_W + KIND_W;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(CODE_MAX);

  typedef enum logic [2:0] {
    S_IDLE      = 3'd0,
    S_ACCESS    = 3'd1,
    S_MERGE     = 3'd2,
    S_LOAD      = 3'd3,
    S_OFFSETS   = 3'd4,
    S_WRITEBACK = 3'd5,
    S_FILL      = 3'd6
  } state_e;

  // the three offsets of a lane
  typedef enum logic [KIND_W-1:0] {
    K_WRITE = 2'd0,
    K_READ  = 2'd1,
    K_GATE  = 2'd2
  } kind_e;

  // word image of one rank's codes
  function automatic logic [STORE_DATA_W-1:0] get_word(rank_codes_t src,
                                                       logic [STORE_WORD_W-1:0] word);
    logic [STORE_DATA_W-1:0] data;
    data = '0;
    case (word)
      STORE_WORD_W'(W_RD_DQ0): data = src.rd_dq[0][LANE_DQ-1:0];
      STORE_WORD_W'(W_RD_DQ1): data = src.rd_dq[1][LANE_DQ-1:0];
      STORE_WORD_W'(W_WR_DQ0): data = src.wr_dq[0][LANE_DQ-1:0];
      STORE_WORD_W'(W_WR_DQ1): data = src.wr_dq[1][LANE_DQ-1:0];
      STORE_WORD_W'(W_DMI_DQS): begin
        data = {src.gate[1], src.gate[0], src.wr_dqs[1], src.wr_dqs[0],
                src.wr_dq[1][LANE_DQ], src.wr_dq[0][LANE_DQ],
                src.rd_dq[1][LANE_DQ], src.rd_dq[0][LANE_DQ]};
      end
      STORE_WORD_W'(W_READ): begin
        data[5*CODE_W-1:0] = {src.vref_dq, src.rd_vref[1], src.rd_vref[0],
                              src.rd_dqs[1], src.rd_dqs[0]};
      end
      STORE_WORD_W'(W_DIE): data = {src.e0_rd[1], src.e0_rd[0], src.d0[1], src.d0[0]};
      default: begin
        data[3*CODE_W+2*PS_W-1:0] = {src.e0_gate[1], src.e0_gate[0], src.vref_ca, src.cs, src.ca};
      end
    endcase
    return data;
  endfunction

  function automatic logic [STORE_DATA_W-1:0] merge_bytes(logic [STORE_DATA_W-1:0] old,
                                                          logic [STORE_DATA_W-1:0] data,
                                                          logic [BYTES-1:0] mask);
    logic [STORE_DATA_W-1:0] merged;
    merged = old;
    for (int b = 0; b < BYTES; b++) begin
      if (mask[b]) begin
        merged[b*8+:8] = data[b*8+:8];
      end
    end
    return merged;
  endfunction

  // bytes of a word written where mask is set, reserved bytes dropped
  function automatic rank_codes_t put_word(rank_codes_t src, logic [STORE_WORD_W-1:0] word,
                                           logic [STORE_DATA_W-1:0] data, logic [BYTES-1:0] mask);
    logic [STORE_DATA_W-1:0] merged;
    rank_codes_t             result;
    merged = merge_bytes(get_word(src, word), data, mask);
    result = src;
    case (word)
      STORE_WORD_W'(W_RD_DQ0): result.rd_dq[0][LANE_DQ-1:0] = merged;
      STORE_WORD_W'(W_RD_DQ1): result.rd_dq[1][LANE_DQ-1:0] = merged;
      STORE_WORD_W'(W_WR_DQ0): result.wr_dq[0][LANE_DQ-1:0] = merged;
      STORE_WORD_W'(W_WR_DQ1): result.wr_dq[1][LANE_DQ-1:0] = merged;
      STORE_WORD_W'(W_DMI_DQS): begin
        {result.gate[1], result.gate[0], result.wr_dqs[1], result.wr_dqs[0],
         result.wr_dq[1][LANE_DQ], result.wr_dq[0][LANE_DQ],
         result.rd_dq[1][LANE_DQ], result.rd_dq[0][LANE_DQ]} = merged;
      end
      STORE_WORD_W'(W_READ): begin
        {result.vref_dq, result.rd_vref[1], result.rd_vref[0], result.rd_dqs[1],
         result.rd_dqs[0]} = merged[5*CODE_W-1:0];
      end
      STORE_WORD_W'(W_DIE): {result.e0_rd[1], result.e0_rd[0], result.d0[1], result.d0[0]} = merged;
      default: begin
        {result.e0_gate[1], result.e0_gate[0], result.vref_ca, result.cs, result.ca} =
            merged[3*CODE_W+2*PS_W-1:0];
      end
    endcase
    return result;
  endfunction

  // trained code plus a signed offset, before the clamp
  function automatic logic signed [SUM_W-1:0] code_sum(logic [CODE_W-1:0] code,
                                                       logic [OFF_W-1:0] offset);
    return $signed({{(SUM_W - CODE_W) {1'b0}}, code}) + $signed({offset[OFF_W-1], offset});
  endfunction

  function automatic logic [CODE_W-1:0] clamp_code(logic [CODE_W-1:0] code, logic [OFF_W-1:0] offset);
    logic signed [SUM_W-1:0] sum;
    sum = code_sum(code, offset);
    if (sum < 0) begin
      return '0;
    end else if (sum > SUM_MAX) begin
      return CODE_W'(CODE_MAX);
    end
    return sum[CODE_W-1:0];
  endfunction

  function automatic rank_codes_t track(rank_codes_t trained, rank_offs_t offs);
    rank_codes_t result;
    result = trained;
    for (int l = 0; l < LANES; l++) begin
      result.rd_dqs[l] = clamp_code(trained.rd_dqs[l], offs.rd_dqs[l]);
      result.gate[l]   = clamp_code(trained.gate[l], offs.gate[l]);
      for (int b = 0; b < LANE_BITS; b++) begin
        result.wr_dq[l][b] = clamp_code(trained.wr_dq[l][b], offs.wr_dq[l]);
      end
    end
    return result;
  endfunction

  function automatic rank_offs_t put_offset(rank_offs_t offs, kind_e kind, logic [LANE_W-1:0] lane,
                                            logic [OFF_W-1:0] value);
    rank_offs_t result;
    result = offs;
    case (kind)
      K_READ: result.rd_dqs[lane] = value;
      K_GATE: result.gate[lane] = value;
      default: result.wr_dq[lane] = value;
    endcase
    return result;
  endfunction

  state_e                                        state_q;
  logic [STEP_W-1:0]                             step_q;
  logic                                          fill_pend_q;
  logic [SP_W-1:0]                               active_sp_q;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]       act_q;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]       act_d;
  rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0]        offs_q;
  rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0]        offs_d;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]       tracked_d;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]       tracked_q;
  rank_codes_t                                   def_codes;
  logic [SP_WORDS-1:0]                           dirty_q;

  // pending ram access: a code read-modify-write or a window access
  logic                                          op_write_q;
  logic                                          op_rmw_q;
  logic [STORE_ADDR_W-1:0]                       op_addr_q;
  logic [STORE_DATA_W-1:0]                       op_data_q;
  logic [BYTES-1:0]                              op_mask_q;

  logic [SP_W-1:0]                               ld_sp_q;
  logic                                          partial_q;
  logic                                          ld_done_q;
  logic                                          win_done_q;
  logic [STORE_DATA_W-1:0]                       win_rdata_q;

  // defaults of the fill
  always_comb begin
    def_codes         = '0;
    def_codes.ca      = cfg.cfg.def_ca;
    def_codes.cs      = cfg.cfg.def_cs;
    def_codes.vref_ca = cfg.cfg.def_vref_ca;
    def_codes.vref_dq = cfg.cfg.def_vref_dq;
    for (int l = 0; l < LANES; l++) begin
      def_codes.wr_dqs[l]  = cfg.cfg.def_wr_dqs;
      def_codes.gate[l]    = cfg.cfg.def_gate;
      def_codes.rd_dqs[l]  = cfg.cfg.def_rd_dqs;
      def_codes.rd_vref[l] = cfg.cfg.def_rd_vref;
      for (int b = 0; b < LANE_BITS; b++) begin
        def_codes.rd_dq[l][b] = cfg.cfg.def_dq;
        def_codes.wr_dq[l][b] = cfg.cfg.def_dq;
      end
    end
  end

  // arbitration: load or write-back, fill, eye finder, tracker, window
  logic idle;
  logic ld_go;
  logic fill_go;
  logic code_ok;
  logic code_go;
  logic win_go;

  // nothing is taken while in reset
  assign idle    = rst_n && (state_q == S_IDLE);
  assign ld_go   = idle && ld.req && !ld_done_q;
  assign fill_go = idle && fill_pend_q && !ld_go;
  assign code_ok = idle && !(ld.req && !ld_done_q) && !fill_pend_q;
  assign win_go  = code_ok && !eye_code.valid && !trk_code.valid && win.req && !win_done_q;

  // code writes of the eye finder and the tracker
  logic [STORE_ADDR_W-1:0]  cw_addr;
  logic [CH_W-1:0]          cw_ch;
  logic [RANK_W-1:0]        cw_rank;
  logic [STORE_WORD_W-1:0]  cw_word;
  logic                     cw_active;
  logic [BYTES-1:0]         cw_mask;
  logic [STORE_DATA_W-1:0]  cw_data;
  logic [KIND_W-1:0]        cw_kind;
  logic [LANE_W-1:0]        cw_lane;
  logic                     cw_ref;
  logic [STORE_WORD_W-1:0]  cw_ref_word;
  logic [PS_W-1:0]          cw_ref_value;
  logic                     cw_off_en;
  logic [OFF_W-1:0]         cw_off_new;

  fly_trn_store_code #(
    .KIND_W(KIND_W)
  ) u_code (
    .clk      (clk),
    .rst_n    (rst_n),
    .accept   (code_ok),
    .eye_code (eye_code),
    .trk_code (trk_code),
    .active_sp(active_sp_q),
    .active   (act_q),
    .offs     (offs_q),
    .drift    (drift),
    .take     (code_go),
    .to_active(cw_active),
    .addr     (cw_addr),
    .mask     (cw_mask),
    .data     (cw_data),
    .kind     (cw_kind),
    .lane     (cw_lane),
    .ref_en   (cw_ref),
    .ref_word (cw_ref_word),
    .ref_value(cw_ref_value),
    .offset_en(cw_off_en),
    .offset   (cw_off_new)
  );

  assign {cw_ch, cw_rank, cw_word} = cw_addr[SP_IDX_W-1:0];

  // window access
  logic [SP_W-1:0]          win_sp;
  logic [CH_W-1:0]          win_ch;
  logic [RANK_W-1:0]        win_rank;
  logic [STORE_WORD_W-1:0]  win_word;
  logic                     win_active;

  assign {win_sp, win_ch, win_rank, win_word} = win.addr;
  assign win_active = (win_sp == active_sp_q);

  // ram signals
  logic                     ram_en;
  logic                     ram_we;
  logic [STORE_ADDR_W-1:0]  ram_addr;
  logic [STORE_DATA_W-1:0]  ram_wdata;
  logic [STORE_DATA_W-1:0]  ram_rdata;

  // one write port into the active registers
  logic                     aw_en;
  logic                     aw_user;
  logic                     aw_ref;
  logic [CH_W-1:0]          aw_ch;
  logic [RANK_W-1:0]        aw_rank;
  logic [STORE_WORD_W-1:0]  aw_word;
  logic [BYTES-1:0]         aw_mask;
  logic [STORE_DATA_W-1:0]  aw_data;
  logic [SP_IDX_W-1:0]      load_idx;
  rank_codes_t              aw_next;

  assign load_idx = SP_IDX_W'(step_q - 1'b1);

  always_comb begin
    aw_en   = 1'b0;
    aw_user = 1'b0;
    aw_ref  = 1'b0;
    aw_ch   = cw_ch;
    aw_rank = cw_rank;
    aw_word = cw_word;
    aw_mask = cw_mask;
    aw_data = cw_data;
    if (code_go && cw_active) begin
      aw_en   = (cw_mask != '0) || cw_ref;
      aw_user = aw_en;
      aw_ref  = cw_ref;
    end else if (win_go && win_active && win.write) begin
      aw_en   = 1'b1;
      aw_user = 1'b1;
      aw_ch   = win_ch;
      aw_rank = win_rank;
      aw_word = win_word;
      aw_mask = '1;
      aw_data = win.wdata;
    end else if (rst_n && (state_q == S_LOAD) && (step_q != '0)) begin
      aw_en                     = 1'b1;
      {aw_ch, aw_rank, aw_word} = load_idx;
      aw_mask                   = '1;
      aw_data                   = ram_rdata;
    end
  end

  // word write, then the reference a trained code takes
  always_comb begin
    aw_next = put_word(act_q[aw_ch][aw_rank], aw_word, aw_data, aw_mask);
    if (aw_ref) begin
      case (kind_e'(cw_kind))
        K_READ: aw_next.e0_rd[cw_lane] = cw_ref_value;
        K_GATE: aw_next.e0_gate[cw_lane] = cw_ref_value;
        default: aw_next.d0[cw_lane] = cw_ref_value;
      endcase
    end
  end

  // offsets of a load, one a cycle through the scale pipeline
  logic                     off_issue_q;
  logic [DIE_W-1:0]         off_die_q;
  kind_e                    off_kind_q;
  logic [CH_W-1:0]          off_ch;
  logic [RANK_W-1:0]        off_rank;
  logic [LANE_W-1:0]        off_lane;
  logic                     off_signed;
  logic                     off_zero;
  logic [PS_W-1:0]          off_value;
  logic [PS_W-1:0]          off_ref;
  logic [SCALE_W-1:0]       off_scale;
  logic                     res_valid;
  logic [TAG_W-1:0]         res_tag;
  logic [OFF_W-1:0]         res_offset;
  logic [CH_W-1:0]          res_ch;
  logic [RANK_W-1:0]        res_rank;
  logic [LANE_W-1:0]        res_lane;
  logic [KIND_W-1:0]        res_kind;
  logic                     res_last;

  assign {off_ch, off_rank, off_lane} = off_die_q;
  assign {res_ch, res_rank, res_lane, res_kind} = res_tag;
  assign res_last  = res_valid && (res_tag == {DIE_W'(LAST_DIE), K_GATE});
  assign off_scale = (ld_sp_q < SP_W'(NUM_SP)) ? cfg.cfg.sp[ld_sp_q].code_scale : '0;

  always_comb begin
    off_signed = 1'b1;
    off_zero   = 1'b0;
    case (off_kind_q)
      K_READ: begin
        off_value = drift.e_rd[off_ch][off_rank][off_lane];
        off_ref   = act_q[off_ch][off_rank].e0_rd[off_lane];
      end
      K_GATE: begin
        off_value = drift.e_gate[off_ch][off_rank][off_lane];
        off_ref   = act_q[off_ch][off_rank].e0_gate[off_lane];
      end
      default: begin
        off_signed = 1'b0;
        off_value  = drift.d[off_ch][off_rank][off_lane];
        off_ref    = act_q[off_ch][off_rank].d0[off_lane];
        off_zero   = (off_ref == '0);
      end
    endcase
  end

  fly_trn_offset #(
    .TAG_W(TAG_W)
  ) u_offset (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (off_issue_q),
    .in_tag    ({off_die_q, off_kind_q}),
    .in_signed (off_signed),
    .in_zero   (off_zero),
    .in_value  (off_value),
    .in_ref    (off_ref),
    .in_scale  (off_scale),
    .out_valid (res_valid),
    .out_tag   (res_tag),
    .out_offset(res_offset)
  );

  // write-back of the dirty words, lowest index first
  // A load cut off by a reset leaves a mix of two set points in the active registers, so nothing is
  // written back until a load completes. The ram already holds both set points' words.
  logic [SP_WORDS-1:0]      wb_mask;
  logic [SP_IDX_W-1:0]      wb_idx;
  logic                     wb_last;
  logic [CH_W-1:0]          wb_ch;
  logic [RANK_W-1:0]        wb_rank;
  logic [STORE_WORD_W-1:0]  wb_word;

  assign wb_mask = partial_q ? '0 : dirty_q;
  assign wb_last = (wb_mask & (wb_mask - 1'b1)) == '0;

  always_comb begin
    wb_idx = '0;
    for (int i = SP_WORDS - 1; i >= 0; i--) begin
      if (wb_mask[i]) begin
        wb_idx = SP_IDX_W'(i);
      end
    end
  end

  assign {wb_ch, wb_rank, wb_word} = wb_idx;

  // ram port, one user a cycle
  logic                     ram_op;
  logic                     ram_load;
  logic                     ram_writeback;
  logic                     ram_fill;

  assign ram_op        = (state_q == S_ACCESS) || ((state_q == S_MERGE) && op_rmw_q);
  assign ram_load      = (state_q == S_LOAD) && (step_q < STEP_W'(SP_WORDS));
  assign ram_writeback = (state_q == S_WRITEBACK);
  assign ram_fill      = (state_q == S_FILL);

  always_comb begin
    ram_en    = ram_op || ram_load || ram_writeback || ram_fill;
    ram_we    = 1'b0;
    ram_addr  = op_addr_q;
    ram_wdata = op_data_q;
    case (state_q)
      S_ACCESS: ram_we = op_write_q;
      S_MERGE: begin
        ram_we    = op_rmw_q;
        ram_wdata = merge_bytes(ram_rdata, op_data_q, op_mask_q);
      end
      S_LOAD: ram_addr = {ld_sp_q, step_q[SP_IDX_W-1:0]};
      S_WRITEBACK: begin
        ram_we    = 1'b1;
        ram_addr  = {ld_sp_q, wb_idx};
        ram_wdata = get_word(act_q[wb_ch][wb_rank], wb_word);
      end
      S_FILL: begin
        ram_we    = 1'b1;
        ram_addr  = STORE_ADDR_W'(step_q);
        ram_wdata = get_word(def_codes, step_q[STORE_WORD_W-1:0]);
      end
      default: ;
    endcase
  end

  fly_trn_ram u_ram (
    .clk  (clk),
    .en   (ram_en),
    .we   (ram_we),
    .addr (ram_addr),
    .wdata(ram_wdata),
    .rdata(ram_rdata)
  );

  // sequencer of the ram operations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      step_q      <= '0;
      fill_pend_q <= 1'b0;
      op_write_q  <= 1'b0;
      op_rmw_q    <= 1'b0;
      ld_done_q   <= 1'b0;
      win_done_q  <= 1'b0;
      off_issue_q <= 1'b0;
      off_die_q   <= '0;
      off_kind_q  <= K_WRITE;
    end else begin
      ld_done_q  <= 1'b0;
      win_done_q <= 1'b0;
      if (cfg.fill) begin
        fill_pend_q <= 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          step_q <= '0;
          if (ld_go && ld.writeback) begin
            if (wb_mask == '0) begin
              ld_done_q <= 1'b1;
            end else begin
              state_q <= S_WRITEBACK;
            end
          end else if (ld_go) begin
            state_q <= S_LOAD;
          end else if (fill_go) begin
            state_q     <= S_FILL;
            fill_pend_q <= cfg.fill;
          end else if (code_go && !cw_active && (cw_mask != '0)) begin
            state_q    <= S_ACCESS;
            op_write_q <= 1'b0;
            op_rmw_q   <= 1'b1;
          end else if (win_go && win_active) begin
            win_done_q <= 1'b1;
          end else if (win_go) begin
            state_q    <= S_ACCESS;
            op_write_q <= win.write;
            op_rmw_q   <= 1'b0;
          end
        end
        S_ACCESS: begin
          if (op_write_q) begin
            state_q    <= S_IDLE;
            win_done_q <= 1'b1;
          end else begin
            state_q <= S_MERGE;
          end
        end
        S_MERGE: begin
          state_q    <= S_IDLE;
          win_done_q <= !op_rmw_q;
        end
        S_LOAD: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(SP_WORDS)) begin
            state_q     <= S_OFFSETS;
            off_issue_q <= 1'b1;
            off_die_q   <= '0;
            off_kind_q  <= K_WRITE;
          end
        end
        S_OFFSETS: begin
          if (off_issue_q) begin
            if (off_kind_q == K_GATE) begin
              off_kind_q  <= K_WRITE;
              off_die_q   <= off_die_q + 1'b1;
              off_issue_q <= (off_die_q != DIE_W'(LAST_DIE));
            end else begin
              off_kind_q <= kind_e'(off_kind_q + 1'b1);
            end
          end
          if (res_last) begin
            state_q   <= S_IDLE;
            ld_done_q <= 1'b1;
          end
        end
        S_WRITEBACK: begin
          if (wb_last) begin
            state_q   <= S_IDLE;
            ld_done_q <= 1'b1;
          end
        end
        S_FILL: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(FILL_WORDS - 1)) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // A word is dirty from a write by training, tracking or the window until it is written back or a
  // load or fill replaces it. The reset marks every word dirty, so the next write-back writes all.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_q <= '1;
    end else if (fill_go || (ld_go && !ld.writeback)) begin
      dirty_q <= '0;
    end else begin
      if (state_q == S_WRITEBACK) begin
        dirty_q[wb_idx] <= 1'b0;
      end
      if (aw_user && (aw_mask != '0)) begin
        dirty_q[{aw_ch, aw_rank, aw_word}] <= 1'b1;
      end
      if (aw_ref) begin
        dirty_q[{aw_ch, aw_rank, cw_ref_word}] <= 1'b1;
      end
    end
  end

  // operands of a ram access; data state, not reset
  always_ff @(posedge clk) begin
    if (idle && code_go) begin
      op_addr_q <= cw_addr;
      op_data_q <= cw_data;
      op_mask_q <= cw_mask;
    end else if (idle && win_go) begin
      op_addr_q <= win.addr;
      op_data_q <= win.wdata & get_word('1, win_word);
      op_mask_q <= '1;
    end
    if (ld_go) begin
      ld_sp_q <= ld.sp;
    end
  end

  // window read data, held until the next access
  always_ff @(posedge clk) begin
    if (win_go && win_active && !win.write) begin
      win_rdata_q <= get_word(act_q[win_ch][win_rank], win_word);
    end else if ((state_q == S_MERGE) && !op_rmw_q) begin
      win_rdata_q <= ram_rdata;
    end
  end

  // next state of the trained codes and the offsets
  always_comb begin
    act_d  = act_q;
    offs_d = offs_q;
    if (fill_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          act_d[c][r] = def_codes;
        end
      end
      offs_d = '0;
    end else begin
      if (aw_en) begin
        act_d[aw_ch][aw_rank] = aw_next;
      end
      if (res_valid) begin
        offs_d[res_ch][res_rank] = put_offset(offs_q[res_ch][res_rank], kind_e'(res_kind), res_lane,
                                              res_offset);
      end else if (code_go && cw_off_en) begin
        offs_d[cw_ch][cw_rank] = put_offset(offs_q[cw_ch][cw_rank], kind_e'(cw_kind), cw_lane,
                                            cw_off_new);
      end
    end
  end

  // tracked codes, with the hold of a channel's bursts
  // The sum is taken from the registers to keep the code write path out of the clamp adders, so a
  // code or offset reaches the outputs two cycles after the store takes it. The read codes of a
  // channel do not move under a read burst of that channel, nor the write dq codes under a write.
  logic [NUM_CH-1:0] hold_read;
  logic [NUM_CH-1:0] hold_write;

  assign hold_read  = mon.rd_inflight | mon.rd_cmd;
  assign hold_write = mon.wr_inflight | mon.wr_cmd;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        tracked_d[c][r] = track(act_q[c][r], offs_q[c][r]);
        if (hold_read[c]) begin
          tracked_d[c][r].rd_dqs  = tracked_q[c][r].rd_dqs;
          tracked_d[c][r].gate    = tracked_q[c][r].gate;
          tracked_d[c][r].rd_dq   = tracked_q[c][r].rd_dq;
          tracked_d[c][r].rd_vref = tracked_q[c][r].rd_vref;
        end
        if (hold_write[c]) begin
          tracked_d[c][r].wr_dq = tracked_q[c][r].wr_dq;
        end
      end
    end
  end

  // Active registers, offsets, active set point and the mark of a load in progress are data state
  // and keep their values through a reset, so a load cut off by it can be seen and done again.
  always_ff @(posedge clk) begin
    act_q     <= act_d;
    offs_q    <= offs_d;
    tracked_q <= tracked_d;
    if (fill_go) begin
      active_sp_q <= '0;
      partial_q   <= 1'b0;
    end else begin
      if (ld_go && !ld.writeback) begin
        partial_q <= 1'b1;
      end
      if (rst_n && (state_q == S_LOAD) && (step_q == STEP_W'(SP_WORDS))) begin
        active_sp_q <= ld_sp_q;
      end
      if (rst_n && (state_q == S_OFFSETS) && res_last) begin
        partial_q <= 1'b0;
      end
    end
  end

  assign win.done         = win_done_q;
  assign win.rdata        = win_rdata_q;
  assign ld.done          = ld_done_q;
  assign ld.partial       = partial_q;

  assign codes.active     = act_q;
  assign codes.offs       = offs_q;
  assign codes.tracked    = tracked_q;
  assign codes.active_sp  = active_sp_q;
  assign stat.active_sp   = active_sp_q;
  assign stat.fill_busy   = fill_pend_q || (state_q == S_FILL);

  // phy codes: the tracked codes with the trial code of a sweep in place
  for (genvar c = 0; c < NUM_CH; c++) begin : g_drive_ch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_drive_rank
      always_comb begin
        codes.drive[c][r] = tracked_q[c][r];
        if (trial.valid && (trial.rank == RANK_W'(r))) begin
          case (trial.field)
            F_CA: codes.drive[c][r].ca = trial.code;
            F_CS: codes.drive[c][r].cs = trial.code;
            F_WR_DQS: codes.drive[c][r].wr_dqs = {LANES{trial.code}};
            F_GATE: codes.drive[c][r].gate = {LANES{trial.code}};
            F_RD_DQ: begin
              codes.drive[c][r].rd_dq  = {(LANES * LANE_BITS) {trial.code}};
              codes.drive[c][r].rd_dqs = '0;
            end
            F_WR_DQ: codes.drive[c][r].wr_dq = {(LANES * LANE_BITS) {trial.code}};
            default: ;
          endcase
        end
        if (trial.vref_valid && (trial.rank == RANK_W'(r))) begin
          codes.drive[c][r].rd_vref = {LANES{trial.vref}};
        end
        if (trial.ca_hold && (trial.rank == RANK_W'(r))) begin
          codes.drive[c][r].ca = trial.ca_code[c];
        end
      end
    end
  end

endmodule
