module fv_seq_progress
  import fly_pkg::*;
#(
  parameter int GRANT_MAX = 64,
  parameter int ISSUE_MAX = 8,
  parameter int RFC_MAX = 8,
  parameter int TIMEOUT_W = 24
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [3:0]           state,
  input logic [TIMEOUT_W-1:0] timeout,
  input logic                 phy_busy,
  input logic                 phy_timed_out,
  input logic                 phy_init_start,
  input logic                 phy_ctrlupd_req,
  input logic                 phy_phyupd_ack,
  input logic [NUM_CH-1:0]    quiesce_req,
  input logic [NUM_CH-1:0]    ref_hold,
  input logic [NUM_CH-1:0]    cmd_valid
);

  // encoding of the core state enum
  localparam logic [3:0] S_POLL = 4'd5;
  localparam logic [3:0] S_PHY = 4'd6;
  localparam logic [3:0] S_CMD = 4'd7;
  localparam logic [3:0] S_QUIESCE = 4'd8;

  localparam int CNT_W = 10;
  localparam int BOUND_W = TIMEOUT_W + 2;

  logic [3:0]       past_state;
  logic [CNT_W-1:0] stay_q;

  always_ff @(posedge clk) begin
    past_state <= state;
    if (!rst_n || (state != past_state)) begin
      stay_q <= '0;
    end else if (stay_q != '1) begin
      stay_q <= stay_q + 1'b1;
    end
  end

  logic [BOUND_W-1:0] stay;
  logic [BOUND_W-1:0] wait_time;

  assign stay      = BOUND_W'(stay_q);
  assign wait_time = BOUND_W'(timeout);

  always_comb begin
    if (rst_n) begin

      // each handshake step waits at most the timeout, and there are two steps
      if (state == S_PHY) begin
        assert (stay <= (wait_time << 1) + BOUND_W'(8));
      end

      // a finished handshake leaves no request raised, answered or timed out
      if ((state == S_PHY) && !phy_busy) begin
        assert (!phy_init_start);
        assert (!phy_ctrlupd_req);
        assert (!phy_phyupd_ack);
      end

      // a poll ends by match or by timeout
      if (state == S_POLL) begin
        assert (stay <= wait_time + BOUND_W'(3));
      end

      // quiesce ends once the schedulers grant
      if (state == S_QUIESCE) begin
        assert (stay <= BOUND_W'(RFC_MAX + GRANT_MAX + 8));
        assert (ref_hold == '1);
      end

      // a command ends once every channel has issued it
      if (state == S_CMD) begin
        assert (stay <= BOUND_W'(ISSUE_MAX + 3));
      end

      // the waits above are reached
      cover (state == S_PHY);
      cover ((state == S_PHY) && phy_timed_out && !phy_busy);
      cover (state == S_POLL);
      cover (state == S_QUIESCE);
      cover (state == S_CMD);

      // the channels are asked together
      assert ((quiesce_req == '0) || (quiesce_req == '1));
      assert ((ref_hold == '0) || (ref_hold == '1));
    end
  end

endmodule
