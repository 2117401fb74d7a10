module fv_trn_mux
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_in,

  // controller side, free
  input logic [NUM_CH-1:0]                    mc_cmd_valid,
  input logic [NUM_CH-1:0][3:0]               mc_cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]     mc_cs,
  input logic [NUM_CH-1:0][BANK_W-1:0]        mc_bank,
  input logic [NUM_CH-1:0][ROW_W-1:0]         mc_row,
  input logic [NUM_CH-1:0][COL_W-1:0]         mc_col,
  input logic [NUM_CH-1:0][MA_W-1:0]          mc_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]          mc_op,
  input logic [NUM_CH-1:0]                    mc_wrdata_en,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    mc_wrdata,
  input logic [NUM_CH-1:0][AXI_STRB_W-1:0]    mc_wrdata_mask,
  input logic [NUM_CH-1:0]                    mc_rddata_en,

  // command engines, free
  input logic [NUM_CH-1:0]                    unit_cmd_valid,
  input logic [NUM_CH-1:0][3:0]               unit_cmd,
  input logic [NUM_CH-1:0][2:0]               unit_prim,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]     unit_cs,
  input logic [NUM_CH-1:0][BANK_W-1:0]        unit_bank,
  input logic [NUM_CH-1:0][ROW_W-1:0]         unit_row,
  input logic [NUM_CH-1:0][COL_W-1:0]         unit_col,
  input logic [NUM_CH-1:0][MA_W-1:0]          unit_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]          unit_op,
  input logic [NUM_CH-1:0]                    unit_wrdata_en,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    unit_wrdata,
  input logic [NUM_CH-1:0][AXI_STRB_W-1:0]    unit_wrdata_mask,
  input logic [NUM_CH-1:0]                    unit_rddata_en,

  // phy and sequencer, free
  input logic [NUM_CH-1:0]                    phy_rddata_valid,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,
  input logic [NUM_CH-1:0][DMI_W-1:0]         phy_rddata_dmi,
  input logic [NUM_CH-1:0]                    phy_sample_valid,
  input logic [NUM_CH-1:0][15:0]              phy_sample,
  input logic                                 take
);

  localparam int REF_W = LAT_W + 1;

  // reset in the first cycle and at any later one
  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid && !rst_in;

  logic [NUM_CH-1:0]                 mc_rddata_valid;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] mc_rddata;
  logic [NUM_CH-1:0]                 phy_cmd_valid;
  logic [NUM_CH-1:0][3:0]            phy_cmd;
  logic [NUM_CH-1:0][2:0]            phy_prim;
  logic [NUM_CH-1:0][NUM_RANKS-1:0]  phy_cs;
  logic [NUM_CH-1:0][BANK_W-1:0]     phy_bank;
  logic [NUM_CH-1:0][ROW_W-1:0]      phy_row;
  logic [NUM_CH-1:0][COL_W-1:0]      phy_col;
  logic [NUM_CH-1:0][MA_W-1:0]       phy_ma;
  logic [NUM_CH-1:0][OP_W-1:0]       phy_op;
  logic [NUM_CH-1:0]                 phy_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask;
  logic [NUM_CH-1:0]                 phy_rddata_en;
  logic [NUM_CH-1:0]                 beat_valid;

  fly_trn_own_if u_own ();
  fly_trn_bus_if u_bus [NUM_CH] ();
  fly_trn_rd_if  u_rd [NUM_CH] ();
  fly_trn_mon_if u_mon ();

  assign u_own.take = take;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_bus
    assign u_bus[c].cmd_valid   = unit_cmd_valid[c];
    assign u_bus[c].cmd         = cmd_e'(unit_cmd[c]);
    assign u_bus[c].prim        = prim_e'(unit_prim[c]);
    assign u_bus[c].cs          = unit_cs[c];
    assign u_bus[c].bank        = unit_bank[c];
    assign u_bus[c].row         = unit_row[c];
    assign u_bus[c].col         = unit_col[c];
    assign u_bus[c].ma          = unit_ma[c];
    assign u_bus[c].op          = unit_op[c];
    assign u_bus[c].wrdata_en   = unit_wrdata_en[c];
    assign u_bus[c].wrdata      = unit_wrdata[c];
    assign u_bus[c].wrdata_mask = unit_wrdata_mask[c];
    assign u_bus[c].rddata_en   = unit_rddata_en[c];
    assign beat_valid[c]        = u_rd[c].beat_valid;
  end

  fly_trn_mux u_mux (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_cmd_valid    (mc_cmd_valid),
    .mc_cmd          (mc_cmd),
    .mc_cs           (mc_cs),
    .mc_bank         (mc_bank),
    .mc_row          (mc_row),
    .mc_col          (mc_col),
    .mc_ma           (mc_ma),
    .mc_op           (mc_op),
    .mc_wrdata_en    (mc_wrdata_en),
    .mc_wrdata       (mc_wrdata),
    .mc_wrdata_mask  (mc_wrdata_mask),
    .mc_rddata_en    (mc_rddata_en),
    .mc_rddata_valid (mc_rddata_valid),
    .mc_rddata       (mc_rddata),
    .phy_cmd_valid   (phy_cmd_valid),
    .phy_cmd         (phy_cmd),
    .phy_prim        (phy_prim),
    .phy_cs          (phy_cs),
    .phy_bank        (phy_bank),
    .phy_row         (phy_row),
    .phy_col         (phy_col),
    .phy_ma          (phy_ma),
    .phy_op          (phy_op),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata_en   (phy_rddata_en),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_rddata      (phy_rddata),
    .phy_rddata_dmi  (phy_rddata_dmi),
    .phy_sample_valid(phy_sample_valid),
    .phy_sample      (phy_sample),
    .own             (u_own.mux),
    .bus             (u_bus),
    .rd              (u_rd),
    .mon             (u_mon.mux)
  );

  // reference counts of outstanding beats, one per side, the unit's served first
  logic [NUM_CH-1:0][REF_W-1:0] unit_ref_q;
  logic [NUM_CH-1:0][REF_W-1:0] mc_ref_q;
  logic                         rest_ref;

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
    rest_ref = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      rest_ref = rest_ref && (unit_ref_q[c] == '0) && (mc_ref_q[c] == '0)
          && !unit_wrdata_en[c] && !mc_wrdata_en[c];
    end
  end

  // no count wraps: a read enable every cycle for longer than the widest latency is not a real load
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      assume (unit_ref_q[c] != '1);
      assume (mc_ref_q[c] != '1);
    end
  end

  logic owner;
  logic past_owner_q;
  logic past_take_q;
  logic past_rest_q;
  logic past_rst_n_q;

  assign owner = u_own.owner;

  always_ff @(posedge clk) begin
    past_owner_q <= owner;
    past_take_q  <= take;
    past_rest_q  <= rest_ref;
    past_rst_n_q <= rst_n;
  end

  always_comb begin
    if (past_valid) begin

      // the command group comes from the owner alone
      for (int c = 0; c < NUM_CH; c++) begin
        if (owner) begin
          assert (phy_cmd_valid[c] == unit_cmd_valid[c]);
          assert ({phy_cmd[c], phy_prim[c], phy_cs[c], phy_bank[c], phy_row[c], phy_col[c], phy_ma[c],
                   phy_op[c]} == {unit_cmd[c], unit_prim[c], unit_cs[c], unit_bank[c], unit_row[c],
                                  unit_col[c], unit_ma[c], unit_op[c]});
        end else begin
          assert (phy_cmd_valid[c] == mc_cmd_valid[c]);
          assert ({phy_cmd[c], phy_prim[c], phy_cs[c], phy_bank[c], phy_row[c], phy_col[c], phy_ma[c],
                   phy_op[c]} == {mc_cmd[c], 3'd0, mc_cs[c], mc_bank[c], mc_row[c], mc_col[c], mc_ma[c],
                                  mc_op[c]});
        end

        // the counts behind the rest flags
        assert (u_mux.unit_beats_q[c] == unit_ref_q[c]);
        assert (u_mux.mc_beats_q[c] == mc_ref_q[c]);

        // returning beats go to the side that asked first
        assert (beat_valid[c] == (phy_rddata_valid[c] && (unit_ref_q[c] != '0)));
        assert (mc_rddata_valid[c] == (phy_rddata_valid[c] && (unit_ref_q[c] == '0)));
      end

      // the owner moves to the unit only on take with both sides at rest, and back only when take is
      // low or at reset
      if (!past_owner_q && owner) begin
        assert (past_take_q && past_rest_q && past_rst_n_q);
      end
      if (past_owner_q && !owner) begin
        assert (!past_take_q || !past_rst_n_q);
      end

      // the unit takes the bus, and a withdrawn window leaves its beats to come back to it
      cover (!past_owner_q && owner);
      cover (!owner && past_owner_q && (unit_ref_q[0] != '0));
      cover (!owner && beat_valid[0] && mc_rddata_en[0] && (mc_ref_q[0] != '0));
    end
  end

endmodule
