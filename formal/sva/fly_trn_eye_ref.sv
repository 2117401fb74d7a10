module fly_trn_eye_ref
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter  int SWEEPS  = 2,
    parameter  int CODES   = 4,
    localparam int SWEEP_W = $clog2(SWEEPS + 1),
    localparam int POINT_W = $clog2(CODES + 1),
    localparam int NUM_W   = CODE_W + 3
) (
  // set-up of the step
  input eye_mode_e              mode,
  input field_e                 field,
  input field_e                 vref_field,
  input logic      [NUM_CH-1:0] chs,
  input logic      [CODE_W-1:0] code_step,
  input logic      [CODE_W-1:0] min_width,
  input logic      [CODE_W-1:0] edge_zeros,
  input logic      [CODE_W-1:0] edge_offset,

  // re-centring, with the trained deskew of the rank
  input logic                                       recenter,
  input logic                                       final_sweep,
  input logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] rd_dq,

  // every point, with the same codes in each sweep and one vref per sweep
  input logic [SWEEP_W-1:0]                                      sweeps,
  input logic [POINT_W-1:0]                                      points,
  input logic [  CODES-1:0][CODE_W-1:0]                          code,
  input logic [ SWEEPS-1:0][CODE_W-1:0]                          vref,
  input logic [ SWEEPS-1:0][ CODES-1:0][NUM_CH-1:0][CH_BITS-1:0] pass,

  // codes to be written
  output logic [NUM_CH-1:0][CH_BITS-1:0]             bit_write,
  output logic [NUM_CH-1:0][CH_BITS-1:0][CODE_W-1:0] bit_value,
  output logic [NUM_CH-1:0][  LANES-1:0]             lane_write,
  output logic [NUM_CH-1:0][  LANES-1:0][CODE_W-1:0] lane_value,
  output logic [NUM_CH-1:0][  LANES-1:0]             vref_write,
  output logic                                       widen_lo,
  output logic                                       widen_hi,

  // status
  output logic [NUM_CH-1:0][ LANES-1:0]             err_lane,
  output logic                                      err_eye,
  output logic                                      err_edge,
  output logic [NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] width_shown,
  output logic [NUM_CH-1:0][ LANES-1:0][CODE_W-1:0] vref_shown,
  output logic [NUM_CH-1:0]                         result_ok,
  output logic [NUM_CH-1:0][CODE_W-1:0]             result_code
);

  // signed numbers wide enough for a code plus an offset or a step
  typedef logic signed [NUM_W-1:0] num_t;

  localparam num_t NUM_TOP = num_t'((1 << (NUM_W - 1)) - 1);
  localparam num_t TOP = num_t'(CODE_MAX);

  logic edge_mode;
  logic cut;
  logic again;
  logic dq_field;
  logic single;
  logic vref_on;
  logic lane_vref;
  num_t stride;

  assign edge_mode = mode == MODE_EDGE;
  assign cut       = recenter && !edge_mode;
  assign dq_field  = (field == F_RD_DQ) || (field == F_WR_DQ);
  assign single    = !edge_mode && !dq_field;
  assign vref_on   = !edge_mode && (vref_field != F_NONE);
  assign lane_vref = field == F_RD_DQ;
  assign stride    = (code_step == '0) ? num_t'(1) : num_t'(code_step);

  // bits that take part
  logic [NUM_CH-1:0][CH_BITS-1:0] part;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) begin
        if (edge_mode) part[c][i] = chs[c] && (i % LANE_BITS == 0);
        else if (single) part[c][i] = chs[c] && (i == 0);
        else part[c][i] = chs[c];
      end
    end
  end

  // each sweep alone: longest run or first edge of every bit
  logic [SWEEPS-1:0][NUM_CH-1:0][CH_BITS-1:0] hit;
  num_t                                       result[SWEEPS][NUM_CH][CH_BITS];
  num_t                                       wide  [SWEEPS][NUM_CH][CH_BITS];

  always_comb begin
    for (int s = 0; s < SWEEPS; s++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int i = 0; i < CH_BITS; i++) begin
          automatic logic found;
          automatic logic rise;
          automatic num_t lo;
          automatic int   lo_at;
          automatic num_t best_lo;
          automatic num_t best_hi;
          automatic num_t zeros;
          automatic num_t rise_at;
          found   = 1'b0;
          rise    = 1'b0;
          lo      = 0;
          lo_at   = 0;
          best_lo = 0;
          best_hi = 0;
          zeros   = 0;
          rise_at = 0;
          for (int j = 0; j < CODES; j++) begin
            if (j < int'(points)) begin
              automatic logic now;
              automatic logic earlier;
              automatic logic later;
              now    = pass[s][j][c][i];
              earlier = (j > 0) && pass[s][(j>0)?j-1:0][c][i];
              later  = (j + 1 < int'(points)) && pass[s][(j+1<CODES)?j+1:j][c][i];
              if (now && !earlier) begin
                lo    = num_t'(code[j]);
                lo_at = j;
              end
              if (now && !later && !(cut && ((lo_at == 0) || (j + 1 == int'(points))))
                  && (!found || (num_t'(code[j]) - lo > best_hi - best_lo))) begin
                found   = 1'b1;
                best_lo = lo;
                best_hi = num_t'(code[j]);
              end
              if (now && !rise && (zeros >= num_t'(edge_zeros))) begin
                rise    = 1'b1;
                rise_at = num_t'(code[j]) + num_t'($signed(edge_offset));
              end
              zeros = now ? num_t'(0) : zeros + num_t'(1);
            end
          end
          if (edge_mode) begin
            hit[s][c][i]    = rise;
            result[s][c][i] = (rise_at < 0) ? num_t'(0) : (rise_at > TOP) ? TOP : rise_at;
            wide[s][c][i]   = '0;
          end else begin
            hit[s][c][i]    = found && (best_hi - best_lo + stride >= num_t'(min_width));
            result[s][c][i] = (best_lo + best_hi) >>> 1;
            wide[s][c][i]   = hit[s][c][i] ? best_hi - best_lo + stride : '0;
          end
        end
      end
    end
  end

  // a first re-centring sweep that passes at an end that can move writes nothing
  always_comb begin
    widen_lo = 1'b0;
    widen_hi = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) begin
        for (int j = 0; j < CODES; j++) begin
          if (cut && !final_sweep && part[c][i] && pass[0][j][c][i]) begin
            if ((j == 0) && (code[j] != '0)) widen_lo = 1'b1;
            if ((j + 1 == int'(points)) && (code[j] != CODE_W'(CODE_MAX))) widen_hi = 1'b1;
          end
        end
      end
    end
  end

  assign again = widen_lo || widen_hi;

  // the first sweep whose narrowest bit in the group is widest
  int pick[NUM_CH][LANES];

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        automatic num_t best;
        best       = -num_t'(1);
        pick[c][l] = 0;
        for (int s = 0; s < SWEEPS; s++) begin
          automatic num_t narrow;
          narrow = NUM_TOP;
          for (int i = 0; i < CH_BITS; i++) begin
            if (part[c][i] && (!lane_vref || (i / LANE_BITS == l)) && (wide[s][c][i] < narrow)) begin
              narrow = wide[s][c][i];
            end
          end
          if ((s < int'(sweeps)) && (narrow > best)) begin
            best       = narrow;
            pick[c][l] = s;
          end
        end
      end
    end
  end

  // results at the chosen sweep
  always_comb begin
    err_eye  = 1'b0;
    err_edge = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        automatic int   s;
        automatic num_t low;
        automatic num_t move;
        automatic num_t narrow;
        automatic logic any;
        s              = pick[c][l];
        low            = TOP;
        move           = TOP;
        narrow         = NUM_TOP;
        any            = 1'b0;
        err_lane[c][l] = 1'b0;
        for (int b = 0; b < LANE_BITS; b++) begin
          automatic int i;
          i = l * LANE_BITS + b;
          if (part[c][i] && hit[s][c][i]) begin
            any = 1'b1;
            if (result[s][c][i] < low) low = result[s][c][i];
            if (result[s][c][i] - num_t'(rd_dq[c][i]) < move) begin
              move = result[s][c][i] - num_t'(rd_dq[c][i]);
            end
          end
          if (part[c][i] && !hit[s][c][i]) err_lane[c][l] = 1'b1;
        end
        for (int i = 0; i < CH_BITS; i++) begin
          if (part[c][i] && (!lane_vref || (i / LANE_BITS == l)) && (wide[s][c][i] < narrow)) begin
            narrow = wide[s][c][i];
          end
        end
        if (!chs[c] || edge_mode) narrow = '0;

        for (int b = 0; b < LANE_BITS; b++) begin
          automatic int i;
          i = l * LANE_BITS + b;
          bit_write[c][i] = !edge_mode && !cut && part[c][i] && hit[s][c][i];
          bit_value[c][i] = CODE_W'((field == F_RD_DQ) ? result[s][c][i] - low : result[s][c][i]);
        end
        if (edge_mode) begin
          lane_write[c][l] = part[c][l*LANE_BITS] && hit[s][c][l*LANE_BITS];
          lane_value[c][l] = CODE_W'(result[s][c][l*LANE_BITS]);
        end else if (cut) begin
          lane_write[c][l] = any && !again;
          lane_value[c][l] = CODE_W'((move < 0) ? num_t'(0) : move);
        end else begin
          lane_write[c][l] = (field == F_RD_DQ) && any;
          lane_value[c][l] = CODE_W'(low);
        end
        vref_write[c][l]  = vref_on && !cut && chs[c] && (lane_vref || (l == 0));
        vref_shown[c][l]  = (vref_on && chs[c]) ? vref[s] : '0;
        width_shown[c][l] = CODE_W'((narrow > TOP) ? TOP : narrow);
        if (again) begin
          err_lane[c][l]    = 1'b0;
          vref_shown[c][l]  = '0;
          width_shown[c][l] = '0;
        end
        if (err_lane[c][l] && edge_mode) err_edge = 1'b1;
        if (err_lane[c][l] && !edge_mode) err_eye = 1'b1;
      end
      result_ok[c]   = !edge_mode && !again && part[c][0] && hit[pick[c][0]][c][0];
      result_code[c] = CODE_W'(result[pick[c][0]][c][0]);
    end
  end

endmodule
