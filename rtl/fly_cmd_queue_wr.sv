module fly_cmd_queue_wr
  import fly_pkg::*;
#(
  parameter int AGE_W = 10
) (
  input logic             clk,
  input logic             rst_n,
  input logic [AGE_W-1:0] now,
  input logic [AGE_W-1:0] age_cap,

  // allocation by a first beat
  input logic                 alloc_valid,
  input logic [WRQ_IDX_W-1:0] alloc_idx,

  // entry into the write queue after the last beat
  input logic                       enter_valid,
  input logic       [WRQ_IDX_W-1:0] enter_idx,
  input dram_addr_t                 enter_addr,
  input logic                       enter_full,
  input logic       [RDQ_DEPTH-1:0] enter_dep_rd,
  input logic       [WRQ_DEPTH-1:0] enter_dep_wr,
  input logic       [WRQ_DEPTH-1:0] enter_supersede,

  // issue events of this cycle
  input logic                 wr_issue,
  input logic [RDQ_DEPTH-1:0] rd_issue_hot,
  input logic [WRQ_DEPTH-1:0] wr_issue_hot,

  // release and promotion
  input logic [WRQ_DEPTH-1:0] pending,
  input logic [WRQ_DEPTH-1:0] strb_full,
  input logic [WRQ_DEPTH-1:0] fwd_users,
  input logic [WRQ_DEPTH-1:0] promote,

  output logic       [WRQ_DEPTH-1:0]                busy,
  output logic       [WRQ_DEPTH-1:0]                live,
  output logic       [WRQ_DEPTH-1:0]                latest,
  output logic       [WRQ_DEPTH-1:0]                full,
  output dram_addr_t [WRQ_DEPTH-1:0]                addr,
  output wrq_entry_t [WRQ_DEPTH-1:0]                entry,
  output logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] older,
  output logic       [RDQ_DEPTH-1:0]                hp_waiters,
  output logic       [  WRQ_IDX_W:0]                live_count,
  output logic       [  WRQ_IDX_W:0]                busy_count
);

  logic       [WRQ_DEPTH-1:0]                busy_q;
  logic       [WRQ_DEPTH-1:0]                entered_q;
  logic       [WRQ_DEPTH-1:0]                issued_q;
  logic       [WRQ_DEPTH-1:0]                superseded_q;
  logic       [WRQ_DEPTH-1:0]                full_q;
  logic       [WRQ_DEPTH-1:0]                promoted_q;
  logic       [WRQ_DEPTH-1:0]                old_q;
  logic       [WRQ_DEPTH-1:0][RDQ_DEPTH-1:0] dep_rd_q;
  logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] dep_wr_q;
  logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] older_q;
  dram_addr_t [WRQ_DEPTH-1:0]                addr_q;
  logic       [WRQ_DEPTH-1:0][    AGE_W-1:0] stamp_q;
  logic       [  WRQ_IDX_W:0]                live_q;
  logic                                      drop_q;

  logic       [WRQ_DEPTH-1:0]                alloc_hot;
  logic       [WRQ_DEPTH-1:0]                enter_hot;
  logic       [WRQ_DEPTH-1:0]                issued_now;
  logic       [WRQ_DEPTH-1:0]                chain_waiters;
  logic       [WRQ_DEPTH-1:0]                release_now;
  logic       [WRQ_DEPTH-1:0]                settled_q;

  always_comb begin
    alloc_hot = '0;
    enter_hot = '0;
    if (alloc_valid) begin
      alloc_hot[alloc_idx] = 1'b1;
    end
    if (enter_valid) begin
      enter_hot[enter_idx] = 1'b1;
    end
  end

  assign live        = entered_q & ~issued_q;
  assign latest      = live & ~superseded_q;
  // the scheduler issues only live entries, which the checker holds it to
  assign issued_now  = wr_issue_hot;

  // The write buffer learns of an issue a cycle after it, so pending is trusted only from
  // the second cycle after the issue (settled_q).
  assign release_now = busy_q & settled_q & ~pending & ~fwd_users;

  // promoted writes pass the class on to what they wait on
  always_comb begin
    chain_waiters = '0;
    hp_waiters    = '0;
    for (int k = 0; k < WRQ_DEPTH; k++) begin
      chain_waiters = chain_waiters | (dep_wr_q[k] & {WRQ_DEPTH{promoted_q[k]}});
      hp_waiters    = hp_waiters | (dep_rd_q[k] & {RDQ_DEPTH{promoted_q[k]}});
    end
  end

  // entries
  for (genvar k = 0; k < WRQ_DEPTH; k++) begin : g_entry
    logic [AGE_W-1:0] age;

    assign age = now - stamp_q[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q[k]       <= 1'b0;
        entered_q[k]    <= 1'b0;
        issued_q[k]     <= 1'b0;
        settled_q[k]    <= 1'b0;
        superseded_q[k] <= 1'b0;
        full_q[k]       <= 1'b0;
        promoted_q[k]   <= 1'b0;
        old_q[k]        <= 1'b0;
        dep_rd_q[k]     <= '0;
        dep_wr_q[k]     <= '0;
        older_q[k]      <= '0;
      end else begin
        if (alloc_hot[k]) begin
          // a single-beat chunk allocates and enters at one edge, entered_q is set below
          busy_q[k]       <= 1'b1;
          entered_q[k]    <= 1'b0;
          issued_q[k]     <= 1'b0;
          settled_q[k]    <= 1'b0;
          superseded_q[k] <= 1'b0;
        end else if (release_now[k]) begin
          busy_q[k]       <= 1'b0;
          entered_q[k]    <= 1'b0;
          issued_q[k]     <= 1'b0;
          settled_q[k]    <= 1'b0;
          superseded_q[k] <= 1'b0;
        end else begin
          settled_q[k] <= issued_q[k];
        end

        if (enter_hot[k]) begin
          entered_q[k]  <= 1'b1;
          full_q[k]     <= enter_full;
          promoted_q[k] <= 1'b0;
          old_q[k]      <= 1'b0;
          dep_rd_q[k]   <= enter_dep_rd & ~rd_issue_hot;
          dep_wr_q[k]   <= enter_dep_wr & ~wr_issue_hot;
          older_q[k]    <= entered_q;
        end else begin
          promoted_q[k] <= live[k] & ~issued_now[k] & (promote[k] | chain_waiters[k]);
          old_q[k]      <= live[k] & ~issued_now[k] & (old_q[k] | (age >= age_cap));
          dep_rd_q[k]   <= dep_rd_q[k] & ~rd_issue_hot;
          dep_wr_q[k]   <= dep_wr_q[k] & ~wr_issue_hot;
          if (enter_valid) begin
            older_q[k][enter_idx] <= 1'b0;
          end
        end

        if (issued_now[k]) begin
          issued_q[k] <= 1'b1;
        end
        if (enter_supersede[k] && entered_q[k]) begin
          superseded_q[k] <= 1'b1;
        end
      end
    end

    // payload
    always_ff @(posedge clk) begin
      if (enter_hot[k]) begin
        addr_q[k]  <= enter_addr;
        stamp_q[k] <= now;
      end
    end

    assign entry[k].addr    = addr_q[k];
    // the command kind follows the write buffer, which also drives the data mask
    assign entry[k].full    = strb_full[k];
    assign entry[k].hp      = promoted_q[k];
    assign entry[k].blocked = |dep_rd_q[k] || |dep_wr_q[k];
    assign entry[k].old     = old_q[k];
  end

  // issues leave the count a cycle late, as in the read queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      drop_q <= 1'b0;
    end else begin
      live_q <= live_q + (WRQ_IDX_W + 1)'(enter_valid) - (WRQ_IDX_W + 1)'(drop_q);
      drop_q <= wr_issue;
    end
  end

  always_comb begin
    busy_count = '0;
    for (int k = 0; k < WRQ_DEPTH; k++) begin
      busy_count = busy_count + (WRQ_IDX_W + 1)'(busy_q[k]);
    end
  end

  assign busy       = busy_q;
  assign full       = full_q;
  assign addr       = addr_q;
  assign older      = older_q;
  assign live_count = live_q;

endmodule
