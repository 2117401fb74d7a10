module fly_trn_cmd
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic clk,
  input logic rst_n,

  fly_trn_cfg_if.sink   cfg,
  fly_trn_op_if.engine  op,
  fly_trn_bus_if.engine bus,
  fly_trn_exp_if.engine exp
);

  localparam int WORD_W = $bits(LFSR_TAPS);
  localparam int DATA_WORDS = AXI_DATA_W / WORD_W;
  localparam int LFSR_WORDS = DATA_WORDS + 1;
  localparam logic [GAP_W-1:0] DATA_GAP_MIN = GAP_W'(2);

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_ISSUE = 2'd1,
    ST_DRAIN = 2'd2
  } state_e;

  // the op and its set point's timing, taken at acceptance
  typedef struct packed {
    op_e                  kind;
    step_e                step;
    logic [NUM_RANKS-1:0] cs;
    logic [MA_W-1:0]      ma;
    logic [OP_W-1:0]      operand;
    prim_e                prim;
    logic [LAT_W-1:0]     wrlat;
    logic [LAT_W-1:0]     rden;
    logic [GAP_W-1:0]     t_mrw;
    logic [GAP_W-1:0]     t_mrr;
    logic [GAP_W-1:0]     t_cmd;
    logic [GAP_W-1:0]     t_wr_rd;
    logic [GAP_W-1:0]     t_cbt;
    logic [GAP_W-1:0]     t_wl;
  } context_t;

  state_e                                state_q;
  context_t                              context_q;
  context_t                              port_context;
  context_t                              current;
  logic     [  REPEAT_W-1:0]             left_q;
  logic                                  first_q;
  logic                                  pat_odd_q;
  logic                                  rd_phase_q;
  logic     [  REPEAT_W-1:0]             current_left;
  logic                                  current_first;
  logic                                  current_pat_odd;
  logic                                  current_rd_phase;
  logic     [     GAP_W-1:0]             gap_q;
  logic                                  done_q;

  logic     [      SP_W-1:0]             op_sp;
  logic     [  REPEAT_W-1:0]             op_repeats;
  logic                                  accept;
  logic                                  halt;
  logic                                  running;
  logic                                  wr_pending;

  // next command
  logic                                  nxt_none;
  cmd_e                                  nxt_cmd;
  prim_e                                 nxt_prim;
  logic     [      MA_W-1:0]             nxt_ma;
  logic     [      OP_W-1:0]             nxt_op;
  logic     [     GAP_W-1:0]             nxt_gap_raw;
  logic     [     GAP_W-1:0]             nxt_gap;
  logic                                  nxt_rd;
  logic                                  nxt_wr;
  logic                                  nxt_exp;
  exp_e                                  nxt_kind;
  logic     [      CA_W-1:0]             nxt_pattern;
  logic                                  nxt_xfer_end;
  logic                                  nxt_op_end;
  logic                                  gap_ok;
  logic                                  issue;
  logic                                  cmd_valid_q;
  cmd_e                                  cmd_q;
  prim_e                                 prim_q;
  logic                                  exp_valid_q;
  logic     [    RANK_W-1:0]             cs_rank;
  logic     [      CA_W-1:0]             point_pattern;

  // data enables
  logic                                  wr_fire_next;
  logic                                  wr_en;
  logic                                  rd_en;
  logic                                  rd_clash;
  logic     [LFSR_WORDS-1:0][WORD_W-1:0] words;

  // acceptance
  assign op.ready = (state_q == ST_IDLE) && !wr_pending;
  assign accept   = op.valid && op.ready;
  // sp 3 is no set point and takes the timing of sp 0
  assign op_sp    = (op.sp < SP_W'(NUM_SP)) ? op.sp : '0;
  assign op.done  = done_q;
  assign halt     = op.halt;

  // a point of zero repeats runs one transfer
  always_comb begin
    op_repeats = '0;
    for (int s = 0; s < SWEEP_STEPS; s++) begin
      if (op.op == OP_POINT && op.step == step_e'(s)) begin
        op_repeats = cfg.cfg.sweep[s].repeats;
      end
    end
    if (op_repeats != '0) begin
      op_repeats = op_repeats - 1'b1;
    end
  end

  // an op decodes from the port in the cycle it is accepted, so its first command issues at once
  always_comb begin
    port_context         = '0;
    port_context.kind    = op.op;
    port_context.step    = op.step;
    port_context.cs      = op.cs;
    port_context.ma      = op.ma;
    port_context.operand = op.operand;
    port_context.prim    = op.prim;
    for (int p = 0; p < NUM_SP; p++) begin
      if (op_sp == SP_W'(p)) begin
        port_context.wrlat   = cfg.cfg.sp[p].wrlat;
        port_context.rden    = cfg.cfg.sp[p].rddata_en;
        port_context.t_mrw   = cfg.cfg.sp[p].t_mrw;
        port_context.t_mrr   = cfg.cfg.sp[p].t_mrr;
        port_context.t_cmd   = cfg.cfg.sp[p].t_cmd;
        port_context.t_wr_rd = cfg.cfg.sp[p].t_wr_rd;
        port_context.t_cbt   = cfg.cfg.sp[p].t_cbt;
        port_context.t_wl    = cfg.cfg.sp[p].t_wl;
      end
    end
  end

  assign running          = accept || state_q == ST_ISSUE;
  assign current          = accept ? port_context : context_q;
  assign current_left     = accept ? op_repeats : left_q;
  assign current_first    = accept || first_q;
  assign current_pat_odd  = !accept && pat_odd_q;
  assign current_rd_phase = !accept && rd_phase_q;

  always_comb begin
    cs_rank = '0;
    for (int r = NUM_RANKS - 1; r >= 0; r--) begin
      if (current.cs[r]) begin
        cs_rank = RANK_W'(r);
      end
    end
  end

  assign point_pattern = current_pat_odd ? cfg.cfg.cbt_pat1 : cfg.cfg.cbt_pat0;

  // command decode
  always_comb begin
    nxt_none     = 1'b0;
    nxt_cmd      = CMD_NOP;
    nxt_prim     = PRIM_NONE;
    nxt_ma       = '0;
    nxt_op       = '0;
    nxt_gap_raw  = current.t_cmd;
    nxt_rd       = 1'b0;
    nxt_wr       = 1'b0;
    nxt_exp      = 1'b0;
    nxt_kind     = EXP_ECHO;
    nxt_pattern  = '0;
    nxt_xfer_end = 1'b1;
    unique case (current.kind)
      OP_MRW: begin
        nxt_cmd     = CMD_MRW;
        nxt_ma      = current.ma;
        nxt_op      = current.operand;
        nxt_gap_raw = current.t_mrw;
      end
      OP_MRR: begin
        nxt_cmd     = CMD_MRR;
        nxt_ma      = current.ma;
        nxt_gap_raw = current.t_mrr;
        nxt_rd      = 1'b1;
        nxt_exp     = 1'b1;
        nxt_kind    = EXP_MRR;
      end
      OP_MPC: begin
        nxt_cmd = CMD_MPC;
        nxt_op  = current.operand;
        unique case (current.operand)
          MPC_RD_DQCAL: begin
            nxt_rd   = 1'b1;
            nxt_exp  = 1'b1;
            nxt_kind = EXP_DQCAL;
          end
          MPC_RD_FIFO: begin
            nxt_rd   = 1'b1;
            nxt_exp  = 1'b1;
            nxt_kind = EXP_FIFO;
          end
          MPC_WR_FIFO: begin
            nxt_wr      = 1'b1;
            nxt_gap_raw = current.t_wr_rd;
          end
          default: ;
        endcase
      end
      OP_PRIM: begin
        nxt_prim = current.prim;
        nxt_op   = current.operand;
        unique case (current.prim)
          PRIM_CBT_ENTER, PRIM_CBT_VREF, PRIM_CBT_EXIT: begin
            nxt_gap_raw = current.t_cbt;
          end
          PRIM_CBT_PAT: begin
            nxt_gap_raw = current.t_cbt;
            nxt_exp     = 1'b1;
            nxt_kind    = EXP_ECHO;
            nxt_pattern = current.operand[CA_W-1:0];
          end
          PRIM_WL_PULSE: begin
            nxt_gap_raw = current.t_wl;
            nxt_exp     = 1'b1;
            nxt_kind    = EXP_SAMPLE;
          end
          PRIM_GATE: begin
            nxt_exp  = 1'b1;
            nxt_kind = EXP_SAMPLE;
          end
          default: ;
        endcase
      end
      OP_POINT: begin
        unique case (current.step)
          STEP_CBT: begin
            nxt_prim    = PRIM_CBT_PAT;
            nxt_op      = OP_W'(point_pattern);
            nxt_gap_raw = current.t_cbt;
            nxt_exp     = 1'b1;
            nxt_kind    = EXP_ECHO;
            nxt_pattern = point_pattern;
          end
          STEP_WL: begin
            nxt_prim    = PRIM_WL_PULSE;
            nxt_gap_raw = current.t_wl;
            nxt_exp     = 1'b1;
            nxt_kind    = EXP_SAMPLE;
          end
          STEP_GATE: begin
            nxt_prim = PRIM_GATE;
            nxt_exp  = 1'b1;
            nxt_kind = EXP_SAMPLE;
          end
          STEP_RDEYE: begin
            nxt_cmd  = CMD_MPC;
            nxt_op   = MPC_RD_DQCAL;
            nxt_rd   = 1'b1;
            nxt_exp  = 1'b1;
            nxt_kind = EXP_DQCAL;
          end
          STEP_WREYE: begin
            nxt_cmd = CMD_MPC;
            if (current_rd_phase) begin
              nxt_op   = MPC_RD_FIFO;
              nxt_rd   = 1'b1;
              nxt_exp  = 1'b1;
              nxt_kind = EXP_FIFO;
            end else begin
              nxt_op       = MPC_WR_FIFO;
              nxt_wr       = 1'b1;
              nxt_gap_raw  = current.t_wr_rd;
              nxt_xfer_end = 1'b0;
            end
          end
          default: nxt_none = 1'b1;
        endcase
      end
      default: nxt_none = 1'b1;
    endcase
  end

  // two cycles at least after a command with data, so that enable pairs never merge
  assign nxt_gap = ((nxt_rd || nxt_wr) && nxt_gap_raw < DATA_GAP_MIN) ? DATA_GAP_MIN : nxt_gap_raw;
  assign nxt_op_end = nxt_xfer_end && current_left == '0;
  assign gap_ok = gap_q <= GAP_W'(1);
  // a pair of enables at another set point's latency can still be due, so a transfer waits
  // rather than share an enable cycle with it
  assign issue = running && gap_ok && !nxt_none && !(nxt_exp && exp.full) && !(nxt_rd && rd_clash)
      && !halt;

  // A halt comes in the cycle after the withdrawal, when the owner has already returned, so the command
  // and expectation of the cycle before never reached the phy and are taken back.
  assign bus.cmd_valid = cmd_valid_q && !halt;
  assign bus.cmd       = halt ? CMD_NOP : cmd_q;
  assign bus.prim      = halt ? PRIM_NONE : prim_q;
  assign exp.valid     = exp_valid_q && !halt;

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      context_q  <= '0;
      left_q     <= '0;
      first_q    <= 1'b0;
      pat_odd_q  <= 1'b0;
      rd_phase_q <= 1'b0;
      gap_q      <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      if (accept) begin
        context_q <= port_context;
      end

      // a withdrawal ends the op at once, and the drain keeps the gap of its last command
      if (running && halt) begin
        state_q <= ST_DRAIN;
      end else if (running) begin
        state_q    <= ST_ISSUE;
        left_q     <= current_left;
        first_q    <= current_first;
        pat_odd_q  <= current_pat_odd;
        rd_phase_q <= current_rd_phase;
        // an op that has nothing to issue ends at once
        if (nxt_none) begin
          state_q <= ST_DRAIN;
        end else if (issue) begin
          gap_q <= nxt_gap;
          if (nxt_op_end) begin
            state_q <= ST_DRAIN;
          end else if (nxt_xfer_end) begin
            left_q     <= current_left - 1'b1;
            first_q    <= 1'b0;
            pat_odd_q  <= !current_pat_odd;
            rd_phase_q <= 1'b0;
          end else begin
            rd_phase_q <= 1'b1;
          end
        end
      end else if (state_q == ST_DRAIN && gap_ok) begin
        state_q <= ST_IDLE;
        done_q  <= 1'b1;
      end
    end
  end

  // command and expectation outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q   <= 1'b0;
      cmd_q         <= CMD_NOP;
      prim_q        <= PRIM_NONE;
      bus.cs        <= '0;
      bus.ma        <= '0;
      bus.op        <= '0;
      exp_valid_q   <= 1'b0;
      exp.kind      <= EXP_ECHO;
      exp.pattern   <= '0;
      exp.rank      <= '0;
      exp.ma        <= '0;
      exp.first     <= 1'b0;
      exp.last      <= 1'b0;
    end else begin
      cmd_valid_q   <= issue;
      cmd_q         <= issue ? nxt_cmd : CMD_NOP;
      prim_q        <= issue ? nxt_prim : PRIM_NONE;
      bus.cs        <= issue ? current.cs : '0;
      bus.ma        <= issue ? nxt_ma : '0;
      bus.op        <= issue ? nxt_op : '0;
      exp_valid_q   <= issue && nxt_exp;
      exp.kind      <= nxt_kind;
      exp.pattern   <= nxt_pattern;
      exp.rank      <= cs_rank;
      exp.ma        <= nxt_ma;
      exp.first     <= current_first;
      exp.last      <= nxt_op_end;
    end
  end

  assign bus.bank = '0;
  assign bus.row  = '0;
  assign bus.col  = '0;

  // read enables
  /* verilator lint_off PINCONNECTEMPTY */
  fly_trn_cmd_line u_rd_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .insert   (issue && nxt_rd),
      .cancel   (halt),
      .delay    (current.rden),
      .fire_next(),
      .en       (rd_en),
      .pending  (),
      .clash    (rd_clash)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bus.rddata_en = rd_en;

  // write enables and lfsr data
  // write data is never pending when an op is taken, and one op keeps one latency, so write
  // pairs cannot clash
  /* verilator lint_off PINCONNECTEMPTY */
  fly_trn_cmd_line u_wr_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .insert   (issue && nxt_wr),
      .cancel   (halt),
      .delay    (current.wrlat),
      .fire_next(wr_fire_next),
      .en       (wr_en),
      .pending  (wr_pending),
      .clash    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fly_trn_lfsr #(
      .WORDS(LFSR_WORDS)
  ) u_lfsr (
      .clk    (clk),
      .rst_n  (rst_n),
      .restart(accept),
      .seed   (cfg.cfg.lfsr_seed),
      .advance(wr_fire_next),
      .words  (words)
  );

  assign bus.wrdata_en = wr_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus.wrdata      <= '0;
      bus.wrdata_mask <= '0;
    end else if (wr_fire_next) begin
      bus.wrdata      <= words[DATA_WORDS-1:0];
      bus.wrdata_mask <= words[DATA_WORDS][AXI_STRB_W-1:0];
    end else begin
      bus.wrdata      <= '0;
      bus.wrdata_mask <= '0;
    end
  end

endmodule
