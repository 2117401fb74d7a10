module fly_trn_ctl_job
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // the configuration is passed whole and only its start and tracking fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  trn_cfg_t                         cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                             start,
  input  logic                             abort,
  input  logic                             recenter,
  input  logic [SP_W-1:0]                  active_sp,
  input  logic                             fc_busy,
  input  logic                             switched,

  // tracker requests and rank state
  input  logic                             osc_req,
  input  logic                             rd_req,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0] sr,

  // window
  output logic                             win_want,
  output logic                             win_trk,
  input  logic                             win_granted,
  input  logic                             win_open,
  input  logic                             win_cut,
  input  logic                             win_idle,

  // runner
  output logic                             run_go,
  output logic                             run_cut,
  output step_e                            task_step,
  output logic                             task_rd,
  output logic                             task_recenter,
  output logic                             task_base,
  output logic                             task_skip_mr,
  output logic [RANK_W-1:0]                task_rank,
  output logic [NUM_CH-1:0]                task_chs,
  output logic [SP_W-1:0]                  task_sp,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0] task_ranks,
  input  logic                             run_done,
  input  logic                             run_fail,
  input  logic                             run_closing,

  output logic                             busy,
  output logic                             trk_busy,
  output step_e                            train_step,
  output logic [RANK_W-1:0]                train_rank,
  output logic                             err_start,
  output logic                             err_sr_skip,
  output logic                             ev_done
);

  typedef enum logic [1:0] {
    K_TRAIN,
    K_OSC,
    K_RD,
    K_RECENTER
  } kind_e;

  typedef enum logic [2:0] {
    J_IDLE,
    J_NEXT,
    J_WIN,
    J_GO,
    J_RUN,
    J_RELEASE
  } state_e;

  typedef enum logic [2:0] {
    PICK_WAIT,
    PICK_RANK,
    PICK_STEP,
    PICK_TASK,
    PICK_FINISH
  } pick_e;

  typedef struct packed {
    step_e                            step;
    logic                             rd;
    logic                             recenter;
    logic                             base;
    logic                             skip_mr;
    logic [RANK_W-1:0]                rank;
    logic [NUM_CH-1:0]                chs;
    logic [SP_W-1:0]                  sp;
    logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks;
  } task_t;

  localparam int STEP_IDX_W = $clog2(NUM_STEPS + 1);
  localparam int RANK_IDX_W = $clog2(NUM_RANKS + 1);

  state_e                           state_q;
  kind_e                            kind_q;
  logic                             active_q;
  logic                             held_q;
  logic                             issued_q;

  // training start
  logic                             train_q;
  logic                             abort_q;
  logic [NUM_STEPS-1:0]             steps_q;
  logic [(1<<STEP_IDX_W)-1:0]       steps_pad;
  logic [SP_W-1:0]                  target_q;
  logic [NUM_RANKS-1:0]             ranks_q;
  logic [NUM_CH-1:0]                chs_q;
  logic                             per_step_q;
  logic [STEP_IDX_W-1:0]            step_idx_q;
  logic [RANK_IDX_W-1:0]            rank_idx_q;
  logic [NUM_RANKS-1:0]             gate_ran_q;

  // re-centring request
  logic                             recenter_q;

  // a stopped job whose last step still writes its results
  logic                             ending_train_q;
  logic                             ending_trk_q;

  logic                             refuse;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] awake;
  logic [NUM_RANKS-1:0]             rank_sr;
  logic [NUM_RANKS-1:0]             rank_awake_any;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] base_ranks;
  logic [NUM_CH-1:0]                rc_chs;
  logic [RANK_W-1:0]                rank_idx;
  step_e                            step_idx;
  logic                             want_osc;
  pick_e                            pick;
  logic                             pick_sr_skip;
  task_t                            pick_task;
  logic                             stop_job;
  logic                             want_rd;

  assign rank_idx = rank_idx_q[RANK_W-1:0];
  assign step_idx  = step_e'(step_idx_q[2:0]);
  assign steps_pad = (1 << STEP_IDX_W)'(steps_q);

  // start refused
  always_comb begin
    refuse = train_q || ending_train_q || fc_busy || (cfg.target_sp == SP_W'(NUM_SP))
          || ((cfg.steps & ~(NUM_STEPS'(1) << STEP_CBT)) != '0 && cfg.target_sp != active_sp)
          || ((cfg.start_ranks & cfg.ranks) == '0) || (cfg.start_chs == '0);
  end

  // rank state per channel
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      awake[c]      = cfg.ranks & ~sr[c];
      base_ranks[c] = chs_q[c] ? (ranks_q & ~sr[c]) : '0;
      rc_chs[c]     = awake[c][rank_idx];
    end
    for (int r = 0; r < NUM_RANKS; r++) begin
      rank_sr[r]        = 1'b0;
      rank_awake_any[r] = 1'b0;
      for (int c = 0; c < NUM_CH; c++) begin
        rank_sr[r]        = rank_sr[r] || (chs_q[c] && sr[c][r]);
        rank_awake_any[r] = rank_awake_any[r] || awake[c][r];
      end
    end
  end

  // next candidate of the job
  always_comb begin
    pick           = PICK_WAIT;
    pick_sr_skip   = 1'b0;
    pick_task      = '0;
    pick_task.step = STEP_BASE;
    pick_task.sp   = active_sp;
    unique case (kind_q)
      K_RD: begin
        pick           = issued_q ? PICK_FINISH : PICK_TASK;
        pick_task.rd   = 1'b1;
        pick_task.chs  = '1;
      end
      K_OSC: begin
        pick            = issued_q ? PICK_FINISH : PICK_TASK;
        pick_task.chs   = '1;
        pick_task.ranks = awake;
      end
      K_RECENTER: begin
        pick_task.step     = STEP_RDEYE;
        pick_task.recenter = 1'b1;
        pick_task.rank     = rank_idx;
        pick_task.chs      = rc_chs;
        if (rank_idx_q == RANK_IDX_W'(NUM_RANKS)) begin
          pick = PICK_FINISH;
        end else if (!rank_awake_any[rank_idx]) begin
          pick = PICK_RANK;
        end else begin
          pick = PICK_TASK;
        end
      end
      default: begin
        pick_task.step    = step_idx;
        pick_task.rank    = rank_idx;
        pick_task.chs     = chs_q;
        pick_task.sp      = target_q;
        pick_task.skip_mr = (step_idx == STEP_RDEYE) && gate_ran_q[rank_idx];
        if (abort_q || (step_idx_q == STEP_IDX_W'(NUM_STEPS))) begin
          pick = PICK_FINISH;
        end else if (!steps_pad[step_idx_q]) begin
          pick = PICK_STEP;
        end else if (step_idx == STEP_BASE) begin
          pick_task.base  = 1'b1;
          pick_task.ranks = base_ranks;
          pick_sr_skip    = !issued_q && ((rank_sr & ranks_q) != '0);
          pick            = issued_q ? PICK_STEP : PICK_TASK;
        end else if (rank_idx_q == RANK_IDX_W'(NUM_RANKS)) begin
          pick = PICK_STEP;
        end else if (!ranks_q[rank_idx]) begin
          pick = PICK_RANK;
        end else if (rank_sr[rank_idx]) begin
          pick_sr_skip = 1'b1;
          pick         = PICK_RANK;
        end else begin
          pick = PICK_TASK;
        end
      end
    endcase
  end

  assign want_osc = osc_req;
  assign stop_job = (((state_q == J_WIN) || (state_q == J_GO)) && run_cut)
                 || ((state_q == J_RUN) && run_fail);
  assign want_rd  = rd_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= J_IDLE;
      kind_q        <= K_TRAIN;
      active_q      <= 1'b0;
      held_q        <= 1'b0;
      issued_q      <= 1'b0;
      train_q       <= 1'b0;
      abort_q       <= 1'b0;
      steps_q       <= '0;
      target_q      <= '0;
      ranks_q       <= '0;
      chs_q         <= '0;
      per_step_q    <= 1'b0;
      step_idx_q    <= '0;
      rank_idx_q    <= '0;
      gate_ran_q    <= '0;
      recenter_q    <= 1'b0;
      ending_train_q <= 1'b0;
      ending_trk_q   <= 1'b0;
      run_go        <= 1'b0;
      task_step     <= STEP_CBT;
      task_rd       <= 1'b0;
      task_recenter <= 1'b0;
      task_base     <= 1'b0;
      task_skip_mr  <= 1'b0;
      task_rank     <= '0;
      task_chs      <= '0;
      task_sp       <= '0;
      task_ranks    <= '0;
      err_start     <= 1'b0;
      err_sr_skip   <= 1'b0;
      ev_done       <= 1'b0;
    end else begin
      run_go      <= 1'b0;
      err_start   <= 1'b0;
      err_sr_skip <= 1'b0;
      ev_done     <= 1'b0;

      // commands from the registers
      if (start) begin
        if (refuse) begin
          err_start <= 1'b1;
        end else begin
          train_q    <= 1'b1;
          abort_q    <= 1'b0;
          steps_q    <= cfg.steps;
          target_q   <= cfg.target_sp;
          ranks_q    <= cfg.start_ranks & cfg.ranks;
          chs_q      <= cfg.start_chs;
          per_step_q <= cfg.win_per_step;
          step_idx_q <= '0;
          rank_idx_q <= '0;
          gate_ran_q <= '0;
        end
      end
      if (abort && train_q) begin
        abort_q <= 1'b1;
      end
      if (recenter || (switched && cfg.recenter_after_switch)) begin
        recenter_q <= 1'b1;
      end

      unique case (state_q)

        // pick the next job, tracking ahead of training between windows
        J_IDLE: begin
          if (train_q && abort_q && !active_q) begin
            train_q <= 1'b0;
            ev_done <= 1'b1;
          end else if (win_idle) begin
            issued_q <= 1'b0;
            if (want_rd) begin
              kind_q   <= K_RD;
              active_q <= 1'b1;
              state_q  <= J_NEXT;
            end else if (want_osc) begin
              kind_q     <= K_OSC;
              active_q   <= 1'b1;
              state_q    <= J_NEXT;
            end else if (recenter_q) begin
              kind_q     <= K_RECENTER;
              active_q   <= 1'b1;
              recenter_q <= 1'b0;
              rank_idx_q <= '0;
              state_q    <= J_NEXT;
            end else if (train_q && !fc_busy) begin
              kind_q   <= K_TRAIN;
              active_q <= 1'b1;
              state_q  <= J_NEXT;
            end
          end
        end

        // next task of the job, one candidate per cycle
        J_NEXT: begin
          err_sr_skip <= pick_sr_skip;
          unique case (pick)
            PICK_RANK: begin
              rank_idx_q <= rank_idx_q + 1'b1;
            end
            PICK_STEP: begin
              step_idx_q <= step_idx_q + 1'b1;
              rank_idx_q <= '0;
              issued_q   <= 1'b0;
              if (per_step_q && held_q) begin
                active_q <= 1'b0;
                state_q  <= J_RELEASE;
              end
            end
            PICK_TASK: begin
              task_step     <= pick_task.step;
              task_rd       <= pick_task.rd;
              task_recenter <= pick_task.recenter;
              task_base     <= pick_task.base;
              task_skip_mr  <= pick_task.skip_mr;
              task_rank     <= pick_task.rank;
              task_chs      <= pick_task.chs;
              task_sp       <= pick_task.sp;
              task_ranks    <= pick_task.ranks;
              held_q        <= 1'b1;
              state_q       <= held_q ? J_GO : J_WIN;
            end
            PICK_FINISH: begin
              active_q <= 1'b0;
              if (kind_q == K_TRAIN) begin
                train_q <= 1'b0;
                ev_done <= 1'b1;
              end
              state_q <= held_q ? J_RELEASE : J_IDLE;
            end
            default: begin
            end
          endcase
        end

        // the tracker drops a read-step request that a gap has served meanwhile
        J_WIN: begin
          if ((kind_q == K_RD) && !rd_req && win_granted) begin
            active_q <= 1'b0;
            issued_q <= 1'b1;
            state_q  <= J_RELEASE;
          end else if (win_open && !run_cut) begin
            run_go  <= 1'b1;
            state_q <= J_RUN;
            if (kind_q == K_OSC) begin
              task_ranks <= awake;
            end
          end
        end

        // A round takes the ranks that are awake when its window opens, not when it was picked, so an
        // SRX or SRE that passes while the window is requested counts.
        J_GO: begin
          if (!run_cut) begin
            run_go  <= 1'b1;
            state_q <= J_RUN;
            if (kind_q == K_OSC) begin
              task_ranks <= awake;
            end
          end
        end

        J_RUN: begin
          if (run_done) begin
            issued_q <= 1'b1;
            if (kind_q == K_TRAIN && step_idx == STEP_GATE) begin
              gate_ran_q[rank_idx] <= 1'b1;
            end
            if (kind_q == K_RECENTER || (kind_q == K_TRAIN && step_idx != STEP_BASE)) begin
              rank_idx_q <= rank_idx_q + 1'b1;
            end
            state_q <= J_NEXT;
          end
        end

        J_RELEASE: begin
          held_q <= 1'b0;
          if (win_idle) begin
            state_q <= J_IDLE;
          end
        end

        default: begin
          state_q <= J_IDLE;
        end
      endcase

      // the job stopped early: timeout, deadline, withdrawal or abort
      if (stop_job) begin
        active_q <= 1'b0;
        if (kind_q == K_TRAIN) begin
          train_q        <= 1'b0;
          ev_done        <= !run_closing;
          ending_train_q <= run_closing;
        end else begin
          ending_trk_q <= run_closing;
        end
        state_q <= J_RELEASE;
      end

      // results of the cut step written
      if (ending_train_q && !run_closing) begin
        ending_train_q <= 1'b0;
        ev_done        <= 1'b1;
      end
      if (ending_trk_q && !run_closing) begin
        ending_trk_q <= 1'b0;
      end
    end
  end

  assign win_want = held_q && (state_q != J_RELEASE);
  assign win_trk  = (kind_q != K_TRAIN);
  assign run_cut  = win_cut || (kind_q == K_TRAIN && abort_q);
  assign busy       = train_q || ending_train_q;
  assign train_step = step_idx;
  assign train_rank = rank_idx;
  assign trk_busy = (active_q && (kind_q != K_TRAIN)) || ending_trk_q;

endmodule
