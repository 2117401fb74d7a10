module fv_sched_hp
  import fly_pkg::*;
#(
  // cycles beyond a row cycle, a per-bank refresh and the activate to read time
  parameter int SLACK = 16
) (
  input logic                          clk,
  input logic                          rst_n,
  input timing_t                       tim,
  input logic                          derate,
  input logic       [RDQ_DEPTH-1:0]    rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0]    rd_entry,
  input logic       [WRQ_DEPTH-1:0]    wr_valid,
  input wrq_entry_t [WRQ_DEPTH-1:0]    wr_entry,
  input logic                          rd_issue,
  input logic       [RDQ_IDX_W-1:0]    rd_issue_idx,
  input logic                          wr_issue,
  input logic       [WRQ_IDX_W-1:0]    wr_issue_idx,
  input logic                          watch_start,
  input logic       [RDQ_IDX_W-1:0]    watch_idx
);

  localparam int WAIT_W = 10;

  logic [WAIT_W-1:0] limit;

  assign limit = WAIT_W'(tim.rc) + WAIT_W'(tim.rfc_pb) + WAIT_W'(tim.rcd) + WAIT_W'(SLACK)
               + (derate ? (WAIT_W'(tim.d_rc) + WAIT_W'(tim.d_rcd)) : '0);

  logic                 watching_q;
  logic [RDQ_IDX_W-1:0] idx_q;
  logic [WAIT_W-1:0]    wait_q;
  logic                 start;
  logic                 served;
  logic [RDQ_DEPTH-1:0] past_rd_valid;
  logic                 past_rd_issue;
  logic [RDQ_IDX_W-1:0] past_rd_issue_idx;
  logic [WRQ_DEPTH-1:0] past_wr_keep;
  logic [RDQ_DEPTH-1:0] rd_new;
  logic [WRQ_DEPTH-1:0] wr_new;
  logic [RDQ_DEPTH-1:0] rd_fresh;
  logic [WRQ_DEPTH-1:0] wr_fresh;
  logic [RDQ_DEPTH-1:0] rd_fresh_q;
  logic [WRQ_DEPTH-1:0] wr_fresh_q;
  logic                 past_rst_n;

  always_ff @(posedge clk) begin
    past_rst_n        <= rst_n;
    past_rd_valid     <= rd_valid;
    past_rd_issue     <= rd_issue;
    past_rd_issue_idx <= rd_issue_idx;
    past_wr_keep      <= wr_valid & ~({WRQ_DEPTH{wr_issue}} & (WRQ_DEPTH'(1) << wr_issue_idx));
  end

  // entries that arrive while a read is watched
  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_new[i] = rd_valid[i]
               && !(past_rd_valid[i] && !(past_rd_issue && (past_rd_issue_idx == RDQ_IDX_W'(i))));
    end
    wr_new   = wr_valid & ~past_wr_keep;
    if (!past_rst_n) begin
      rd_new = '0;
      wr_new = '0;
    end
    rd_fresh = rd_new | (rd_fresh_q & rd_valid);
    wr_fresh = wr_new | (wr_fresh_q & wr_valid);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !(watching_q || start)) begin
      rd_fresh_q <= '0;
      wr_fresh_q <= '0;
    end else begin
      rd_fresh_q <= rd_fresh;
      wr_fresh_q <= wr_fresh;
    end
  end

  // watch one high-priority read from the cycle it is first seen
  assign start  = !watching_q && watch_start && rd_valid[watch_idx] && rd_entry[watch_idx].hp
               && !rd_entry[watch_idx].blocked;
  assign served = watching_q && rd_issue && (rd_issue_idx == idx_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
      idx_q      <= '0;
      wait_q     <= '0;
    end else if (start) begin
      watching_q <= 1'b1;
      idx_q      <= watch_idx;
      wait_q     <= '0;
    end else if (served) begin
      watching_q <= 1'b0;
    end else if (watching_q && (wait_q != '1)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin

      // a read is watched from its first cycle in the queue, or from reset
      if (start && past_rst_n) begin
        assume (!past_rd_valid[watch_idx] || (past_rd_issue && (past_rd_issue_idx == watch_idx)));
      end

      // the watched read keeps its class and has nothing to wait on, and every
      // other entry is best effort
      if (watching_q) begin
        assume (rd_entry[idx_q].hp);
        assume (!rd_entry[idx_q].blocked);
        for (int i = 0; i < RDQ_DEPTH; i++) begin
          if (rd_valid[i] && (RDQ_IDX_W'(i) != idx_q)) begin
            assume (!rd_entry[i].hp);
          end
        end
        for (int i = 0; i < WRQ_DEPTH; i++) begin
          if (wr_valid[i]) begin
            assume (!wr_entry[i].hp);
          end
        end
      end
      // entries that arrive during the watch stay below the age cap
      if (watching_q) begin
        for (int i = 0; i < RDQ_DEPTH; i++) begin
          if (rd_fresh[i]) begin
            assume (!rd_entry[i].old);
          end
        end
        for (int i = 0; i < WRQ_DEPTH; i++) begin
          if (wr_fresh[i]) begin
            assume (!wr_entry[i].old);
          end
        end
      end

      if (start) begin
        for (int i = 0; i < RDQ_DEPTH; i++) begin
          if (rd_valid[i] && (RDQ_IDX_W'(i) != watch_idx)) begin
            assume (!rd_entry[i].hp);
          end
        end
        for (int i = 0; i < WRQ_DEPTH; i++) begin
          if (wr_valid[i]) begin
            assume (!wr_entry[i].hp);
          end
        end
      end

      assert (wait_q <= limit);
    end
  end

endmodule
