module fly_trn_eye_sva
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter  int SWEEPS  = 4,
    parameter  int CODES   = 256,
    localparam int SWEEP_W = $clog2(SWEEPS + 1),
    localparam int POINT_W = $clog2(CODES + 1)
) (
  input logic clk,
  input logic rst_n,

  // sequencer side
  input logic                                start,
  input logic                                abort,
  input eye_mode_e                           mode,
  input field_e                              field,
  input field_e                              vref_field,
  input logic      [  SP_W-1:0]              sp,
  input logic      [RANK_W-1:0]              rank,
  input logic      [NUM_CH-1:0]              chs,
  input logic      [CODE_W-1:0]              code_step,
  input logic      [CODE_W-1:0]              min_width,
  input logic      [CODE_W-1:0]              edge_zeros,
  input logic      [CODE_W-1:0]              edge_offset,
  input logic                                recenter,
  input logic                                final_sweep,
  input logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] rd_dq,
  input logic                                keep,
  input logic                                add_kept,
  input logic                                pt_valid,
  input logic      [CODE_W-1:0]              pt_code,
  input logic      [CODE_W-1:0]              pt_vref,
  input logic                                pt_sweep_last,
  input logic                                pt_last,
  input logic      [NUM_CH-1:0][CH_BITS-1:0] res_pass,
  input logic                                done,

  // code writes
  input logic                   code_valid,
  input logic                   code_ready,
  input logic   [     CH_W-1:0] code_ch,
  input field_e                 code_field,
  input logic   [BIT_IDX_W-1:0] code_index,
  input logic   [  VALUE_W-1:0] code_value,

  // status
  input logic [NUM_ERR-1:0]                         eye_err,
  input logic [ NUM_CH-1:0][ LANES-1:0]             eye_err_lane,
  input logic [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] eye_width,
  input logic [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] eye_vref,
  input logic [ NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] vref_best,
  input logic [ NUM_CH-1:0][CODE_W-1:0]             result,
  input logic [ NUM_CH-1:0]                         result_ok,
  input logic                                       widen_lo,
  input logic                                       widen_hi
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // points of the step; a step past the sizes here, or with sweeps of unequal length, is not checked
  logic [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] pattern;
  logic [  CODES-1:0][CODE_W-1:0]                          codes;
  logic [ SWEEPS-1:0][CODE_W-1:0]                          vrefs;
  logic [SWEEP_W-1:0]                                      sweep_at;
  logic [POINT_W-1:0]                                      point_at;
  logic [POINT_W-1:0]                                      points;
  logic                                                    fits;
  logic                                                    recording;
  logic                                                    closed;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      recording <= 1'b0;
      closed    <= 1'b0;
    end else if (start) begin
      recording <= 1'b1;
      closed    <= 1'b0;
      fits      <= 1'b1;
      sweep_at  <= '0;
      point_at  <= '0;
      points    <= '0;
      pattern   <= '0;
    end else if (pt_valid && recording) begin
      if ((int'(sweep_at) < SWEEPS) && (int'(point_at) < CODES)) begin
        pattern[sweep_at][point_at] <= res_pass;
        vrefs[sweep_at]             <= pt_vref;
        if (sweep_at == '0) codes[point_at] <= pt_code;
      end else begin
        fits <= 1'b0;
      end
      if (pt_sweep_last || pt_last) begin
        if ((sweep_at != '0) && (point_at + 1'b1 != points)) fits <= 1'b0;
        points   <= point_at + 1'b1;
        point_at <= '0;
        sweep_at <= sweep_at + 1'b1;
      end else begin
        point_at <= point_at + 1'b1;
      end
      if (pt_last) begin
        recording <= 1'b0;
        closed    <= 1'b1;
      end
    end else if (done) begin
      closed <= 1'b0;
    end
  end

  // the reference sees the points once, in the cycle after the last one
  logic                                                    close_now;
  logic [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] frozen_pattern;
  logic [  CODES-1:0][CODE_W-1:0]                          frozen_codes;
  logic [ SWEEPS-1:0][CODE_W-1:0]                          frozen_vrefs;
  logic [SWEEP_W-1:0]                                      frozen_sweeps;
  logic [POINT_W-1:0]                                      frozen_points;

  always_ff @(posedge clk) begin
    close_now <= rst_n && pt_valid && pt_last && recording && !abort && !start;
    if (close_now) begin
      frozen_pattern <= pattern;
      frozen_codes   <= codes;
      frozen_vrefs   <= vrefs;
      frozen_sweeps  <= sweep_at;
      frozen_points  <= points;
    end
  end

  logic [NUM_CH-1:0][CH_BITS-1:0]             bit_write;
  logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] bit_value;
  logic [NUM_CH-1:0][  LANES-1:0]             lane_write;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] lane_value;
  logic [NUM_CH-1:0][  LANES-1:0]             vref_write;
  logic                                       ref_widen_lo;
  logic                                       ref_widen_hi;
  logic                                       again;
  logic [NUM_CH-1:0][  LANES-1:0]             err_lane;
  logic                                       err_eye;
  logic                                       err_edge;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] width_shown;
  logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] vref_shown;
  logic [NUM_CH-1:0]                          ref_result_ok;
  logic [NUM_CH-1:0][ CODE_W-1:0]             ref_result;

  fly_trn_eye_ref #(
      .SWEEPS(SWEEPS),
      .CODES (CODES)
  ) u_ref (
    .mode       (mode),
    .field      (field),
    .vref_field (vref_field),
    .chs        (chs),
    .code_step  (code_step),
    .min_width  (min_width),
    .edge_zeros (edge_zeros),
    .edge_offset(edge_offset),
    .recenter   (recenter),
    .final_sweep(final_sweep),
    .rd_dq      (rd_dq),
    .sweeps     (frozen_sweeps),
    .points     (frozen_points),
    .code       (frozen_codes),
    .vref       (frozen_vrefs),
    .pass       (frozen_pattern),
    .bit_write  (bit_write),
    .bit_value  (bit_value),
    .lane_write (lane_write),
    .lane_value (lane_value),
    .vref_write (vref_write),
    .widen_lo   (ref_widen_lo),
    .widen_hi   (ref_widen_hi),
    .err_lane   (err_lane),
    .err_eye    (err_eye),
    .err_edge   (err_edge),
    .width_shown(width_shown),
    .vref_shown (vref_shown),
    .result_ok  (ref_result_ok),
    .result_code(ref_result)
  );

  // writes seen so far
  logic                           write;
  logic                           checking;
  logic                           is_bit;
  logic                           is_lane;
  logic                           is_vref;
  logic [LANE_W-1:0]              lane;
  logic [CODE_W-1:0]              value;
  logic [NUM_CH-1:0][CH_BITS-1:0] seen_bit;
  logic [NUM_CH-1:0][  LANES-1:0] seen_lane;
  logic [NUM_CH-1:0][  LANES-1:0] seen_vref;
  logic                           write_ok;
  logic                           status_ok;

  assign write = code_valid && code_ready;
  assign checking = closed && fits && !close_now;
  assign lane = code_index[LANE_W-1:0];
  assign value = code_value[CODE_W-1:0];
  assign again = ref_widen_lo || ref_widen_hi;
  assign is_bit = (mode == MODE_EYE) && !recenter && (code_field == field);
  assign is_lane  = (mode == MODE_EDGE) ? (code_field == field)
                  : recenter ? (code_field == F_RD_MOVE)
                  : (field == F_RD_DQ) && (code_field == F_RD_DQS);
  assign is_vref = (mode == MODE_EYE) && (vref_field != F_NONE) && (code_field == vref_field);

  // a sweep that keeps its results writes nothing, and the next one that adds them writes them
  logic                           kept_known;
  logic [NUM_CH-1:0]              kept_write;
  logic [NUM_CH-1:0][CODE_W-1:0]  kept_value;
  logic [NUM_CH-1:0]              kept_vref_write;
  logic [NUM_CH-1:0][CODE_W-1:0]  kept_vref_value;
  logic [NUM_CH-1:0][ LANES-1:0]  kept_err_lane;
  field_e                         kept_field;
  field_e                         kept_vref_field;
  logic [NUM_CH-1:0]              seen_kept;
  logic [NUM_CH-1:0]              seen_kept_vref;
  logic                           is_kept;
  logic                           is_kept_vref;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || (start && !add_kept)) begin
      kept_known      <= 1'b1;
      kept_write      <= '0;
      kept_vref_write <= '0;
      kept_err_lane   <= '0;
      kept_field      <= F_NONE;
      kept_vref_field <= F_NONE;
    end else if (done && keep) begin
      kept_known      <= checking;
      kept_err_lane   <= err_lane;
      kept_field      <= field;
      kept_vref_field <= vref_field;
      for (int c = 0; c < NUM_CH; c++) begin
        kept_write[c]      <= bit_write[c][0];
        kept_value[c]      <= bit_value[c][0];
        kept_vref_write[c] <= vref_write[c][0];
        kept_vref_value[c] <= vref_shown[c][0];
      end
    end
  end

  assign is_kept = add_kept && (kept_field != F_NONE) && (code_field == kept_field);
  assign is_kept_vref = add_kept && (kept_vref_field != F_NONE) && (code_field == kept_vref_field);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      seen_kept      <= '0;
      seen_kept_vref <= '0;
    end else if (write) begin
      if (is_kept) seen_kept[code_ch] <= 1'b1;
      if (is_kept_vref) seen_kept_vref[code_ch] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      seen_bit  <= '0;
      seen_lane <= '0;
      seen_vref <= '0;
    end else if (write) begin
      if (is_bit) seen_bit[code_ch][code_index] <= 1'b1;
      if (is_lane) seen_lane[code_ch][lane] <= 1'b1;
      if (is_vref) seen_vref[code_ch][lane] <= 1'b1;
    end
  end

  always_comb begin
    write_ok = (code_value[VALUE_W-1:CODE_W] == '0) && !keep
        && (is_bit || is_lane || is_vref || is_kept || is_kept_vref);
    if (is_kept) begin
      write_ok &= (code_index == '0) && (!kept_known || (kept_write[code_ch]
          && !seen_kept[code_ch] && (value == kept_value[code_ch])));
    end
    if (is_kept_vref) begin
      write_ok &= (code_index == '0) && (!kept_known || (kept_vref_write[code_ch]
          && !seen_kept_vref[code_ch] && (value == kept_vref_value[code_ch])));
    end
    if (is_bit) begin
      write_ok &= (int'(code_index) < CH_BITS) && bit_write[code_ch][code_index]
          && !seen_bit[code_ch][code_index] && (value == bit_value[code_ch][code_index]);
    end
    if (is_lane) begin
      write_ok &= (int'(code_index) < LANES) && lane_write[code_ch][lane]
          && !seen_lane[code_ch][lane] && (value == lane_value[code_ch][lane]);
    end
    if (is_vref) begin
      write_ok &= (int'(code_index) < LANES) && vref_write[code_ch][lane]
          && !seen_vref[code_ch][lane] && (value == vref_shown[code_ch][lane]);
    end
  end

  // width and vref of the last eye step, which an edge step or a kept sweep leaves in place
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] held_width;
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] held_vref;
  logic                                     held_known;
  logic [NUM_CH-1:0][LANES-1:0]             start_err_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_width <= '0;
      held_vref  <= '0;
      held_known <= 1'b1;
    end else if (done && (mode == MODE_EYE) && !keep && !(checking && again)) begin
      held_width <= width_shown;
      held_vref  <= vref_shown;
      held_known <= checking;
    end
  end

  always_ff @(posedge clk) begin
    if (start) start_err_lane <= eye_err_lane;
  end

  // a kept sweep reports nothing, and the sweep that adds it reports both
  logic [NUM_ERR-1:0]           err_expected;
  logic [NUM_CH-1:0][LANES-1:0] lane_expected;
  logic                         err_known;
  logic                         shown_ok;
  logic                         result_match;

  always_comb begin
    err_expected  = '0;
    lane_expected = err_lane;
    err_known     = 1'b1;
    if (keep) begin
      lane_expected = start_err_lane;
    end else if (add_kept) begin
      lane_expected         = err_lane | kept_err_lane;
      err_known             = kept_known;
      err_expected[ERR_EYE] = err_eye || (kept_err_lane != '0);
    end else begin
      err_expected[ERR_EYE]  = err_eye;
      err_expected[ERR_EDGE] = err_edge;
    end
    if ((mode == MODE_EYE) && !keep && !again) begin
      shown_ok = (eye_width == width_shown) && (eye_vref == vref_shown);
    end else begin
      shown_ok = !held_known || ((eye_width == held_width) && (eye_vref == held_vref));
    end
    result_match = result_ok == ref_result_ok;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ref_result_ok[c] && (result[c] != ref_result[c])) result_match = 1'b0;
    end
    if (keep) begin
      status_ok = (seen_bit == '0) && (seen_lane == '0) && (seen_vref == '0);
    end else begin
      status_ok = (seen_bit == bit_write) && (seen_lane == lane_write) && (seen_vref == vref_write);
    end
    if (add_kept && kept_known) begin
      status_ok &= (seen_kept == kept_write) && (seen_kept_vref == kept_vref_write);
    end
    status_ok &= (widen_lo == ref_widen_lo) && (widen_hi == ref_widen_hi);
    if (err_known) begin
      status_ok &= eye_err == err_expected;
    end
    if (!again) begin
      status_ok &= (!err_known || (eye_err_lane == lane_expected)) && shown_ok
          && (vref_best == vref_shown) && result_match;
    end else begin
      status_ok &= shown_ok;
    end
  end

  a_write_ref :
  assert property (write && checking |-> write_ok);
  a_done_ref :
  assert property (done && checking |-> status_ok);

endmodule
