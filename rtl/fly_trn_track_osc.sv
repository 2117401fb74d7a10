module fly_trn_track_osc
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic mc_rst_n,

  input logic               byte_mode,
  input logic [DELTA_W-1:0] limit,
  input logic [DELTA_W-1:0] threshold,

  // round control
  input  logic                             go,
  input  logic                             base_mode,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks,
  input  logic                             finish,
  input  logic                             abort,
  output logic                             active,
  output logic                             done,
  output logic                             round_ev,

  // mode-register reads
  input logic [NUM_CH-1:0]             mrr_valid,
  input logic [NUM_CH-1:0][RANK_W-1:0] mrr_rank,
  input logic [NUM_CH-1:0][  MA_W-1:0] mrr_ma,
  input logic [NUM_CH-1:0][      15:0] mrr_data,

  // die constants of the active set point
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][    CNT_W-1:0] base,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][      K_W-1:0] k,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][APPLIED_W-1:0] applied,

  // code write
  output logic               wr_valid,
  input  logic               wr_ready,
  output logic [   CH_W-1:0] wr_ch,
  output logic [ RANK_W-1:0] wr_rank,
  output logic [ LANE_W-1:0] wr_lane,
  output logic               wr_base,
  output logic [VALUE_W-1:0] wr_value,

  output logic                                                   err_count,
  output logic                                                   err_limit,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CNT_W-1:0] count_stat
);

  localparam int ENTRIES = NUM_CH * NUM_RANKS * LANES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DIFF_W = CNT_W + 1;
  localparam int PROD_W = K_W + 1 + DIFF_W;
  localparam int TARGET_W = PROD_W - K_FRAC;
  localparam int CHANGE_W = TARGET_W + 1;
  localparam logic [CNT_W-1:0] COUNT_FULL = '1;
  localparam logic signed [CHANGE_W-1:0] VALUE_POS = CHANGE_W'((1 << (DELTA_W - 1)) - 1);
  localparam logic signed [CHANGE_W-1:0] VALUE_NEG = -CHANGE_W'(1 << (DELTA_W - 1));

  typedef enum logic [1:0] {
    S_IDLE    = 2'd0,
    S_COLLECT = 2'd1,
    S_RUN     = 2'd2
  } state_e;

  state_e                                    state_q;
  logic                                      base_q;
  logic                                      dropped_q;
  logic        [  NUM_CH-1:0][NUM_RANKS-1:0] ranks_q;
  logic        [  NUM_CH-1:0][NUM_RANKS-1:0] got_lo_q;
  logic        [  NUM_CH-1:0][NUM_RANKS-1:0] got_hi_q;
  logic        [ ENTRIES-1:0][    CNT_W-1:0] count_q;
  logic        [ ENTRIES-1:0][    CNT_W-1:0] stat_q;
  logic        [   ENTRY_W:0]                issue_q;
  logic                                      done_q;
  logic                                      round_ev_q;

  // entry e is {ch, rank, lane}
  logic        [ ENTRIES-1:0][     CH_W-1:0] entry_ch;
  logic        [ ENTRIES-1:0][   RANK_W-1:0] entry_rank;
  logic        [ ENTRIES-1:0][   LANE_W-1:0] entry_lane;
  logic        [ ENTRIES-1:0]                measured;
  logic        [ ENTRIES-1:0][    CNT_W-1:0] entry_base;
  logic        [ ENTRIES-1:0][      K_W-1:0] entry_k;
  logic        [ ENTRIES-1:0][APPLIED_W-1:0] entry_applied;

  // pipeline
  logic                                      stall;
  logic                                      issue_more;
  logic        [ ENTRY_W-1:0]                issue_entry;
  logic                                      p1_valid_q;
  logic        [ ENTRY_W-1:0]                p1_entry_q;
  logic        [   CNT_W-1:0]                p1_count_q;
  logic        [     K_W-1:0]                p1_k_q;
  logic signed [  DIFF_W-1:0]                p1_diff_q;
  logic        [APPLIED_W-1:0]               p1_applied_q;
  logic                                      p1_bad_q;
  logic                                      p2_valid_q;
  logic        [ ENTRY_W-1:0]                p2_entry_q;
  logic        [   CNT_W-1:0]                p2_count_q;
  logic signed [TARGET_W-1:0]                p2_target_q;
  logic        [APPLIED_W-1:0]               p2_applied_q;
  // the fraction bits of the product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  PROD_W-1:0]                product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      p2_bad_q;
  logic                                      p2_skip_q;
  logic                                      p3_valid_q;
  logic        [ ENTRY_W-1:0]                p3_entry_q;
  logic        [   CNT_W-1:0]                p3_count_q;
  logic signed [CHANGE_W-1:0]                p3_change_q;
  logic                                      p3_bad_q;
  logic                                      p3_skip_q;
  logic signed [CHANGE_W-1:0]                change;
  logic signed [CHANGE_W-1:0]                limit_pos;
  logic signed [CHANGE_W-1:0]                threshold_pos;
  logic                                      over;
  logic                                      below;
  logic                                      write_new;
  logic        [ VALUE_W-1:0]                value_new;
  logic                                      out_valid_q;
  logic        [ ENTRY_W-1:0]                out_entry_q;
  logic        [ VALUE_W-1:0]                out_value_q;
  logic                                      err_count_q;
  logic                                      err_limit_q;
  logic                                      empty;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int C = e / (NUM_RANKS * LANES);
    localparam int R = (e / LANES) % NUM_RANKS;
    localparam int L = e % LANES;
    assign entry_ch[e]      = CH_W'(C);
    assign entry_rank[e]    = RANK_W'(R);
    assign entry_lane[e]    = LANE_W'(L);
    assign measured[e]      = ranks_q[C][R] && got_lo_q[C][R] && got_hi_q[C][R] && !dropped_q;
    assign entry_base[e]    = base[C][R][L];
    assign entry_k[e]       = k[C][R][L];
    assign entry_applied[e] = applied[C][R][L];
  end

  // round state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= S_IDLE;
      base_q     <= 1'b0;
      dropped_q  <= 1'b0;
      ranks_q    <= '0;
      got_lo_q   <= '0;
      got_hi_q   <= '0;
      issue_q    <= '0;
      done_q     <= 1'b0;
      round_ev_q <= 1'b0;
    end else begin
      done_q     <= 1'b0;
      round_ev_q <= 1'b0;
      if (go) begin
        state_q   <= S_COLLECT;
        base_q    <= base_mode;
        dropped_q <= !mc_rst_n;
        ranks_q   <= ranks;
        got_lo_q  <= '0;
        got_hi_q  <= '0;
      end else if (abort) begin
        state_q <= S_IDLE;
      end else begin
        if (state_q != S_IDLE && !mc_rst_n) begin
          dropped_q <= 1'b1;
        end
        unique case (state_q)
          S_COLLECT: begin
            for (int c = 0; c < NUM_CH; c++) begin
              if (mrr_valid[c] && mrr_ma[c] == MR_OSC_LO) begin
                got_lo_q[c][mrr_rank[c]] <= 1'b1;
              end
              if (mrr_valid[c] && mrr_ma[c] == MR_OSC_HI) begin
                got_hi_q[c][mrr_rank[c]] <= 1'b1;
              end
            end
            if (finish) begin
              state_q <= S_RUN;
              issue_q <= '0;
            end
          end
          S_RUN: begin
            if (issue_more && !stall) begin
              issue_q <= issue_q + 1'b1;
            end
            if (empty) begin
              state_q    <= S_IDLE;
              done_q     <= 1'b1;
              round_ev_q <= !dropped_q;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // MR18 gives the low byte of a count and MR19 the high byte, and an x16 die reports both lanes on byte 0
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        if (state_q == S_COLLECT && !go && !abort && mrr_valid[c]) begin
          if (mrr_ma[c] == MR_OSC_LO) begin
            count_q[(c*NUM_RANKS+int'(mrr_rank[c]))*LANES+l][7:0] <=
                (byte_mode && l != 0) ? mrr_data[c][15:8] : mrr_data[c][7:0];
          end
          if (mrr_ma[c] == MR_OSC_HI) begin
            count_q[(c*NUM_RANKS+int'(mrr_rank[c]))*LANES+l][15:8] <=
                (byte_mode && l != 0) ? mrr_data[c][15:8] : mrr_data[c][7:0];
          end
        end
      end
    end
  end

  // issue
  assign stall       = out_valid_q && !wr_ready;
  assign issue_more  = (state_q == S_RUN) && (issue_q < (ENTRY_W + 1)'(ENTRIES)) && !dropped_q;
  assign issue_entry = issue_q[ENTRY_W-1:0];
  assign empty       = !issue_more && !p1_valid_q && !p2_valid_q && !p3_valid_q && !out_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else if (issue_more && !stall && measured[issue_entry]) begin
      stat_q[issue_entry] <= count_q[issue_entry];
    end
  end

  // stage 1: difference to the base count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (abort || go || dropped_q) begin
      p1_valid_q <= 1'b0;
    end else if (!stall) begin
      p1_valid_q <= issue_more && measured[issue_entry];
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      p1_entry_q <= issue_entry;
      p1_count_q <= count_q[issue_entry];
      p1_k_q <= entry_k[issue_entry];
      p1_applied_q <= entry_applied[issue_entry];
      p1_diff_q <= $signed({1'b0, entry_base[issue_entry]}) - $signed({1'b0, count_q[issue_entry]});
      p1_bad_q <= count_q[issue_entry] == '0 || count_q[issue_entry] == COUNT_FULL;
    end
  end

  // stage 2: multiply by k, a stage of its own
  assign product = $signed({1'b0, p1_k_q}) * p1_diff_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else if (abort || go || dropped_q) begin
      p2_valid_q <= 1'b0;
    end else if (!stall) begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      p2_entry_q   <= p1_entry_q;
      p2_count_q   <= p1_count_q;
      p2_target_q  <= product[PROD_W-1:K_FRAC];
      p2_applied_q <= p1_applied_q;
      p2_bad_q     <= p1_bad_q;
      p2_skip_q    <= p1_k_q == '0;
    end
  end

  // stage 3: change against what the store has already applied. The product is below 2^32 in
  // magnitude, so the target and the change fit their widths and need no saturation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else if (abort || go || dropped_q) begin
      p3_valid_q <= 1'b0;
    end else if (!stall) begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      p3_entry_q  <= p2_entry_q;
      p3_count_q  <= p2_count_q;
      p3_change_q <= CHANGE_W'(p2_target_q) - CHANGE_W'($signed(p2_applied_q));
      p3_bad_q    <= p2_bad_q;
      p3_skip_q   <= p2_skip_q;
    end
  end

  // stage 4: limits and threshold
  assign change        = p3_change_q;
  assign limit_pos     = $signed({{(CHANGE_W - DELTA_W) {1'b0}}, limit});
  assign threshold_pos = $signed({{(CHANGE_W - DELTA_W) {1'b0}}, threshold});
  assign over          = change > limit_pos || change < -limit_pos;
  assign below         = change == '0 || (change < threshold_pos && change > -threshold_pos);

  always_comb begin
    write_new = 1'b0;
    value_new = VALUE_W'(p3_count_q);
    if (base_q) begin
      write_new = !p3_bad_q;
    end else begin
      write_new = !p3_skip_q && !p3_bad_q && !over && !below;

      // only a limit beyond the specified 255 lets a change reach the saturation of the delta field
      if (change > VALUE_POS) begin
        value_new = VALUE_W'(VALUE_POS);
      end else if (change < VALUE_NEG) begin
        value_new = VALUE_W'(VALUE_NEG);
      end else begin
        value_new = VALUE_W'(change);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      err_count_q <= 1'b0;
      err_limit_q <= 1'b0;
    end else if (abort || go || dropped_q) begin
      out_valid_q <= 1'b0;
      err_count_q <= 1'b0;
      err_limit_q <= 1'b0;
    end else if (!stall) begin
      out_valid_q <= p3_valid_q && write_new;
      err_count_q <= p3_valid_q && (base_q || !p3_skip_q) && p3_bad_q;
      err_limit_q <= p3_valid_q && !base_q && !p3_skip_q && !p3_bad_q && over;
    end else begin
      err_count_q <= 1'b0;
      err_limit_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!stall) begin
      out_entry_q <= p3_entry_q;
      out_value_q <= value_new;
    end
  end

  assign active    = state_q != S_IDLE;
  assign done      = done_q;
  assign round_ev  = round_ev_q;
  assign wr_valid  = out_valid_q && !dropped_q;
  assign wr_ch     = entry_ch[out_entry_q];
  assign wr_rank   = entry_rank[out_entry_q];
  assign wr_lane   = entry_lane[out_entry_q];
  assign wr_base   = base_q;
  assign wr_value  = out_value_q;
  assign err_count = err_count_q;
  assign err_limit = err_limit_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_stat
    assign count_stat[e/(NUM_RANKS*LANES)][(e/LANES)%NUM_RANKS][e%LANES] = stat_q[e];
  end

endmodule
