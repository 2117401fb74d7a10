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
  logic                                      drop_be_q;
  logic       [WRQ_DEPTH-1:0]                fwd_hold_q;
  logic       [WRQ_DEPTH-1:0]                fwd_issued;

  logic       [RDQ_DEPTH-1:0]                ins_hot;
  logic       [RDQ_DEPTH-1:0]                issued;

  always_comb begin
    ins_hot = '0;
    if (ins_valid) begin
      ins_hot[ins_idx] = 1'b1;
    end
  end

  assign issued = rd_issue_hot & valid_q;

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
        older_q[i]    <= '0;
      end else if (ins_hot[i]) begin
        valid_q[i]    <= 1'b1;
        class_hp_q[i] <= ins_hp;
        promoted_q[i] <= 1'b0;
        old_q[i]      <= 1'b0;
        dep_q[i]      <= ins_dep & ~wr_issue_hot;
        fwd_q[i]      <= ins_fwd & ~wr_issue_hot;
        older_q[i]    <= valid_q;
      end else if (issued[i]) begin
        valid_q[i]    <= 1'b0;
        promoted_q[i] <= 1'b0;
        old_q[i]      <= 1'b0;
        dep_q[i]      <= '0;
        fwd_q[i]      <= '0;
      end else begin
        promoted_q[i] <= valid_q[i] & promote[i];
        old_q[i]      <= valid_q[i] & (old_q[i] | (age >= age_cap));
        dep_q[i]      <= dep_q[i] & ~wr_issue_hot;
        if (ins_valid) begin
          older_q[i][ins_idx] <= 1'b0;
        end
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
  // adders. The counts err on the full side for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q    <= '0;
      be_q      <= '0;
      drop_q    <= 1'b0;
      drop_be_q <= 1'b0;
    end else begin
      used_q    <= used_q + (RDQ_IDX_W + 1)'(ins_valid) - (RDQ_IDX_W + 1)'(drop_q);
      be_q      <= be_q + (RDQ_IDX_W + 1)'(ins_valid && !ins_hp) - (RDQ_IDX_W + 1)'(drop_be_q);
      drop_q    <= |issued;
      drop_be_q <= |(issued & ~class_hp_q);
    end
  end

  // forward users and high-priority waiters per write entry
  always_comb begin
    fwd_users  = fwd_hold_q;
    fwd_issued = '0;
    hp_waiters = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      fwd_users  = fwd_users | fwd_q[i];
      fwd_issued = fwd_issued | (fwd_q[i] & {WRQ_DEPTH{issued[i]}});
      hp_waiters = hp_waiters | (dep_q[i] & {WRQ_DEPTH{class_hp_q[i] | promoted_q[i]}});
    end
  end

  // The write buffer marks a forward source pending a cycle after the issue, so the source
  // stays held for that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_hold_q <= '0;
    end else begin
      fwd_hold_q <= fwd_issued;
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
