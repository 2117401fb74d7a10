module fly_trn_mux
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int QUEUE_DEPTH = 32
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 mc_rst_n,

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

  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int OWED_W = LAT_W + 1;
  localparam int BURST_CYCLES = 2;

  // owner queue: bit 1 for a beat of the unit, head at bit 0, zero past the count
  logic [NUM_CH-1:0][QUEUE_DEPTH-1:0]   queue_q;
  logic [NUM_CH-1:0][QUEUE_DEPTH-1:0]   queue_next;
  logic [NUM_CH-1:0][QUEUE_CNT_W-1:0]   queue_count_q;
  logic [NUM_CH-1:0][QUEUE_CNT_W-1:0]   unit_count_q;
  logic [NUM_CH-1:0][QUEUE_CNT_W-1:0]   push_slot;
  logic [NUM_CH-1:0]                    push;
  logic [NUM_CH-1:0]                    pop;
  logic [NUM_CH-1:0]                    unit_beat;
  logic [NUM_CH-1:0]                    mc_beat;

  // enables owed to the bursts on the phy side
  logic [NUM_CH-1:0][OWED_W-1:0]        mc_rd_owed_q;
  logic [NUM_CH-1:0][OWED_W-1:0]        unit_rd_owed_q;
  logic [NUM_CH-1:0][OWED_W-1:0]        mc_wr_owed_q;
  logic [NUM_CH-1:0][OWED_W-1:0]        unit_wr_owed_q;
  logic [NUM_CH-1:0]                    rd_type;
  logic [NUM_CH-1:0]                    wr_type;

  logic                                 owner_q;
  logic [NUM_CH-1:0]                    unit_cmd_valid;
  prim_e [NUM_CH-1:0]                   unit_prim;
  phy_cmd_t [NUM_CH-1:0]                unit_group;
  phy_cmd_t [NUM_CH-1:0]                mc_group;
  phy_cmd_t [NUM_CH-1:0]                phy_group;
  logic [NUM_CH-1:0]                    unit_rddata_en;
  logic [NUM_CH-1:0]                    unit_wrdata_en;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]    unit_wrdata;
  logic [NUM_CH-1:0][AXI_STRB_W-1:0]    unit_wrdata_mask;
  logic                                 mc_rest;
  logic                                 unit_rest;

  function automatic logic [OWED_W-1:0] owed_next(logic [OWED_W-1:0] owed, logic add, logic pay);
    logic [OWED_W-1:0] sum;
    sum = owed + (add ? OWED_W'(BURST_CYCLES) : '0);
    return (pay && (sum != '0)) ? sum - 1'b1 : sum;
  endfunction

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
    assign unit_wrdata_en[c]   = bus[c].wrdata_en;
    assign unit_wrdata[c]      = bus[c].wrdata;
    assign unit_wrdata_mask[c] = bus[c].wrdata_mask;
    assign phy_wrdata_en[c]    = mc_wrdata_en[c] || unit_wrdata_en[c];
    assign phy_wrdata[c]       = unit_wrdata_en[c] ? unit_wrdata[c] : mc_wrdata[c];
    assign phy_wrdata_mask[c]  = unit_wrdata_en[c] ? unit_wrdata_mask[c] : mc_wrdata_mask[c];

    // read enables and returning beats
    assign unit_rddata_en[c] = bus[c].rddata_en;
    assign phy_rddata_en[c]  = mc_rddata_en[c] || unit_rddata_en[c];

    assign unit_beat[c]       = phy_rddata_valid[c] && queue_q[c][0];
    assign mc_beat[c]         = phy_rddata_valid[c] && !queue_q[c][0];
    assign mc_rddata_valid[c] = mc_beat[c];
    assign mc_rddata[c]       = phy_rddata[c];

    assign rd[c].beat_valid   = unit_beat[c];
    assign rd[c].beat         = phy_rddata[c];
    assign rd[c].beat_dmi     = phy_rddata_dmi[c];
    assign rd[c].sample_valid = phy_sample_valid[c];
    assign rd[c].sample       = phy_sample[c];

    // owner queue
    assign pop[c]       = phy_rddata_valid[c] && (queue_count_q[c] != '0);
    assign push[c]      = phy_rddata_en[c] && (pop[c] || (queue_count_q[c] != QUEUE_CNT_W'(QUEUE_DEPTH)));
    assign push_slot[c] = pop[c] ? queue_count_q[c] - 1'b1 : queue_count_q[c];

    always_comb begin
      queue_next[c] = pop[c] ? (queue_q[c] >> 1) : queue_q[c];
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (push[c] && (push_slot[c] == QUEUE_CNT_W'(i))) begin
          queue_next[c][i] = unit_rddata_en[c];
        end
      end
    end

    // the controller's reset alone clears the queue, because beats of the unit's reads still return
    // after the unit's reset and must not reach the controller
    always_ff @(posedge clk) begin
      if (!mc_rst_n) begin
        queue_q[c]       <= '0;
        queue_count_q[c] <= '0;
        unit_count_q[c]  <= '0;
      end else begin
        queue_q[c]       <= queue_next[c];
        queue_count_q[c] <= queue_count_q[c] + QUEUE_CNT_W'(push[c]) - QUEUE_CNT_W'(pop[c]);
        unit_count_q[c]  <= unit_count_q[c] + QUEUE_CNT_W'(push[c] && unit_rddata_en[c])
            - QUEUE_CNT_W'(pop[c] && queue_q[c][0]);
      end
    end

    // read and write bursts on the phy side
    assign rd_type[c] = phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE)
        && ((phy_cmd[c] == CMD_RD) || (phy_cmd[c] == CMD_MRR)
        || ((phy_cmd[c] == CMD_MPC) && ((phy_op[c] == MPC_RD_FIFO) || (phy_op[c] == MPC_RD_DQCAL))));
    assign wr_type[c] = phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE)
        && ((phy_cmd[c] == CMD_WR) || (phy_cmd[c] == CMD_MWR)
        || ((phy_cmd[c] == CMD_MPC) && (phy_op[c] == MPC_WR_FIFO)));

    // enables still owed, kept apart by owner so that each side's reset cancels only its own
    always_ff @(posedge clk) begin
      if (!mc_rst_n) begin
        mc_rd_owed_q[c] <= '0;
        mc_wr_owed_q[c] <= '0;
      end else begin
        mc_rd_owed_q[c] <= owed_next(mc_rd_owed_q[c], rd_type[c] && !owner_q, mc_rddata_en[c]);
        mc_wr_owed_q[c] <= owed_next(mc_wr_owed_q[c], wr_type[c] && !owner_q, mc_wrdata_en[c]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_rd_owed_q[c] <= '0;
        unit_wr_owed_q[c] <= '0;
      end else begin
        unit_rd_owed_q[c] <= owed_next(unit_rd_owed_q[c], rd_type[c] && owner_q, unit_rddata_en[c]);
        unit_wr_owed_q[c] <= owed_next(unit_wr_owed_q[c], wr_type[c] && owner_q, unit_wrdata_en[c]);
      end
    end

    assign mon.rd_cmd[c]      = rd_type[c];
    assign mon.rd_inflight[c] = (queue_count_q[c] != '0) || (mc_rd_owed_q[c] != '0)
        || (unit_rd_owed_q[c] != '0);
    assign mon.wr_cmd[c]      = wr_type[c];
    assign mon.wr_inflight[c] = (mc_wr_owed_q[c] != '0) || (unit_wr_owed_q[c] != '0);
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
      mc_rest   = mc_rest && (queue_count_q[c] == unit_count_q[c]);
      unit_rest = unit_rest && (unit_count_q[c] == '0);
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
