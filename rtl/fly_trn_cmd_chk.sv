module fly_trn_cmd_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  // the checker reads the gaps and latencies only
  /* verilator lint_off UNUSEDSIGNAL */
  input sp_cfg_t [   NUM_SP-1:0] sp_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                    op_valid,
  input logic                    op_ready,
  input op_e                     op_op,
  input logic    [     SP_W-1:0] op_sp,
  input logic    [NUM_RANKS-1:0] op_cs,
  input logic                    op_done,
  input logic                    op_halt,
  input logic                    cmd_valid,
  input cmd_e                    cmd,
  input prim_e                   prim,
  input logic    [NUM_RANKS-1:0] cs,
  input logic    [     OP_W-1:0] operand,
  input logic                    rddata_en,
  input logic                    wrdata_en,
  input logic                    exp_valid,
  input exp_e                    exp_kind,
  input logic                    exp_first,
  input logic                    exp_last,
  input logic                    exp_full
);

  localparam int TIME_W = LAT_W + 1;
  localparam int DUE_SLOTS = 1 << TIME_W;
  localparam int SINCE_W = GAP_W + 1;

  logic                    busy_q;
  op_e                     op_kind_q;
  logic    [     SP_W-1:0] sp_q;
  logic    [NUM_RANKS-1:0] cs_q;
  logic                    pushed_q;
  logic                    closed_q;
  logic                    halted_q;
  logic                    full_q;
  logic    [  SINCE_W-1:0] since_q;
  logic    [    GAP_W-1:0] gap_q;
  logic    [    GAP_W-1:0] gap;
  /* verilator lint_off UNUSEDSIGNAL */
  sp_cfg_t                 sp_timing;
  /* verilator lint_on UNUSEDSIGNAL */

  // expected enables, indexed by cycle
  logic    [   TIME_W-1:0] now_q;
  logic                    rd_due_q   [DUE_SLOTS];
  logic                    wr_due_q   [DUE_SLOTS];
  logic    [     TIME_W:0] wr_left_q;
  logic    [         31:0] cycle_q;
  logic    [         31:0] rd_last_q;
  logic    [         31:0] wr_last_q;
  logic                    rd_cmd;
  logic                    wr_cmd;
  logic                    sample_cmd;
  logic                    rd_expect;
  logic                    wr_expect;
  logic    [    LAT_W-1:0] rd_lat;
  logic    [    LAT_W-1:0] wr_lat;

  assign sp_timing = sp_cfg[sp_q];
  assign rd_lat = sp_timing.rddata_en;
  assign wr_lat = sp_timing.wrlat;

  // what the command on the bus asks for
  assign rd_cmd = cmd_valid && prim == PRIM_NONE
      && (cmd == CMD_MRR || (cmd == CMD_MPC && (operand == MPC_RD_DQCAL || operand == MPC_RD_FIFO)));
  assign wr_cmd = cmd_valid && prim == PRIM_NONE && cmd == CMD_MPC && operand == MPC_WR_FIFO;
  assign sample_cmd = cmd_valid && (prim == PRIM_CBT_PAT || prim == PRIM_WL_PULSE || prim == PRIM_GATE);

  always_comb begin
    gap = sp_timing.t_cmd;
    if (prim != PRIM_NONE) begin
      unique case (prim)
        PRIM_CBT_ENTER, PRIM_CBT_PAT, PRIM_CBT_VREF, PRIM_CBT_EXIT: gap = sp_timing.t_cbt;
        PRIM_WL_PULSE: gap = sp_timing.t_wl;
        default: gap = sp_timing.t_cmd;
      endcase
    end else begin
      unique case (cmd)
        CMD_MRW: gap = sp_timing.t_mrw;
        CMD_MRR: gap = sp_timing.t_mrr;
        CMD_MPC: gap = (operand == MPC_WR_FIFO) ? sp_timing.t_wr_rd : sp_timing.t_cmd;
        default: gap = sp_timing.t_cmd;
      endcase
    end
  end

  assign rd_expect = rd_due_q[now_q] || (rd_cmd && rd_lat == '0);
  assign wr_expect = wr_due_q[now_q] || (wr_cmd && wr_lat == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      op_kind_q <= OP_MRW;
      sp_q      <= '0;
      cs_q      <= '0;
      pushed_q  <= 1'b0;
      closed_q  <= 1'b0;
      halted_q  <= 1'b0;
      full_q    <= 1'b0;
      since_q   <= '1;
      gap_q     <= '0;
      now_q     <= '0;
      wr_left_q <= '0;
      cycle_q   <= '0;
      rd_last_q <= '0;
      wr_last_q <= '0;
      for (int i = 0; i < DUE_SLOTS; i++) begin
        rd_due_q[i] <= 1'b0;
        wr_due_q[i] <= 1'b0;
      end
    end else begin
      full_q  <= exp_full;
      now_q   <= now_q + 1'b1;
      cycle_q <= cycle_q + 1'b1;
      if (rd_cmd) begin
        rd_last_q <= cycle_q + 32'(rd_lat) + 1'b1;
      end
      if (wr_cmd) begin
        wr_last_q <= cycle_q + 32'(wr_lat) + 1'b1;
      end

      if (op_valid && op_ready) begin
        busy_q    <= 1'b1;
        op_kind_q <= op_op;
        sp_q      <= (op_sp < SP_W'(NUM_SP)) ? op_sp : '0;
        cs_q      <= op_cs;
        pushed_q  <= 1'b0;
        closed_q  <= 1'b0;
        halted_q  <= 1'b0;
      end else if (op_done) begin
        busy_q <= 1'b0;
      end
      if (op_halt) begin
        halted_q <= 1'b1;
      end
      if (exp_valid) begin
        pushed_q <= 1'b1;
        closed_q <= exp_last;
      end

      if (cmd_valid) begin
        since_q <= SINCE_W'(1);
        gap_q   <= gap;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end

      rd_due_q[now_q] <= 1'b0;
      wr_due_q[now_q] <= 1'b0;
      if (rd_cmd) begin
        if (rd_lat != '0) begin
          rd_due_q[now_q+TIME_W'(rd_lat)] <= 1'b1;
        end
        rd_due_q[now_q+TIME_W'(rd_lat)+1'b1] <= 1'b1;
      end
      if (wr_cmd) begin
        if (wr_lat != '0) begin
          wr_due_q[now_q+TIME_W'(wr_lat)] <= 1'b1;
        end
        wr_due_q[now_q+TIME_W'(wr_lat)+1'b1] <= 1'b1;
      end
      wr_left_q <= wr_left_q + (wr_cmd ? (TIME_W + 1)'(2) : '0) - (TIME_W + 1)'(wrdata_en);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // op handshake
  a_accept_idle :
  assert property (op_valid && op_ready |-> !busy_q || op_done);
  a_done_busy :
  assert property (op_done |-> busy_q);
  a_ready_free :
  assert property (op_ready |-> !busy_q || op_done);
  a_cmd_busy :
  assert property (cmd_valid |-> busy_q && cs == cs_q);

  // one command per cycle, a dram command or a primitive
  a_one_cmd :
  assert property (cmd_valid |-> (prim == PRIM_NONE) != (cmd == CMD_NOP));
  a_idle_bus :
  assert property (!cmd_valid |-> prim == PRIM_NONE && cmd == CMD_NOP);

  // gaps
  a_gap :
  assert property (cmd_valid |-> since_q >= SINCE_W'(gap_q));
  a_done_gap :
  assert property (op_done |-> since_q >= SINCE_W'(gap_q) && !cmd_valid);

  // read and write enables in pairs at the set point's latency
  a_rd_pair :
  assert property (rddata_en == rd_expect);
  a_wr_pair :
  assert property (wrdata_en == wr_expect);
  a_rd_no_merge :
  assert property (rd_cmd |-> !rd_due_q[now_q+TIME_W'(rd_lat)] && !rd_due_q[now_q+TIME_W'(rd_lat)+1'b1]);
  a_wr_no_merge :
  assert property (wr_cmd |-> !wr_due_q[now_q+TIME_W'(wr_lat)] && !wr_due_q[now_q+TIME_W'(wr_lat)+1'b1]);
  a_rd_order :
  assert property (rd_cmd |-> cycle_q + 32'(rd_lat) > rd_last_q || rd_last_q == '0);
  a_wr_order :
  assert property (wr_cmd |-> cycle_q + 32'(wr_lat) > wr_last_q || wr_last_q == '0);
  a_ready_wr_done :
  assert property (op_ready |-> wr_left_q <= (TIME_W + 1)'(wrdata_en));

  // one expectation for each transfer that returns data or a sample
  a_exp_cmd :
  assert property (cmd_valid |-> exp_valid == (rd_cmd || sample_cmd));
  a_exp_only_cmd :
  assert property (exp_valid |-> cmd_valid);
  a_exp_kind :
  assert property (exp_valid |-> (cmd == CMD_MRR) == (exp_kind == EXP_MRR)
      && (prim == PRIM_CBT_PAT) == (exp_kind == EXP_ECHO)
      && (prim == PRIM_WL_PULSE || prim == PRIM_GATE) == (exp_kind == EXP_SAMPLE)
      && (cmd == CMD_MPC && operand == MPC_RD_DQCAL) == (exp_kind == EXP_DQCAL)
      && (cmd == CMD_MPC && operand == MPC_RD_FIFO) == (exp_kind == EXP_FIFO));
  a_exp_first :
  assert property (exp_valid |-> exp_first == !pushed_q);
  a_exp_closed :
  assert property (exp_valid |-> !closed_q);
  a_done_last :
  assert property (op_done |-> closed_q || !pushed_q || halted_q);
  a_exp_room :
  assert property (exp_valid |-> !full_q);

  // no command or expectation from a halt until the next op
  a_halt_quiet :
  assert property (op_halt || halted_q |-> !cmd_valid && !exp_valid);

  // simple ops push at most one expectation
  a_single :
  assert property (exp_valid && op_kind_q != OP_POINT |-> exp_first && exp_last);

endmodule

bind fly_trn_cmd fly_trn_cmd_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .sp_cfg   (cfg.cfg.sp),
    .op_valid (op.valid),
    .op_ready (op.ready),
    .op_op    (op.op),
    .op_sp    (op.sp),
    .op_cs    (op.cs),
    .op_done  (op.done),
    .op_halt  (op.halt),
    .cmd_valid(bus.cmd_valid),
    .cmd      (bus.cmd),
    .prim     (bus.prim),
    .cs       (bus.cs),
    .operand  (bus.op),
    .rddata_en(bus.rddata_en),
    .wrdata_en(bus.wrdata_en),
    .exp_valid(exp.valid),
    .exp_kind (exp.kind),
    .exp_first(exp.first),
    .exp_last (exp.last),
    .exp_full (exp.full)
);
