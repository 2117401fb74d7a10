module fly_trn_store_code
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int KIND_W = 2
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  input  logic                                    accept,
  fly_trn_code_if.store                           eye_code,
  fly_trn_code_if.store                           trk_code,
  input  logic [SP_W-1:0]                         active_sp,
  input  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] active,
  input  rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0]  offs,
  fly_trn_drift_if.store                          drift,

  // the write taken and its bytes
  output logic                                    take,
  output logic                                    to_active,
  output logic [STORE_ADDR_W-1:0]                 addr,
  output logic [STORE_DATA_W/8-1:0]               mask,
  output logic [STORE_DATA_W-1:0]                 data,

  // reference taken and offset written
  output logic [KIND_W-1:0]                       kind,
  output logic [LANE_W-1:0]                       lane,
  output logic                                    ref_en,
  output logic [STORE_WORD_W-1:0]                 ref_word,
  output logic [PS_W-1:0]                         ref_value,
  output logic                                    offset_en,
  output logic [OFF_W-1:0]                        offset
);

  localparam int BYTES = STORE_DATA_W / 8;
  localparam int BYTE_W = $clog2(BYTES);
  localparam int SUM_W = OFF_W + 1;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(CODE_MAX);
  localparam logic [OFF_W-1:0] OFF_MAX = OFF_W'((1 << (OFF_W - 1)) - 1);
  localparam logic [OFF_W-1:0] OFF_MIN = OFF_W'(1 << (OFF_W - 1));

  // the store's load offsets use the same encoding
  typedef enum logic [KIND_W-1:0] {
    K_WRITE = 2'd0,
    K_READ  = 2'd1,
    K_GATE  = 2'd2
  } kind_e;

  function automatic logic signed [SUM_W-1:0] code_sum(logic [CODE_W-1:0] code,
                                                       logic [OFF_W-1:0] change);
    return $signed({{(SUM_W - CODE_W) {1'b0}}, code}) + $signed({change[OFF_W-1], change});
  endfunction

  function automatic logic out_of_range(logic signed [SUM_W-1:0] sum);
    return sum < 0 || sum > SUM_MAX;
  endfunction

  function automatic logic [OFF_W-1:0] get_offset(rank_offs_t src, kind_e select,
                                                  logic [LANE_W-1:0] position);
    case (select)
      K_READ: return src.rd_dqs[position];
      K_GATE: return src.gate[position];
      default: return src.wr_dq[position];
    endcase
  endfunction

  // eye finder first
  logic                     eye_take;
  logic                     trk_take;
  logic [SP_W-1:0]          sp;
  logic [CH_W-1:0]          ch;
  logic [RANK_W-1:0]        rank;
  field_e                   field;
  logic [BIT_IDX_W-1:0]     index;
  logic                     delta;
  logic [VALUE_W-1:0]       value;

  assign eye_code.ready = accept;
  assign trk_code.ready = accept && !eye_code.valid;
  assign eye_take       = accept && eye_code.valid;
  assign trk_take       = accept && trk_code.valid && !eye_code.valid;
  assign take           = eye_take || trk_take;

  always_comb begin
    if (eye_code.valid) begin
      sp    = eye_code.sp;
      ch    = eye_code.ch;
      rank  = eye_code.rank;
      field = eye_code.field;
      index = eye_code.index;
      delta = eye_code.delta;
      value = eye_code.value;
    end else begin
      sp    = trk_code.sp;
      ch    = trk_code.ch;
      rank  = trk_code.rank;
      field = trk_code.field;
      index = trk_code.index;
      delta = trk_code.delta;
      value = trk_code.value;
    end
  end

  logic [STORE_WORD_W-1:0]  word;
  logic                     dq_upper;
  logic [LANE_W-1:0]        dq_lane;
  logic [BIT_IDX_W-1:0]     dq_bit;
  logic [LANE_W-1:0]        index_lane;
  logic [BYTE_W-1:0]        byte_pos;
  logic                     wide;

  assign to_active  = (sp == active_sp);
  assign dq_upper   = (index >= BIT_IDX_W'(LANE_BITS));
  assign dq_lane    = LANE_W'(dq_upper);
  assign dq_bit     = dq_upper ? index - BIT_IDX_W'(LANE_BITS) : index;
  assign index_lane = index[LANE_W-1:0];

  // word and byte of the code
  always_comb begin
    word     = STORE_WORD_W'(W_CA);
    byte_pos = '0;
    wide     = 1'b0;
    case (field)
      F_RD_DQ, F_WR_DQ: begin
        if (dq_bit == BIT_IDX_W'(LANE_DQ)) begin
          word     = STORE_WORD_W'(W_DMI_DQS);
          byte_pos = BYTE_W'((field == F_WR_DQ) ? LANES : 0) + BYTE_W'(dq_lane);
        end else begin
          word     = STORE_WORD_W'((field == F_WR_DQ) ? W_WR_DQ0 : W_RD_DQ0) + STORE_WORD_W'(dq_lane);
          byte_pos = BYTE_W'(dq_bit);
        end
      end
      F_WR_DQS: begin
        word     = STORE_WORD_W'(W_DMI_DQS);
        byte_pos = BYTE_W'(2 * LANES) + BYTE_W'(index_lane);
      end
      F_GATE: begin
        word     = STORE_WORD_W'(W_DMI_DQS);
        byte_pos = BYTE_W'(3 * LANES) + BYTE_W'(index_lane);
      end
      F_RD_DQS: begin
        word     = STORE_WORD_W'(W_READ);
        byte_pos = BYTE_W'(index_lane);
      end
      F_RD_VREF: begin
        word     = STORE_WORD_W'(W_READ);
        byte_pos = BYTE_W'(LANES) + BYTE_W'(index_lane);
      end
      F_VREF_DQ: begin
        word     = STORE_WORD_W'(W_READ);
        byte_pos = BYTE_W'(2 * LANES);
      end
      F_D0: begin
        word     = STORE_WORD_W'(W_DIE);
        byte_pos = BYTE_W'(2) * BYTE_W'(index_lane);
        wide     = 1'b1;
      end
      F_CS: byte_pos = BYTE_W'(1);
      F_VREF_CA: byte_pos = BYTE_W'(2);
      default: ;
    endcase
  end

  // only absolute writes of a code or d0 touch a word
  always_comb begin
    mask = '0;
    if (delta) begin
      mask = '0;
    end else if (wide) begin
      mask = BYTES'(3) << byte_pos;
    end else if (field inside {F_CA, F_CS, F_WR_DQS, F_GATE, F_RD_DQS, F_RD_VREF, F_RD_DQ, F_WR_DQ,
                               F_VREF_CA, F_VREF_DQ}) begin
      mask = BYTES'(1) << byte_pos;
    end
  end

  assign addr = {sp, ch, rank, word};
  assign data = wide ? {(BYTES / 2) {value}} : {BYTES{value[CODE_W-1:0]}};

  // offset of the write: a reference taken, a tracker offset or step, or a re-centring move
  kind_e                            select;
  logic [OFF_W-1:0]                 offset_old;
  logic                             clamped;
  logic                             move_en;
  logic [MOVE_W-1:0]                move;
  logic                             step_up;
  logic signed [SUM_W-1:0]          step_sum;
  logic [CODE_W-1:0]                step_code;
  logic [CODE_W-1:0]                rd_dqs;
  logic [CODE_W-1:0]                gate;
  logic [LANE_BITS-1:0][CODE_W-1:0] wr_dq;

  assign offset_old = get_offset(offs[ch][rank], select, lane);
  assign step_up    = !value[VALUE_W-1];
  assign rd_dqs     = active[ch][rank].rd_dqs[lane];
  assign gate       = active[ch][rank].gate[lane];
  assign wr_dq      = active[ch][rank].wr_dq[lane];
  assign step_code  = (select == K_GATE) ? gate : rd_dqs;
  assign step_sum   = code_sum(step_code, offset_old);
  assign kind       = select;

  always_comb begin
    ref_en    = 1'b0;
    ref_word  = STORE_WORD_W'(W_DIE);
    offset_en = 1'b0;
    select    = K_WRITE;
    lane      = index_lane;
    offset    = '0;
    clamped   = 1'b0;
    move_en   = 1'b0;
    move      = '0;
    if (to_active) begin
      case (field)
        F_WR_DQ: begin
          ref_en    = !delta;
          offset_en = !delta;
          lane      = dq_lane;
        end
        F_RD_DQS: begin
          ref_en    = !delta;
          offset_en = !delta;
          select    = K_READ;
        end
        F_GATE: begin
          ref_en    = !delta;
          ref_word  = STORE_WORD_W'(W_CA);
          offset_en = !delta;
          select    = K_GATE;
        end
        F_D0: begin
          offset_en = !delta;
        end
        F_WR_OFF: begin
          offset_en = 1'b1;
          offset    = value[OFF_W-1:0];
          for (int b = 0; b < LANE_BITS; b++) begin
            clamped = clamped || out_of_range(code_sum(wr_dq[b], offset));
          end
        end

        // a step is refused while the tracked code sits at its clamp in the step's direction
        F_RD_OFF, F_GATE_OFF: begin
          select = (field == F_GATE_OFF) ? K_GATE : K_READ;
          if (step_up) begin
            clamped = (step_sum >= SUM_MAX) || (offset_old == OFF_MAX);
            offset  = offset_old + 1'b1;
            move    = MOVE_W'(1);
          end else begin
            clamped = (step_sum <= 0) || (offset_old == OFF_MIN);
            offset  = offset_old - 1'b1;
            move    = '1;
          end
          offset_en = !clamped;
          move_en   = !clamped;
        end

        // the move reaches the tracker's drift sum, so an unchanged offset sends nothing
        F_RD_MOVE: begin
          select    = K_READ;
          offset_en = 1'b1;
          offset    = OFF_W'({1'b0, value[CODE_W-1:0]}) - OFF_W'({1'b0, rd_dqs});
          move      = MOVE_W'($signed({offset[OFF_W-1], offset})
                            - $signed({offset_old[OFF_W-1], offset_old}));
          move_en   = (offset != offset_old);
        end
        default: ;
      endcase
    end
  end

  // reference: the present drift state of the lane
  always_comb begin
    case (select)
      K_READ: ref_value = drift.e_rd[ch][rank][lane];
      K_GATE: ref_value = drift.e_gate[ch][rank][lane];
      default: ref_value = drift.d[ch][rank][lane];
    endcase
  end

  // clamp reports and offset moves, the cycle after the write
  logic                     eye_clamped_q;
  logic                     trk_clamped_q;
  logic                     move_valid_q;
  logic [CH_W-1:0]          move_ch_q;
  logic [RANK_W-1:0]        move_rank_q;
  logic [LANE_W-1:0]        move_lane_q;
  logic                     move_gate_q;
  logic [MOVE_W-1:0]        move_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eye_clamped_q <= 1'b0;
      trk_clamped_q <= 1'b0;
      move_valid_q  <= 1'b0;
    end else begin
      eye_clamped_q <= eye_take && clamped;
      trk_clamped_q <= trk_take && clamped;
      move_valid_q  <= take && move_en;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      move_ch_q   <= ch;
      move_rank_q <= rank;
      move_lane_q <= lane;
      move_gate_q <= (select == K_GATE);
      move_q      <= move;
    end
  end

  assign eye_code.clamped = eye_clamped_q;
  assign trk_code.clamped = trk_clamped_q;
  assign drift.move_valid = move_valid_q;
  assign drift.move_ch    = move_ch_q;
  assign drift.move_rank  = move_rank_q;
  assign drift.move_lane  = move_lane_q;
  assign drift.move_gate  = move_gate_q;
  assign drift.move       = move_q;

endmodule
