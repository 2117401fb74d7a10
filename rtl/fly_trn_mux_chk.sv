module fly_trn_mux_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
  parameter int QUEUE_DEPTH = 32,
  parameter int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1),
  parameter int OWED_W = LAT_W + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 mc_rst_n,
  input logic                                 owner_q,
  input logic                                 take,
  input logic                                 mc_rest,
  input logic                                 unit_rest,
  input logic     [NUM_CH-1:0]                mc_cmd_valid,
  input logic     [NUM_CH-1:0]                unit_cmd_valid,
  input logic     [NUM_CH-1:0]                phy_cmd_valid,
  input phy_cmd_t [NUM_CH-1:0]                mc_group,
  input phy_cmd_t [NUM_CH-1:0]                unit_group,
  input phy_cmd_t [NUM_CH-1:0]                phy_group,
  input prim_e    [NUM_CH-1:0]                unit_prim,
  input logic     [NUM_CH-1:0][2:0]           phy_prim,
  input logic     [NUM_CH-1:0]                mc_wrdata_en,
  input logic     [NUM_CH-1:0]                unit_wrdata_en,
  input logic     [NUM_CH-1:0]                phy_wrdata_en,
  input logic     [NUM_CH-1:0][AXI_DATA_W-1:0] mc_wrdata,
  input logic     [NUM_CH-1:0][AXI_DATA_W-1:0] unit_wrdata,
  input logic     [NUM_CH-1:0][AXI_DATA_W-1:0] phy_wrdata,
  input logic     [NUM_CH-1:0][AXI_STRB_W-1:0] mc_wrdata_mask,
  input logic     [NUM_CH-1:0][AXI_STRB_W-1:0] unit_wrdata_mask,
  input logic     [NUM_CH-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
  input logic     [NUM_CH-1:0]                mc_rddata_en,
  input logic     [NUM_CH-1:0]                unit_rddata_en,
  input logic     [NUM_CH-1:0]                phy_rddata_en,
  input logic     [NUM_CH-1:0]                phy_rddata_valid,
  input logic     [NUM_CH-1:0][AXI_DATA_W-1:0] phy_rddata,
  input logic     [NUM_CH-1:0][AXI_DATA_W-1:0] mc_rddata,
  input logic     [NUM_CH-1:0]                mc_rddata_valid,
  input logic     [NUM_CH-1:0]                unit_beat,
  input logic     [NUM_CH-1:0][QUEUE_CNT_W-1:0] queue_count_q,
  input logic     [NUM_CH-1:0][QUEUE_CNT_W-1:0] unit_count_q,
  input logic     [NUM_CH-1:0][OWED_W-1:0]    unit_rd_owed_q,
  input logic     [NUM_CH-1:0][OWED_W-1:0]    unit_wr_owed_q,
  input logic     [NUM_CH-1:0]                rd_cmd,
  input logic     [NUM_CH-1:0]                rd_inflight,
  input logic     [NUM_CH-1:0]                wr_cmd,
  input logic     [NUM_CH-1:0]                wr_inflight
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int SETTLE = 64;
  localparam int SETTLE_W = $clog2(SETTLE) + 1;

  default clocking cb @(posedge clk);
  endclocking

  // beats whose read enable came before the controller's reset still return after it, and find the
  // queue empty, so the balance of enables and beats holds only once the longest latency has passed
  logic [SETTLE_W-1:0] since_mc_reset_q;
  logic                settled;

  always_ff @(posedge clk) begin
    if (!mc_rst_n) begin
      since_mc_reset_q <= '0;
    end else if (!settled) begin
      since_mc_reset_q <= since_mc_reset_q + 1'b1;
    end
  end

  assign settled = (since_mc_reset_q == SETTLE_W'(SETTLE));

  // reference queue of owners, a ring with pointers
  logic [NUM_CH-1:0][QUEUE_DEPTH-1:0] ring_q;
  logic [NUM_CH-1:0][PTR_W-1:0]       head_q;
  logic [NUM_CH-1:0][PTR_W-1:0]       tail_q;
  logic [NUM_CH-1:0][QUEUE_CNT_W-1:0] fill_q;
  logic [NUM_CH-1:0][QUEUE_CNT_W-1:0] ring_unit_q;
  logic [NUM_CH-1:0]                  ring_pop;
  logic [NUM_CH-1:0]                  ring_push;
  logic [NUM_CH-1:0]                  head_unit;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ring
    assign ring_pop[c]  = phy_rddata_valid[c] && (fill_q[c] != '0);
    assign ring_push[c] = phy_rddata_en[c] && (ring_pop[c] || (fill_q[c] != QUEUE_CNT_W'(QUEUE_DEPTH)));
    assign head_unit[c] = (fill_q[c] != '0) && ring_q[c][head_q[c]];

    always_ff @(posedge clk) begin
      if (!mc_rst_n) begin
        head_q[c]      <= '0;
        tail_q[c]      <= '0;
        fill_q[c]      <= '0;
        ring_unit_q[c] <= '0;
      end else begin
        if (ring_push[c]) begin
          ring_q[c][tail_q[c]] <= unit_rddata_en[c];
          tail_q[c]            <= (32'(tail_q[c]) == QUEUE_DEPTH - 1) ? '0 : tail_q[c] + 1'b1;
        end
        if (ring_pop[c]) begin
          head_q[c] <= (32'(head_q[c]) == QUEUE_DEPTH - 1) ? '0 : head_q[c] + 1'b1;
        end
        fill_q[c]      <= fill_q[c] + QUEUE_CNT_W'(ring_push[c]) - QUEUE_CNT_W'(ring_pop[c]);
        ring_unit_q[c] <= ring_unit_q[c] + QUEUE_CNT_W'(ring_push[c] && unit_rddata_en[c])
            - QUEUE_CNT_W'(ring_pop[c] && head_unit[c]);
      end
    end
  end

  // owner select
  a_owner_take :
  assert property (disable iff (!rst_n) $rose(owner_q) |-> $past(take && mc_rest && unit_rest))
  else $error("owner moved to the unit without take or away from rest");

  a_owner_return :
  assert property (disable iff (!rst_n) $fell(owner_q) |-> $past(!take))
  else $error("owner returned to the controller while take was high");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    // commands only from the owner
    a_mc_cmd :
    assert property (disable iff (!rst_n) owner_q |-> !mc_cmd_valid[c])
    else $error("controller command on ch%0d while the unit owns the bus", c);

    a_unit_cmd :
    assert property (disable iff (!rst_n) !owner_q |-> !unit_cmd_valid[c])
    else $error("unit command on ch%0d while the controller owns the bus", c);

    // the unit's enables only for its own commands that reached the phy
    a_unit_rd_owed :
    assert property (disable iff (!rst_n) unit_rddata_en[c]
        |-> (unit_rd_owed_q[c] != '0) || (rd_cmd[c] && owner_q))
    else $error("unit rddata_en on ch%0d with no read of the unit owed", c);

    a_unit_wr_owed :
    assert property (disable iff (!rst_n) unit_wrdata_en[c]
        |-> (unit_wr_owed_q[c] != '0) || (wr_cmd[c] && owner_q))
    else $error("unit write data on ch%0d with no write of the unit owed", c);

    // mission path
    a_path_unit :
    assert property (owner_q |-> (phy_cmd_valid[c] == unit_cmd_valid[c]) && (phy_group[c] == unit_group[c])
        && (phy_prim[c] == unit_prim[c]))
    else $error("ch%0d command group not the unit's while it owns the bus", c);

    a_path_mc :
    assert property (!owner_q |-> (phy_cmd_valid[c] == mc_cmd_valid[c]) && (phy_group[c] == mc_group[c])
        && (phy_prim[c] == PRIM_NONE))
    else $error("ch%0d command group not the controller's while it owns the bus", c);

    // the unit's enable is unknown only before its first reset edge
    a_path_wrdata :
    assert property (!$isunknown(unit_wrdata_en[c]) |-> (phy_wrdata_en[c] === (mc_wrdata_en[c] || unit_wrdata_en[c]))
        && (unit_wrdata_en[c] ? (phy_wrdata[c] === unit_wrdata[c]) && (phy_wrdata_mask[c] === unit_wrdata_mask[c])
                              : (phy_wrdata[c] === mc_wrdata[c]) && (phy_wrdata_mask[c] === mc_wrdata_mask[c])))
    else $error("ch%0d write data not passed", c);

    a_path_rddata :
    assert property ((phy_rddata_en[c] === (mc_rddata_en[c] || unit_rddata_en[c]))
        && (mc_rddata[c] === phy_rddata[c]))
    else $error("ch%0d read enable or read data not passed", c);

    // data groups shared by both sides
    a_wrdata_one :
    assert property (disable iff (!rst_n || !mc_rst_n) !(mc_wrdata_en[c] && unit_wrdata_en[c]))
    else $error("controller and unit write data on ch%0d in one cycle", c);

    a_rddata_en_one :
    assert property (disable iff (!rst_n || !mc_rst_n) !(mc_rddata_en[c] && unit_rddata_en[c]))
    else $error("controller and unit rddata_en on ch%0d in one cycle", c);

    // owner queue
    a_queue_overflow :
    assert property (disable iff (!mc_rst_n)
        phy_rddata_en[c] && !phy_rddata_valid[c] |-> queue_count_q[c] != QUEUE_CNT_W'(QUEUE_DEPTH))
    else $error("owner queue of ch%0d overflowed", c);

    a_queue_underflow :
    assert property (disable iff (!mc_rst_n) settled && phy_rddata_valid[c] |-> queue_count_q[c] != '0)
    else $error("read beat on ch%0d with no read enable outstanding", c);

    a_queue_count :
    assert property (disable iff (!mc_rst_n)
        (queue_count_q[c] == fill_q[c]) && (unit_count_q[c] == ring_unit_q[c]))
    else $error("owner queue of ch%0d out of step with its reference", c);

    // beats to their own side
    a_beat_unit :
    assert property (disable iff (!mc_rst_n) unit_beat[c] |-> head_unit[c])
    else $error("controller beat on ch%0d reached the unit", c);

    a_beat_mc :
    assert property (disable iff (!mc_rst_n) mc_rddata_valid[c] |-> !head_unit[c])
    else $error("beat of the unit on ch%0d reached the controller", c);

    a_beat_one :
    assert property (disable iff (!mc_rst_n)
        phy_rddata_valid[c] == (unit_beat[c] || mc_rddata_valid[c]) && !(unit_beat[c] && mc_rddata_valid[c]))
    else $error("beat on ch%0d lost or doubled", c);

    // bursts in flight
    a_rd_inflight :
    assert property (disable iff (!rst_n || !mc_rst_n) rd_cmd[c] |=> rd_inflight[c])
    else $error("read command on ch%0d not in flight", c);

    a_rd_beat_inflight :
    assert property (disable iff (!mc_rst_n) settled && phy_rddata_valid[c] |-> rd_inflight[c])
    else $error("read beat on ch%0d with no read in flight", c);

    a_wr_inflight :
    assert property (disable iff (!rst_n || !mc_rst_n) wr_cmd[c] |=> wr_inflight[c])
    else $error("write command on ch%0d not in flight", c);

    a_wr_data_inflight :
    assert property (disable iff (!rst_n || !mc_rst_n) phy_wrdata_en[c] |-> wr_inflight[c] || wr_cmd[c])
    else $error("write data on ch%0d with no write in flight", c);
  end

endmodule

bind fly_trn_mux fly_trn_mux_chk #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .mc_rst_n        (mc_rst_n),
  .owner_q         (owner_q),
  .take            (own.take),
  .mc_rest         (mc_rest),
  .unit_rest       (unit_rest),
  .mc_cmd_valid    (mc_cmd_valid),
  .unit_cmd_valid  (unit_cmd_valid),
  .phy_cmd_valid   (phy_cmd_valid),
  .mc_group        (mc_group),
  .unit_group      (unit_group),
  .phy_group       (phy_group),
  .unit_prim       (unit_prim),
  .phy_prim        (phy_prim),
  .mc_wrdata_en    (mc_wrdata_en),
  .unit_wrdata_en  (unit_wrdata_en),
  .phy_wrdata_en   (phy_wrdata_en),
  .mc_wrdata       (mc_wrdata),
  .unit_wrdata     (unit_wrdata),
  .phy_wrdata      (phy_wrdata),
  .mc_wrdata_mask  (mc_wrdata_mask),
  .unit_wrdata_mask(unit_wrdata_mask),
  .phy_wrdata_mask (phy_wrdata_mask),
  .mc_rddata_en    (mc_rddata_en),
  .unit_rddata_en  (unit_rddata_en),
  .phy_rddata_en   (phy_rddata_en),
  .phy_rddata_valid(phy_rddata_valid),
  .phy_rddata      (phy_rddata),
  .mc_rddata       (mc_rddata),
  .mc_rddata_valid (mc_rddata_valid),
  .unit_beat       (unit_beat),
  .queue_count_q   (queue_count_q),
  .unit_count_q    (unit_count_q),
  .unit_rd_owed_q  (unit_rd_owed_q),
  .unit_wr_owed_q  (unit_wr_owed_q),
  .rd_cmd          (rd_type),
  .rd_inflight     (mon.rd_inflight),
  .wr_cmd          (wr_type),
  .wr_inflight     (mon.wr_inflight)
);
