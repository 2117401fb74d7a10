module fv_trn_eye
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter bit EDGE = 1'b0,
    parameter int FIELD = F_RD_DQ,
    parameter int VREF_FIELD = F_RD_VREF,
    parameter int CHS = 0,
    parameter bit STALL = 1'b0,
    parameter bit RECENTER = 1'b0,
    parameter int SWEEPS = 2,
    parameter int CODES = 4,
    localparam int SWEEP_W = $clog2(SWEEPS + 1),
    localparam int POINT_W = $clog2(CODES + 1)
) (
  input logic clk,

  // set-up, taken in the start cycle
  input logic [        3:0]                                      field_in,
  input logic [        3:0]                                      vref_field_in,
  input logic [   SP_W-1:0]                                      sp_in,
  input logic [ RANK_W-1:0]                                      rank_in,
  input logic [ NUM_CH-1:0]                                      chs_in,
  input logic [ CODE_W-1:0]                                      step_in,
  input logic [ CODE_W-1:0]                                      min_width_in,
  input logic [ CODE_W-1:0]                                      zeros_in,
  input logic [ CODE_W-1:0]                                      offset_in,
  input logic                                                    final_in,
  input logic [ NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0]             rd_dq_in,
  input logic [ CODE_W-1:0]                                      first_in,
  input logic [SWEEP_W-1:0]                                      sweeps_in,
  input logic [POINT_W-1:0]                                      points_in,
  input logic [ SWEEPS-1:0][CODE_W-1:0]                          vref_in,
  input logic [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] pattern_in,

  // points every other cycle with junk between them, and the store always ready or stalling at will
  input logic [NUM_CH-1:0][CH_BITS-1:0] pass_in,
  input logic                           ready
);

  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  fly_trn_eye_if u_eye_if ();
  fly_trn_res_if u_res_if[NUM_CH] ();
  fly_trn_code_if u_code_if ();
  fly_trn_stat_if u_stat_if ();

  fly_trn_eye u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .eye  (u_eye_if.eye),
    .res  (u_res_if),
    .code (u_code_if.writer),
    .stat (u_stat_if.eye)
  );

  // set-up held from the start cycle on
  logic                                                         started;
  logic                                                         start;
  eye_mode_e                                                    mode;
  field_e                                                       field;
  field_e                                                       vref_field;
  logic      [   SP_W-1:0]                                      sp;
  logic      [ RANK_W-1:0]                                      rank;
  logic      [ NUM_CH-1:0]                                      chs;
  logic      [ CODE_W-1:0]                                      step;
  logic      [ CODE_W-1:0]                                      min_width;
  logic      [ CODE_W-1:0]                                      zeros;
  logic      [ CODE_W-1:0]                                      offset;
  logic                                                         final_sweep;
  logic      [ NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0]             rd_dq;
  logic      [ CODE_W-1:0]                                      first;
  logic      [SWEEP_W-1:0]                                      sweeps;
  logic      [POINT_W-1:0]                                      points;
  logic      [ SWEEPS-1:0][CODE_W-1:0]                          vref;
  logic      [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] pattern;

  logic                                                         started_q;
  field_e                                                       field_q;
  field_e                                                       vref_field_q;
  logic      [   SP_W-1:0]                                      sp_q;
  logic      [ RANK_W-1:0]                                      rank_q;
  logic      [ NUM_CH-1:0]                                      chs_q;
  logic      [ CODE_W-1:0]                                      step_q;
  logic      [ CODE_W-1:0]                                      min_width_q;
  logic      [ CODE_W-1:0]                                      zeros_q;
  logic      [ CODE_W-1:0]                                      offset_q;
  logic                                                         final_q;
  logic      [ NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0]             rd_dq_q;
  logic      [ CODE_W-1:0]                                      first_q;
  logic      [SWEEP_W-1:0]                                      sweeps_q;
  logic      [POINT_W-1:0]                                      points_q;
  logic      [ SWEEPS-1:0][CODE_W-1:0]                          vref_q;
  logic      [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] pattern_q;

  assign started    = started_q;
  assign start      = rst_n && !started_q;
  assign mode       = EDGE ? MODE_EDGE : MODE_EYE;
  assign field      = started ? field_q : field_e'(field_in);
  assign vref_field = started ? vref_field_q : field_e'(vref_field_in);
  assign sp         = started ? sp_q : sp_in;
  assign rank       = started ? rank_q : rank_in;
  assign chs        = started ? chs_q : chs_in;
  assign step       = started ? step_q : step_in;
  assign min_width  = started ? min_width_q : min_width_in;
  assign zeros      = started ? zeros_q : zeros_in;
  assign offset     = started ? offset_q : offset_in;
  assign final_sweep = started ? final_q : final_in;
  assign rd_dq      = started ? rd_dq_q : rd_dq_in;
  assign first      = started ? first_q : first_in;
  assign sweeps     = started ? sweeps_q : sweeps_in;
  assign points     = started ? points_q : points_in;
  assign vref       = started ? vref_q : vref_in;
  assign pattern    = started ? pattern_q : pattern_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (start) begin
      started_q    <= 1'b1;
      field_q      <= field;
      vref_field_q <= vref_field;
      sp_q         <= sp;
      rank_q       <= rank;
      chs_q        <= chs;
      step_q       <= step;
      min_width_q  <= min_width;
      zeros_q      <= zeros;
      offset_q     <= offset;
      final_q      <= final_sweep;
      rd_dq_q      <= rd_dq;
      first_q      <= first;
      sweeps_q     <= sweeps;
      points_q     <= points;
      vref_q       <= vref;
      pattern_q    <= pattern;
    end
  end

  // legal set-ups: the sweep fits the code range, and vref sweeps only with a vref field
  localparam int SUM_W = CODE_W + POINT_W + 1;

  logic [SUM_W-1:0] stride;

  assign stride = (step == '0) ? SUM_W'(1) : SUM_W'(step);

  always_comb begin
    if (start) begin
      assume (chs != '0);
      if (CHS != 0) assume (chs == NUM_CH'(CHS));
      assume ((points >= 1) && (int'(points) <= CODES));
      assume ((sweeps >= 1) && (int'(sweeps) <= SWEEPS));
      for (int j = 1; j < CODES; j++) begin
        if (int'(points) > j) assume (SUM_W'(first) + SUM_W'(j) * stride <= SUM_W'(CODE_MAX));
      end
      if (EDGE) begin
        assume ((field == F_WR_DQS) || (field == F_GATE));
        assume (vref_field == F_NONE);
      end else if (RECENTER) begin
        assume (field == F_RD_DQ);
        assume (vref_field == F_NONE);
      end else begin
        assume (field == field_e'(FIELD));
        assume ((vref_field == F_NONE) || (vref_field == field_e'(VREF_FIELD)));
      end
      if (vref_field == F_NONE) assume (sweeps == 1);
    end
  end

  // points every other cycle, the closest spacing that the finder takes
  logic [SWEEP_W-1:0]             sweep_at;
  logic [POINT_W-1:0]             point_at;
  logic                           sent_all;
  logic                           point;
  logic                           point_q;
  logic                           sweep_last;
  logic                           last;
  logic [  CODES-1:0][CODE_W-1:0] code_at;

  always_comb begin
    for (int j = 0; j < CODES; j++) code_at[j] = CODE_W'(SUM_W'(first) + SUM_W'(j) * stride);
  end

  assign point      = started && !point_q && !sent_all;
  assign sweep_last = point_at == points - 1'b1;
  assign last       = sweep_last && (sweep_at == sweeps - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_at <= '0;
      point_at <= '0;
      sent_all <= 1'b0;
      point_q  <= 1'b0;
    end else begin
      point_q <= point;
      if (point) begin
        if (last) sent_all <= 1'b1;
        if (sweep_last) begin
          point_at <= '0;
          sweep_at <= sweep_at + 1'b1;
        end else begin
          point_at <= point_at + 1'b1;
        end
      end
    end
  end

  assign u_eye_if.start         = start;
  assign u_eye_if.abort         = 1'b0;
  assign u_eye_if.mode          = mode;
  assign u_eye_if.field         = field;
  assign u_eye_if.vref_field    = vref_field;
  assign u_eye_if.sp            = sp;
  assign u_eye_if.rank          = rank;
  assign u_eye_if.chs           = chs;
  assign u_eye_if.code_step     = step;
  assign u_eye_if.min_width     = min_width;
  assign u_eye_if.edge_zeros    = zeros;
  assign u_eye_if.edge_offset   = offset;
  assign u_eye_if.recenter      = RECENTER;
  assign u_eye_if.final_sweep   = final_sweep;
  assign u_eye_if.keep          = 1'b0;
  assign u_eye_if.add_kept      = 1'b0;
  assign u_eye_if.rd_dq         = rd_dq;
  assign u_eye_if.pt_valid      = point;
  assign u_eye_if.pt_code       = code_at[point_at];
  assign u_eye_if.pt_vref       = vref[sweep_at];
  assign u_eye_if.pt_sweep_last = sweep_last;
  assign u_eye_if.pt_last       = last;
  assign u_code_if.ready        = ready || !STALL;
  assign u_code_if.clamped      = 1'b0;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_res
    assign u_res_if[c].res_pass = point ? pattern[sweep_at][point_at][c] : pass_in[c];
  end

  // reference over the whole pattern, taken once into registers so that the proof meets it once
  logic [NUM_CH-1:0][CH_BITS-1:0]             ref_bit_write;
  logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] ref_bit_value;
  logic [NUM_CH-1:0][  LANES-1:0]             ref_lane_write;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] ref_lane_value;
  logic [NUM_CH-1:0][  LANES-1:0]             ref_vref_write;
  logic                                       ref_widen_lo;
  logic                                       ref_widen_hi;
  logic [NUM_CH-1:0][  LANES-1:0]             ref_err_lane;
  logic                                       ref_err_eye;
  logic                                       ref_err_edge;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] ref_width_shown;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] ref_vref_shown;
  logic [NUM_CH-1:0]                          ref_result_ok;
  logic [NUM_CH-1:0][ CODE_W-1:0]             ref_result_code;

  logic [NUM_CH-1:0][CH_BITS-1:0]             bit_write;
  logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] bit_value;
  logic [NUM_CH-1:0][  LANES-1:0]             lane_write;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] lane_value;
  logic [NUM_CH-1:0][  LANES-1:0]             vref_write;
  logic                                       widen_lo;
  logic                                       widen_hi;
  logic [NUM_CH-1:0][  LANES-1:0]             err_lane;
  logic                                       err_eye;
  logic                                       err_edge;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] width_shown;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] vref_shown;
  logic [NUM_CH-1:0]                          result_ok;
  logic [NUM_CH-1:0][ CODE_W-1:0]             result_code;
  logic                                       taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else if (started && !taken) begin
      taken       <= 1'b1;
      bit_write   <= ref_bit_write;
      bit_value   <= ref_bit_value;
      lane_write  <= ref_lane_write;
      lane_value  <= ref_lane_value;
      vref_write  <= ref_vref_write;
      widen_lo    <= ref_widen_lo;
      widen_hi    <= ref_widen_hi;
      err_lane    <= ref_err_lane;
      err_eye     <= ref_err_eye;
      err_edge    <= ref_err_edge;
      width_shown <= ref_width_shown;
      vref_shown  <= ref_vref_shown;
      result_ok   <= ref_result_ok;
      result_code <= ref_result_code;
    end
  end

  fly_trn_eye_ref #(
      .SWEEPS(SWEEPS),
      .CODES (CODES)
  ) u_ref (
    .mode       (mode),
    .field      (field),
    .vref_field (vref_field),
    .chs        (chs),
    .code_step  (step),
    .min_width  (min_width),
    .edge_zeros (zeros),
    .edge_offset(offset),
    .recenter   (RECENTER),
    .final_sweep(final_sweep),
    .rd_dq      (rd_dq),
    .sweeps     (sweeps),
    .points     (points),
    .code       (code_at),
    .vref       (vref),
    .pass       (pattern),
    .bit_write  (ref_bit_write),
    .bit_value  (ref_bit_value),
    .lane_write (ref_lane_write),
    .lane_value (ref_lane_value),
    .vref_write (ref_vref_write),
    .widen_lo   (ref_widen_lo),
    .widen_hi   (ref_widen_hi),
    .err_lane   (ref_err_lane),
    .err_eye    (ref_err_eye),
    .err_edge   (ref_err_edge),
    .width_shown(ref_width_shown),
    .vref_shown (ref_vref_shown),
    .result_ok  (ref_result_ok),
    .result_code(ref_result_code)
  );

  // every write expected, once, with its value
  logic                              write;
  logic                              is_bit;
  logic                              is_lane;
  logic                              is_vref;
  logic [     CH_W-1:0]              wch;
  logic [BIT_IDX_W-1:0]              windex;
  logic [   CODE_W-1:0]              wvalue;
  logic [   NUM_CH-1:0][CH_BITS-1:0] done_bit;
  logic [   NUM_CH-1:0][  LANES-1:0] done_lane;
  logic [   NUM_CH-1:0][  LANES-1:0] done_vref;

  assign write = u_code_if.valid && u_code_if.ready;
  assign wch = u_code_if.ch;
  assign windex = u_code_if.index;
  assign wvalue = u_code_if.value[CODE_W-1:0];
  assign is_bit = !EDGE && !RECENTER && (u_code_if.field == field);
  assign is_lane = EDGE ? (u_code_if.field == field)
                 : RECENTER ? (u_code_if.field == F_RD_MOVE)
                 : (field == F_RD_DQ) && (u_code_if.field == F_RD_DQS);
  assign is_vref = (vref_field != F_NONE) && (u_code_if.field == vref_field);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_bit  <= '0;
      done_lane <= '0;
      done_vref <= '0;
    end else if (write) begin
      if (is_bit) done_bit[wch][windex] <= 1'b1;
      if (is_lane) done_lane[wch][windex[LANE_W-1:0]] <= 1'b1;
      if (is_vref) done_vref[wch][windex[LANE_W-1:0]] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && write) begin
      assert (sent_all && taken);
      assert ((u_code_if.sp == sp) && (u_code_if.rank == rank) && !u_code_if.delta);
      assert (u_code_if.value[VALUE_W-1:CODE_W] == '0);
      assert (is_bit || is_lane || is_vref);
      if (is_bit) begin
        assert (int'(windex) < CH_BITS);
        assert (bit_write[wch][windex] && !done_bit[wch][windex]);
        assert (wvalue == bit_value[wch][windex]);
      end
      if (is_lane) begin
        assert (int'(windex) < LANES);
        assert (lane_write[wch][windex[LANE_W-1:0]] && !done_lane[wch][windex[LANE_W-1:0]]);
        assert (wvalue == lane_value[wch][windex[LANE_W-1:0]]);
      end
      if (is_vref) begin
        assert (int'(windex) < LANES);
        assert (vref_write[wch][windex[LANE_W-1:0]] && !done_vref[wch][windex[LANE_W-1:0]]);
        assert (wvalue == vref_shown[wch][windex[LANE_W-1:0]]);
      end
    end
  end

  // at done every expected write is in, and the status matches
  logic [NUM_ERR-1:0] err_expected;

  always_comb begin
    err_expected           = '0;
    err_expected[ERR_EYE]  = err_eye;
    err_expected[ERR_EDGE] = err_edge;
  end

  always_comb begin
    if (rst_n && u_eye_if.done) begin
      assert (sent_all);
      assert (done_bit == bit_write);
      assert (done_lane == lane_write);
      assert (done_vref == vref_write);
      assert (u_stat_if.eye_err == err_expected);
      assert (u_stat_if.eye_err_lane == err_lane);
      assert (u_stat_if.eye_width == width_shown);
      assert (u_stat_if.eye_vref == vref_shown);
      assert (u_eye_if.vref_best == vref_shown);
      assert (u_eye_if.result_ok == result_ok);
      assert ((u_eye_if.widen_lo == widen_lo) && (u_eye_if.widen_hi == widen_hi));
      for (int c = 0; c < NUM_CH; c++) begin
        if (result_ok[c]) assert (u_eye_if.result[c] == result_code[c]);
      end
    end
    if (rst_n && !u_eye_if.done) begin
      assert (u_stat_if.eye_err == '0);
    end
  end

endmodule
