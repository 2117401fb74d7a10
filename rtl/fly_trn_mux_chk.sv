module fly_trn_mux_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int BEAT_CNT_W = LAT_W + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 owner_q,
  input logic                                 take,
  input logic                                 mc_rest,
  input logic                                 unit_rest,
  input logic [NUM_CH-1:0]                    mc_cmd_valid,
  input logic [NUM_CH-1:0]                    unit_cmd_valid,
  input logic [NUM_CH-1:0]                    mc_wrdata_en,
  input logic [NUM_CH-1:0]                    unit_wrdata_en,
  input logic [NUM_CH-1:0]                    mc_rddata_en,
  input logic [NUM_CH-1:0]                    unit_rddata_en,
  input logic [NUM_CH-1:0]                    phy_rddata_valid,
  input logic [NUM_CH-1:0]                    unit_beat,
  input logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    unit_beats_q,
  input logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    mc_beats_q,
  input logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    phy_beats_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // beats whose read enable came before a reset still return after it, so the counts are trusted only
  // once the longest read latency has passed
  logic [LAT_W+1:0] since_reset_q;
  logic             settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (!settled) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  assign settled = since_reset_q[LAT_W+1];

  // owner select
  a_owner_take :
  assert property ($rose(owner_q) |-> $past(take && mc_rest && unit_rest))
  else $error("owner moved to the unit without take or away from rest");

  a_owner_return :
  assert property ($fell(owner_q) |-> $past(!take))
  else $error("owner returned to the controller while take was high");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    // commands only from the owner
    a_mc_cmd :
    assert property (owner_q |-> !mc_cmd_valid[c])
    else $error("controller command on ch%0d while the unit owns the bus", c);

    a_unit_cmd :
    assert property (!owner_q |-> !unit_cmd_valid[c])
    else $error("unit command on ch%0d while the controller owns the bus", c);

    // data groups shared by both sides
    a_wrdata_one :
    assert property (!(mc_wrdata_en[c] && unit_wrdata_en[c]))
    else $error("controller and unit write data on ch%0d in one cycle", c);

    a_rddata_en_one :
    assert property (!(mc_rddata_en[c] && unit_rddata_en[c]))
    else $error("controller and unit rddata_en on ch%0d in one cycle", c);

    // beat counters
    a_unit_beat_count :
    assert property (unit_beat[c] |-> unit_beats_q[c] != '0)
    else $error("beat routed to the unit on ch%0d with none outstanding", c);

    a_beat_expected :
    assert property (settled && phy_rddata_valid[c] |-> (unit_beats_q[c] != '0) || (mc_beats_q[c] != '0))
    else $error("read beat on ch%0d with no read enable outstanding", c);

    a_phy_beat_expected :
    assert property (settled && phy_rddata_valid[c] |-> phy_beats_q[c] != '0)
    else $error("read beat on ch%0d with no read command in flight", c);

    a_unit_count_room :
    assert property (unit_beats_q[c] != '1)
    else $error("unit beat count on ch%0d overflowed", c);

    a_mc_count_room :
    assert property (mc_beats_q[c] != '1)
    else $error("controller beat count on ch%0d overflowed", c);
  end

endmodule

bind fly_trn_mux fly_trn_mux_chk u_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .owner_q         (owner_q),
  .take            (own.take),
  .mc_rest         (mc_rest),
  .unit_rest       (unit_rest),
  .mc_cmd_valid    (mc_cmd_valid),
  .unit_cmd_valid  (unit_cmd_valid),
  .mc_wrdata_en    (mc_wrdata_en),
  .unit_wrdata_en  (unit_wrdata_en),
  .mc_rddata_en    (mc_rddata_en),
  .unit_rddata_en  (unit_rddata_en),
  .phy_rddata_valid(phy_rddata_valid),
  .unit_beat       (unit_beat),
  .unit_beats_q    (unit_beats_q),
  .mc_beats_q      (mc_beats_q),
  .phy_beats_q     (phy_beats_q)
);
