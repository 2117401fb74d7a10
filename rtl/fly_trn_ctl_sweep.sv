module fly_trn_ctl_sweep
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,

  // one sweep, its set-up held by the caller from go until done
  input  logic                                     go,
  input  logic                                     stop,
  input  logic                                     quiet,
  input  eye_mode_e                                mode,
  input  field_e                                   field,
  input  field_e                                   vref_field,
  input  logic [SP_W-1:0]                          sp,
  input  logic [RANK_W-1:0]                        rank,
  input  logic [NUM_CH-1:0]                        chs,
  // the repeat count is the engine's
  /* verilator lint_off UNUSEDSIGNAL */
  input  sweep_t                                   range,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [GAP_W-1:0]                         t_vref,
  output logic                                     busy,
  output logic                                     done,
  output logic                                     timeout,

  // operations
  output logic                                     iss_go,
  output op_e                                      iss_kind,
  output logic [MA_W-1:0]                          iss_ma,
  output logic [OP_W-1:0]                          iss_operand,
  output prim_e                                    iss_prim,
  input  logic                                     iss_done,

  // comparators
  input  logic [NUM_CH-1:0]                        res_valid,
  input  logic [NUM_CH-1:0]                        res_timeout,

  // eye finder
  output logic                                     eye_start,
  output logic                                     eye_abort,
  output eye_mode_e                                eye_mode,
  output field_e                                   eye_field,
  output field_e                                   eye_vref_field,
  output logic [SP_W-1:0]                          eye_sp,
  output logic [RANK_W-1:0]                        eye_rank,
  output logic [NUM_CH-1:0]                        eye_chs,
  output logic [CODE_W-1:0]                        eye_code_step,
  output logic [CODE_W-1:0]                        eye_min_width,
  output logic [CODE_W-1:0]                        eye_edge_zeros,
  output logic [CODE_W-1:0]                        eye_edge_offset,
  output logic                                     pt_valid,
  output logic [CODE_W-1:0]                        pt_code,
  output logic [CODE_W-1:0]                        pt_vref,
  output logic                                     pt_sweep_last,
  output logic                                     pt_last,
  input  logic                                     eye_busy,
  input  logic                                     eye_done,
  output logic                                     eye_closing,

  // trial codes
  output logic                                     trial_valid,
  output logic [RANK_W-1:0]                        trial_rank,
  output field_e                                   trial_field,
  output logic [CODE_W-1:0]                        trial_code,
  output logic                                     trial_vref_valid,
  output logic [CODE_W-1:0]                        trial_vref
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_VREF,
    S_VREF_OP,
    S_VREF_WAIT,
    S_POINT,
    S_POINT_WAIT,
    S_NEXT,
    S_EYE_WAIT,
    S_STOP
  } state_e;

  // how a reference voltage is set at each vref of the sweep
  typedef enum logic [1:0] {
    VREF_NONE,
    VREF_CBT,
    VREF_PHY,
    VREF_MR14
  } vref_kind_e;

  state_e               state_q;
  vref_kind_e           vref_kind_q;
  logic [CODE_W-1:0]    code_q;
  logic [CODE_W-1:0]    vref_q;
  logic [CODE_W-1:0]    code_step;
  logic [CODE_W-1:0]    vref_step;
  logic [CODE_W:0]      code_next;
  logic [CODE_W:0]      vref_next;
  logic                 code_last;
  logic                 vref_last;
  logic [NUM_CH-1:0]    got_q;
  logic                 iss_done_q;
  logic                 timed_out_q;
  logic [GAP_W-1:0]     wait_q;
  logic                 eye_live_q;

  assign code_step = (range.code_step == '0) ? CODE_W'(1) : range.code_step;
  assign vref_step = (range.vref_step == '0) ? CODE_W'(1) : range.vref_step;
  assign code_next = {1'b0, code_q} + {1'b0, code_step};
  assign vref_next = {1'b0, vref_q} + {1'b0, vref_step};
  assign code_last = (code_next > {1'b0, range.code_end});
  assign vref_last = (vref_kind_q == VREF_NONE) || (vref_next > {1'b0, range.vref_end});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q          <= S_IDLE;
      vref_kind_q      <= VREF_NONE;
      code_q           <= '0;
      vref_q           <= '0;
      got_q            <= '0;
      iss_done_q       <= 1'b0;
      timed_out_q      <= 1'b0;
      wait_q           <= '0;
      eye_live_q       <= 1'b0;
      done             <= 1'b0;
      timeout          <= 1'b0;
      eye_start        <= 1'b0;
      eye_abort        <= 1'b0;
      pt_valid         <= 1'b0;
      pt_code          <= '0;
      pt_vref          <= '0;
      pt_sweep_last    <= 1'b0;
      pt_last          <= 1'b0;
      trial_valid      <= 1'b0;
      trial_rank       <= '0;
      trial_field      <= F_NONE;
      trial_code       <= '0;
      trial_vref_valid <= 1'b0;
      trial_vref       <= '0;
    end else begin
      done      <= 1'b0;
      timeout   <= 1'b0;
      eye_start <= 1'b0;
      eye_abort <= 1'b0;
      pt_valid  <= 1'b0;

      // the trial codes stay until the data of a cut-off point has returned
      if (stop && (state_q != S_IDLE) && (state_q != S_STOP)) begin
        eye_abort  <= eye_live_q;
        eye_live_q <= 1'b0;
        state_q    <= S_STOP;
      end else begin
        unique case (state_q)
          S_IDLE: begin
            if (go) begin
              if (!range.vref_en || (vref_field == F_NONE)) begin
                vref_kind_q <= VREF_NONE;
              end else if (vref_field == F_VREF_CA) begin
                vref_kind_q <= VREF_CBT;
              end else if (vref_field == F_RD_VREF) begin
                vref_kind_q <= VREF_PHY;
              end else begin
                vref_kind_q <= VREF_MR14;
              end
              code_q      <= range.code_start;
              vref_q      <= range.vref_start;
              trial_rank  <= rank;
              trial_field <= field;
              trial_code  <= range.code_start;
              state_q     <= S_START;
            end
          end
          // an aborted step may still be closing in the eye finder
          S_START: begin
            if (!eye_busy) begin
              eye_start   <= 1'b1;
              eye_live_q  <= 1'b1;
              trial_valid <= 1'b1;
              state_q     <= (vref_kind_q == VREF_NONE) ? S_POINT : S_VREF;
            end
          end

          // reference voltage of the next code sweep
          S_VREF: begin
            wait_q <= t_vref;
            if (vref_kind_q == VREF_PHY) begin
              trial_vref_valid <= 1'b1;
              trial_vref       <= vref_q;
              state_q          <= S_VREF_WAIT;
            end else begin
              state_q <= S_VREF_OP;
            end
          end
          S_VREF_OP: begin
            if (iss_done) begin
              state_q <= S_VREF_WAIT;
            end
          end
          S_VREF_WAIT: begin
            if (wait_q <= GAP_W'(1)) begin
              state_q <= S_POINT;
            end else begin
              wait_q <= wait_q - 1'b1;
            end
          end

          // one point on every channel
          S_POINT: begin
            got_q       <= '0;
            iss_done_q  <= 1'b0;
            timed_out_q <= 1'b0;
            state_q     <= S_POINT_WAIT;
          end
          S_POINT_WAIT: begin
            got_q <= got_q | ((res_valid | res_timeout) & chs);
            if ((res_timeout & chs) != '0) begin
              timed_out_q <= 1'b1;
            end
            if (iss_done) begin
              iss_done_q <= 1'b1;
            end
            if ((iss_done_q || iss_done) && ((got_q | ((res_valid | res_timeout) & chs)) == chs))
            begin
              state_q <= S_NEXT;
            end
          end
          S_NEXT: begin
            if (timed_out_q) begin
              timeout          <= 1'b1;
              eye_abort        <= 1'b1;
              eye_live_q       <= 1'b0;
              trial_valid      <= 1'b0;
              trial_vref_valid <= 1'b0;
              state_q          <= S_IDLE;
            end else begin
              pt_valid      <= 1'b1;
              pt_code       <= code_q;
              pt_vref       <= vref_q;
              pt_sweep_last <= code_last;
              pt_last       <= code_last && vref_last;
              if (!code_last) begin
                code_q     <= code_next[CODE_W-1:0];
                trial_code <= code_next[CODE_W-1:0];
                state_q    <= S_POINT;
              end else if (!vref_last) begin
                code_q     <= range.code_start;
                trial_code <= range.code_start;
                vref_q     <= vref_next[CODE_W-1:0];
                state_q    <= S_VREF;
              end else begin
                state_q <= S_EYE_WAIT;
              end
            end
          end
          S_STOP: begin
            if (quiet) begin
              trial_valid      <= 1'b0;
              trial_vref_valid <= 1'b0;
              state_q          <= S_IDLE;
            end
          end
          S_EYE_WAIT: begin
            if (eye_done) begin
              eye_live_q       <= 1'b0;
              trial_valid      <= 1'b0;
              trial_vref_valid <= 1'b0;
              done             <= 1'b1;
              state_q          <= S_IDLE;
            end
          end
          default: begin
            state_q <= S_IDLE;
          end
        endcase
      end
    end
  end

  // the operation that sets a reference voltage, or the point itself
  assign iss_go      = (state_q == S_POINT)
                    || ((state_q == S_VREF) && (vref_kind_q != VREF_PHY));
  assign iss_kind    = (state_q == S_POINT) ? OP_POINT
                     : (vref_kind_q == VREF_CBT) ? OP_PRIM : OP_MRW;
  assign iss_ma      = MR_VREF_DQ;
  assign iss_operand = (vref_kind_q == VREF_CBT) ? {1'b0, vref_q[CODE_W-2:0]} : vref_q;
  assign iss_prim    = ((state_q == S_VREF) && (vref_kind_q == VREF_CBT)) ? PRIM_CBT_VREF
                                                                          : PRIM_NONE;

  // the eye finder holds its set-up from start to done
  assign eye_mode        = mode;
  assign eye_field       = field;
  assign eye_vref_field  = (vref_kind_q == VREF_NONE) ? F_NONE : vref_field;
  assign eye_sp          = sp;
  assign eye_rank        = rank;
  assign eye_chs         = chs;
  assign eye_code_step   = code_step;
  assign eye_min_width   = range.min_width;
  assign eye_edge_zeros  = range.edge_zeros;
  assign eye_edge_offset = range.edge_offset;

  assign busy = (state_q != S_IDLE);

  // a stopped step whose results had begun to go out is still writing them
  assign eye_closing = (state_q == S_STOP) && (eye_abort || eye_busy);

endmodule
