module fly_trn_mux_sva
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int QUEUE_DEPTH = 32
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         mc_rst_n,
  input logic                         take,
  input logic                         owner,
  input logic                         mc_rest,
  input logic                         unit_rest,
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
  input logic     [NUM_CH-1:0]        mc_rddata_valid,
  input logic     [NUM_CH-1:0]        rd_cmd,
  input logic     [NUM_CH-1:0]        wr_cmd
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int FILL_W = $clog2(QUEUE_DEPTH + 1);

  // owners of the read enables in order, emptied by the controller's reset
  logic [NUM_CH-1:0][QUEUE_DEPTH-1:0] ring_q;
  logic [NUM_CH-1:0][PTR_W-1:0]       head_q;
  logic [NUM_CH-1:0][PTR_W-1:0]       tail_q;
  logic [NUM_CH-1:0][FILL_W-1:0]      fill_q;
  logic [NUM_CH-1:0][FILL_W-1:0]      unit_fill_q;
  logic [NUM_CH-1:0]                  push;
  logic [NUM_CH-1:0]                  pop;
  logic [NUM_CH-1:0]                  head_unit;
  logic                               mc_rest_ref;
  logic                               unit_rest_ref;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ring
    assign push[c]      = mc_rddata_en[c] || unit_rddata_en[c];
    assign pop[c]       = phy_rddata_valid[c] && (fill_q[c] != '0);
    assign head_unit[c] = (fill_q[c] != '0) && ring_q[c][head_q[c]];

    always_ff @(posedge clk) begin
      if (!mc_rst_n) begin
        head_q[c]      <= '0;
        tail_q[c]      <= '0;
        fill_q[c]      <= '0;
        unit_fill_q[c] <= '0;
      end else begin
        if (push[c]) begin
          ring_q[c][tail_q[c]] <= unit_rddata_en[c];
          tail_q[c]            <= (32'(tail_q[c]) == QUEUE_DEPTH - 1) ? '0 : tail_q[c] + 1'b1;
        end
        if (pop[c]) begin
          head_q[c] <= (32'(head_q[c]) == QUEUE_DEPTH - 1) ? '0 : head_q[c] + 1'b1;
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

  // rest flags and the owner select: to the unit on take at rest, back when take is low
  a_rest :
  assert property (@(posedge clk) disable iff (!mc_rst_n)
    (mc_rest == mc_rest_ref) && (unit_rest == unit_rest_ref));

  a_owner_take :
  assert property (@(posedge clk) disable iff (!rst_n || !mc_rst_n)
    $rose(owner) |-> $past(take && mc_rest_ref && unit_rest_ref && rst_n));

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

    // beats to the owner at the head of the queue, to the controller when it is empty
    a_beat_route :
    assert property (@(posedge clk) disable iff (!mc_rst_n)
      (unit_beat_valid[c] == (phy_rddata_valid[c] && head_unit[c]))
          && (mc_rddata_valid[c] == (phy_rddata_valid[c] && !head_unit[c])));

    // read and write commands on the phy side
    a_rd_cmd :
    assert property (@(posedge clk)
      rd_cmd[c] == (phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE)
          && ((phy_group[c].cmd == CMD_RD) || (phy_group[c].cmd == CMD_MRR)
          || ((phy_group[c].cmd == CMD_MPC)
          && ((phy_group[c].op == MPC_RD_FIFO) || (phy_group[c].op == MPC_RD_DQCAL))))));

    a_wr_cmd :
    assert property (@(posedge clk)
      wr_cmd[c] == (phy_cmd_valid[c] && (phy_prim[c] == PRIM_NONE)
          && ((phy_group[c].cmd == CMD_WR) || (phy_group[c].cmd == CMD_MWR)
          || ((phy_group[c].cmd == CMD_MPC) && (phy_group[c].op == MPC_WR_FIFO)))));
  end

endmodule
