module fly_sched_hp_sva
  import fly_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  // verilator lint_off UNUSEDSIGNAL
  // only the row-cycle, refresh and activate fields enter the bound
  input timing_t                    tim,
  // verilator lint_on UNUSEDSIGNAL
  input logic                       derate,
  input logic                       per_bank,
  input logic                       traffic_en,
  input logic                       quiesce_req,
  input logic                       ref_forced,
  input logic                       ref_ack,
  input cmd_e                       ref_cmd,
  input logic                       escape,
  input logic [RDQ_DEPTH-1:0]       rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0] rd_entry,
  input logic [WRQ_DEPTH-1:0]       wr_valid,
  input wrq_entry_t [WRQ_DEPTH-1:0] wr_entry,
  input logic                       rd_issue,
  input logic [RDQ_IDX_W-1:0]       rd_issue_idx,
  input logic                       phy_cmd_valid,
  // verilator lint_off UNUSEDSIGNAL
  // only the code, ranks, bank and row of a command are needed
  input phy_cmd_t                   phy_cmd
  // verilator lint_on UNUSEDSIGNAL
);

  localparam int CNT_W = 12;

  localparam int SLACK = 16;
  localparam int ROW_SLACK = 10;

  // a row cycle, a per-bank refresh, the activate to read time and 16 cycles, of
  // which the wait for the row may take the first three and 10 cycles
  logic [CNT_W-1:0] row_time;
  logic [CNT_W-1:0] cas_time;
  logic [CNT_W-1:0] limit;
  logic [CNT_W-1:0] row_limit;
  logic [CNT_W-1:0] cas_limit;

  assign row_time  = CNT_W'(tim.rc) + CNT_W'(tim.rfc_pb) + (derate ? CNT_W'(tim.d_rc) : '0);
  assign cas_time  = CNT_W'(tim.rcd) + (derate ? CNT_W'(tim.d_rcd) : '0);
  assign limit     = row_time + cas_time + CNT_W'(SLACK);
  assign row_limit = row_time + CNT_W'(ROW_SLACK);
  assign cas_limit = cas_time + CNT_W'(SLACK - ROW_SLACK);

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

  // the read is measured while it is the only high-priority entry and nothing forces
  // the scheduler elsewhere
  logic [RDQ_DEPTH-1:0] hp_rd;
  logic [RDQ_DEPTH-1:0] hp_wr_any;
  logic                 calm;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      hp_rd[i] = rd_valid[i] && rd_entry[i].hp;
    end
    hp_wr_any = '0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      hp_wr_any = hp_wr_any | {RDQ_DEPTH{wr_valid[i] && wr_entry[i].hp}};
    end
  end

  assign calm = traffic_en && !quiesce_req && !ref_forced;

  // REFab of a waiting switch
  // In per-bank mode the refresh unit issues a REFab only while a switch waits, and a read that
  // meets it counts as meeting the switch. The forced request ends at the acknowledge, so the
  // read is also left out while the REFab runs. A script's REFab is not left out.
  logic                            refab_ack_q;
  logic [NUM_RANKS-1:0]            refab_now;
  logic [NUM_RANKS-1:0]            switch_refab;
  logic [NUM_RANKS-1:0][CNT_W-1:0] refab_left_q;

  always_ff @(posedge clk) begin
    refab_ack_q <= rst_n && ref_ack && (ref_cmd == CMD_REFAB);
  end

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      refab_now[r]    = refab_ack_q && phy_cmd_valid && (phy_cmd.cmd == CMD_REFAB) && phy_cmd.cs[r];
      switch_refab[r] = per_bank && (refab_now[r] || (refab_left_q[r] != '0));
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!rst_n) begin
        refab_left_q[r] <= '0;
      end else if (refab_now[r]) begin
        refab_left_q[r] <= (tim.rfc_ab > '0) ? CNT_W'(tim.rfc_ab) - CNT_W'(1) : '0;
      end else if (refab_left_q[r] != '0) begin
        refab_left_q[r] <= refab_left_q[r] - CNT_W'(1);
      end
    end
  end

  logic [RDQ_DEPTH-1:0][CNT_W-1:0] wait_q;
  logic [RDQ_DEPTH-1:0]            lost_q;
  logic [RDQ_DEPTH-1:0]            row_phase_q;
  logic [RDQ_DEPTH-1:0]            part_ok_q;
  logic [RDQ_DEPTH-1:0][CNT_W-1:0] cas_wait_q;
  logic [RDQ_DEPTH-1:0]            row_open;
  logic [RDQ_DEPTH-1:0]            open_1q;
  logic [RDQ_DEPTH-1:0]            open_2q;

  // the wait for the row ends when the read's row has been open for three cycles
  // and the read for two, because the rule masks show an open row two cycles late
  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [RANK_W-1:0] r;
      logic [BANK_W-1:0] b;
      r           = rd_entry[i].addr.rank;
      b           = rd_entry[i].addr.bank;
      row_open[i] = open_now[r][b] && (row_now[r][b] == rd_entry[i].addr.row);
    end
  end

  always_ff @(posedge clk) begin
    open_1q <= row_open;
    open_2q <= open_1q;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic alone;
      logic served;
      alone  = hp_rd[i] && ((hp_rd & ~(RDQ_DEPTH'(1) << i)) == '0) && (hp_wr_any == '0);
      served = rd_issue && (rd_issue_idx == RDQ_IDX_W'(i));
      if (!rst_n || !rd_valid[i] || served) begin
        wait_q[i]      <= '0;
        lost_q[i]      <= 1'b0;
        row_phase_q[i] <= 1'b1;
        part_ok_q[i]   <= 1'b1;
        cas_wait_q[i]  <= '0;
      end else if (!alone || !calm || switch_refab[rd_entry[i].addr.rank] || rd_entry[i].blocked
                   || lost_q[i]) begin
        wait_q[i]      <= '0;
        lost_q[i]      <= 1'b1;
        row_phase_q[i] <= 1'b1;
        part_ok_q[i]   <= 1'b1;
        cas_wait_q[i]  <= '0;
      end else begin
        if (escape) begin
          part_ok_q[i] <= 1'b0;
        end
        if (wait_q[i] != '1) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
        if (row_phase_q[i] && (wait_q[i] >= CNT_W'(2)) && row_open[i] && open_1q[i] && open_2q[i])
        begin
          row_phase_q[i] <= 1'b0;
          cas_wait_q[i]  <= CNT_W'(1);
        end else if (!row_phase_q[i] && (cas_wait_q[i] != '1)) begin
          cas_wait_q[i] <= cas_wait_q[i] + 1'b1;
        end
      end
    end
  end

  // simulation checks the bound only in the runs that ask for it with +HP_BOUND
  bit check_en;
  initial check_en = $test$plusargs("HP_BOUND");

  for (genvar i = 0; i < RDQ_DEPTH; i++) begin : g_entry
    a_hp_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en) wait_q[i] <= limit);

    // the two parts hold in the environment of their proofs, which has no age
    // escape, so a wait that an escape has touched is left to the whole bound
    a_hp_row :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      part_ok_q[i] && !escape && row_phase_q[i] |-> wait_q[i] <= row_limit);

    a_hp_cas :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en)
      part_ok_q[i] && !escape && !row_phase_q[i] |-> cas_wait_q[i] <= cas_limit);
  end

endmodule
