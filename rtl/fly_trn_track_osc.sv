module fly_trn_track_osc
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic mc_rst_n,
  input logic hold,
  input logic fill,

  input logic                byte_mode,
  input logic [ DELTA_W-1:0] limit,
  input logic [ DELTA_W-1:0] threshold,
  input logic [RUN_PS_W-1:0] osc_ps,
  input logic [ SCALE_W-1:0] code_scale,
  input logic [  NUM_CH-1:0] wr_gap,

  // round control
  input  logic                             go,
  input  logic                             base_mode,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks,
  input  logic                             finish,
  input  logic                             abort,
  output logic                             active,
  output logic                             done,
  output logic                             round_ev,
  output logic                             confirm,

  // mode-register reads
  input logic [NUM_CH-1:0]             mrr_valid,
  input logic [NUM_CH-1:0][RANK_W-1:0] mrr_rank,
  input logic [NUM_CH-1:0][  MA_W-1:0] mrr_ma,
  input logic [NUM_CH-1:0][      15:0] mrr_data,

  // references and write offsets of the active set point
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][ PS_W-1:0] d0,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][OFF_W-1:0] wr_off,

  // present delay of every die
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] delay,

  // reference write of a base round
  output logic              wr_wait,
  output logic              wr_valid,
  input  logic              wr_ready,
  output logic [  CH_W-1:0] wr_ch,
  output logic [RANK_W-1:0] wr_rank,
  output logic [LANE_W-1:0] wr_lane,
  output logic [  PS_W-1:0] wr_value,

  // new write offset of a die, or the drop of its pending one
  output logic                                      off_valid,
  output logic [$clog2(NUM_CH*NUM_RANKS*LANES)-1:0] off_die,
  output logic                                      off_keep,
  output logic [                         OFF_W-1:0] off_value,

  output logic                                                   err_count,
  output logic                                                   err_limit,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][CNT_W-1:0] count_stat
);

  localparam int ENTRIES = NUM_CH * NUM_RANKS * LANES;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int DIVIDEND_W = RUN_PS_W + 3;
  localparam int DIFF_W = PS_W + 1;
  localparam int OFF_DIFF_W = OFF_W + 1;
  localparam int CALC_W = 3;
  localparam logic [CNT_W-1:0] COUNT_FULL = '1;

  typedef enum logic [2:0] {
    S_IDLE    = 3'd0,
    S_COLLECT = 3'd1,
    S_PICK    = 3'd2,
    S_DIVIDE  = 3'd3,
    S_COMPARE = 3'd4,
    S_DECIDE  = 3'd5,
    S_WRITE   = 3'd6,
    S_FLUSH   = 3'd7
  } state_e;

  state_e                                 state_q;
  logic                                   base_q;
  logic                                   dropped_q;
  logic        [ NUM_CH-1:0][NUM_RANKS-1:0] ranks_q;
  logic        [ NUM_CH-1:0][NUM_RANKS-1:0] got_lo_q;
  logic        [ NUM_CH-1:0][NUM_RANKS-1:0] got_hi_q;
  logic        [ENTRIES-1:0][    CNT_W-1:0] count_q;
  logic        [ENTRIES-1:0][    CNT_W-1:0] stat_q;
  logic        [  ENTRY_W:0]                issue_q;
  logic                                     done_q;
  logic                                     round_ev_q;
  logic                                     confirm_q;
  logic                                     err_count_q;
  logic                                     err_limit_q;
  logic        [RUN_PS_W-1:0]               osc_ps_q;

  // drift state per die, with the candidate's flag as control state
  logic        [ENTRIES-1:0][     PS_W-1:0] delay_q;
  logic        [ENTRIES-1:0]                measured_q;
  logic        [ENTRIES-1:0][     PS_W-1:0] cand_q;
  logic        [ENTRIES-1:0]                cand_valid_q;

  // entry e is {ch, rank, lane}
  logic        [ENTRIES-1:0][     CH_W-1:0] entry_ch;
  logic        [ENTRIES-1:0][   RANK_W-1:0] entry_rank;
  logic        [ENTRIES-1:0][   LANE_W-1:0] entry_lane;
  logic        [ENTRIES-1:0]                in_round;
  logic        [ENTRIES-1:0][     PS_W-1:0] entry_d0;
  logic        [ENTRIES-1:0][    OFF_W-1:0] entry_off;

  logic        [ ENTRY_W-1:0]               entry;
  logic                                     last;
  logic                                     bad;
  logic                                     div_start;
  logic                                     div_busy;
  logic                                     div_done;
  logic        [    PS_W-1:0]               quotient;
  logic        [    PS_W-1:0]               measured_q1;
  logic        [    PS_W-1:0]               delay_pick_q;
  logic        [    PS_W-1:0]               cand_pick_q;
  logic        [    PS_W-1:0]               limit_ps;
  logic signed [  DIFF_W-1:0]               diff_delay;
  logic signed [  DIFF_W-1:0]               diff_cand;
  logic                                     near_delay_q;
  logic                                     near_cand_q;
  logic                                     same_q;
  logic                                     take;
  logic                                     keep_cand;
  logic                                     calc;

  // an offset result that met a hold, a fill or a controller reset is dropped
  logic                                     drop;
  logic        [ CALC_W-1:0]                calc_count_q;
  logic        [ CALC_W-1:0]                calc_count_next;
  logic        [ CALC_W-1:0]                calc_stale_q;
  logic                                     calc_valid;
  logic        [ ENTRY_W-1:0]               calc_die;
  logic        [   OFF_W-1:0]               calc_offset;
  logic signed [OFF_DIFF_W-1:0]             change;
  logic        [OFF_DIFF_W-1:0]             change_size;
  logic        [ DELTA_W-1:0]               threshold_min;
  logic                                     off_valid_q;
  logic        [ ENTRY_W-1:0]               off_die_q;
  logic                                     off_keep_q;
  logic        [   OFF_W-1:0]               off_value_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam int C = e / (NUM_RANKS * LANES);
    localparam int R = (e / LANES) % NUM_RANKS;
    localparam int L = e % LANES;
    assign entry_ch[e]     = CH_W'(C);
    assign entry_rank[e]   = RANK_W'(R);
    assign entry_lane[e]   = LANE_W'(L);
    assign in_round[e]     = ranks_q[C][R] && got_lo_q[C][R] && got_hi_q[C][R];
    assign entry_d0[e]     = d0[C][R][L];
    assign entry_off[e]    = wr_off[C][R][L];
    assign delay[C][R][L]  = delay_q[e];
    assign count_stat[C][R][L] = stat_q[e];
  end

  assign entry    = issue_q[ENTRY_W-1:0];
  assign last     = issue_q == (ENTRY_W + 1)'(ENTRIES);
  assign bad      = count_q[entry] == '0 || count_q[entry] == COUNT_FULL;
  assign limit_ps = PS_W'({limit, PS_FRAC'(0)});
  assign drop     = hold || fill || !mc_rst_n;

  // round state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      base_q      <= 1'b0;
      dropped_q   <= 1'b0;
      ranks_q     <= '0;
      got_lo_q    <= '0;
      got_hi_q    <= '0;
      issue_q     <= '0;
      done_q      <= 1'b0;
      round_ev_q  <= 1'b0;
      confirm_q   <= 1'b0;
      err_count_q <= 1'b0;
      err_limit_q <= 1'b0;
    end else begin
      done_q      <= 1'b0;
      round_ev_q  <= 1'b0;
      confirm_q   <= 1'b0;
      err_count_q <= 1'b0;
      err_limit_q <= 1'b0;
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
        if (state_q != S_IDLE && (!mc_rst_n || fill)) begin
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
              state_q <= S_PICK;
              issue_q <= '0;
            end
          end

          // one die after another, held while a frequency change runs
          S_PICK: begin
            if (last || dropped_q) begin
              state_q <= S_FLUSH;
            end else if (!hold && !div_busy) begin
              if (!in_round[entry]) begin
                issue_q <= issue_q + 1'b1;
              end else if (bad) begin
                err_count_q <= 1'b1;
                issue_q     <= issue_q + 1'b1;
              end else begin
                state_q <= S_DIVIDE;
              end
            end
          end
          S_DIVIDE: begin
            if (dropped_q) begin
              state_q <= S_FLUSH;
            end else if (!hold && div_done) begin
              state_q <= S_COMPARE;
            end
          end
          S_COMPARE: begin
            if (dropped_q) begin
              state_q <= S_FLUSH;
            end else if (!hold) begin
              state_q <= S_DECIDE;
            end
          end
          S_DECIDE: begin
            if (dropped_q) begin
              state_q <= S_FLUSH;
            end else if (!hold) begin
              if (base_q) begin
                state_q <= S_WRITE;
              end else begin
                err_limit_q <= !take && !keep_cand;
                confirm_q   <= !take && !keep_cand;
                issue_q     <= issue_q + 1'b1;
                state_q     <= S_PICK;
              end
            end
          end
          S_WRITE: begin
            if (dropped_q) begin
              state_q <= S_FLUSH;
            end else if (!hold && wr_gap[entry_ch[entry]] && wr_ready) begin
              issue_q <= issue_q + 1'b1;
              state_q <= S_PICK;
            end
          end
          S_FLUSH: begin
            if (calc_count_q == '0 && !off_valid_q) begin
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

  // The run time is that of the set point the round ran at. A frequency change can load another set
  // point while the arithmetic waits, so it is not read again when a die is divided.
  always_ff @(posedge clk) begin
    if (go) begin
      osc_ps_q <= osc_ps;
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else if (state_q == S_PICK && !last && !dropped_q && !hold && !div_busy && !go && !abort
        && in_round[entry]) begin
      stat_q[entry] <= count_q[entry];
    end
  end

  // measured delay M = OSC_PS x 8 / count, in 1/16 ps
  assign div_start = state_q == S_PICK && !last && !dropped_q && !hold && !div_busy && !go && !abort
      && in_round[entry] && !bad;

  fly_trn_div #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (CNT_W),
    .QUOTIENT_W(PS_W)
  ) u_div (
    .clk     (clk),
    .rst_n   (rst_n),
    .hold    (hold),
    .start   (div_start),
    .dividend({osc_ps_q, 3'b000}),
    .divisor (count_q[entry]),
    .busy    (div_busy),
    .done    (div_done),
    .quotient(quotient)
  );

  // Distances to the present delay and to the candidate, a stage of their own. The die's delay and
  // candidate are taken while the divider runs, which keeps the die select out of the compare.
  assign diff_delay = $signed({1'b0, measured_q1}) - $signed({1'b0, delay_pick_q});
  assign diff_cand  = $signed({1'b0, measured_q1}) - $signed({1'b0, cand_pick_q});

  always_ff @(posedge clk) begin
    if (state_q == S_DIVIDE) begin
      delay_pick_q <= delay_q[entry];
      cand_pick_q  <= cand_q[entry];
    end
    if (state_q == S_DIVIDE && div_done && !hold) begin
      measured_q1 <= quotient;
    end
    if (state_q == S_COMPARE && !hold) begin
      near_delay_q <= (diff_delay < 0 ? -diff_delay : diff_delay) <= $signed({1'b0, limit_ps});
      near_cand_q  <= (diff_cand < 0 ? -diff_cand : diff_cand) <= $signed({1'b0, limit_ps});
      same_q       <= diff_delay == '0;
    end
  end

  // the first measurement after a base round or a fill is taken as it is
  assign take      = !measured_q[entry] || near_delay_q;
  assign keep_cand = cand_valid_q[entry] && near_cand_q;
  assign calc      = state_q == S_DECIDE && !dropped_q && !hold && !go && !abort && !base_q
      && (take || keep_cand) && !(measured_q[entry] && same_q);

  // delays, kept through the unit's reset and cleared by a fill
  always_ff @(posedge clk) begin
    if (fill) begin
      delay_q    <= '0;
      measured_q <= '0;
    end else if (state_q == S_DECIDE && !dropped_q && !hold && !go && !abort
        && (base_q || take || keep_cand)) begin
      delay_q[entry]    <= measured_q1;
      measured_q[entry] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || fill) begin
      cand_valid_q <= '0;
    end else if (state_q == S_DECIDE && !dropped_q && !hold && !go && !abort) begin
      cand_valid_q[entry] <= !base_q && !take && !keep_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_DECIDE && !hold && !base_q && !take && !keep_cand) begin
      cand_q[entry] <= measured_q1;
    end
  end

  // write offset of the active set point from the new delay
  fly_trn_offset #(
    .TAG_W(ENTRY_W)
  ) u_offset (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (calc),
    .in_tag    (entry),
    .in_signed (1'b0),
    .in_zero   (entry_d0[entry] == '0),
    .in_value  (measured_q1),
    .in_ref    (entry_d0[entry]),
    .in_scale  (code_scale),
    .out_valid (calc_valid),
    .out_tag   (calc_die),
    .out_offset(calc_offset)
  );

  // results on their way when a drop comes are dropped as they arrive, whatever the unit's latency
  assign calc_count_next = calc_count_q + CALC_W'(calc) - CALC_W'(calc_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc_count_q <= '0;
      calc_stale_q <= '0;
    end else begin
      calc_count_q <= calc_count_next;
      if (drop) begin
        calc_stale_q <= calc_count_next;
      end else if (calc_valid && calc_stale_q != '0) begin
        calc_stale_q <= calc_stale_q - 1'b1;
      end
    end
  end

  // a new offset within the threshold of the one in use drops a pending one, which is older
  assign change        = $signed({calc_offset[OFF_W-1], calc_offset})
      - $signed({entry_off[calc_die][OFF_W-1], entry_off[calc_die]});
  assign change_size   = change < 0 ? OFF_DIFF_W'(-change) : OFF_DIFF_W'(change);
  assign threshold_min = threshold == '0 ? DELTA_W'(1) : threshold;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      off_valid_q <= 1'b0;
    end else begin
      off_valid_q <= (calc_valid && calc_stale_q == '0)
          || (state_q == S_DECIDE && !dropped_q && !hold && !go && !abort && base_q);
    end
  end

  always_ff @(posedge clk) begin
    if (calc_valid) begin
      off_die_q   <= calc_die;
      off_keep_q  <= DELTA_W'(change_size) >= threshold_min;
      off_value_q <= calc_offset;
    end else begin
      off_die_q   <= entry;
      off_keep_q  <= 1'b0;
      off_value_q <= '0;
    end
  end

  assign active    = state_q != S_IDLE;
  assign done      = done_q;
  assign round_ev  = round_ev_q;
  assign confirm   = confirm_q;
  // a new reference clears the write offset, so it waits for a write gap as an offset does
  assign wr_wait   = state_q == S_WRITE && !dropped_q && !hold;
  assign wr_valid  = wr_wait && wr_gap[entry_ch[entry]];
  assign wr_ch     = entry_ch[entry];
  assign wr_rank   = entry_rank[entry];
  assign wr_lane   = entry_lane[entry];
  assign wr_value  = measured_q1;
  assign off_valid = off_valid_q;
  assign off_die   = off_die_q;
  assign off_keep  = off_keep_q;
  assign off_value = off_value_q;
  assign err_count = err_count_q;
  assign err_limit = err_limit_q;

endmodule
