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
  input logic                       traffic_en,
  input logic                       quiesce_req,
  input logic                       ref_forced,
  input logic [RDQ_DEPTH-1:0]       rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0] rd_entry,
  input logic [WRQ_DEPTH-1:0]       wr_valid,
  input wrq_entry_t [WRQ_DEPTH-1:0] wr_entry,
  input logic                       rd_issue,
  input logic [RDQ_IDX_W-1:0]       rd_issue_idx
);

  localparam int CNT_W = 12;

  // a row cycle, a per-bank refresh, the activate to read time and 16 cycles
  logic [CNT_W-1:0] limit;

  assign limit = CNT_W'(tim.rc) + CNT_W'(tim.rfc_pb) + CNT_W'(tim.rcd) + CNT_W'(16)
               + (derate ? (CNT_W'(tim.d_rc) + CNT_W'(tim.d_rcd)) : '0);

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

  logic [RDQ_DEPTH-1:0][CNT_W-1:0] wait_q;
  logic [RDQ_DEPTH-1:0]            lost_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic alone;
      logic served;
      alone  = hp_rd[i] && ((hp_rd & ~(RDQ_DEPTH'(1) << i)) == '0) && (hp_wr_any == '0);
      served = rd_issue && (rd_issue_idx == RDQ_IDX_W'(i));
      if (!rst_n || !rd_valid[i] || served) begin
        wait_q[i] <= '0;
        lost_q[i] <= 1'b0;
      end else if (!alone || !calm || rd_entry[i].blocked || lost_q[i]) begin
        wait_q[i] <= '0;
        lost_q[i] <= 1'b1;
      end else if (wait_q[i] != '1) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
  end

  // simulation checks the bound only in the runs that ask for it with +HP_BOUND
  bit check_en;
  initial check_en = $test$plusargs("HP_BOUND");

  for (genvar i = 0; i < RDQ_DEPTH; i++) begin : g_entry
    a_hp_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !check_en) wait_q[i] <= limit);
  end

endmodule
