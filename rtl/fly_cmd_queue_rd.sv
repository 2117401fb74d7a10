module fly_cmd_queue_rd
  import fly_pkg::*;
#(
  parameter int AGE_W = 10
) (
  input logic             clk,
  input logic             rst_n,
  input logic [AGE_W-1:0] now,
  input logic [AGE_W-1:0] age_cap,

  // insert
  input logic                       ins_valid,
  input logic       [RDQ_IDX_W-1:0] ins_idx,
  input dram_addr_t                 ins_addr,
  input logic       [   PORT_W-1:0] ins_port,
  input logic       [   SLOT_W-1:0] ins_slot,
  input logic                       ins_hp,
  input logic       [WRQ_DEPTH-1:0] ins_dep,
  input logic       [WRQ_DEPTH-1:0] ins_fwd,

  // issue events of this cycle
  input logic                 rd_issue,
  input logic [RDQ_IDX_W-1:0] rd_issue_idx,
  input logic [RDQ_DEPTH-1:0] rd_issue_hot,
  input logic [WRQ_DEPTH-1:0] wr_issue_hot,

  // reads that a promoted write waits on
  input logic [RDQ_DEPTH-1:0] promote,

  output logic       [RDQ_DEPTH-1:0]                valid,
  output dram_addr_t [RDQ_DEPTH-1:0]                addr,
  output logic       [RDQ_DEPTH-1:0]                fwd,
  output rdq_entry_t [RDQ_DEPTH-1:0]                entry,
  output logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] older,
  output logic       [WRQ_DEPTH-1:0]                fwd_users,
  output logic       [WRQ_DEPTH-1:0]                hp_waiters,
  output logic       [  RDQ_IDX_W:0]                used_count,
  output logic       [  RDQ_IDX_W:0]                be_count
);

  logic       [RDQ_DEPTH-1:0]                valid_q;
  logic       [RDQ_DEPTH-1:0]                class_hp_q;
  logic       [RDQ_DEPTH-1:0]                promoted_q;
  logic       [RDQ_DEPTH-1:0]                old_q;
  logic       [RDQ_DEPTH-1:0][WRQ_DEPTH-1:0] dep_q;
  logic       [RDQ_DEPTH-1:0][WRQ_DEPTH-1:0] fwd_q;
  logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] older_q;
  dram_addr_t [RDQ_DEPTH-1:0]                addr_q;
  logic       [RDQ_DEPTH-1:0][   PORT_W-1:0] port_q;
  logic       [RDQ_DEPTH-1:0][   SLOT_W-1:0] slot_q;
  logic       [RDQ_DEPTH-1:0][    AGE_W-1:0] stamp_q;
  logic       [  RDQ_IDX_W:0]                used_q;
  logic       [  RDQ_IDX_W:0]                be_q;
  logic                                      drop_q;
  logic       [RDQ_IDX_W-1:0]                drop_idx_q;
  logic                                      drop_be;

  logic       [RDQ_DEPTH-1:0]                ins_hot;
  logic       [RDQ_DEPTH-1:0]                issued;

  always_comb begin
    ins_hot = '0;
    if (ins_valid) begin
      ins_hot[ins_idx] = 1'b1;
    end
  end

  // the scheduler issues only valid entries, which the checker holds it to
  assign issued = rd_issue_hot;

  // entries
  for (genvar i = 0; i < RDQ_DEPTH; i++) begin : g_entry
    logic [AGE_W-1:0] age;

    assign age = now - stamp_q[i];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[i]    <= 1'b0;
        class_hp_q[i] <= 1'b0;
        promoted_q[i] <= 1'b0;
        old_q[i]      <= 1'b0;
        dep_q[i]      <= '0;
        fwd_q[i]      <= '0;
      end else if (ins_hot[i]) begin
        valid_q[i]    <= 1'b1;
        class_hp_q[i] <= ins_hp;
        promoted_q[i] <= 1'b0;
        old_q[i]      <= 1'b0;
        dep_q[i]      <= ins_dep & ~wr_issue_hot;
        fwd_q[i]      <= ins_fwd & ~wr_issue_hot;
      end else if (issued[i]) begin
        valid_q[i]    <= 1'b0;
        promoted_q[i] <= 1'b0;
        old_q[i]      <= 1'b0;
        dep_q[i]      <= '0;
      end else begin
        if (!valid_q[i]) begin
          fwd_q[i] <= '0;
        end
        promoted_q[i] <= valid_q[i] & promote[i];
        old_q[i]      <= valid_q[i] & (old_q[i] | (age >= age_cap));
        dep_q[i]      <= dep_q[i] & ~wr_issue_hot;
      end
    end

    // age row, apart from the issue so that the late issue strobe does not reach it
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older_q[i] <= '0;
      end else if (ins_hot[i]) begin
        older_q[i] <= valid_q;
      end else if (ins_valid) begin
        older_q[i][ins_idx] <= 1'b0;
      end
    end

    // payload
    always_ff @(posedge clk) begin
      if (ins_hot[i]) begin
        addr_q[i]  <= ins_addr;
        port_q[i]  <= ins_port;
        slot_q[i]  <= ins_slot;
        stamp_q[i] <= now;
      end
    end
  end

  // Issues leave the counts a cycle late, which keeps the scheduler's late issue off the
  // adders. The counts err on the full side for that cycle. The issued entry keeps its class
  // for that cycle, as it cannot be taken again before the next edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    drop_idx_q <= rd_issue_idx;
  end

  assign drop_be = drop_q && !class_hp_q[drop_idx_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
      be_q   <= '0;
    end else begin
      used_q <= used_q + (RDQ_IDX_W + 1)'(ins_valid) - (RDQ_IDX_W + 1)'(drop_q);
      be_q   <= be_q + (RDQ_IDX_W + 1)'(ins_valid && !ins_hp) - (RDQ_IDX_W + 1)'(drop_be);
    end
  end

  // The write buffer marks a forward source pending a cycle after the issue, so an issued
  // entry keeps its forward bits for that cycle and they count as users until the next edge.
  always_comb begin
    fwd_users  = '0;
    hp_waiters = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      fwd_users  = fwd_users | fwd_q[i];
      hp_waiters = hp_waiters | (dep_q[i] & {WRQ_DEPTH{class_hp_q[i] | promoted_q[i]}});
    end
  end

  // scheduler view
  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [WRQ_IDX_W-1:0] fwd_idx;
      fwd_idx = '0;
      for (int j = 0; j < WRQ_DEPTH; j++) begin
        if (fwd_q[i][j]) begin
          fwd_idx = fwd_idx | WRQ_IDX_W'(j);
        end
      end
      fwd[i]           = |fwd_q[i];
      entry[i].addr    = addr_q[i];
      entry[i].port    = port_q[i];
      entry[i].slot    = slot_q[i];
      entry[i].hp      = class_hp_q[i] | promoted_q[i];
      entry[i].blocked = |dep_q[i];
      entry[i].fwd     = fwd[i];
      entry[i].fwd_idx = fwd_idx;
      entry[i].old     = old_q[i];
    end
  end

  assign valid      = valid_q;
  assign addr       = addr_q;
  assign older      = older_q;
  assign used_count = used_q;
  assign be_count   = be_q;

endmodule
