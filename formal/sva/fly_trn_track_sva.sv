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
  input logic   [NUM_CH-1:0] wr_inflight,
  input logic                owner,
  input logic                rd_go,
  input logic                rd_done
);

  logic step;
  logic offset;
  logic rd_window_q;

  assign step   = code_valid && (code_field == F_RD_OFF || code_field == F_GATE_OFF);
  assign offset = code_valid && (code_field == F_WR_OFF || code_field == F_D0);

  // a read step is presented, and so taken, only with no read burst in flight on its channel
  a_step_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> !rd_inflight[code_ch]);

  // a write offset or a new reference, which clears it, with no write burst in flight on its channel
  a_offset_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    offset |-> !wr_inflight[code_ch]);

  c_step_taken :
  cover property (@(posedge clk) disable iff (!rst_n) step && code_ready);
  c_offset_taken :
  cover property (@(posedge clk) disable iff (!rst_n) offset && code_ready);

  // a step window runs from rd_go while the unit owns the bus, until its done or the owner falls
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
  .wr_inflight(mon.wr_inflight),
  .owner      (mon.owner),
  .rd_go      (trk.rd_go),
  .rd_done    (trk.rd_done)
);
