module fly_trn_ctl_run
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,

  // the configuration is passed whole and only its step fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  trn_cfg_t                                 cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SP_W-1:0]                          active_sp,

  // one task: a step for one rank, an oscillator round, a read-step or re-centring pass
  input  logic                                     go,
  input  step_e                                    task_step,
  input  logic                                     task_rd,
  input  logic                                     task_recenter,
  input  logic                                     task_base,
  input  logic                                     task_skip_mr,
  input  logic [RANK_W-1:0]                        task_rank,
  input  logic [NUM_CH-1:0]                        task_chs,
  input  logic [SP_W-1:0]                          task_sp,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]         task_ranks,
  input  logic                                     cut,
  output logic                                     done,
  output logic                                     fail,
  output logic                                     err_timeout,

  // operations
  output logic                                     iss_go,
  output logic [NUM_CH-1:0]                        iss_mask,
  output op_e                                      iss_kind,
  output step_e                                    iss_step,
  output logic [SP_W-1:0]                          iss_sp,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]         iss_cs,
  output logic [MA_W-1:0]                          iss_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]              iss_operand,
  output prim_e                                    iss_prim,
  output logic                                     iss_flush,
  input  logic                                     iss_done,

  // sweep
  output logic                                     sw_go,
  output logic                                     sw_stop,
  output eye_mode_e                                sw_mode,
  output field_e                                   sw_field,
  output field_e                                   sw_vref_field,
  output logic [SP_W-1:0]                          sw_sp,
  output sweep_t                                   sw_range,
  output logic [GAP_W-1:0]                         sw_t_vref,
  output logic                                     sw_recenter,
  output logic                                     sw_final,
  output logic                                     sw_keep,
  output logic                                     sw_add_kept,
  input  logic                                     sw_busy,
  input  logic                                     sw_done,
  input  logic                                     sw_timeout,
  input  logic                                     sw_iss_go,
  input  op_e                                      sw_iss_kind,
  input  logic [MA_W-1:0]                          sw_iss_ma,
  input  logic [OP_W-1:0]                          sw_iss_operand,
  input  prim_e                                    sw_iss_prim,

  // re-centring range of the task's rank
  output logic [RANK_W-1:0]                        range_rank,
  input  logic [CODE_W-1:0]                        range_lo,
  input  logic [CODE_W-1:0]                        range_hi,

  // cbt excursion of the pll
  output logic                                     pll_go,
  output logic [SP_W-1:0]                          pll_sp,
  input  logic                                     pll_done,

  input  logic [NUM_CH-1:0][LANES-1:0][CODE_W-1:0] vref_best,
  input  logic [NUM_CH-1:0][CODE_W-1:0]            eye_result,
  input  logic [NUM_CH-1:0]                        eye_result_ok,
  input  logic                                     eye_widen_lo,
  input  logic                                     eye_widen_hi,
  input  logic [NUM_CH-1:0][CODE_W-1:0]            active_ca,
  output logic                                     ca_hold,
  output logic [NUM_CH-1:0][CODE_W-1:0]            ca_code,
  input  logic [NUM_CH-1:0]                        res_timeout,

  // oscillator round
  output logic                                     osc_start,
  output logic                                     osc_base,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]         osc_ranks,
  input  logic                                     osc_ready,
  input  logic                                     osc_busy,
  input  logic                                     osc_finished,
  input  logic                                     osc_iss_go,
  input  logic [NUM_CH-1:0]                        osc_iss_mask,
  input  op_e                                      osc_iss_kind,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]         osc_iss_cs,
  input  logic [MA_W-1:0]                          osc_iss_ma,
  input  logic [OP_W-1:0]                          osc_iss_operand,

  // tracker
  output logic                                     rd_go,
  input  logic                                     rd_done
);

  typedef enum logic [2:0] {
    PG_CBT,
    PG_WL,
    PG_GATE,
    PG_RDEYE,
    PG_WREYE,
    PG_OSC,
    PG_RD,
    PG_RECENTER
  } prog_e;

  typedef enum logic [3:0] {
    U_END,
    U_MRW,
    U_PRIM,
    U_PLL,
    U_SWEEP,
    U_WAIT_VREF,
    U_OSC,
    U_RD,
    U_RANGE
  } micro_e;

  typedef enum logic [4:0] {
    A_NONE,
    A_MR13_ENTER,
    A_MR13_EXIT,
    A_MR2_ON,
    A_MR2_OFF,
    A_MR32,
    A_MR40,
    A_MR15,
    A_MR20,
    A_MR14_BEST,
    A_CBT_ENTER,
    A_CBT_EXIT,
    A_CBT_VREF_BEST,
    A_TARGET,
    A_BACK,
    A_CA,
    A_CS,
    A_WL,
    A_GATE,
    A_RD,
    A_WR,
    A_RECENTER,
    A_RECENTER_WIDE
  } arg_e;

  typedef struct packed {
    micro_e kind;
    arg_e   arg;
  } micro_t;

  typedef struct packed {
    sweep_t    range;
    eye_mode_e mode;
    field_e    field;
    field_e    vref_field;
    logic      recenter;
    logic      final_sweep;
    logic      keep;
    logic      add_kept;
  } setup_t;

  typedef enum logic [4:0] {
    R_IDLE,
    R_FETCH,
    R_OP,
    R_PLL,
    R_SWEEP,
    R_WAIT,
    R_OSC,
    R_RD_WAIT,
    R_CUT,
    R_CUT_PLL
  } state_e;

  localparam int PC_W = 4;
  localparam int RANGE_WAIT = 4;

  state_e                           state_q;
  prog_e                            prog_q;
  logic [PC_W-1:0]                  pc_q;
  micro_t                           micro;
  step_e                            step_q;
  logic                             base_q;
  logic                             skip_mr_q;
  logic [RANK_W-1:0]                rank_q;
  logic [NUM_CH-1:0]                chs_q;
  logic [SP_W-1:0]                  target_q;
  logic [SP_W-1:0]                  home_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] ranks_q;
  logic                             moved_q;
  logic                             cut_q;
  logic [OSC_RUN_W-1:0]             wait_q;
  logic                             widen_lo_q;
  logic                             widen_hi_q;
  logic                             ca_hold_q;
  logic [NUM_CH-1:0][CODE_W-1:0]    ca_code_q;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] rank_cs;
  logic                             skip;
  logic                             own_go;
  logic [NUM_CH-1:0]                own_mask;
  op_e                              own_kind;
  logic [MA_W-1:0]                  own_ma;
  logic [NUM_CH-1:0][OP_W-1:0]      own_operand;
  prim_e                            own_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0] own_cs;
  logic [SP_W-1:0]                  clock_sp;
  // whole set-point records are selected, and only some of their fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  sp_cfg_t                          target_cfg;
  sp_cfg_t                          clock_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             stop_now;
  logic                             task_osc;
  setup_t                           setup_q;

  // step programs
  function automatic micro_t program_of(prog_e prog, logic [PC_W-1:0] pc);
    micro_t m;
    m = '{kind: U_END, arg: A_NONE};
    unique case (prog)
      PG_CBT: begin
        unique case (pc)
          4'd0: m = '{kind: U_MRW, arg: A_MR13_ENTER};
          4'd1: m = '{kind: U_PRIM, arg: A_CBT_ENTER};
          4'd2: m = '{kind: U_PLL, arg: A_TARGET};
          4'd3: m = '{kind: U_SWEEP, arg: A_CA};
          4'd4: m = '{kind: U_PRIM, arg: A_CBT_VREF_BEST};
          4'd5: m = '{kind: U_WAIT_VREF, arg: A_CBT_VREF_BEST};
          4'd6: m = '{kind: U_SWEEP, arg: A_CS};
          4'd7: m = '{kind: U_PLL, arg: A_BACK};
          4'd8: m = '{kind: U_PRIM, arg: A_CBT_EXIT};
          4'd9: m = '{kind: U_MRW, arg: A_MR13_EXIT};
          default: m = '{kind: U_END, arg: A_NONE};
        endcase
      end
      PG_WL: begin
        unique case (pc)
          4'd0: m = '{kind: U_MRW, arg: A_MR2_ON};
          4'd1: m = '{kind: U_SWEEP, arg: A_WL};
          4'd2: m = '{kind: U_MRW, arg: A_MR2_OFF};
          default: m = '{kind: U_END, arg: A_NONE};
        endcase
      end
      PG_GATE, PG_RDEYE: begin
        unique case (pc)
          4'd0: m = '{kind: U_MRW, arg: A_MR32};
          4'd1: m = '{kind: U_MRW, arg: A_MR40};
          4'd2: m = '{kind: U_MRW, arg: A_MR15};
          4'd3: m = '{kind: U_MRW, arg: A_MR20};
          4'd4: m = '{kind: U_SWEEP, arg: (prog == PG_GATE) ? A_GATE : A_RD};
          default: m = '{kind: U_END, arg: A_NONE};
        endcase
      end
      PG_WREYE: begin
        unique case (pc)
          4'd0: m = '{kind: U_SWEEP, arg: A_WR};
          4'd1: m = '{kind: U_MRW, arg: A_MR14_BEST};
          default: m = '{kind: U_END, arg: A_NONE};
        endcase
      end
      PG_OSC: begin
        m = (pc == '0) ? '{kind: U_OSC, arg: A_NONE} : '{kind: U_END, arg: A_NONE};
      end
      PG_RD: begin
        m = (pc == '0) ? '{kind: U_RD, arg: A_NONE} : '{kind: U_END, arg: A_NONE};
      end
      PG_RECENTER: begin
        unique case (pc)
          4'd0: m = '{kind: U_RANGE, arg: A_NONE};
          4'd1: m = '{kind: U_MRW, arg: A_MR32};
          4'd2: m = '{kind: U_MRW, arg: A_MR40};
          4'd3: m = '{kind: U_MRW, arg: A_MR15};
          4'd4: m = '{kind: U_MRW, arg: A_MR20};
          4'd5: m = '{kind: U_SWEEP, arg: A_RECENTER};
          4'd6: m = '{kind: U_SWEEP, arg: A_RECENTER_WIDE};
          default: m = '{kind: U_END, arg: A_NONE};
        endcase
      end
      default: begin
        m = '{kind: U_END, arg: A_NONE};
      end
    endcase
    return m;
  endfunction

  assign micro = program_of(prog_q, pc_q);

  // micro-operations that a task leaves out
  always_comb begin
    skip = 1'b0;
    unique case (micro.arg)
      A_MR32, A_MR40, A_MR15, A_MR20: skip = skip_mr_q;
      A_MR14_BEST: skip = !cfg.sweep[STEP_WREYE].vref_en;
      A_CBT_VREF_BEST: skip = !cfg.sweep[STEP_CBT].vref_en;
      A_TARGET, A_BACK: skip = (target_q == home_q);
      A_RECENTER_WIDE: skip = !widen_lo_q && !widen_hi_q;
      default: skip = 1'b0;
    endcase
  end

  assign clock_sp = moved_q ? target_q : home_q;

  // set-point fields, with no read past the three set points
  always_comb begin
    target_cfg = cfg.sp[0];
    clock_cfg  = cfg.sp[0];
    for (int s = 1; s < NUM_SP; s++) begin
      if (target_q == SP_W'(s)) begin
        target_cfg = cfg.sp[s];
      end
      if (clock_sp == SP_W'(s)) begin
        clock_cfg = cfg.sp[s];
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      assign rank_cs[c][r] = (rank_q == RANK_W'(r));
    end
  end

  // operation of the current micro-step
  always_comb begin
    own_go      = 1'b0;
    own_mask    = chs_q;
    own_kind    = OP_MRW;
    own_ma      = '0;
    own_operand = '0;
    own_prim    = PRIM_NONE;
    own_cs      = rank_cs;

    if (state_q == R_FETCH && !skip && !stop_now) begin
      own_go = (micro.kind == U_MRW) || (micro.kind == U_PRIM);
    end
    unique case (micro.arg)
      A_MR13_ENTER: begin
        own_ma      = MR_FSP;
        own_operand = {NUM_CH{cfg.mr13[7], target_cfg.fsp, cfg.mr13[5:1], 1'b1}};
      end
      A_MR13_EXIT: begin
        own_ma      = MR_FSP;
        own_operand = {NUM_CH{cfg.mr13[7:1], 1'b0}};
      end
      A_MR2_ON: begin
        own_ma      = MR_WL;
        own_operand = {NUM_CH{target_cfg.mr2 | 8'h80}};
      end
      A_MR2_OFF: begin
        own_ma      = MR_WL;
        own_operand = {NUM_CH{target_cfg.mr2}};
      end
      A_MR32: begin
        own_ma      = MR_PAT_A;
        own_operand = {NUM_CH{cfg.mr32}};
      end
      A_MR40: begin
        own_ma      = MR_PAT_B;
        own_operand = {NUM_CH{cfg.mr40}};
      end
      A_MR15: begin
        own_ma      = MR_INV_LO;
        own_operand = {NUM_CH{cfg.mr15}};
      end
      A_MR20: begin
        own_ma      = MR_INV_HI;
        own_operand = {NUM_CH{cfg.mr20}};
      end
      A_MR14_BEST: begin
        own_ma = MR_VREF_DQ;
        for (int c = 0; c < NUM_CH; c++) begin
          own_operand[c] = vref_best[c][0];
        end
      end
      A_CBT_ENTER: begin
        own_kind = OP_PRIM;
        own_prim = PRIM_CBT_ENTER;
      end
      A_CBT_EXIT: begin
        own_kind = OP_PRIM;
        own_prim = PRIM_CBT_EXIT;
      end
      A_CBT_VREF_BEST: begin
        own_kind = OP_PRIM;
        own_prim = PRIM_CBT_VREF;
        for (int c = 0; c < NUM_CH; c++) begin
          own_operand[c] = {1'b0, vref_best[c][0][CODE_W-2:0]};
        end
      end
      default: begin
      end
    endcase

  end

  // the sweep and the oscillator round share the issue port while they run
  always_comb begin
    iss_go      = own_go;
    iss_mask    = own_mask;
    iss_kind    = own_kind;
    iss_cs      = own_cs;
    iss_ma      = own_ma;
    iss_operand = own_operand;
    iss_prim    = own_prim;
    if (sw_busy) begin
      iss_go      = sw_iss_go;
      iss_mask    = chs_q;
      iss_kind    = sw_iss_kind;
      iss_cs      = rank_cs;
      iss_ma      = sw_iss_ma;
      iss_operand = {NUM_CH{sw_iss_operand}};
      iss_prim    = sw_iss_prim;
    end else if (osc_busy) begin
      iss_go      = osc_iss_go;
      iss_mask    = osc_iss_mask;
      iss_kind    = osc_iss_kind;
      iss_cs      = osc_iss_cs;
      iss_ma      = osc_iss_ma;
      iss_operand = {NUM_CH{osc_iss_operand}};
      iss_prim    = PRIM_NONE;
    end
    iss_go = iss_go && !stop_now;
  end

  assign iss_step = step_q;
  assign iss_sp   = clock_sp;

  // a cut or a timeout ends the task wherever it is
  assign stop_now = cut || cut_q;

  assign task_osc = !task_rd && !task_recenter && (task_step == STEP_BASE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= R_IDLE;
      prog_q       <= PG_CBT;
      pc_q         <= '0;
      step_q       <= STEP_CBT;
      base_q       <= 1'b0;
      skip_mr_q    <= 1'b0;
      rank_q       <= '0;
      chs_q        <= '0;
      target_q     <= '0;
      home_q       <= '0;
      ranks_q      <= '0;
      moved_q      <= 1'b0;
      cut_q        <= 1'b0;
      wait_q       <= '0;
      widen_lo_q   <= 1'b0;
      widen_hi_q   <= 1'b0;
      ca_hold_q    <= 1'b0;
      ca_code_q    <= '0;
      setup_q      <= '0;
      done         <= 1'b0;
      fail         <= 1'b0;
      err_timeout  <= 1'b0;
      sw_go        <= 1'b0;
      sw_stop      <= 1'b0;
      iss_flush    <= 1'b0;
      osc_start    <= 1'b0;
      rd_go        <= 1'b0;
    end else begin
      done        <= 1'b0;
      fail        <= 1'b0;
      err_timeout <= 1'b0;
      sw_go       <= 1'b0;
      sw_stop     <= 1'b0;
      iss_flush   <= 1'b0;
      osc_start   <= 1'b0;
      rd_go       <= 1'b0;

      if (cut && (state_q != R_IDLE)) begin
        cut_q <= 1'b1;
      end

      // the held ca code leaves with the sweep, which may outlast a cut
      if (ca_hold_q && !sw_busy && !sw_go && (state_q != R_SWEEP)) begin
        ca_hold_q <= 1'b0;
      end

      // comparator timeouts outside a sweep (the oscillator reads)
      if ((state_q != R_IDLE) && !sw_busy && ((res_timeout & chs_q) != '0) && !cut_q) begin
        cut_q       <= 1'b1;
        err_timeout <= 1'b1;
      end
      if (sw_timeout) begin
        cut_q       <= 1'b1;
        err_timeout <= 1'b1;
      end

      if (stop_now && (state_q != R_IDLE) && (state_q != R_PLL) && (state_q != R_CUT)
          && (state_q != R_CUT_PLL)) begin
        sw_stop    <= 1'b1;
        iss_flush  <= 1'b1;
        state_q    <= R_CUT;
      end else begin
        unique case (state_q)
          R_IDLE: begin
            if (go) begin
              if (task_rd) begin
                prog_q <= PG_RD;
              end else if (task_recenter) begin
                prog_q <= PG_RECENTER;
              end else begin
                unique case (task_step)
                  STEP_CBT: prog_q <= PG_CBT;
                  STEP_WL: prog_q <= PG_WL;
                  STEP_GATE: prog_q <= PG_GATE;
                  STEP_RDEYE: prog_q <= PG_RDEYE;
                  STEP_WREYE: prog_q <= PG_WREYE;
                  default: prog_q <= PG_OSC;
                endcase
              end
              pc_q      <= '0;
              step_q    <= task_step;
              base_q    <= task_base;
              skip_mr_q <= task_skip_mr;
              rank_q    <= task_rank;
              chs_q     <= task_chs;
              target_q  <= task_sp;
              home_q    <= active_sp;
              ranks_q   <= task_ranks;
              moved_q    <= 1'b0;
              cut_q      <= 1'b0;
              widen_lo_q <= 1'b0;
              widen_hi_q <= 1'b0;
              wait_q     <= OSC_RUN_W'(RANGE_WAIT);
              state_q   <= R_FETCH;

              // a round starts from here when the tracker is ready, to save the fetch
              if (task_osc && osc_ready && !cut) begin
                osc_start <= 1'b1;
                state_q   <= R_OSC;
              end
            end
          end

          R_FETCH: begin
            if (skip) begin
              pc_q <= pc_q + 1'b1;
            end else begin
              unique case (micro.kind)
                U_MRW, U_PRIM: begin
                  state_q <= R_OP;
                end
                U_PLL: begin
                  state_q <= R_PLL;
                end
                U_SWEEP: begin
                  sw_go   <= 1'b1;
                  state_q <= R_SWEEP;
                  setup_q <= setup_of(micro.arg);

                  // the cs sweep runs with ca at the centre just found
                  if (micro.arg == A_CS) begin
                    ca_hold_q <= 1'b1;
                    for (int c = 0; c < NUM_CH; c++) begin
                      ca_code_q[c] <= eye_result_ok[c] ? eye_result[c] : active_ca[c];
                    end
                  end
                end
                U_WAIT_VREF: begin
                  wait_q  <= OSC_RUN_W'(clock_cfg.t_vref);
                  state_q <= R_WAIT;
                end
                U_RANGE: begin
                  state_q <= R_WAIT;
                end
                // the tracker must have finished the previous round
                U_OSC: begin
                  if (osc_ready) begin
                    osc_start <= 1'b1;
                    state_q   <= R_OSC;
                  end
                end

                U_RD: begin
                  rd_go   <= 1'b1;
                  state_q <= R_RD_WAIT;
                end
                default: begin
                  done    <= 1'b1;
                  state_q <= R_IDLE;
                end
              endcase
            end
          end

          R_OP: begin
            if (iss_done) begin
              pc_q    <= pc_q + 1'b1;
              state_q <= R_FETCH;
            end
          end

          // the pll handshake cannot be withdrawn, so a cut waits for its end
          R_PLL: begin
            if (pll_done) begin
              moved_q <= (micro.arg == A_TARGET);
              pc_q    <= pc_q + 1'b1;
              state_q <= stop_now ? R_CUT : R_FETCH;
              if (stop_now) begin
                sw_stop   <= 1'b1;
                iss_flush <= 1'b1;
              end
            end
          end

          R_SWEEP: begin
            if (sw_done) begin
              ca_hold_q <= 1'b0;
              pc_q      <= pc_q + 1'b1;
              state_q   <= R_FETCH;
              if (micro.arg == A_RECENTER) begin
                widen_lo_q <= eye_widen_lo;
                widen_hi_q <= eye_widen_hi;
              end
            end
          end

          R_WAIT: begin
            if (wait_q <= OSC_RUN_W'(1)) begin
              pc_q    <= pc_q + 1'b1;
              state_q <= R_FETCH;
            end else begin
              wait_q <= wait_q - 1'b1;
            end
          end

          // both programs end here, so the task ends without a fetch
          R_OSC: begin
            if (osc_finished) begin
              done    <= 1'b1;
              state_q <= R_IDLE;
            end
          end

          R_RD_WAIT: begin
            if (rd_done) begin
              done    <= 1'b1;
              state_q <= R_IDLE;
            end
          end

          // clean-up: the clock goes home before the window is given back
          R_CUT: begin
            state_q <= moved_q ? R_CUT_PLL : R_IDLE;
            fail    <= !moved_q;
          end
          R_CUT_PLL: begin
            if (pll_done) begin
              moved_q <= 1'b0;
              fail    <= 1'b1;
              state_q <= R_IDLE;
            end
          end

          default: begin
            state_q <= R_IDLE;
          end
        endcase
      end
    end
  end

  // sweep set-up of a micro-step
  function automatic setup_t setup_of(arg_e arg);
    setup_t setup;
    setup.range      = cfg.sweep[STEP_CBT];
    setup.mode       = MODE_EYE;
    setup.field      = F_CA;
    setup.vref_field  = F_NONE;
    setup.recenter    = 1'b0;
    setup.final_sweep = 1'b0;
    setup.keep        = 1'b0;
    setup.add_kept    = 1'b0;
    unique case (arg)

      // ca and vref_ca go to the store with cs, at the end of the step
      A_CA: begin
        setup.vref_field = F_VREF_CA;
        setup.keep       = 1'b1;
      end
      A_CS: begin
        setup.range.vref_en = 1'b0;
        setup.field         = F_CS;
        setup.add_kept      = 1'b1;
      end
      A_WL: begin
        setup.range = cfg.sweep[STEP_WL];
        setup.mode  = MODE_EDGE;
        setup.field = F_WR_DQS;
      end
      A_GATE: begin
        setup.range = cfg.sweep[STEP_GATE];
        setup.mode  = MODE_EDGE;
        setup.field = F_GATE;
      end
      A_RD: begin
        setup.range      = cfg.sweep[STEP_RDEYE];
        setup.field      = F_RD_DQ;
        setup.vref_field = F_RD_VREF;
      end
      A_WR: begin
        setup.range      = cfg.sweep[STEP_WREYE];
        setup.field      = F_WR_DQ;
        setup.vref_field = F_VREF_DQ;
      end
      A_RECENTER: begin
        setup.range            = cfg.sweep[STEP_RDEYE];
        setup.range.code_start = range_lo;
        setup.range.code_end   = range_hi;
        setup.range.vref_en    = 1'b0;
        setup.field            = F_RD_DQ;
        setup.recenter         = 1'b1;
      end

      // the ends that cut a run move to the ends of the code range, the others stay
      A_RECENTER_WIDE: begin
        setup.range            = setup_q.range;
        setup.range.code_start = widen_lo_q ? '0 : setup_q.range.code_start;
        setup.range.code_end   = widen_hi_q ? CODE_W'(CODE_MAX) : setup_q.range.code_end;
        setup.field            = F_RD_DQ;
        setup.recenter         = 1'b1;
        setup.final_sweep      = 1'b1;
      end
      default: begin
      end
    endcase
    return setup;
  endfunction

  assign sw_mode       = setup_q.mode;
  assign sw_field      = setup_q.field;
  assign sw_vref_field = setup_q.vref_field;
  assign sw_sp         = target_q;
  assign sw_range      = setup_q.range;
  assign sw_t_vref     = clock_cfg.t_vref;
  assign sw_recenter   = setup_q.recenter;
  assign sw_final      = setup_q.final_sweep;
  assign sw_keep       = setup_q.keep;
  assign sw_add_kept   = setup_q.add_kept;

  assign pll_go = ((state_q == R_PLL) && (micro.arg == A_TARGET || micro.arg == A_BACK))
               || (state_q == R_CUT_PLL);
  assign pll_sp = ((state_q == R_PLL) && (micro.arg == A_TARGET)) ? target_q : home_q;

  assign range_rank = rank_q;
  assign ca_hold    = ca_hold_q;
  assign ca_code    = ca_code_q;
  assign osc_base  = base_q;
  assign osc_ranks = ranks_q;

endmodule
