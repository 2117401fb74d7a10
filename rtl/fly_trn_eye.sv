module fly_trn_eye
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  fly_trn_eye_if.eye     eye,
  fly_trn_res_if.sink    res [NUM_CH],
  fly_trn_code_if.writer code,
  fly_trn_stat_if.eye    stat
);

  localparam int WIDTH_W = CODE_W + 1;
  localparam logic [WIDTH_W-1:0] WIDTH_NONE = '1;

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_SWEEP = 3'd1,
    S_DRAIN = 3'd2,
    S_WRITE = 3'd3,
    S_DONE  = 3'd4
  } state_e;

  state_e state;
  logic   point;
  logic   sweep_end;
  logic   write_empty;

  assign point     = eye.pt_valid && (state == S_SWEEP);
  assign sweep_end = point && (eye.pt_sweep_last || eye.pt_last);

  // once the writer holds a step's results an abort is ignored, so they reach the store whole
  logic writing;
  logic cut;

  assign writing = (state == S_WRITE) || (state == S_DONE);
  assign cut     = eye.abort && !writing;

  // set-up, latched at start
  eye_mode_e                           mode;
  field_e                              field;
  field_e                              vref_field;
  logic      [  SP_W-1:0]              sp;
  logic      [RANK_W-1:0]              rank;
  logic      [NUM_CH-1:0]              chs;
  logic      [CODE_W-1:0]              code_step;
  logic      [CODE_W-1:0]              min_width;
  logic      [CODE_W-1:0]              edge_zeros;
  logic      [CODE_W-1:0]              edge_offset;
  logic                                recenter;
  logic                                final_sweep;
  logic                                keep;
  logic      [NUM_CH-1:0][CH_BITS-1:0] bit_en;
  logic                                lane_group;
  logic                                vref_on;

  logic      [NUM_CH-1:0][CH_BITS-1:0] start_en;
  logic                                start_dq;

  // every bit of both lanes for the dq eyes, bit 0 for ca and cs, the first bit of each lane for edges
  assign start_dq = (eye.field == F_RD_DQ) || (eye.field == F_WR_DQ);
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) begin
        if (eye.mode == MODE_EDGE) begin
          start_en[c][i] = eye.chs[c] && ((i % LANE_BITS) == 0);
        end else begin
          start_en[c][i] = eye.chs[c] && (start_dq || (i == 0));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= MODE_EYE;
      field       <= F_NONE;
      vref_field  <= F_NONE;
      sp          <= '0;
      rank        <= '0;
      chs         <= '0;
      code_step   <= CODE_W'(1);
      min_width   <= '0;
      edge_zeros  <= '0;
      edge_offset <= '0;
      recenter    <= 1'b0;
      final_sweep <= 1'b0;
      keep        <= 1'b0;
      bit_en      <= '0;
    end else if (eye.start) begin
      mode        <= eye.mode;
      field       <= eye.field;
      vref_field  <= eye.vref_field;
      sp          <= eye.sp;
      rank        <= eye.rank;
      chs         <= eye.chs;
      code_step   <= (eye.code_step == '0) ? CODE_W'(1) : eye.code_step;
      min_width   <= eye.min_width;
      edge_zeros  <= eye.edge_zeros;
      edge_offset <= eye.edge_offset;
      recenter    <= eye.recenter && (eye.mode == MODE_EYE);
      final_sweep <= eye.final_sweep;
      keep        <= eye.keep;
      bit_en      <= start_en;
    end
  end

  assign lane_group = field == F_RD_DQ;
  assign vref_on    = (mode == MODE_EYE) && (vref_field != F_NONE);

  // step control
  logic              fresh;
  logic              a_go;
  logic              a_last;
  logic [CODE_W-1:0] a_vref;
  logic              b_go;
  logic              b_last;
  logic [CODE_W-1:0] b_vref;
  logic              c_go;
  logic              c_last;
  logic [CODE_W-1:0] c_vref;
  logic              d_go;

  always_ff @(posedge clk) begin
    if (!rst_n || cut) begin
      state <= S_IDLE;
    end else if (eye.start) begin
      state <= S_SWEEP;
    end else begin
      case (state)
        S_SWEEP: if (point && eye.pt_last) state <= S_DRAIN;
        S_DRAIN: if (d_go) state <= S_WRITE;
        S_WRITE: if (write_empty) state <= S_DONE;
        S_DONE:  state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  // a new sweep starts every tracker afresh at its first point
  always_ff @(posedge clk) begin
    if (!rst_n || eye.start) begin
      fresh <= 1'b1;
    end else if (point) begin
      fresh <= sweep_end;
    end
  end

  // code of the point before, for a run that ends at a failing point
  logic [CODE_W-1:0] code_before;

  always_ff @(posedge clk) begin
    if (point) begin
      code_before <= eye.pt_code;
    end
  end

  // a re-centring sweep that passes at an end that can move is swept again wider
  logic [NUM_CH-1:0][CH_BITS-1:0] pass_all;
  logic                           pass_any;
  logic                           widen_lo;
  logic                           widen_hi;
  logic                           again;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_pass
    assign pass_all[c] = res[c].res_pass & bit_en[c];
  end

  assign pass_any = pass_all != '0;
  assign again    = widen_lo || widen_hi;

  always_ff @(posedge clk) begin
    if (!rst_n || eye.start) begin
      widen_lo <= 1'b0;
      widen_hi <= 1'b0;
    end else if (point && recenter && !final_sweep && pass_any) begin
      if (fresh && (eye.pt_code != '0)) begin
        widen_lo <= 1'b1;
      end
      if (sweep_end && (eye.pt_code != CODE_W'(CODE_MAX))) begin
        widen_hi <= 1'b1;
      end
    end
  end

  assign eye.widen_lo = widen_lo;
  assign eye.widen_hi = widen_hi;

  // stages after the end of a sweep: width, lane minimum, vref choice, writer load
  always_ff @(posedge clk) begin
    if (!rst_n || cut || eye.start) begin
      a_go   <= 1'b0;
      a_last <= 1'b0;
      b_go   <= 1'b0;
      b_last <= 1'b0;
      c_go   <= 1'b0;
      c_last <= 1'b0;
      d_go   <= 1'b0;
    end else begin
      a_go   <= sweep_end;
      a_last <= sweep_end && eye.pt_last;
      b_go   <= a_go;
      b_last <= a_last;
      c_go   <= b_go;
      c_last <= b_last;
      d_go   <= c_go && c_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_vref <= '0;
      b_vref <= '0;
      c_vref <= '0;
    end else begin
      if (sweep_end) a_vref <= eye.pt_vref;
      b_vref <= a_vref;
      c_vref <= b_vref;
    end
  end

  // run trackers
  logic [NUM_CH-1:0][CH_BITS-1:0]              a_ok;
  logic [NUM_CH-1:0][CH_BITS-1:0][ CODE_W-1:0] a_code;
  logic [NUM_CH-1:0][CH_BITS-1:0][WIDTH_W-1:0] a_width;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    for (genvar i = 0; i < CH_BITS; i++) begin : g_bit
      fly_trn_eye_bit #(
          .EDGE((i % LANE_BITS) == 0)
      ) u_bit (
        .clk        (clk),
        .rst_n      (rst_n),
        .mode       (mode),
        .code_step  (code_step),
        .min_width  (min_width),
        .edge_zeros (edge_zeros),
        .edge_offset(edge_offset),
        .cut_ends   (recenter),
        .point      (point),
        .fresh      (fresh),
        .final_point(sweep_end),
        .pass       (pass_all[c][i]),
        .code       (eye.pt_code),
        .code_before(code_before),
        .close      (a_go),
        .ok         (a_ok[c][i]),
        .result     (a_code[c][i]),
        .width      (a_width[c][i])
      );
    end
  end

  // narrowest width of each lane, bits outside the step left out, as a tree of pairs
  localparam int TREE = 1 << $clog2(LANE_BITS);

  logic [NUM_CH-1:0][LANES-1:0][   TREE-1:0][WIDTH_W-1:0] lane_tree;
  logic [NUM_CH-1:0][LANES-1:0][WIDTH_W-1:0]              lane_min;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int t = 0; t < TREE; t++) begin
          if ((t < LANE_BITS) && bit_en[c][l*LANE_BITS+t]) begin
            lane_tree[c][l][t] = a_width[c][l*LANE_BITS+t];
          end else begin
            lane_tree[c][l][t] = WIDTH_NONE;
          end
        end
        for (int span = 1; span < TREE; span = span * 2) begin
          for (int t = 0; t + span < TREE; t = t + 2 * span) begin
            if (lane_tree[c][l][t+span] < lane_tree[c][l][t]) begin
              lane_tree[c][l][t] = lane_tree[c][l][t+span];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_min <= '0;
    end else if (b_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int l = 0; l < LANES; l++) begin
          lane_min[c][l] <= lane_tree[c][l][0];
        end
      end
    end
  end

  // vref choice per group, the first of equal widths kept
  logic [NUM_CH-1:0][WIDTH_W-1:0]              chan_min;
  logic [NUM_CH-1:0][  LANES-1:0][WIDTH_W-1:0] narrow;
  logic [NUM_CH-1:0][  LANES-1:0]              win;
  logic [NUM_CH-1:0][  LANES-1:0]              best_valid;
  logic [NUM_CH-1:0][  LANES-1:0][WIDTH_W-1:0] best_narrow;
  logic [NUM_CH-1:0][  LANES-1:0][ CODE_W-1:0] best_vref;
  logic [NUM_CH-1:0][CH_BITS-1:0]              res_ok;
  logic [NUM_CH-1:0][CH_BITS-1:0][ CODE_W-1:0] res_code;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      chan_min[c] = lane_min[c][0];
      for (int l = 1; l < LANES; l++) begin
        if (lane_min[c][l] < chan_min[c]) chan_min[c] = lane_min[c][l];
      end
      for (int l = 0; l < LANES; l++) begin
        narrow[c][l] = lane_group ? lane_min[c][l] : chan_min[c];
        win[c][l]    = !best_valid[c][l] || (narrow[c][l] > best_narrow[c][l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || eye.start) begin
      best_valid  <= '0;
      best_narrow <= '0;
      best_vref   <= '0;
      res_ok      <= '0;
      res_code    <= '0;
    end else if (c_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int l = 0; l < LANES; l++) begin
          if (win[c][l]) begin
            best_valid[c][l]  <= 1'b1;
            best_narrow[c][l] <= narrow[c][l];
            best_vref[c][l]   <= c_vref;
            for (int b = 0; b < LANE_BITS; b++) begin
              res_ok[c][l*LANE_BITS+b]   <= a_ok[c][l*LANE_BITS+b];
              res_code[c][l*LANE_BITS+b] <= a_code[c][l*LANE_BITS+b];
            end
          end
        end
      end
    end
  end

  // each bit's read position against its trained deskew, for a re-centring move
  localparam int MOVE_POS_W = CODE_W + 1;

  logic [NUM_CH-1:0][CH_BITS-1:0][MOVE_POS_W-1:0] res_move;

  always_ff @(posedge clk) begin
    if (c_go) begin
      for (int c = 0; c < NUM_CH; c++) begin
        for (int i = 0; i < CH_BITS; i++) begin
          res_move[c][i] <= {1'b0, a_code[c][i]} - {1'b0, eye.rd_dq[c][i]};
        end
      end
    end
  end

  // results to the store
  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] vref_out;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        vref_out[c][l] = (vref_on && chs[c]) ? best_vref[c][l] : '0;
      end
    end
  end

  // results kept for the step's next sweep: the code of bit 0 and the vref of each channel
  logic                          load;
  logic [NUM_CH-1:0]             kept_ok;
  logic [NUM_CH-1:0][CODE_W-1:0] kept_code;
  logic [NUM_CH-1:0]             kept_vref_on;
  logic [NUM_CH-1:0][CODE_W-1:0] kept_vref;
  field_e                        kept_field;
  field_e                        kept_vref_field;

  assign load = d_go && !again;

  always_ff @(posedge clk) begin
    if (!rst_n || cut || (eye.start && !eye.add_kept)) begin
      kept_ok      <= '0;
      kept_vref_on <= '0;
    end else if (load) begin
      for (int c = 0; c < NUM_CH; c++) begin
        kept_ok[c]      <= keep && bit_en[c][0] && res_ok[c][0];
        kept_vref_on[c] <= keep && vref_on && chs[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_code       <= '0;
      kept_vref       <= '0;
      kept_field      <= F_NONE;
      kept_vref_field <= F_NONE;
    end else if (load && keep) begin
      for (int c = 0; c < NUM_CH; c++) begin
        kept_code[c] <= res_code[c][0];
        kept_vref[c] <= vref_out[c][0];
      end
      kept_field      <= field;
      kept_vref_field <= vref_field;
    end
  end

  fly_trn_eye_wr u_wr (
    .clk             (clk),
    .rst_n           (rst_n),
    .mode            (mode),
    .field           (field),
    .vref_field      (vref_field),
    .sp              (sp),
    .rank            (rank),
    .chs             (chs),
    .recenter        (recenter),
    .clear           (eye.start),
    .abort           (cut),
    .load            (load && !keep),
    .bit_en          (bit_en),
    .bit_ok          (res_ok),
    .bit_code        (res_code),
    .bit_move        (res_move),
    .vref            (vref_out),
    .kept_field      (kept_field),
    .kept_vref_field (kept_vref_field),
    .kept_ok         (kept_ok),
    .kept_code       (kept_code),
    .kept_vref_on    (kept_vref_on),
    .kept_vref       (kept_vref),
    .empty           (write_empty),
    .code            (code)
  );

  // status at done, of the whole step
  logic [NUM_CH-1:0][LANES-1:0] lane_err;
  logic [NUM_CH-1:0][LANES-1:0] kept_err;
  logic [NUM_CH-1:0][LANES-1:0] step_err;
  logic                         finish;
  logic                         report;

  assign finish   = (state == S_WRITE) && write_empty && !again && !eye.start;
  assign report   = finish && !keep;
  assign step_err = lane_err | kept_err;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        lane_err[c][l] = 1'b0;
        for (int b = 0; b < LANE_BITS; b++) begin
          if (bit_en[c][l*LANE_BITS+b] && !res_ok[c][l*LANE_BITS+b]) begin
            lane_err[c][l] = 1'b1;
          end
        end
      end
    end
  end

  // a kept sweep's failed lanes wait for the step's end, like its results, and a cut drops them
  always_ff @(posedge clk) begin
    if (!rst_n || cut || (eye.start && !eye.add_kept)) begin
      kept_err <= '0;
    end else if (load && keep) begin
      kept_err <= lane_err;
    end
  end

  // results for the runner, at the end of every sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eye.vref_best <= '0;
      eye.result    <= '0;
      eye.result_ok <= '0;
    end else if (finish) begin
      eye.vref_best <= vref_out;
      for (int c = 0; c < NUM_CH; c++) begin
        eye.result[c]    <= res_code[c][0];
        eye.result_ok[c] <= (mode == MODE_EYE) && bit_en[c][0] && res_ok[c][0];
      end
    end
  end

  // an edge step leaves the width and vref of the last eye step in place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.eye_err      <= '0;
      stat.eye_err_lane <= '0;
      stat.eye_width    <= '0;
      stat.eye_vref     <= '0;
    end else begin
      stat.eye_err <= '0;
      if (report) begin
        stat.eye_err[ERR_EYE]  <= (mode == MODE_EYE) && (step_err != '0);
        stat.eye_err[ERR_EDGE] <= (mode == MODE_EDGE) && (step_err != '0);
        stat.eye_err_lane      <= step_err;
        if (mode == MODE_EYE) begin
          stat.eye_vref <= vref_out;
          for (int c = 0; c < NUM_CH; c++) begin
            for (int l = 0; l < LANES; l++) begin
              if (!chs[c]) begin
                stat.eye_width[c][l] <= '0;
              end else if (best_narrow[c][l] > WIDTH_W'(CODE_MAX)) begin
                stat.eye_width[c][l] <= CODE_W'(CODE_MAX);
              end else begin
                stat.eye_width[c][l] <= best_narrow[c][l][CODE_W-1:0];
              end
            end
          end
        end
      end
    end
  end

  // results are never written with a delta, so nothing is clamped
  logic unused_clamped;

  assign unused_clamped = code.clamped;

  assign eye.busy = state != S_IDLE;
  assign eye.done = state == S_DONE;

endmodule
