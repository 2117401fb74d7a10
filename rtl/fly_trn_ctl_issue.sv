module fly_trn_ctl_issue
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  // window open, a cut that drops what has not been taken, and a withdrawal that also ends
  // what the engines run
  input  logic                              allow,
  input  logic                              flush,
  input  logic                              halt,

  // one operation for the channels in mask
  input  logic                              go,
  input  logic [NUM_CH-1:0]                 mask,
  input  op_e                               kind,
  input  step_e                             step,
  input  logic [SP_W-1:0]                   sp,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]  cs,
  input  logic [MA_W-1:0]                   ma,
  input  logic [NUM_CH-1:0][OP_W-1:0]       operand,
  input  prim_e                             prim,
  output logic                              busy,
  output logic                              taken,
  output logic                              done,
  output logic [NUM_CH-1:0]                 accepted,

  // engines
  output logic [NUM_CH-1:0]                 op_valid,
  output op_e                               op_kind,
  output step_e                             op_step,
  output logic [SP_W-1:0]                   op_sp,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]  op_cs,
  output logic [MA_W-1:0]                   op_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]       op_operand,
  output prim_e                             op_prim,
  output logic                              op_halt,
  input  logic [NUM_CH-1:0]                 op_ready,
  input  logic [NUM_CH-1:0]                 op_done,
  output logic [NUM_CH-1:0]                 engine_idle
);

  localparam int OUT_W = 2;

  logic [NUM_CH-1:0]            pend_q;
  logic [NUM_CH-1:0][OUT_W-1:0] out_q;
  logic [NUM_CH-1:0]            waiting;
  logic                         active_q;
  logic                         taken_q;
  logic [NUM_CH-1:0]            accept;
  logic [NUM_CH-1:0]            pend_next;

  assign op_valid  = pend_q & {NUM_CH{allow}};
  assign accept    = op_valid & op_ready;
  assign pend_next = pend_q & ~accept;

  // an engine may take the next operation while its previous one still runs its gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q     <= '0;
      out_q      <= '0;
      active_q   <= 1'b0;
      taken_q    <= 1'b0;
      done       <= 1'b0;
      op_kind    <= OP_MRW;
      op_step    <= STEP_CBT;
      op_sp      <= '0;
      op_cs      <= '0;
      op_ma      <= '0;
      op_operand <= '0;
      op_prim    <= PRIM_NONE;
    end else begin
      done    <= 1'b0;
      taken_q <= 1'b0;

      for (int c = 0; c < NUM_CH; c++) begin
        out_q[c] <= out_q[c] + OUT_W'(accept[c]) - OUT_W'(op_done[c] && waiting[c]);
      end

      if (flush || halt) begin
        pend_q   <= '0;
        active_q <= 1'b0;
      end else if (go) begin
        pend_q     <= mask;
        active_q   <= 1'b1;
        op_kind    <= kind;
        op_step    <= step;
        op_sp      <= sp;
        op_cs      <= cs;
        op_ma      <= ma;
        op_operand <= operand;
        op_prim    <= prim;
      end else begin
        pend_q <= pend_next;
        if ((pend_q != '0) && (pend_next == '0)) begin
          taken_q <= 1'b1;
        end
        if (active_q && (pend_q == '0) && !(waiting != '0)) begin
          active_q <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign waiting[c] = (out_q[c] != '0);
  end

  assign op_halt     = halt;
  assign busy        = active_q;
  assign accepted    = accept;
  assign taken       = taken_q;
  assign engine_idle = op_ready & ~pend_q & ~waiting;

endmodule
