module fly_trn_ctl_osc
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  input  logic [OSC_RUN_W-1:0]             osc_run,
  input  logic [GAP_W-1:0]                 t_osco,
  input  logic                             osc_timer,

  // one round on the ranks given, held by the caller
  input  logic                             go,
  input  logic                             stop,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks,
  output logic                             ready,
  output logic                             busy,
  output logic                             done,

  // operations
  output logic                             iss_go,
  output logic [NUM_CH-1:0]                iss_mask,
  output op_e                              iss_kind,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0] iss_cs,
  output logic [MA_W-1:0]                  iss_ma,
  output logic [OP_W-1:0]                  iss_operand,
  input  logic                             iss_busy,
  input  logic                             iss_taken,
  input  logic [NUM_CH-1:0]                iss_accept,
  input  logic [NUM_CH-1:0]                res_idle,

  // tracker
  output logic                             osc_go,
  output logic                             osc_end,
  output logic                             osc_abort,
  input  logic                             osc_done
);

  typedef enum logic [3:0] {
    O_IDLE,
    O_PRESTOP,
    O_PRESTOP_WAIT,
    O_START,
    O_RUN,
    O_STOP,
    O_OSCO,
    O_MRR,
    O_MRR_WAIT,
    O_DRAIN
  } state_e;

  localparam int STOP_LEAD = 3;

  state_e                           state_q;
  logic [OSC_RUN_W-1:0]             wait_q;
  logic                             timing_q;
  logic                             skip_stop_q;
  logic [RANK_W-1:0]                mrr_rank_q;
  logic                             mrr_hi_q;
  logic                             live_q;
  logic                             calc_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] running_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] prestop_cs;
  logic [NUM_CH-1:0]                prestop_chs;
  logic [NUM_CH-1:0]                round_chs;
  logic [NUM_CH-1:0]                mrr_chs;
  logic                             mrr_next;
  logic                             mrr_last;
  logic                             waited;
  logic [OSC_RUN_W-1:0]             run_wait;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign round_chs[c]   = (ranks[c] != '0);
    assign prestop_cs[c]  = running_q[c] & ranks[c];
    assign prestop_chs[c] = (prestop_cs[c] != '0);
    assign mrr_chs[c]     = ranks[c][mrr_rank_q];
  end

  // next read: this rank is on no channel, or the engines took the last one
  assign mrr_next = ((state_q == O_MRR) && (mrr_chs == '0))
                 || ((state_q == O_MRR_WAIT) && iss_taken);
  assign mrr_last = mrr_hi_q && (mrr_rank_q == RANK_W'(NUM_RANKS - 1));
  assign waited   = timing_q && (wait_q <= OSC_RUN_W'(1));
  assign run_wait = (osc_run > OSC_RUN_W'(STOP_LEAD + 1)) ? osc_run - OSC_RUN_W'(STOP_LEAD) : OSC_RUN_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= O_IDLE;
      wait_q      <= '0;
      timing_q    <= 1'b0;
      skip_stop_q <= 1'b0;
      mrr_rank_q  <= '0;
      mrr_hi_q    <= 1'b0;
      live_q      <= 1'b0;
      calc_q      <= 1'b0;
      running_q   <= '1;
      done        <= 1'b0;
      osc_go      <= 1'b0;
      osc_end     <= 1'b0;
      osc_abort   <= 1'b0;
    end else begin
      done      <= 1'b0;
      osc_go    <= 1'b0;
      osc_end   <= 1'b0;
      osc_abort <= 1'b0;

      if (osc_done) begin
        calc_q <= 1'b0;
      end

      // oscillators that may run: all of them after a reset, and those a cut round left running
      for (int c = 0; c < NUM_CH; c++) begin
        if (iss_accept[c] && (state_q == O_RUN) && !osc_timer) begin
          running_q[c] <= running_q[c] | ranks[c];
        end
        if (iss_accept[c] && ((state_q == O_OSCO) || (state_q == O_PRESTOP_WAIT))) begin
          running_q[c] <= '0;
        end
        if ((state_q == O_PRESTOP) && !prestop_chs[c]) begin
          running_q[c] <= '0;
        end
      end

      // The counted waits run from the engines' acceptance of the operation. The stop issues STOP_LEAD
      // cycles after the run wait ends, so the run wait is that much shorter and the oscillator runs for
      // exactly osc_run cycles from start command to stop command.
      if (iss_taken && ((state_q == O_RUN) || (state_q == O_OSCO))) begin
        wait_q   <= (state_q == O_RUN) ? run_wait : OSC_RUN_W'(t_osco);
        timing_q <= 1'b1;
      end else if (timing_q && (wait_q > OSC_RUN_W'(1))) begin
        wait_q <= wait_q - 1'b1;
      end

      if (stop && (state_q != O_IDLE)) begin
        osc_abort <= live_q;
        live_q    <= 1'b0;
        timing_q  <= 1'b0;
        state_q   <= O_IDLE;
      end else begin
        unique case (state_q)
          O_IDLE: begin
            if (go) begin
              osc_go      <= 1'b1;
              live_q      <= 1'b1;
              skip_stop_q <= 1'b0;
              timing_q    <= 1'b0;
              mrr_rank_q  <= '0;
              mrr_hi_q    <= 1'b0;
              if (prestop_chs != '0) begin
                state_q <= O_PRESTOP;
              end else begin
                state_q <= (round_chs == '0) ? O_DRAIN : O_START;
              end
            end
          end

          // stop what a reset or a cut-off round may have left running
          O_PRESTOP: begin
            state_q <= O_PRESTOP_WAIT;
          end
          O_PRESTOP_WAIT: begin
            if (iss_taken) begin
              state_q <= (round_chs == '0) ? O_DRAIN : O_START;
            end
          end

          // start, run, stop
          O_START: begin
            state_q <= O_RUN;
          end
          O_RUN: begin
            if (waited) begin
              skip_stop_q <= osc_timer;
              timing_q    <= 1'b0;
              state_q     <= O_STOP;
            end
          end
          O_STOP: begin
            if (skip_stop_q) begin
              wait_q   <= OSC_RUN_W'(t_osco);
              timing_q <= 1'b1;
            end
            state_q <= O_OSCO;
          end
          O_OSCO: begin
            if (waited) begin
              timing_q <= 1'b0;
              state_q  <= O_MRR;
            end
          end

          // MR18 and MR19 of each rank
          O_MRR, O_MRR_WAIT: begin
            if (mrr_next) begin
              mrr_hi_q <= !mrr_hi_q;
              if (mrr_hi_q) begin
                mrr_rank_q <= mrr_rank_q + 1'b1;
              end
              state_q <= mrr_last ? O_DRAIN : O_MRR;
            end else begin
              state_q <= O_MRR_WAIT;
            end
          end

          // the bus goes back once the counts are in, and the tracker computes meanwhile
          O_DRAIN: begin
            if ((res_idle == '1) && !iss_busy) begin
              osc_end <= 1'b1;
              live_q  <= 1'b0;
              calc_q  <= 1'b1;
              done    <= 1'b1;
              state_q <= O_IDLE;
            end
          end

          default: begin
            state_q <= O_IDLE;
          end
        endcase
      end
    end
  end

  // operation of the current state
  always_comb begin
    iss_go      = 1'b0;
    iss_mask    = round_chs;
    iss_kind    = OP_MPC;
    iss_cs      = ranks;
    iss_ma      = '0;
    iss_operand = MPC_OSC_START;
    unique case (state_q)
      O_PRESTOP: begin
        iss_go      = 1'b1;
        iss_mask    = prestop_chs;
        iss_cs      = prestop_cs;
        iss_operand = MPC_OSC_STOP;
      end
      O_START: begin
        iss_go = 1'b1;
      end
      O_STOP: begin
        iss_go      = !skip_stop_q;
        iss_operand = MPC_OSC_STOP;
      end
      O_MRR: begin
        iss_go   = (mrr_chs != '0);
        iss_mask = mrr_chs;
        iss_kind = OP_MRR;
        iss_ma   = mrr_hi_q ? MR_OSC_HI : MR_OSC_LO;
        for (int c = 0; c < NUM_CH; c++) begin
          for (int r = 0; r < NUM_RANKS; r++) begin
            iss_cs[c][r] = (mrr_rank_q == RANK_W'(r));
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign ready = !calc_q;
  assign busy  = (state_q != O_IDLE);

endmodule
