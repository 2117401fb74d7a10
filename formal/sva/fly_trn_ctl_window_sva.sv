module fly_trn_ctl_window_sva
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  // an engine ends its longest operation (15 write-eye transfers at the longest gaps) and the
  // comparator its timeout within 8,192 cycles, and the pll answers within 256
  parameter int DRAIN_LIMIT = 8192 + 4 * 256,
  // own cycles of a switch, pll handshakes left out
  parameter int SWITCH_LIMIT = 128,
  parameter int WITHDRAWN_LIMIT = 192
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      mc_rst_n,
  input logic                      mc_init_start,
  input logic                      mc_init_complete,
  input logic                      mc_phyupd_req,
  input logic                      mc_phyupd_ack,
  input logic                      own_take,
  input logic                      own_owner,
  input logic [NUM_CH-1:0]         op_valid,
  input logic                      pll_req,
  input logic                      pll_ack,
  input logic                      want_trk,
  input logic [DEADLINE_W-1:0]     trn_deadline,
  input logic [TRK_DEADLINE_W-1:0] trk_deadline
);

  localparam int AGE_W = DEADLINE_W + 1;
  localparam int OWN_W = 16;

  logic             acked_q;
  logic [AGE_W-1:0] window_age_q;
  logic [AGE_W-1:0] deadline_q;
  logic [OWN_W-1:0] own_q;
  logic             withdrawn_q;

  // cycles since the acknowledge rose, while the request is up
  always_ff @(posedge clk) begin
    if (!rst_n || !mc_phyupd_req) begin
      acked_q      <= 1'b0;
      window_age_q <= '0;
    end else if (acked_q || mc_phyupd_ack) begin
      acked_q <= 1'b1;
      if (window_age_q != '1) begin
        window_age_q <= window_age_q + 1'b1;
      end
    end
    if (!acked_q) begin
      deadline_q <= want_trk ? AGE_W'(trk_deadline) : AGE_W'(trn_deadline);
    end
  end

  // own cycles of a switch, and whether the controller withdrew it
  always_ff @(posedge clk) begin
    if (!rst_n || mc_init_complete) begin
      own_q       <= '0;
      withdrawn_q <= 1'b0;
    end else begin
      if (!pll_req && !pll_ack && (own_q != '1)) begin
        own_q <= own_q + 1'b1;
      end
      if (!mc_init_start) begin
        withdrawn_q <= 1'b1;
      end
    end
  end

  // commands only inside the window
  a_take_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    own_take |-> mc_phyupd_req && mc_phyupd_ack);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_op_in_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      op_valid[c] |-> own_owner && mc_phyupd_ack);
  end

  a_req_after_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(mc_phyupd_req) && mc_rst_n |-> !own_owner);

  // every window ends by its deadline and a drain
  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    acked_q |-> window_age_q <= deadline_q + AGE_W'(DRAIN_LIMIT));

  // a switch completes within the unit's own budget beyond the pll
  a_switch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mc_init_complete |-> own_q <= OWN_W'(withdrawn_q ? WITHDRAWN_LIMIT : SWITCH_LIMIT));

  // the pll is asked only while its acknowledge is low
  a_pll_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(pll_req) |-> !pll_ack);

endmodule

bind fly_trn_ctl fly_trn_ctl_window_sva u_window_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
    .mc_init_start   (mc_init_start),
    .mc_init_complete(mc_init_complete),
    .mc_phyupd_req   (mc_phyupd_req),
    .mc_phyupd_ack   (mc_phyupd_ack),
    .own_take        (own.take),
    .own_owner       (own.owner),
    .op_valid        (op_valid),
    .pll_req         (pll_req),
    .pll_ack         (pll_ack),
    .want_trk        (win_trk),
    .trn_deadline    (cfg.cfg.trn_deadline),
    .trk_deadline    (cfg.cfg.trk_deadline)
);
