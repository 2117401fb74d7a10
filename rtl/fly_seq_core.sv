module fly_seq_core
  import fly_pkg::*;
#(
  parameter int TIMEOUT_W = 24
) (
  input logic clk,
  input logic rst_n,

  // dispatch
  input  logic                       disp_valid,
  input  seq_event_e                 disp_kind,
  input  logic       [     SP_W-1:0] disp_target,
  input  logic       [UC_ADDR_W-1:0] disp_entry,
  input  logic       [     SP_W-1:0] active_sp,
  input  logic                       two_ranks,
  output logic                       idle,
  output logic                       halted,
  output logic                       fault_hold,
  output logic       [UC_ADDR_W-1:0] pc,

  // microcode ram
  output logic                 fetch_en,
  output logic [UC_ADDR_W-1:0] fetch_addr,
  input  logic [     UC_W-1:0] fetch_data,

  // command bus
  output logic                  hold_set,
  output logic                  quiesce_start,
  output logic                  release_bus,
  output logic                  cmd_start,
  output phy_cmd_t              cmd_word,
  output logic     [NUM_CH-1:0] cmd_ch,
  output logic                  cmd_swap,
  output logic     [  SP_W-1:0] cmd_swap_sp,
  input  logic                  owns_bus,
  input  logic                  cmd_busy,
  input  logic                  swap_valid,

  // phy handshakes
  output logic                    phy_start,
  output phy_op_e                 phy_op,
  output logic    [     SP_W-1:0] phy_sp,
  output logic                    phy_sp_write,
  output logic    [     SP_W-1:0] phy_sp_value,
  output logic    [TIMEOUT_W-1:0] timeout,
  input  logic                    phy_busy,
  input  logic                    phy_timed_out,
  input  logic                    phy_open,
  input  logic    [          2:0] phy_status,

  // conditions and results
  input  logic                        debt_any,
  input  logic                        self_ref_any,
  input  logic                        derate_any,
  input  logic [NUM_CH-1:0]           mrr_valid,
  input  logic [NUM_CH-1:0][OP_W-1:0] mrr_value,
  output logic [NUM_CH-1:0]           mrr_clear,
  output logic                        dram_reset_n,

  // completion
  output logic ev_fc_done,
  output logic ev_fc_abort,
  output logic ev_fault,
  output logic rsp_valid,
  output logic rsp_abort,
  output logic rsp_fault
);

  localparam int PC_W = UC_ADDR_W + 1;
  localparam int STACK_W = $clog2(SEQ_STACK + 1);
  localparam int STACK_IDX_W = $clog2(SEQ_STACK);
  localparam int WAIT_W = 24;
  localparam int SCRATCH_W = 24;
  localparam int COND_W = 8;

  // instruction fields
  localparam int OPC_LSB = 28;
  localparam int SUB_LSB = 24;
  localparam int CH_LSB = 22;
  localparam int RANK_LSB = 20;
  localparam int SWAP_LSB = 18;
  localparam int BANK_LSB = 15;
  localparam int MA_LSB = 9;
  localparam int POLL_SRC_LSB = 26;
  localparam int POLL_MASK_LSB = 18;
  localparam int POLL_VALUE_LSB = 10;
  localparam int PHY_OP_LSB = 26;
  localparam int PHY_SP_LSB = 24;
  localparam int BR_NEG_BIT = 23;

  // set point select of PHY
  localparam logic [1:0] SEL_TARGET = 2'd0;
  localparam logic [1:0] SEL_ORIGIN = 2'd1;

  typedef enum logic [3:0] {
    S_IDLE,
    S_FETCH,
    S_DECODE,
    S_EXEC,
    S_WAIT,
    S_POLL,
    S_PHY,
    S_CMD,
    S_QUIESCE
  } core_state_e;

  core_state_e                                state_q;
  logic        [     PC_W-1:0]                pc_q;
  logic        [     UC_W-1:0]                ir_q;
  logic                                       halted_q;
  logic                                       fault_hold_q;
  seq_event_e                                 kind_q;
  logic        [     SP_W-1:0]                target_q;
  logic        [     SP_W-1:0]                origin_q;
  logic                                       swap_seen_q;
  logic        [  STACK_W-1:0]                depth_q;
  logic        [SEQ_STACK-1:0][     PC_W-1:0] stack_q;
  logic        [   WAIT_W-1:0]                wait_q;
  logic        [TIMEOUT_W-1:0]                timeout_q;
  logic        [TIMEOUT_W-1:0]                poll_count_q;
  logic        [          1:0][SCRATCH_W-1:0] scratch_q;
  logic                                       poll_match_q;
  logic        [     OP_W-1:0]                poll_src_q;
  logic                                       poll_src_ok_q;
  logic        [   COND_W-1:0]                cond_q;
  logic                                       dram_reset_n_q;
  logic                                       ev_fc_done_q;
  logic                                       ev_fc_abort_q;
  logic                                       ev_fault_q;
  logic                                       rsp_valid_q;
  logic                                       rsp_abort_q;
  logic                                       rsp_fault_q;

  // decode
  uc_op_e                                     opcode;
  logic        [          3:0]                sub;
  logic        [UC_ADDR_W-1:0]                target_addr;
  logic        [     PC_W-1:0]                pc_next;
  logic        [NUM_RANKS-1:0]                rank_mask;
  swap_e                                      swap_mark;
  logic        [          1:0]                phy_sel;
  poll_src_e                                  poll_source;
  logic        [     OP_W-1:0]                poll_mask;
  logic        [     OP_W-1:0]                poll_value;
  logic                                       poll_hit;
  logic                                       br_taken;
  logic                                       scratch_sel;
  logic        [SCRATCH_W-1:0]                scratch_dec;
  logic                                       illegal;
  logic                                       exec;
  logic                                       fetch_past_end;
  logic                                       fault;
  logic                                       keep_bus;
  logic                                       end_script;
  logic                                       end_abort;

  assign opcode      = uc_op_e'(ir_q[OPC_LSB+:4]);
  assign sub         = ir_q[SUB_LSB+:4];
  assign target_addr = ir_q[UC_ADDR_W-1:0];
  assign pc_next     = pc_q + 1'b1;
  assign swap_mark   = swap_e'(ir_q[SWAP_LSB+:2]);
  assign phy_sel     = ir_q[PHY_SP_LSB+:2];
  assign poll_source = poll_src_e'(ir_q[POLL_SRC_LSB+:2]);
  assign poll_mask   = ir_q[POLL_MASK_LSB+:OP_W];
  assign poll_value  = ir_q[POLL_VALUE_LSB+:OP_W];
  assign scratch_sel = (sub == WREG_SCRATCH1);
  assign scratch_dec = scratch_q[scratch_sel] - 1'b1;
  assign exec        = (state_q == S_EXEC);

  // the second rank exists only in two-rank mode
  assign rank_mask   = ir_q[RANK_LSB+:NUM_RANKS] & {two_ranks, 1'b1};

  // illegal words
  always_comb begin
    illegal = 1'b0;
    unique case (opcode)
      OP_END, OP_WAIT, OP_POLL, OP_QUIESCE, OP_RELEASE: illegal = 1'b0;
      OP_CMD: begin
        // a script cas would have no read tag or write entry, and an mrr answers from one rank only
        illegal = !owns_bus || (ir_q[SUB_LSB+:4] == CMD_NOP) ||
                  (ir_q[SUB_LSB+:4] == CMD_RD) || (ir_q[SUB_LSB+:4] == CMD_WR) ||
                  (ir_q[SUB_LSB+:4] == CMD_MWR) ||
                  ((ir_q[SUB_LSB+:4] == CMD_MRR) && (&rank_mask)) ||
                  (ir_q[CH_LSB+:NUM_CH] == '0) || (rank_mask == '0) ||
                  (ir_q[SWAP_LSB+:2] == 2'd3);
      end
      OP_PHY: illegal = (ir_q[PHY_OP_LSB+:2] == 2'd3) || (phy_sel > SEL_ORIGIN);
      OP_WREG: illegal = (sub > WREG_SCRATCH1);
      OP_BR: illegal = (sub > COND_DERATE);
      OP_CALL: illegal = (depth_q == STACK_W'(SEQ_STACK));
      OP_RET: illegal = (depth_q == '0);
      OP_DJNZ: illegal = (sub != WREG_SCRATCH0) && (sub != WREG_SCRATCH1);
      default: illegal = 1'b1;
    endcase
  end

  assign fetch_past_end = (state_q == S_FETCH) && pc_q[UC_ADDR_W];
  assign fault          = fetch_past_end || (exec && illegal);
  assign end_script     = exec && !illegal && (opcode == OP_END);
  assign end_abort      = ir_q[0];

  // the bus stays taken after a fault when the bank, dram and phy may disagree
  assign keep_bus       = swap_seen_q || phy_open;

  // conditions, sampled a cycle ahead of use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cond_q <= '0;
    end else begin
      cond_q[int'(COND_ALWAYS)]     <= 1'b1;
      cond_q[int'(COND_DEBT)]       <= debt_any;
      cond_q[int'(COND_SELF_REF)]   <= self_ref_any;
      cond_q[int'(COND_POLL_MATCH)] <= poll_match_q;
      cond_q[int'(COND_TARGET_SP0)] <= (target_q == 2'd0);
      cond_q[int'(COND_TARGET_SP1)] <= (target_q == 2'd1);
      cond_q[int'(COND_TARGET_SP2)] <= (target_q == 2'd2);
      cond_q[int'(COND_DERATE)]     <= derate_any;
    end
  end

  assign br_taken = cond_q[sub[2:0]] ^ ir_q[BR_NEG_BIT];

  // poll source, sampled a cycle ahead of the compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_src_q    <= '0;
      poll_src_ok_q <= 1'b0;
    end else begin
      unique case (poll_source)
        POLL_MRR0: begin
          poll_src_q    <= mrr_value[0];
          poll_src_ok_q <= mrr_valid[0];
        end
        POLL_MRR1: begin
          poll_src_q    <= mrr_value[1];
          poll_src_ok_q <= mrr_valid[1];
        end
        POLL_PHY: begin
          poll_src_q    <= {5'd0, phy_status};
          poll_src_ok_q <= 1'b1;
        end
        default: begin
          poll_src_q    <= cond_q;
          poll_src_ok_q <= 1'b1;
        end
      endcase
    end
  end

  assign poll_hit = poll_src_ok_q && ((poll_src_q & poll_mask) == poll_value);

  // sequencer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= S_IDLE;
      pc_q         <= '0;
      ir_q         <= '0;
      halted_q     <= 1'b0;
      fault_hold_q <= 1'b0;
      kind_q       <= EV_NONE;
      target_q     <= '0;
      origin_q     <= '0;
      depth_q      <= '0;
      wait_q       <= '0;
      poll_count_q <= '0;
      poll_match_q <= 1'b0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (disp_valid) begin
            state_q  <= S_FETCH;
            pc_q     <= {1'b0, disp_entry};
            halted_q <= 1'b0;
            kind_q   <= disp_kind;
            depth_q  <= '0;
            // a software start keeps the set points of the previous event
            if (disp_kind == EV_FC) begin
              target_q <= disp_target;
              origin_q <= active_sp;
            end else if (disp_kind == EV_PHYUPD) begin
              target_q <= active_sp;
              origin_q <= active_sp;
            end
          end
        end

        S_FETCH: begin
          state_q <= S_DECODE;
        end

        S_DECODE: begin
          ir_q    <= fetch_data;
          state_q <= S_EXEC;
        end

        S_EXEC: begin
          if (!illegal) begin
            state_q <= S_FETCH;
            pc_q    <= pc_next;
            unique case (opcode)
              OP_END: begin
                state_q <= S_IDLE;
              end
              OP_CMD: begin
                state_q <= S_CMD;
              end
              OP_WAIT: begin
                wait_q  <= ir_q[WAIT_W-1:0];
                state_q <= S_WAIT;
              end
              OP_POLL: begin
                poll_count_q <= timeout_q;
                state_q      <= S_POLL;
              end
              OP_PHY: begin
                state_q <= S_PHY;
              end
              OP_BR: begin
                if (br_taken) begin
                  pc_q <= {1'b0, target_addr};
                end
              end
              OP_CALL: begin
                pc_q    <= {1'b0, target_addr};
                depth_q <= depth_q + 1'b1;
              end
              OP_RET: begin
                pc_q    <= stack_q[STACK_IDX_W'(depth_q-1'b1)];
                depth_q <= depth_q - 1'b1;
              end
              OP_QUIESCE: begin
                if (!owns_bus) begin
                  state_q <= S_QUIESCE;
                end
              end
              OP_DJNZ: begin
                if (scratch_dec != '0) begin
                  pc_q <= {1'b0, target_addr};
                end
              end
              default: begin
              end
            endcase
          end
        end

        S_WAIT: begin
          if (wait_q == '0) begin
            state_q <= S_FETCH;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end

        S_POLL: begin
          if (poll_hit) begin
            poll_match_q <= 1'b1;
            state_q      <= S_FETCH;
          end else if (poll_count_q == '0) begin
            poll_match_q <= 1'b0;
            pc_q         <= {1'b0, target_addr};
            state_q      <= S_FETCH;
          end else begin
            poll_count_q <= poll_count_q - 1'b1;
          end
        end

        S_PHY: begin
          if (!phy_busy) begin
            state_q <= S_FETCH;
            if (phy_timed_out) begin
              pc_q <= {1'b0, target_addr};
            end
          end
        end

        S_CMD: begin
          if (!cmd_busy) begin
            state_q <= S_FETCH;
          end
        end

        S_QUIESCE: begin
          if (owns_bus) begin
            state_q <= S_FETCH;
          end
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase

      // faults end the script
      if (fault) begin
        state_q      <= S_IDLE;
        halted_q     <= 1'b1;
        fault_hold_q <= keep_bus;
      end else if (end_script) begin
        fault_hold_q <= 1'b0;
      end
    end
  end

  // return stack
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stack_q <= '0;
    end else if (exec && !illegal && (opcode == OP_CALL)) begin
      stack_q[depth_q[STACK_IDX_W-1:0]] <= pc_next;
    end
  end

  // swap marks seen since the last clean end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_seen_q <= 1'b0;
    end else if (swap_valid) begin
      swap_seen_q <= 1'b1;
    end else if (end_script) begin
      swap_seen_q <= 1'b0;
    end
  end

  // script registers
  // scratch registers keep their value across scripts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_q      <= '1;
      scratch_q      <= '0;
      dram_reset_n_q <= 1'b0;
    end else if (exec && !illegal) begin
      if (opcode == OP_WREG) begin
        unique case (sub)
          WREG_DRAM_RESET: dram_reset_n_q <= ir_q[0];
          WREG_TIMEOUT:    timeout_q <= ir_q[TIMEOUT_W-1:0];
          WREG_SCRATCH0:   scratch_q[0] <= ir_q[SCRATCH_W-1:0];
          WREG_SCRATCH1:   scratch_q[1] <= ir_q[SCRATCH_W-1:0];
          default: begin
          end
        endcase
      end else if (opcode == OP_DJNZ) begin
        scratch_q[scratch_sel] <= scratch_dec;
      end
    end
  end

  // completion events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_fc_done_q  <= 1'b0;
      ev_fc_abort_q <= 1'b0;
      ev_fault_q    <= 1'b0;
      rsp_valid_q   <= 1'b0;
      rsp_abort_q   <= 1'b0;
      rsp_fault_q   <= 1'b0;
    end else begin
      ev_fc_done_q  <= end_script && !end_abort && (kind_q == EV_FC);
      ev_fc_abort_q <= (end_script && end_abort) || (fault && (kind_q == EV_FC));
      ev_fault_q    <= fault;
      rsp_valid_q   <= (kind_q == EV_FC) && (end_script || fault);
      rsp_abort_q   <= end_abort || fault;
      rsp_fault_q   <= fault;
    end
  end

  // fetch
  assign fetch_en = (state_q == S_FETCH) && !pc_q[UC_ADDR_W];
  assign fetch_addr = pc_q[UC_ADDR_W-1:0];

  // bus requests
  assign hold_set = (state_q == S_IDLE) && disp_valid && (disp_kind != EV_START);
  assign quiesce_start = exec && !illegal && (opcode == OP_QUIESCE) && !owns_bus;
  assign release_bus   = (exec && !illegal && ((opcode == OP_RELEASE) || (opcode == OP_END))) ||
                         (fault && !keep_bus);
  assign cmd_start = exec && !illegal && (opcode == OP_CMD);
  assign cmd_ch = ir_q[CH_LSB+:NUM_CH];
  assign cmd_swap = (swap_mark != SWAP_NONE);
  assign cmd_swap_sp = (swap_mark == SWAP_ORIGIN) ? origin_q : target_q;

  always_comb begin
    cmd_word      = '0;
    cmd_word.cmd  = cmd_e'(sub);
    cmd_word.cs   = rank_mask;
    cmd_word.bank = ir_q[BANK_LSB+:BANK_W];
    cmd_word.ma   = ir_q[MA_LSB+:MA_W];
    cmd_word.op   = ir_q[OP_W-1:0];
  end

  // an mrr result counts for POLL only after the script's own mrr
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mrr_clear
    assign mrr_clear[c] = cmd_start && cmd_ch[c] && (cmd_e'(sub) == CMD_MRR);
  end

  // phy handshakes
  assign phy_start    = exec && !illegal && (opcode == OP_PHY);
  assign phy_op       = phy_op_e'(ir_q[PHY_OP_LSB+:2]);
  assign phy_sp       = (phy_sel == SEL_TARGET) ? target_q : origin_q;
  assign phy_sp_write = exec && !illegal && (opcode == OP_WREG) && (sub == WREG_PHY_SP);
  assign phy_sp_value = ir_q[SP_W-1:0];
  assign timeout      = timeout_q;

  // status
  assign idle         = (state_q == S_IDLE);
  assign halted       = halted_q;
  assign fault_hold   = fault_hold_q;
  assign pc           = pc_q[UC_ADDR_W-1:0];
  assign dram_reset_n = dram_reset_n_q;
  assign ev_fc_done   = ev_fc_done_q;
  assign ev_fc_abort  = ev_fc_abort_q;
  assign ev_fault     = ev_fault_q;
  assign rsp_valid    = rsp_valid_q;
  assign rsp_abort    = rsp_valid_q && rsp_abort_q;
  assign rsp_fault    = rsp_valid_q && rsp_fault_q;

endmodule
