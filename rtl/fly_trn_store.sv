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
  fly_trn_codes_if.store codes,
  fly_trn_stat_if.store  stat
);

  localparam int BYTES = STORE_DATA_W / 8;
  localparam int BYTE_W = $clog2(BYTES);
  localparam int SP_WORDS = NUM_CH * NUM_RANKS * STORE_WORDS;
  localparam int SP_IDX_W = $clog2(SP_WORDS);
  localparam int FILL_WORDS = NUM_SP * SP_WORDS;
  localparam int STEP_W = $clog2(FILL_WORDS + 1);
  localparam int SUM_W = DELTA_W + 1;

  typedef enum logic [2:0] {
    S_IDLE      = 3'd0,
    S_ACCESS    = 3'd1,
    S_MERGE     = 3'd2,
    S_LOAD      = 3'd3,
    S_WRITEBACK = 3'd4,
    S_FILL      = 3'd5
  } state_e;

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
      STORE_WORD_W'(W_DIE): data = {src.k[1], src.base[1], src.k[0], src.base[0]};
      default: begin
        data[3*CODE_W+2*APPLIED_W-1:0] = {src.osc_applied[1], src.osc_applied[0], src.vref_ca, src.cs,
                                          src.ca};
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
      STORE_WORD_W'(W_DIE): {result.k[1], result.base[1], result.k[0], result.base[0]} = merged;
      default: begin
        {result.osc_applied[1], result.osc_applied[0], result.vref_ca, result.cs, result.ca} =
            merged[3*CODE_W+2*APPLIED_W-1:0];
      end
    endcase
    return result;
  endfunction

  // code plus a signed change, saturated to the code range
  function automatic logic [CODE_W:0] add_sat(logic [CODE_W-1:0] code, logic [DELTA_W-1:0] delta);
    logic signed [SUM_W-1:0] sum;
    sum = $signed({{(SUM_W - CODE_W) {1'b0}}, code}) + $signed({delta[DELTA_W-1], delta});
    if (sum[SUM_W-1]) begin
      return {1'b1, {CODE_W{1'b0}}};
    end else if (sum[SUM_W-2:CODE_W] != '0) begin
      return {1'b1, {CODE_W{1'b1}}};
    end
    return {1'b0, sum[CODE_W-1:0]};
  endfunction

  // applied sum plus a change, saturated to the signed range
  function automatic logic [APPLIED_W-1:0] add_applied(logic [APPLIED_W-1:0] applied,
                                                       logic [DELTA_W-1:0] delta);
    logic signed [APPLIED_W:0] sum;
    sum = $signed({applied[APPLIED_W-1], applied})
        + $signed({{(APPLIED_W + 1 - DELTA_W) {delta[DELTA_W-1]}}, delta});
    if (sum[APPLIED_W] != sum[APPLIED_W-1]) begin
      return {sum[APPLIED_W], {(APPLIED_W - 1) {!sum[APPLIED_W]}}};
    end
    return sum[APPLIED_W-1:0];
  endfunction

  state_e                                        state_q;
  logic [STEP_W-1:0]                             step_q;
  logic                                          fill_pend_q;
  logic [SP_W-1:0]                               active_sp_q;
  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0]       act_q;
  rank_codes_t                                   def_codes;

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
  logic                                          eye_clamped_q;
  logic                                          trk_clamped_q;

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
  logic eye_go;
  logic trk_go;
  logic code_go;
  logic win_go;

  // nothing is taken while in reset
  assign idle    = rst_n && (state_q == S_IDLE);
  assign ld_go   = idle && ld.req && !ld_done_q;
  assign fill_go = idle && fill_pend_q && !ld_go;
  assign code_ok = idle && !(ld.req && !ld_done_q) && !fill_pend_q;
  assign eye_go  = code_ok && eye_code.valid;
  assign trk_go  = code_ok && trk_code.valid && !eye_code.valid;
  assign code_go = eye_go || trk_go;
  assign win_go  = code_ok && !eye_code.valid && !trk_code.valid && win.req && !win_done_q;

  assign eye_code.ready = code_ok;
  assign trk_code.ready = code_ok && !eye_code.valid;

  // the accepted code write
  logic [SP_W-1:0]          cw_sp;
  logic [CH_W-1:0]          cw_ch;
  logic [RANK_W-1:0]        cw_rank;
  field_e                   cw_field;
  logic [BIT_IDX_W-1:0]     cw_index;
  logic                     cw_delta;
  logic [VALUE_W-1:0]       cw_value;

  always_comb begin
    if (eye_code.valid) begin
      cw_sp    = eye_code.sp;
      cw_ch    = eye_code.ch;
      cw_rank  = eye_code.rank;
      cw_field = eye_code.field;
      cw_index = eye_code.index;
      cw_delta = eye_code.delta;
      cw_value = eye_code.value;
    end else begin
      cw_sp    = trk_code.sp;
      cw_ch    = trk_code.ch;
      cw_rank  = trk_code.rank;
      cw_field = trk_code.field;
      cw_index = trk_code.index;
      cw_delta = trk_code.delta;
      cw_value = trk_code.value;
    end
  end

  // where the code sits: word, byte mask, and the dmi byte of a lane-wide change
  logic                     dq_upper;
  logic [LANE_W-1:0]        dq_lane;
  logic [BIT_IDX_W-1:0]     dq_bit;
  logic [LANE_W-1:0]        lane;
  logic [STORE_WORD_W-1:0]  cw_word;
  logic [BYTE_W-1:0]        cw_byte;
  logic                     cw_wide;
  logic                     cw_lane_wide;
  logic [BYTES-1:0]         cw_mask;
  logic [BYTE_W-1:0]        dmi_byte;
  logic                     cw_active;

  assign dq_upper  = (cw_index >= BIT_IDX_W'(LANE_BITS));
  assign dq_lane   = cw_delta ? cw_index[LANE_W-1:0] : LANE_W'(dq_upper);
  assign dq_bit    = dq_upper ? cw_index - BIT_IDX_W'(LANE_BITS) : cw_index;
  assign lane      = cw_index[LANE_W-1:0];
  assign cw_active = (cw_sp == active_sp_q);

  always_comb begin
    cw_word      = STORE_WORD_W'(W_CA);
    cw_byte      = '0;
    cw_wide      = 1'b0;
    cw_lane_wide = 1'b0;
    dmi_byte     = '0;
    case (cw_field)
      F_RD_DQ, F_WR_DQ: begin
        dmi_byte = BYTE_W'((cw_field == F_WR_DQ) ? LANES : 0) + BYTE_W'(dq_lane);
        if (cw_delta) begin
          cw_word      = STORE_WORD_W'((cw_field == F_WR_DQ) ? W_WR_DQ0 : W_RD_DQ0) + STORE_WORD_W'(dq_lane);
          cw_lane_wide = 1'b1;
        end else if (dq_bit == BIT_IDX_W'(LANE_DQ)) begin
          cw_word = STORE_WORD_W'(W_DMI_DQS);
          cw_byte = dmi_byte;
        end else begin
          cw_word = STORE_WORD_W'((cw_field == F_WR_DQ) ? W_WR_DQ0 : W_RD_DQ0) + STORE_WORD_W'(dq_lane);
          cw_byte = BYTE_W'(dq_bit);
        end
      end
      F_WR_DQS: begin
        cw_word = STORE_WORD_W'(W_DMI_DQS);
        cw_byte = BYTE_W'(2 * LANES) + BYTE_W'(lane);
      end
      F_GATE: begin
        cw_word = STORE_WORD_W'(W_DMI_DQS);
        cw_byte = BYTE_W'(3 * LANES) + BYTE_W'(lane);
      end
      F_RD_DQS: begin
        cw_word = STORE_WORD_W'(W_READ);
        cw_byte = BYTE_W'(lane);
      end
      F_RD_VREF: begin
        cw_word = STORE_WORD_W'(W_READ);
        cw_byte = BYTE_W'(LANES) + BYTE_W'(lane);
      end
      F_VREF_DQ: begin
        cw_word = STORE_WORD_W'(W_READ);
        cw_byte = BYTE_W'(2 * LANES);
      end
      F_BASE: begin
        cw_word = STORE_WORD_W'(W_DIE);
        cw_byte = BYTE_W'(4) * BYTE_W'(lane);
        cw_wide = 1'b1;
      end
      F_K: begin
        cw_word = STORE_WORD_W'(W_DIE);
        cw_byte = BYTE_W'(4) * BYTE_W'(lane) + BYTE_W'(2);
        cw_wide = 1'b1;
      end
      F_CS: cw_byte = BYTE_W'(1);
      F_VREF_CA: cw_byte = BYTE_W'(2);
      default: ;
    endcase
  end

  // base and k take no change, and a field outside the map writes nothing
  always_comb begin
    cw_mask = '0;
    if (cw_lane_wide) begin
      cw_mask = '1;
    end else if (cw_wide) begin
      cw_mask = cw_delta ? '0 : (BYTES'(3) << cw_byte);
    end else if (cw_field inside {F_CA, F_CS, F_WR_DQS, F_GATE, F_RD_DQS, F_RD_VREF, F_RD_DQ,
                                  F_WR_DQ, F_VREF_CA, F_VREF_DQ}) begin
      cw_mask = BYTES'(1) << cw_byte;
    end
  end

  // new bytes: the value, or the old codes moved by the change
  rank_codes_t              cw_old_codes;
  logic [STORE_DATA_W-1:0]  cw_old;
  logic [STORE_DATA_W-1:0]  cw_data;
  logic [STORE_DATA_W-1:0]  dmi_word;
  logic [CODE_W-1:0]        dmi_old;
  logic [CODE_W-1:0]        dmi_new;
  logic [BYTES-1:0]         dmi_mask;
  logic                     cw_clamped;

  assign cw_old_codes = act_q[cw_ch][cw_rank];
  assign cw_old       = get_word(cw_old_codes, cw_word);
  assign dmi_word     = get_word(cw_old_codes, STORE_WORD_W'(W_DMI_DQS));
  assign dmi_old      = dmi_word[dmi_byte*8+:8];
  assign dmi_mask     = cw_lane_wide ? (BYTES'(1) << dmi_byte) : '0;

  always_comb begin
    logic [CODE_W:0] moved;
    moved      = '0;
    cw_clamped = 1'b0;
    dmi_new    = cw_value[CODE_W-1:0];
    if (cw_wide) begin
      cw_data = {(BYTES / 2) {cw_value}};
    end else begin
      cw_data = {BYTES{cw_value[CODE_W-1:0]}};
    end
    if (cw_delta) begin
      for (int b = 0; b < BYTES; b++) begin
        moved            = add_sat(cw_old[b*8+:8], cw_value[DELTA_W-1:0]);
        cw_data[b*8+:8]  = moved[CODE_W-1:0];
        cw_clamped       = cw_clamped || (moved[CODE_W] && cw_mask[b]);
      end
      moved      = add_sat(dmi_old, cw_value[DELTA_W-1:0]);
      dmi_new    = moved[CODE_W-1:0];
      cw_clamped = cw_clamped || (moved[CODE_W] && cw_lane_wide);
    end
  end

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
  logic [CH_W-1:0]          aw_ch;
  logic [RANK_W-1:0]        aw_rank;
  logic [STORE_WORD_W-1:0]  aw_word;
  logic [BYTES-1:0]         aw_mask;
  logic [STORE_DATA_W-1:0]  aw_data;
  logic [BYTES-1:0]         aw_dmi_mask;
  logic [SP_IDX_W-1:0]      load_idx;

  assign load_idx = SP_IDX_W'(step_q - 1'b1);

  // Oscillator changes reach the wr_dq codes as lane-wide changes, and their sum is kept in word 7. A
  // code write of a lane's base or wr_dq (a new training) clears that lane's sum.
  rank_codes_t              aw_next;
  logic                     applied_add;
  logic                     applied_clear;
  logic [LANE_W-1:0]        applied_lane;

  assign applied_add   = code_go && cw_active && cw_delta && (cw_field == F_WR_DQ);
  assign applied_clear = code_go && cw_active && !cw_delta && (cw_field inside {F_WR_DQ, F_BASE});
  assign applied_lane  = (cw_field == F_BASE) ? lane : dq_lane;

  always_comb begin
    aw_next = put_word(put_word(act_q[aw_ch][aw_rank], aw_word, aw_data, aw_mask),
                       STORE_WORD_W'(W_DMI_DQS), {BYTES{dmi_new}}, aw_dmi_mask);
    if (applied_add) begin
      aw_next.osc_applied[applied_lane] = add_applied(act_q[aw_ch][aw_rank].osc_applied[applied_lane],
                                                      cw_value[DELTA_W-1:0]);
    end else if (applied_clear) begin
      aw_next.osc_applied[applied_lane] = '0;
    end
  end

  always_comb begin
    aw_en       = 1'b0;
    aw_ch       = cw_ch;
    aw_rank     = cw_rank;
    aw_word     = cw_word;
    aw_mask     = cw_mask;
    aw_data     = cw_data;
    aw_dmi_mask = dmi_mask;
    if (code_go && cw_active) begin
      aw_en = 1'b1;
    end else if (win_go && win_active && win.write) begin
      aw_en       = 1'b1;
      aw_ch       = win_ch;
      aw_rank     = win_rank;
      aw_word     = win_word;
      aw_mask     = '1;
      aw_data     = win.wdata;
      aw_dmi_mask = '0;
    end else if (rst_n && (state_q == S_LOAD) && (step_q != '0)) begin
      aw_en                       = 1'b1;
      {aw_ch, aw_rank, aw_word}   = load_idx;
      aw_mask                     = '1;
      aw_data                     = ram_rdata;
      aw_dmi_mask                 = '0;
    end
  end

  // ram port, one user a cycle
  logic                     ram_op;
  logic                     ram_load;
  logic                     ram_writeback;
  logic                     ram_fill;
  logic [SP_IDX_W-1:0]      wb_idx;
  logic [CH_W-1:0]          wb_ch;
  logic [RANK_W-1:0]        wb_rank;
  logic [STORE_WORD_W-1:0]  wb_word;

  assign wb_idx                     = step_q[SP_IDX_W-1:0];
  assign {wb_ch, wb_rank, wb_word}  = wb_idx;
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
      S_LOAD: ram_addr = {ld_sp_q, wb_idx};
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
    end else begin
      ld_done_q  <= 1'b0;
      win_done_q <= 1'b0;
      if (cfg.fill) begin
        fill_pend_q <= 1'b1;
      end

      case (state_q)
        S_IDLE: begin
          step_q <= '0;
          if (ld_go) begin
            state_q <= ld.writeback ? S_WRITEBACK : S_LOAD;
          end else if (fill_go) begin
            state_q     <= S_FILL;
            fill_pend_q <= cfg.fill;
          end else if (code_go && !cw_active) begin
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
            state_q   <= S_IDLE;
            ld_done_q <= 1'b1;
          end
        end
        S_WRITEBACK: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(SP_WORDS - 1)) begin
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

  // operands of a ram access; data state, not reset
  always_ff @(posedge clk) begin
    if (idle && code_go) begin
      op_addr_q <= {cw_sp, cw_ch, cw_rank, cw_word};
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

  // Active registers, active set point and the mark of a load in progress are data state and keep
  // their values through a reset, so a load cut off by it can be seen and done again.
  always_ff @(posedge clk) begin
    if (fill_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int r = 0; r < NUM_RANKS; r++) begin
          act_q[c][r] <= def_codes;
        end
      end
      active_sp_q <= '0;
      partial_q   <= 1'b0;
    end else begin
      if (ld_go && !ld.writeback) begin
        partial_q <= 1'b1;
      end
      if (aw_en) begin
        act_q[aw_ch][aw_rank] <= aw_next;
      end
      if (rst_n && (state_q == S_LOAD) && (step_q == STEP_W'(SP_WORDS))) begin
        active_sp_q <= ld_sp_q;
        partial_q   <= 1'b0;
      end
    end
  end

  // saturation reports, the cycle after the write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eye_clamped_q <= 1'b0;
      trk_clamped_q <= 1'b0;
    end else begin
      eye_clamped_q <= eye_go && cw_delta && cw_clamped;
      trk_clamped_q <= trk_go && cw_delta && cw_clamped;
    end
  end

  assign eye_code.clamped = eye_clamped_q;
  assign trk_code.clamped = trk_clamped_q;
  assign win.done         = win_done_q;
  assign win.rdata        = win_rdata_q;
  assign ld.done          = ld_done_q;
  assign ld.partial       = partial_q;

  assign codes.active     = act_q;
  assign codes.active_sp  = active_sp_q;
  assign stat.active_sp   = active_sp_q;
  assign stat.fill_busy   = fill_pend_q || (state_q == S_FILL);

  // phy codes with the trial code of a sweep in place
  for (genvar c = 0; c < NUM_CH; c++) begin : g_drive_ch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_drive_rank
      always_comb begin
        codes.drive[c][r] = act_q[c][r];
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
