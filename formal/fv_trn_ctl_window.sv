module fv_trn_ctl_window
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  // 0: ownership and handshake rules, 1: the time bounds
  parameter bit BOUNDS = 0,
  parameter int DRAIN_MAX = 32,
  parameter int FC_MAX = 64
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  mc_rst_n,
  input logic [DEADLINE_W-1:0] deadline,
  input logic                  mc_phyupd_req,
  input logic                  mc_phyupd_ack,
  input logic                  own_take,
  input logic                  own_owner,
  input logic [NUM_CH-1:0]     op_valid,
  input logic                  mc_init_complete,
  input logic                  pll_req,
  input logic                  pll_ack
);

  localparam int AGE_W = DEADLINE_W + 1;

  logic             acked_q;
  logic [AGE_W-1:0] window_age_q;
  logic [AGE_W-1:0] switch_age_q;
  logic             past_req;
  logic             past_pll_req;
  logic             past_owner;

  // cycles since the acknowledge rose, while the request is up
  always_ff @(posedge clk) begin
    past_req     <= mc_phyupd_req;
    past_pll_req <= pll_req;
    past_owner   <= own_owner;
    if (!rst_n || !mc_phyupd_req) begin
      acked_q      <= 1'b0;
      window_age_q <= '0;
    end else if (acked_q || mc_phyupd_ack) begin
      acked_q <= 1'b1;
      if (window_age_q != '1) begin
        window_age_q <= window_age_q + 1'b1;
      end
    end
    if (!rst_n || mc_init_complete) begin
      switch_age_q <= '0;
    end else if (switch_age_q != '1) begin
      switch_age_q <= switch_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin

      // commands only inside the window
      if (!BOUNDS && own_take) begin
        assert (mc_phyupd_req && mc_phyupd_ack);
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (!BOUNDS && op_valid[c]) begin
          assert (own_owner && mc_phyupd_ack);
        end
      end

      // the request falls once the owner is back
      if (!BOUNDS && past_req && !mc_phyupd_req && mc_rst_n) begin
        assert (!own_owner);
      end

      // every window ends by its deadline and a drain
      if (BOUNDS) begin
        assert (window_age_q <= AGE_W'(deadline) + AGE_W'(DRAIN_MAX));
      end

      // a switch completes while the pll answers
      if (BOUNDS) begin
        assert (switch_age_q <= AGE_W'(FC_MAX));
      end

      // the pll is asked only while its acknowledge is low
      if (!BOUNDS && pll_req && !past_pll_req) begin
        assert (!pll_ack);
      end

      cover (own_owner && (op_valid != '0));
      cover (past_owner && !own_owner && mc_phyupd_ack);
      cover (window_age_q == AGE_W'(deadline) + AGE_W'(8));
      cover (window_age_q == AGE_W'(deadline) + AGE_W'(DRAIN_MAX / 2));
    end
  end

endmodule
