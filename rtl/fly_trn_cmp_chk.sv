module fly_trn_cmp_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter int COUNT_W = $clog2(EXP_DEPTH + 1),
    parameter int STAMP_W = TIMEOUT_W + 1
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [TIMEOUT_W-1:0] timeout,
  input logic                 exp_valid,
  input logic                 exp_full,
  input logic [  COUNT_W-1:0] count,
  input logic                 push,
  input logic                 pop,
  input logic                 flush,
  input exp_e                 head_kind,
  input logic                 head_last,
  input logic [  STAMP_W-1:0] head_stamp,
  input logic [  STAMP_W-1:0] now,
  input logic                 beat_take,
  input logic                 sample_take,
  input logic                 res_valid,
  input logic                 res_timeout,
  input logic                 mrr_valid,
  input logic                 idle
);

  localparam int PIPE = 3;

  logic               head_data;
  logic [STAMP_W-1:0] head_age;

  assign head_age  = now - head_stamp;

  assign head_data = head_kind == EXP_DQCAL || head_kind == EXP_FIFO || head_kind == EXP_MRR;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // expectation fifo
  a_count :
  assert property (count <= COUNT_W'(EXP_DEPTH));
  a_no_overflow :
  assert property (push |-> count < COUNT_W'(EXP_DEPTH));
  a_no_underflow :
  assert property (pop || flush |-> count != '0);
  a_full :
  assert property (!exp_full |-> count < COUNT_W'(EXP_DEPTH));
  a_push_room :
  assert property (exp_valid |-> !$past(exp_full));

  // arrivals match the head's kind
  a_beat_head :
  assert property (beat_take |-> count != '0 && head_data && !flush);
  a_sample_head :
  assert property (sample_take |-> count != '0 && !head_data && !flush);
  a_flush_late :
  assert property (flush |-> head_age > STAMP_W'(timeout));
  a_flush_due :
  assert property (count != '0 && head_age > STAMP_W'(timeout) |-> flush);

  // results follow their last expectation through the pipeline
  a_res_after_last :
  assert property (pop && head_last && head_kind != EXP_MRR |-> ##PIPE res_valid);
  a_res_only_last :
  assert property (res_valid |-> $past(pop && head_last && head_kind != EXP_MRR, PIPE));
  a_mrr_after_pop :
  assert property (pop && head_kind == EXP_MRR |-> ##PIPE mrr_valid);
  a_mrr_only_pop :
  assert property (mrr_valid |-> $past(pop && head_kind == EXP_MRR, PIPE));
  a_timeout_after_flush :
  assert property (flush |-> ##PIPE res_timeout);
  a_timeout_only_flush :
  assert property (res_timeout |-> $past(flush, PIPE));

  // idle
  a_idle_empty :
  assert property (idle |-> count == '0 && !exp_valid);
  a_idle_quiet :
  assert property (idle |=> !res_valid && !res_timeout && !mrr_valid);

endmodule

bind fly_trn_cmp fly_trn_cmp_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .timeout    (cfg.cfg.timeout),
    .exp_valid  (exp.valid),
    .exp_full   (exp.full),
    .count      (count_q),
    .push       (push),
    .pop        (pop),
    .flush      (flush),
    .head_kind  (head.kind),
    .head_last  (head.last),
    .head_stamp (head.stamp),
    .now        (now_q),
    .beat_take  (beat_take),
    .sample_take(sample_take),
    .res_valid  (res.res_valid),
    .res_timeout(res.res_timeout),
    .mrr_valid  (res.mrr_valid),
    .idle       (res.idle)
);
