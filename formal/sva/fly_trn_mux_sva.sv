module fly_trn_mux_sva
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         take,
  input logic                         owner,
  input logic     [NUM_CH-1:0]        mc_cmd_valid,
  input logic     [NUM_CH-1:0]        unit_cmd_valid,
  input logic     [NUM_CH-1:0]        phy_cmd_valid,
  input phy_cmd_t [NUM_CH-1:0]        mc_group,
  input phy_cmd_t [NUM_CH-1:0]        unit_group,
  input phy_cmd_t [NUM_CH-1:0]        phy_group,
  input prim_e    [NUM_CH-1:0]        unit_prim,
  input logic     [NUM_CH-1:0][2:0]   phy_prim,
  input logic     [NUM_CH-1:0]        mc_wrdata_en,
  input logic     [NUM_CH-1:0]        unit_wrdata_en,
  input logic     [NUM_CH-1:0]        mc_rddata_en,
  input logic     [NUM_CH-1:0]        unit_rddata_en,
  input logic     [NUM_CH-1:0]        phy_rddata_valid,
  input logic     [NUM_CH-1:0]        unit_beat_valid,
  input logic     [NUM_CH-1:0]        mc_rddata_valid
);

  localparam int REF_W = LAT_W + 1;

  // outstanding beats of each side, the unit's served first
  logic [NUM_CH-1:0][REF_W-1:0] unit_ref_q;
  logic [NUM_CH-1:0][REF_W-1:0] mc_ref_q;
  logic                         rest;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (!rst_n) begin
        unit_ref_q[c] <= '0;
        mc_ref_q[c]   <= '0;
      end else begin
        unit_ref_q[c] <= unit_ref_q[c] + REF_W'(unit_rddata_en[c])
            - REF_W'(phy_rddata_valid[c] && (unit_ref_q[c] != '0));
        mc_ref_q[c] <= mc_ref_q[c] + REF_W'(mc_rddata_en[c])
            - REF_W'(phy_rddata_valid[c] && (unit_ref_q[c] == '0) && (mc_ref_q[c] != '0));
      end
    end
  end

  always_comb begin
    rest = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      rest = rest && (unit_ref_q[c] == '0) && (mc_ref_q[c] == '0) && !unit_wrdata_en[c]
          && !mc_wrdata_en[c];
    end
  end

  // owner select: to the unit on take at rest, back when take is low
  a_owner_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(owner) |-> $past(take && rest && rst_n));

  a_owner_return :
  assert property (@(posedge clk)
    $fell(owner) |-> $past(!take || !rst_n));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    // the command group from the owner alone
    a_cmd_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
      owner |-> (phy_cmd_valid[c] == unit_cmd_valid[c]) && (phy_group[c] == unit_group[c])
          && (phy_prim[c] == unit_prim[c]));

    a_cmd_mc :
    assert property (@(posedge clk) disable iff (!rst_n)
      !owner |-> (phy_cmd_valid[c] == mc_cmd_valid[c]) && (phy_group[c] == mc_group[c])
          && (phy_prim[c] == PRIM_NONE));

    // beats to the side whose read enable came first
    a_beat_route :
    assert property (@(posedge clk) disable iff (!rst_n)
      (unit_beat_valid[c] == (phy_rddata_valid[c] && (unit_ref_q[c] != '0)))
          && (mc_rddata_valid[c] == (phy_rddata_valid[c] && (unit_ref_q[c] == '0))));
  end

endmodule
