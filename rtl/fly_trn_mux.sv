module fly_trn_mux
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,

  input  logic [NUM_CH-1:0]                    mc_cmd_valid,
  input  logic [NUM_CH-1:0][3:0]               mc_cmd,
  input  logic [NUM_CH-1:0][NUM_RANKS-1:0]     mc_cs,
  input  logic [NUM_CH-1:0][BANK_W-1:0]        mc_bank,
  input  logic [NUM_CH-1:0][ROW_W-1:0]         mc_row,
  input  logic [NUM_CH-1:0][COL_W-1:0]         mc_col,
  input  logic [NUM_CH-1:0][MA_W-1:0]          mc_ma,
  input  logic [NUM_CH-1:0][OP_W-1:0]          mc_op,
  input  logic [NUM_CH-1:0]                    mc_wrdata_en,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    mc_wrdata,
  input  logic [NUM_CH-1:0][AXI_STRB_W-1:0]    mc_wrdata_mask,
  input  logic [NUM_CH-1:0]                    mc_rddata_en,
  output logic [NUM_CH-1:0]                    mc_rddata_valid,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]    mc_rddata,

  output logic [NUM_CH-1:0]                    phy_cmd_valid,
  output logic [NUM_CH-1:0][3:0]               phy_cmd,
  output logic [NUM_CH-1:0][2:0]               phy_prim,
  output logic [NUM_CH-1:0][NUM_RANKS-1:0]     phy_cs,
  output logic [NUM_CH-1:0][BANK_W-1:0]        phy_bank,
  output logic [NUM_CH-1:0][ROW_W-1:0]         phy_row,
  output logic [NUM_CH-1:0][COL_W-1:0]         phy_col,
  output logic [NUM_CH-1:0][MA_W-1:0]          phy_ma,
  output logic [NUM_CH-1:0][OP_W-1:0]          phy_op,
  output logic [NUM_CH-1:0]                    phy_wrdata_en,
  output logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_wrdata,
  output logic [NUM_CH-1:0][AXI_STRB_W-1:0]    phy_wrdata_mask,
  output logic [NUM_CH-1:0]                    phy_rddata_en,
  input  logic [NUM_CH-1:0]                    phy_rddata_valid,
  input  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,
  input  logic [NUM_CH-1:0][DMI_W-1:0]         phy_rddata_dmi,
  input  logic [NUM_CH-1:0]                    phy_sample_valid,
  input  logic [NUM_CH-1:0][15:0]              phy_sample,

  fly_trn_own_if.mux                           own,
  fly_trn_bus_if.mux                           bus [NUM_CH],
  fly_trn_rd_if.mux                            rd  [NUM_CH],
  fly_trn_mon_if.mux                           mon
);

  // outstanding read beats, counted against rddata_en cycles
  localparam int BEAT_CNT_W = LAT_W + 1;
  localparam int BURST_BEATS = 2;

  logic                                 owner_q;
  logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    unit_beats_q;
  logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    mc_beats_q;
  logic [NUM_CH-1:0][BEAT_CNT_W-1:0]    phy_beats_q;
  logic [NUM_CH-1:0]                    unit_beat;
  logic [NUM_CH-1:0]                    mc_beat;
  logic [NUM_CH-1:0]                    rd_type;
  logic [NUM_CH-1:0]                    unit_cmd_valid;
  prim_e [NUM_CH-1:0]                   unit_prim;
  phy_cmd_t [NUM_CH-1:0]                unit_group;
  phy_cmd_t [NUM_CH-1:0]                mc_group;
  phy_cmd_t [NUM_CH-1:0]                phy_group;
  logic [NUM_CH-1:0]                    unit_rddata_en;
  logic [NUM_CH-1:0]                    unit_wrdata_en;
  logic                                 mc_rest;
  logic                                 unit_rest;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch

    // command group, selected by the owner register
    assign unit_cmd_valid[c] = bus[c].cmd_valid;
    assign unit_prim[c]      = bus[c].prim;
    assign unit_group[c]     = '{
        cmd: bus[c].cmd,
        cs: bus[c].cs,
        bank: bus[c].bank,
        row: bus[c].row,
        col: bus[c].col,
        ma: bus[c].ma,
        op: bus[c].op
    };
    assign mc_group[c] = '{
        cmd: cmd_e'(mc_cmd[c]),
        cs: mc_cs[c],
        bank: mc_bank[c],
        row: mc_row[c],
        col: mc_col[c],
        ma: mc_ma[c],
        op: mc_op[c]
    };

    assign phy_cmd_valid[c] = owner_q ? unit_cmd_valid[c] : mc_cmd_valid[c];
    assign phy_prim[c]      = owner_q ? unit_prim[c] : PRIM_NONE;
    assign phy_group[c]     = owner_q ? unit_group[c] : mc_group[c];
    assign phy_cmd[c]       = phy_group[c].cmd;
    assign phy_cs[c]        = phy_group[c].cs;
    assign phy_bank[c]      = phy_group[c].bank;
    assign phy_row[c]       = phy_group[c].row;
    assign phy_col[c]       = phy_group[c].col;
    assign phy_ma[c]        = phy_group[c].ma;
    assign phy_op[c]        = phy_group[c].op;

    // write data: the unit wins its own wrdata_en cycles, whoever owns the commands
    assign unit_wrdata_en[c]  = bus[c].wrdata_en;
    assign phy_wrdata_en[c]   = mc_wrdata_en[c] || unit_wrdata_en[c];
    assign phy_wrdata[c]      = unit_wrdata_en[c] ? bus[c].wrdata : mc_wrdata[c];
    assign phy_wrdata_mask[c] = unit_wrdata_en[c] ? bus[c].wrdata_mask : mc_wrdata_mask[c];

    // read enables and returning beats
    assign unit_rddata_en[c] = bus[c].rddata_en;
    assign phy_rddata_en[c]  = mc_rddata_en[c] || unit_rddata_en[c];

    assign unit_beat[c]       = phy_rddata_valid[c] && (unit_beats_q[c] != '0);
    assign mc_beat[c]         = phy_rddata_valid[c] && (unit_beats_q[c] == '0);
    assign mc_rddata_valid[c] = mc_beat[c];
    assign mc_rddata[c]       = phy_rddata[c];

    assign rd[c].beat_valid   = unit_beat[c];
    assign rd[c].beat         = phy_rddata[c];
    assign rd[c].beat_dmi     = phy_rddata_dmi[c];
    assign rd[c].sample_valid = phy_sample_valid[c];
    assign rd[c].sample       = phy_sample[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_beats_q[c] <= '0;
      end else if (unit_rddata_en[c] && !unit_beat[c]) begin
        unit_beats_q[c] <= unit_beats_q[c] + 1'b1;
      end else if (!unit_rddata_en[c] && unit_beat[c]) begin
        unit_beats_q[c] <= unit_beats_q[c] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mc_beats_q[c] <= '0;
      end else if (mc_rddata_en[c] && !(mc_beat[c] && (mc_beats_q[c] != '0))) begin
        mc_beats_q[c] <= mc_beats_q[c] + 1'b1;
      end else if (!mc_rddata_en[c] && mc_beat[c] && (mc_beats_q[c] != '0)) begin
        mc_beats_q[c] <= mc_beats_q[c] - 1'b1;
      end
    end

    // read bursts in flight on the phy side, from either owner
    assign rd_type[c] = phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE)
        && ((phy_cmd[c] == CMD_RD) || (phy_cmd[c] == CMD_MRR)
        || ((phy_cmd[c] == CMD_MPC) && ((phy_op[c] == MPC_RD_FIFO) || (phy_op[c] == MPC_RD_DQCAL))));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phy_beats_q[c] <= '0;
      end else if (rd_type[c]) begin
        phy_beats_q[c] <= phy_beats_q[c] + BEAT_CNT_W'(BURST_BEATS)
            - BEAT_CNT_W'(phy_rddata_valid[c] && (phy_beats_q[c] != '0));
      end else if (phy_rddata_valid[c] && (phy_beats_q[c] != '0)) begin
        phy_beats_q[c] <= phy_beats_q[c] - 1'b1;
      end
    end

    assign mon.rd_cmd[c]      = rd_type[c];
    assign mon.rd_inflight[c] = (phy_beats_q[c] != '0);
  end

  // controller commands as they arrive, whoever owns the bus
  assign mon.mc_cmd_valid = mc_cmd_valid;
  assign mon.mc_cs        = mc_cs;
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mon
    assign mon.mc_cmd[c] = cmd_e'(mc_cmd[c]);
  end

  // owner select, moved only at rest or when take falls
  always_comb begin
    mc_rest   = (mc_wrdata_en == '0) && (mc_rddata_en == '0);
    unit_rest = (unit_wrdata_en == '0);
    for (int c = 0; c < NUM_CH; c++) begin
      mc_rest   = mc_rest && (mc_beats_q[c] == '0);
      unit_rest = unit_rest && (unit_beats_q[c] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= 1'b0;
    end else if (!owner_q && own.take && mc_rest && unit_rest) begin
      owner_q <= 1'b1;
    end else if (owner_q && !own.take) begin
      owner_q <= 1'b0;
    end
  end

  assign own.owner     = owner_q;
  assign mon.owner     = owner_q;
  assign own.mc_rest   = mc_rest;
  assign own.unit_rest = unit_rest;

endmodule
