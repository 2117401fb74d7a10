module fv_sched_own
  import fly_pkg::*;
#(
  parameter bit CHECK_OWNER = 1'b1,
  parameter bit CHECK_GRANT_TIME = 1'b1,
  parameter int GRANT_LIMIT = 64,
  // cycles beyond the longest transfer or power-down exit
  parameter int GRANT_SLACK = 8
) (
  input logic     clk,
  input logic     rst_n,
  input timing_t  tim,
  input logic     quiesce_req,
  input logic     quiesce_gnt,
  input logic     seq_valid,
  input phy_cmd_t seq_cmd,
  input logic     seq_issued,
  input logic     rd_issue,
  input logic     wr_issue,
  input logic     ref_ack,
  input logic     phy_cmd_valid,
  input phy_cmd_t phy_cmd
);

  localparam int WAIT_W = 10;

  // the grant waits for the last read or write transfer and a power-down exit
  logic [WAIT_W-1:0] rd_drain;
  logic [WAIT_W-1:0] wr_drain;
  logic [WAIT_W-1:0] pd_exit;
  logic [WAIT_W-1:0] grant_bound;

  assign rd_drain    = WAIT_W'(tim.rddata_en) + WAIT_W'(tim.rdlat) + WAIT_W'(4);
  assign wr_drain    = WAIT_W'(tim.wrlat) + WAIT_W'(3);
  assign pd_exit     = WAIT_W'(tim.cke);
  assign grant_bound = ((rd_drain > wr_drain) ? ((rd_drain > pd_exit) ? rd_drain : pd_exit)
                                              : ((wr_drain > pd_exit) ? wr_drain : pd_exit))
                     + WAIT_W'(GRANT_SLACK);

  logic             past_rst_n;
  logic             past_gnt;
  logic             past_req;
  logic             past_issued;
  phy_cmd_t         past_seq_cmd;
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    past_rst_n   <= rst_n;
    past_gnt     <= quiesce_gnt;
    past_req     <= quiesce_req;
    past_issued  <= seq_issued;
    past_seq_cmd <= seq_cmd;
  end

  // cycles of a request without its grant
  always_ff @(posedge clk) begin
    if (!rst_n || !quiesce_req || quiesce_gnt) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && past_rst_n && CHECK_OWNER) begin

      // only the sequencer's command reaches the phy of an owned bus
      if (quiesce_gnt && phy_cmd_valid) begin
        assert (past_issued);
        assert (phy_cmd == past_seq_cmd);
      end

      // and no queue entry or refresh request is served
      if (quiesce_gnt) begin
        assert (!rd_issue);
        assert (!wr_issue);
        assert (!ref_ack);
      end

      // a sequencer command is taken only on an owned bus
      if (seq_issued) begin
        assert (quiesce_gnt && seq_valid);
      end

      // the grant holds while it is requested, and only then
      if (past_gnt && past_req && quiesce_req) begin
        assert (quiesce_gnt);
      end
      if (quiesce_gnt) begin
        assert (past_req);
      end
    end

    // the grant comes within the limit, and within the drain time of the programmed latencies
    if (rst_n && CHECK_GRANT_TIME) begin
      assert (wait_q < WAIT_W'(GRANT_LIMIT));
      assert (wait_q <= grant_bound);
    end
  end

endmodule
