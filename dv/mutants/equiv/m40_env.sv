module fv_env
  import fly_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_alloc_valid,
    input logic [WRQ_IDX_W-1:0] in_alloc_idx,
    input logic                 in_enter_valid,
    input logic [WRQ_IDX_W-1:0] in_enter_idx,
    input logic [WRQ_DEPTH-1:0] in_wr_issue_hot,
    input logic [WRQ_DEPTH-1:0] gold_busy,
    input logic [WRQ_DEPTH-1:0] gold_live
);

  // what the queue and the scheduler guarantee: a free entry is allocated
  // before a beat enters it, and only live entries are issued
  always_comb begin
    if (rst_n) begin
      if (in_alloc_valid) begin
        assume (!gold_busy[in_alloc_idx]);
      end
      if (in_enter_valid) begin
        assume (gold_busy[in_enter_idx] || (in_alloc_valid && (in_alloc_idx == in_enter_idx)));
      end
      assume ((in_wr_issue_hot & ~gold_live) == '0);
    end
  end

endmodule
