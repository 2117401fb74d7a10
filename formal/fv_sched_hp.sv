module fv_sched_hp
  import fly_pkg::*;
#(
  // cycles beyond a row cycle, a per-bank refresh and the activate to read time
  parameter int SLACK = 16,
  // 0 the whole wait, 1 the wait for the row, 2 the wait from the open row to the read
  parameter int PART = 0,
  // the share of SLACK that the wait for the row may take
  parameter int ROW_SLACK = 10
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
  input logic                          phy_cmd_valid,
  input phy_cmd_t                      phy_cmd,
  input logic                          watch_start,
  input logic       [RDQ_IDX_W-1:0]    watch_idx
);

  localparam int WAIT_W = 10;

  logic [WAIT_W-1:0] row_time;
  logic [WAIT_W-1:0] cas_time;
  logic [WAIT_W-1:0] limit;
  logic [WAIT_W-1:0] row_limit;
  logic [WAIT_W-1:0] cas_limit;

  assign row_time  = WAIT_W'(tim.rc) + WAIT_W'(tim.rfc_pb) + (derate ? WAIT_W'(tim.d_rc) : '0);
  assign cas_time  = WAIT_W'(tim.rcd) + (derate ? WAIT_W'(tim.d_rcd) : '0);
  assign limit     = row_time + cas_time + WAIT_W'(SLACK);
  assign row_limit = row_time + WAIT_W'(ROW_SLACK);
  assign cas_limit = cas_time + WAIT_W'(SLACK - ROW_SLACK);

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

  // rows open as the bus shows them, with the command of this cycle applied
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0]            open_now;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_now;

  fly_open_rows u_open_rows (
    .clk          (clk),
    .rst_n        (rst_n),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd      (phy_cmd),
    .open_now     (open_now),
    .row_now      (row_now)
  );

  // the wait for the row ends when the read's row has been open for three cycles
  // and the read for two, because the rule masks show an open row two cycles late
  dram_addr_t           addr;
  logic                 row_open;
  logic                 open_1q;
  logic                 open_2q;
  logic                 row_phase_q;
  logic [WAIT_W-1:0]    cas_wait_q;

  assign addr     = start ? rd_entry[watch_idx].addr : rd_entry[idx_q].addr;
  assign row_open = open_now[addr.rank][addr.bank] && (row_now[addr.rank][addr.bank] == addr.row);

  always_ff @(posedge clk) begin
    open_1q <= row_open;
    open_2q <= open_1q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_phase_q <= 1'b0;
      cas_wait_q  <= '0;
    end else if (start) begin
      row_phase_q <= 1'b1;
      cas_wait_q  <= '0;
    end else if (watching_q && row_phase_q && (wait_q >= WAIT_W'(1)) && row_open && open_1q
                 && open_2q && !served) begin
      row_phase_q <= 1'b0;
      cas_wait_q  <= WAIT_W'(1);
    end else if (watching_q && !row_phase_q && (cas_wait_q != '1)) begin
      cas_wait_q <= cas_wait_q + 1'b1;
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

      if (PART == 0) begin
        assert (wait_q <= limit);
      end
      if ((PART == 1) && watching_q && row_phase_q) begin
        assert (wait_q <= row_limit);
      end
      if ((PART == 2) && watching_q && !row_phase_q) begin
        assert (cas_wait_q <= cas_limit);
      end
    end
  end

endmodule
