module fly_trn_track_sva
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                clk,
  input logic                rst_n,
  input logic                code_valid,
  input logic                code_ready,
  input field_e              code_field,
  input logic   [  CH_W-1:0] code_ch,
  input logic   [NUM_CH-1:0] rd_inflight,
  input logic   [NUM_CH-1:0] rd_cmd,
  input logic                owner,
  input logic                rd_go,
  input logic                rd_done
);

  logic step;
  logic rd_window_q;

  assign step = code_valid && (code_field == F_RD_DQS || code_field == F_GATE);

  // a read step is presented, and so taken, only with no read burst on its channel
  a_step_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> !rd_inflight[code_ch] && !rd_cmd[code_ch]);

  c_step_taken :
  cover property (@(posedge clk) disable iff (!rst_n) step && code_ready);

  // a read-step window runs from rd_go while the unit owns the bus, until its done or the owner falls
  always_ff @(posedge clk) begin
    if (!rst_n || !owner) begin
      rd_window_q <= 1'b0;
    end else if (rd_go) begin
      rd_window_q <= 1'b1;
    end else if (rd_done) begin
      rd_window_q <= 1'b0;
    end
  end

  a_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> rd_window_q);

endmodule

bind fly_trn_track fly_trn_track_sva u_gap_sva (
  .clk        (clk),
  .rst_n      (rst_n),
  .code_valid (code.valid),
  .code_ready (code.ready),
  .code_field (code.field),
  .code_ch    (code.ch),
  .rd_inflight(mon.rd_inflight),
  .rd_cmd     (mon.rd_cmd),
  .owner      (mon.owner),
  .rd_go      (trk.rd_go),
  .rd_done    (trk.rd_done)
);
