module fly_seq_progress_sva
  import fly_pkg::*;
#(
  // the grant limit and the longest refresh or self-refresh exit a quiesce can wait for
  parameter int GRANT_LIMIT = 64,
  parameter int RFC_LIMIT = 1024,
  // the longest spacing a command can wait for
  parameter int CMD_LIMIT = 1100,
  parameter int TIMEOUT_W = 24
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [3:0]           state,
  input logic [TIMEOUT_W-1:0] timeout,
  input logic                 phy_busy,
  input logic                 phy_init_start,
  input logic                 phy_ctrlupd_req,
  input logic                 phy_phyupd_ack
);

  // encoding of the core state enum
  localparam logic [3:0] S_POLL = 4'd5;
  localparam logic [3:0] S_PHY = 4'd6;
  localparam logic [3:0] S_CMD = 4'd7;
  localparam logic [3:0] S_QUIESCE = 4'd8;

  localparam int CNT_W = TIMEOUT_W + 2;

  logic [CNT_W-1:0] stay_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (state != $past(state))) begin
      stay_q <= '0;
    end else if (stay_q != '1) begin
      stay_q <= stay_q + 1'b1;
    end
  end

  // each handshake step waits at most the timeout, and there are two steps
  a_phy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == S_PHY) |-> stay_q <= (CNT_W'(timeout) << 1) + CNT_W'(8));

  // a finished handshake leaves no request raised, answered or timed out
  a_phy_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == S_PHY) && !phy_busy |-> !phy_init_start && !phy_ctrlupd_req && !phy_phyupd_ack);

  // a poll ends by match or by timeout
  a_poll_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == S_POLL) |-> stay_q <= CNT_W'(timeout) + CNT_W'(3));

  // quiesce ends once a running refresh has ended and the schedulers grant
  a_quiesce_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == S_QUIESCE) |-> stay_q <= CNT_W'(RFC_LIMIT + GRANT_LIMIT + 8));

  // a command leaves once its timers on every channel are met
  a_cmd_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == S_CMD) |-> stay_q <= CNT_W'(CMD_LIMIT));

endmodule
