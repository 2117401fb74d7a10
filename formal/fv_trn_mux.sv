module fv_trn_mux
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_in,
  input logic                                 mc_rst_in,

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

  // a short queue keeps the proof small
  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);

  // both resets in the first cycle and either at any later one
  logic past_valid = 1'b0;
  logic rst_n;
  logic mc_rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n    = past_valid && !rst_in;
  assign mc_rst_n = past_valid && !mc_rst_in;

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
  logic [NUM_CH-1:0]                 rd_cmd;
  logic [NUM_CH-1:0]                 wr_cmd;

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
    assign rd_cmd[c]            = u_mon.rd_cmd[c];
    assign wr_cmd[c]            = u_mon.wr_cmd[c];
  end

  fly_trn_mux #(
    .QUEUE_DEPTH(DEPTH)
  ) u_mux (
    .clk             (clk),
    .rst_n           (rst_n),
    .mc_rst_n        (mc_rst_n),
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

  // reference owner queue: a ring with pointers, emptied by the controller's reset
  logic [NUM_CH-1:0][DEPTH-1:0]  ring_q;
  logic [NUM_CH-1:0][PTR_W-1:0]  head_q;
  logic [NUM_CH-1:0][PTR_W-1:0]  tail_q;
  logic [NUM_CH-1:0][FILL_W-1:0] fill_q;
  logic [NUM_CH-1:0][FILL_W-1:0] unit_fill_q;
  logic [NUM_CH-1:0]             push;
  logic [NUM_CH-1:0]             pop;
  logic [NUM_CH-1:0]             head_unit;
  logic                          mc_rest_ref;
  logic                          unit_rest_ref;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ring
    assign push[c]      = mc_rddata_en[c] || unit_rddata_en[c];
    assign pop[c]       = phy_rddata_valid[c] && (fill_q[c] != '0);
    assign head_unit[c] = (fill_q[c] != '0) && ring_q[c][head_q[c]];

    always_ff @(posedge clk) begin
      if (!mc_rst_n) begin
        ring_q[c]      <= '0;
        head_q[c]      <= '0;
        tail_q[c]      <= '0;
        fill_q[c]      <= '0;
        unit_fill_q[c] <= '0;
      end else begin
        if (push[c]) begin
          ring_q[c][tail_q[c]] <= unit_rddata_en[c];
          tail_q[c]            <= tail_q[c] + 1'b1;
        end
        if (pop[c]) begin
          head_q[c] <= head_q[c] + 1'b1;
        end
        fill_q[c]      <= fill_q[c] + FILL_W'(push[c]) - FILL_W'(pop[c]);
        unit_fill_q[c] <= unit_fill_q[c] + FILL_W'(push[c] && unit_rddata_en[c])
            - FILL_W'(pop[c] && head_unit[c]);
      end
    end
  end

  always_comb begin
    mc_rest_ref   = 1'b1;
    unit_rest_ref = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      mc_rest_ref   = mc_rest_ref && (fill_q[c] == unit_fill_q[c]) && !mc_wrdata_en[c] && !mc_rddata_en[c];
      unit_rest_ref = unit_rest_ref && (unit_fill_q[c] == '0) && !unit_wrdata_en[c];
    end
  end

  // legal use: no more enables outstanding than the queue holds
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      assume (!(push[c] && !pop[c] && (fill_q[c] == FILL_W'(DEPTH))));
    end
  end

  logic              owner;
  logic              past_owner_q;
  logic              past_take_q;
  logic              past_rest_q;
  logic              past_rst_n_q;
  logic [NUM_CH-1:0] past_beat_q;

  assign owner = u_own.owner;

  always_ff @(posedge clk) begin
    past_owner_q <= owner;
    past_take_q  <= take;
    past_rest_q  <= mc_rest_ref && unit_rest_ref;
    past_rst_n_q <= rst_n;
    past_beat_q  <= beat_valid;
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

        // returning beats go to the owner at the head of the queue, and to the controller when it is
        // empty
        assert (beat_valid[c] == (phy_rddata_valid[c] && head_unit[c]));
        assert (mc_rddata_valid[c] == (phy_rddata_valid[c] && !head_unit[c]));

        // write and read commands as seen on the phy side
        assert (rd_cmd[c] == (phy_cmd_valid[c] && (phy_prim[c] == 3'd0)
            && ((phy_cmd[c] == CMD_RD) || (phy_cmd[c] == CMD_MRR)
            || ((phy_cmd[c] == CMD_MPC) && ((phy_op[c] == MPC_RD_FIFO) || (phy_op[c] == MPC_RD_DQCAL))))));
        assert (wr_cmd[c] == (phy_cmd_valid[c] && (phy_prim[c] == 3'd0)
            && ((phy_cmd[c] == CMD_WR) || (phy_cmd[c] == CMD_MWR)
            || ((phy_cmd[c] == CMD_MPC) && (phy_op[c] == MPC_WR_FIFO)))));
      end

      // the rest flags that the sequencer waits for
      assert (u_own.mc_rest == mc_rest_ref);
      assert (u_own.unit_rest == unit_rest_ref);

      // the owner moves to the unit only on take with both sides at rest, and back only when take is
      // low or at reset
      if (!past_owner_q && owner) begin
        assert (past_take_q && past_rest_q && past_rst_n_q);
      end
      if (past_owner_q && !owner) begin
        assert (!past_take_q || !past_rst_n_q);
      end

      // the unit takes the bus, a withdrawn window leaves its beats to come back to it, a beat of the
      // unit comes back after its reset, and a controller beat follows one of the unit
      cover (!past_owner_q && owner);
      cover (!owner && past_owner_q && (unit_fill_q[0] != '0));
      cover (!owner && beat_valid[0] && mc_rddata_en[0] && (fill_q[0] != unit_fill_q[0]));
      cover (beat_valid[0] && !past_rst_n_q && mc_rst_n);
      cover (mc_rddata_valid[0] && past_beat_q[0]);
    end
  end

endmodule
