module fly_trn_cmp
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  fly_trn_cfg_if.sink cfg,
  fly_trn_rd_if.cmp   rd,
  fly_trn_exp_if.cmp  exp,
  fly_trn_res_if.cmp  res
);

  localparam int PTR_W = $clog2(EXP_DEPTH);
  localparam int COUNT_W = $clog2(EXP_DEPTH + 1);
  localparam int STAMP_W = TIMEOUT_W + 1;
  localparam int XFER_BEATS = 2;
  localparam int DUE_W = $clog2(XFER_BEATS * EXP_DEPTH + 1);
  localparam int OWED_W = 8;
  localparam int TALLY_W = REPEAT_W + 1;
  localparam int MRR_W = 16;

  typedef struct packed {
    exp_e               kind;
    logic [CA_W-1:0]    pattern;
    logic [RANK_W-1:0]  rank;
    logic [MA_W-1:0]    ma;
    logic               first;
    logic               last;
    logic [STAMP_W-1:0] stamp;
  } entry_t;

  // expectation fifo
  entry_t                               fifo_q            [EXP_DEPTH];
  logic   [     PTR_W-1:0]              wr_ptr_q;
  logic   [     PTR_W-1:0]              rd_ptr_q;
  logic   [   COUNT_W-1:0]              count_q;
  logic   [   STAMP_W-1:0]              now_q;
  logic                                 head_second_q;
  entry_t                               head;
  logic                                 head_valid;
  logic                                 head_data;
  logic                                 head_sample;
  logic   [ EXP_DEPTH-1:0]              late_q;
  logic                                 push;
  logic                                 push_drop;
  logic                                 push_data;
  logic                                 pop;

  // timeout, flush and dropped arrivals
  logic                                 flush;
  logic                                 skip_q;
  logic   [     DUE_W-1:0]              due_beats_q;
  logic   [     DUE_W-1:0]              due_samples_q;
  logic   [    OWED_W-1:0]              owed_beats_q;
  logic   [    OWED_W-1:0]              owed_samples_q;
  logic   [      OWED_W:0]              owed_beats_base;
  logic   [      OWED_W:0]              owed_samples_base;
  logic   [    OWED_W+1:0]              owed_beats_sum;
  logic   [    OWED_W+1:0]              owed_samples_sum;
  logic                                 beat_owed;
  logic                                 sample_owed;
  logic                                 owing;
  logic   [ TIMEOUT_W-1:0]              quiet_q;
  logic                                 quiet_end;
  logic                                 beat_take;
  logic                                 sample_take;

  // expected data
  logic   [AXI_DATA_W-1:0]              expect_data;
  logic   [     DMI_W-1:0]              expect_dmi;

  // stage a: arrival
  logic                                 a_valid_q;
  logic                                 a_timeout_q;
  exp_e                                 a_kind_q;
  logic                                 a_first_q;
  logic                                 a_last_q;
  logic                                 a_done_q;
  logic                                 a_second_q;
  logic   [      CA_W-1:0]              a_pattern_q;
  logic   [    RANK_W-1:0]              a_rank_q;
  logic   [      MA_W-1:0]              a_ma_q;
  logic   [AXI_DATA_W-1:0]              a_data_q;
  logic   [     DMI_W-1:0]              a_dmi_q;
  logic   [AXI_DATA_W-1:0]              a_expect_data_q;
  logic   [     DMI_W-1:0]              a_expect_dmi_q;
  logic   [          15:0]              a_sample_q;

  // stage b: compare
  logic   [   CH_BITS-1:0]              b_fail;
  logic                                 b_valid_q;
  logic                                 b_timeout_q;
  exp_e                                 b_kind_q;
  logic                                 b_first_q;
  logic                                 b_last_q;
  logic                                 b_done_q;
  logic                                 b_second_q;
  logic   [    RANK_W-1:0]              b_rank_q;
  logic   [      MA_W-1:0]              b_ma_q;
  logic   [   CH_BITS-1:0]              b_fail_q;
  logic                                 b_echo_ok_q;
  logic   [     LANES-1:0]              b_level_q;
  logic   [     MRR_W-1:0]              b_mrr_q;

  // stage c: accumulation
  logic   [   CH_BITS-1:0]              fail_acc_q;
  logic                                 echo_fail_q;
  logic   [     LANES-1:0][TALLY_W-1:0] ones_q;
  logic   [   TALLY_W-1:0]              total_q;
  logic   [     MRR_W-1:0]              mrr_hold_q;
  logic   [   CH_BITS-1:0]              fail_next;
  logic                                 echo_fail_next;
  logic   [     LANES-1:0][TALLY_W-1:0] ones_next;
  logic   [   TALLY_W-1:0]              total_next;
  logic   [   CH_BITS-1:0]              pass_next;

  function automatic logic is_data(input exp_e kind);
    return kind == EXP_DQCAL || kind == EXP_FIFO || kind == EXP_MRR;
  endfunction

  // fifo head
  assign head = fifo_q[rd_ptr_q];
  assign head_valid = count_q != '0;
  assign head_data = head_valid && is_data(head.kind);
  assign head_sample = head_valid && !is_data(head.kind);

  // the head's data is due by its push plus the timeout
  assign flush = head_valid && late_q[rd_ptr_q];

  // arrivals for a flushed transfer are owed and dropped first
  assign beat_take = rd.beat_valid && !flush && owed_beats_q == '0 && head_data;
  assign sample_take = rd.sample_valid && !flush && owed_samples_q == '0 && head_sample;
  assign pop = (beat_take && head_second_q) || sample_take;

  // the rest of a flushed point is dropped up to the next first transfer
  assign push_drop = exp.valid && !exp.first && (flush || skip_q);
  assign push = exp.valid && !push_drop;
  assign push_data = is_data(exp.kind);

  assign exp.full = (count_q + COUNT_W'(exp.valid)) >= COUNT_W'(EXP_DEPTH);

  // owed arrivals
  assign owed_beats_base = {1'b0, owed_beats_q} + (flush ? (OWED_W + 1)'(due_beats_q) : '0);
  assign owed_samples_base = {1'b0, owed_samples_q} + (flush ? (OWED_W + 1)'(due_samples_q) : '0);
  assign beat_owed = rd.beat_valid && owed_beats_base != '0;
  assign sample_owed = rd.sample_valid && owed_samples_base != '0;
  assign owed_beats_sum    = {1'b0, owed_beats_base} - (OWED_W + 2)'(beat_owed)
                           + ((push_drop && push_data) ? (OWED_W + 2)'(XFER_BEATS) : '0);
  assign owed_samples_sum  = {1'b0, owed_samples_base} - (OWED_W + 2)'(sample_owed)
                           + ((push_drop && !push_data) ? (OWED_W + 2)'(1) : '0);
  assign owing = owed_beats_q != '0 || owed_samples_q != '0;

  // owed arrivals that never come are forgotten after a quiet timeout
  assign quiet_end = owing && quiet_q >= cfg.cfg.timeout && !flush && !push_drop && !beat_owed
                   && !sample_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      now_q          <= '0;
      head_second_q  <= 1'b0;
      skip_q         <= 1'b0;
      due_beats_q    <= '0;
      due_samples_q  <= '0;
      owed_beats_q   <= '0;
      owed_samples_q <= '0;
      quiet_q        <= '0;
    end else begin
      now_q <= now_q + 1'b1;

      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (flush) begin
        rd_ptr_q      <= wr_ptr_q;
        count_q       <= COUNT_W'(push);
        head_second_q <= 1'b0;
        due_beats_q   <= (push && push_data) ? DUE_W'(XFER_BEATS) : '0;
        due_samples_q <= DUE_W'(push && !push_data);
      end else begin
        if (pop) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
        head_second_q <= beat_take ? !head_second_q : head_second_q;
        due_beats_q   <= due_beats_q + ((push && push_data) ? DUE_W'(XFER_BEATS) : '0)
                       - DUE_W'(beat_take);
        due_samples_q <= due_samples_q + DUE_W'(push && !push_data) - DUE_W'(sample_take);
      end

      if (exp.valid && exp.first) begin
        skip_q <= 1'b0;
      end else if (flush) begin
        skip_q <= 1'b1;
      end

      if (quiet_end) begin
        owed_beats_q   <= '0;
        owed_samples_q <= '0;
      end else begin
        owed_beats_q   <= (owed_beats_sum > (OWED_W + 2)'({OWED_W{1'b1}})) ? '1
                                                                          : owed_beats_sum[OWED_W-1:0];
        owed_samples_q <= (owed_samples_sum > (OWED_W + 2)'({OWED_W{1'b1}})) ? '1
                                                                            : owed_samples_sum[OWED_W-1:0];
      end

      if (flush || push_drop || beat_owed || sample_owed || !owing) begin
        quiet_q <= '0;
      end else if (quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // every entry's age is compared a cycle ahead, so that the timeout is a register at the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_q <= '0;
    end else begin
      for (int e = 0; e < EXP_DEPTH; e++) begin
        late_q[e] <= (now_q - fifo_q[e].stamp) >= STAMP_W'(cfg.cfg.timeout);
      end
      if (exp.valid) begin
        late_q[wr_ptr_q] <= cfg.cfg.timeout == '0;
      end
    end
  end

  // expectation storage is data; a dropped push writes the free slot without taking it, which
  // keeps the timeout off the storage enables
  always_ff @(posedge clk) begin
    if (exp.valid) begin
      fifo_q[wr_ptr_q] <= '{
          kind: exp.kind,
          pattern: exp.pattern,
          rank: exp.rank,
          ma: exp.ma,
          first: exp.first,
          last: exp.last,
          stamp: now_q
      };
    end
  end

  // expected data of the head's next beat
  fly_trn_cmp_expect u_expect (
      .clk    (clk),
      .rst_n  (rst_n),
      .mr32   (cfg.cfg.mr32),
      .mr40   (cfg.cfg.mr40),
      .mr15   (cfg.cfg.mr15),
      .mr20   (cfg.cfg.mr20),
      .seed   (cfg.cfg.lfsr_seed),
      .take   (beat_take),
      .fifo   (head.kind == EXP_FIFO),
      .restart(head.first && !head_second_q),
      .second (head_second_q),
      .data   (expect_data),
      .dmi    (expect_dmi)
  );

  // stage a: register the arrival with its expectation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid_q   <= 1'b0;
      a_timeout_q <= 1'b0;
      a_kind_q    <= EXP_ECHO;
      a_first_q   <= 1'b0;
      a_last_q    <= 1'b0;
      a_done_q    <= 1'b0;
      a_second_q  <= 1'b0;
      a_pattern_q <= '0;
      a_rank_q    <= '0;
      a_ma_q      <= '0;
    end else begin
      a_valid_q   <= beat_take || sample_take || flush;
      a_timeout_q <= flush;
      a_kind_q    <= head.kind;
      a_first_q   <= head.first && !head_second_q;
      a_last_q    <= head.last && pop;
      a_done_q    <= pop;
      a_second_q  <= head_second_q;
      a_pattern_q <= head.pattern;
      a_rank_q    <= head.rank;
      a_ma_q      <= head.ma;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      a_data_q        <= rd.beat;
      a_dmi_q         <= rd.beat_dmi;
      a_expect_data_q <= expect_data;
      a_expect_dmi_q  <= expect_dmi;
    end
    if (sample_take) begin
      a_sample_q <= rd.sample;
    end
  end

  // stage b: per-bit compare over the eight beats of a cycle
  always_comb begin
    b_fail = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BEATS; b++) begin
        for (int j = 0; j < LANE_DQ; j++) begin
          b_fail[l*LANE_BITS+j] = b_fail[l*LANE_BITS+j]
              | (a_data_q[8*(2*b+l)+j] ^ a_expect_data_q[8*(2*b+l)+j]);
        end
        b_fail[l*LANE_BITS+LANE_DQ] = b_fail[l*LANE_BITS+LANE_DQ]
            | (a_dmi_q[2*b+l] ^ a_expect_dmi_q[2*b+l]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q   <= 1'b0;
      b_timeout_q <= 1'b0;
      b_kind_q    <= EXP_ECHO;
      b_first_q   <= 1'b0;
      b_last_q    <= 1'b0;
      b_done_q    <= 1'b0;
      b_second_q  <= 1'b0;
      b_rank_q    <= '0;
      b_ma_q      <= '0;
      b_fail_q    <= '0;
      b_echo_ok_q <= 1'b0;
      b_level_q   <= '0;
      b_mrr_q     <= '0;
    end else begin
      b_valid_q   <= a_valid_q;
      b_timeout_q <= a_timeout_q;
      b_kind_q    <= a_kind_q;
      b_first_q   <= a_first_q;
      b_last_q    <= a_last_q;
      b_done_q    <= a_done_q;
      b_second_q  <= a_second_q;
      b_rank_q    <= a_rank_q;
      b_ma_q      <= a_ma_q;
      b_fail_q    <= b_fail;
      b_echo_ok_q <= a_sample_q[CA_W-1:0] == a_pattern_q;
      for (int l = 0; l < LANES; l++) begin
        b_level_q[l] <= a_sample_q[8*l];
      end
      b_mrr_q <= a_data_q[MRR_W-1:0];
    end
  end

  // stage c: accumulate over the point
  always_comb begin
    fail_next      = b_first_q ? '0 : fail_acc_q;
    echo_fail_next = b_first_q ? 1'b0 : echo_fail_q;
    total_next     = b_first_q ? '0 : total_q;
    ones_next      = b_first_q ? '0 : ones_q;
    unique case (b_kind_q)
      EXP_DQCAL, EXP_FIFO: fail_next = fail_next | b_fail_q;
      EXP_ECHO: echo_fail_next = echo_fail_next | !b_echo_ok_q;
      EXP_SAMPLE: begin
        total_next = total_next + 1'b1;
        for (int l = 0; l < LANES; l++) begin
          ones_next[l] = ones_next[l] + TALLY_W'(b_level_q[l]);
        end
      end
      default: ;
    endcase

    // a tie of the repeats counts as 0
    pass_next = '0;
    unique case (b_kind_q)
      EXP_DQCAL, EXP_FIFO: pass_next = ~fail_next;
      EXP_ECHO: pass_next[0] = !echo_fail_next;
      EXP_SAMPLE: begin
        for (int l = 0; l < LANES; l++) begin
          pass_next[l*LANE_BITS] = {ones_next[l], 1'b0} > {1'b0, total_next};
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_acc_q      <= '0;
      echo_fail_q     <= 1'b0;
      ones_q          <= '0;
      total_q         <= '0;
      mrr_hold_q      <= '0;
      res.res_valid   <= 1'b0;
      res.res_pass    <= '0;
      res.res_timeout <= 1'b0;
      res.mrr_valid   <= 1'b0;
      res.mrr_rank    <= '0;
      res.mrr_ma      <= '0;
      res.mrr_data    <= '0;
    end else begin
      res.res_valid   <= 1'b0;
      res.res_timeout <= 1'b0;
      res.mrr_valid   <= 1'b0;
      if (b_valid_q && b_timeout_q) begin
        res.res_timeout <= 1'b1;
        fail_acc_q      <= '0;
        echo_fail_q     <= 1'b0;
        ones_q          <= '0;
        total_q         <= '0;
      end else if (b_valid_q && b_kind_q == EXP_MRR) begin
        if (!b_second_q) begin
          mrr_hold_q <= b_mrr_q;
        end
        if (b_done_q) begin
          res.mrr_valid <= 1'b1;
          res.mrr_rank  <= b_rank_q;
          res.mrr_ma    <= b_ma_q;
          res.mrr_data  <= mrr_hold_q;
        end
      end else if (b_valid_q) begin
        fail_acc_q  <= fail_next;
        echo_fail_q <= echo_fail_next;
        ones_q      <= ones_next;
        total_q     <= total_next;
        if (b_last_q) begin
          res.res_valid <= 1'b1;
          res.res_pass  <= pass_next;
        end
      end
    end
  end

  // idle: nothing stored, owed or on its way
  assign res.idle = count_q == '0 && !exp.valid && !a_valid_q && !b_valid_q && !owing;

endmodule
