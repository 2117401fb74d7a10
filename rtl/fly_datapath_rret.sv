module fly_datapath_rret
  import fly_pkg::*;
#(
  parameter int TAG_DEPTH = 16,
  localparam int TAG_PTR_W = $clog2(TAG_DEPTH),
  localparam int TAG_CNT_W = $clog2(TAG_DEPTH + 1),
  localparam int TIME_W = 9
) (
  input logic              clk,
  input logic              rst_n,
  input logic [TIME_W-1:0] now,
  input logic [       7:0] rddata_en,
  input logic [       7:0] rdlat,

  // issued reads, mrr and forwards
  input logic                      issue_push,
  input tag_kind_e                 issue_kind,
  input logic      [   PORT_W-1:0] issue_port,
  input logic      [   SLOT_W-1:0] issue_slot,
  input logic      [WRQ_IDX_W-1:0] issue_widx,
  input logic      [   RANK_W-1:0] issue_rank,
  input mrr_dst_e                  issue_mrr_dst,

  input logic                  phy_rddata_valid,
  input logic [AXI_DATA_W-1:0] phy_rddata,

  // forward copy from the write buffer
  output logic                  fwd_read_valid,
  output logic [ WRQ_IDX_W-1:0] fwd_read_idx,
  output logic                  fwd_read_half,
  input  logic [AXI_DATA_W-1:0] fwd_data,

  // input register, one half per cycle
  output logic                       ret_valid_q,
  output tag_kind_e                  ret_kind_q,
  output logic      [    PORT_W-1:0] ret_port_q,
  output logic      [    SLOT_W-1:0] ret_slot_q,
  output logic                       ret_half_q,
  output logic      [AXI_DATA_W-1:0] ret_data_q,
  output logic      [    RANK_W-1:0] ret_rank_q,
  output mrr_dst_e                   ret_mrr_dst_q,

  // reorder slot half written by the input register, one-hot over ports, slots and halves
  output logic [NUM_PORTS-1:0][SLOTS-1:0][1:0] ret_spot_q
);

  if (TAG_DEPTH != 2 ** TAG_PTR_W) begin : g_bad_depth
    $error("fly_datapath_rret: TAG_DEPTH must be a power of two");
  end

  typedef struct packed {
    tag_kind_e            kind;
    logic [PORT_W-1:0]    port;
    logic [SLOT_W-1:0]    slot;
    logic [WRQ_IDX_W-1:0] widx;
    logic [RANK_W-1:0]    rank;
    mrr_dst_e             mrr_dst;
    logic [TIME_W-1:0]    due;
  } tag_t;

  tag_t                    push_tag;
  tag_t                    head;
  logic [$bits(tag_t)-1:0] head_bits;
  logic [   TAG_PTR_W-1:0] wr_ptr_q;
  logic [   TAG_PTR_W-1:0] rd_ptr_q;
  logic [   TAG_CNT_W-1:0] tag_count_q;
  logic                    head_valid;
  logic                    head_half_q;
  logic                    head_fwd;
  logic                    fwd_due;
  logic                    take_phy;
  logic                    take_fwd;
  logic                    take;
  logic                    pop;

  // tag fifo
  always_comb begin
    push_tag = '0;
    push_tag.kind = issue_kind;
    push_tag.port = issue_port;
    push_tag.slot = issue_slot;
    push_tag.widx = issue_widx;
    push_tag.rank = issue_rank;
    push_tag.mrr_dst = issue_mrr_dst;
    // a forward returns when a RD of this cycle would, and an rddata_en of 0 acts as 1
    push_tag.due = now + ((rddata_en == '0) ? TIME_W'(1) : TIME_W'(rddata_en)) + TIME_W'(rdlat);
  end

  fly_ram_rf #(
    .DEPTH   (TAG_DEPTH),
    .WIDTH   ($bits(tag_t)),
    .LANES   (1),
    .RD_PORTS(1)
  ) u_tag_ram (
    .clk  (clk),
    .we   (issue_push),
    .waddr(wr_ptr_q),
    .wlane(1'b1),
    .wdata(push_tag),
    .raddr(rd_ptr_q),
    .rdata(head_bits)
  );

  assign head = tag_t'(head_bits);
  assign head_valid = tag_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      tag_count_q <= '0;
      head_half_q <= 1'b0;
    end else begin
      if (issue_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (issue_push && !pop) begin
        tag_count_q <= tag_count_q + 1'b1;
      end else if (pop && !issue_push) begin
        tag_count_q <= tag_count_q - 1'b1;
      end
      if (take) begin
        head_half_q <= !head_half_q;
      end
    end
  end

  // head pairing: phy data in order, a forward at its own return time
  assign head_fwd = head_valid && head.kind == TAG_FWD;
  assign fwd_due = head_half_q || now == head.due;
  assign take_phy = phy_rddata_valid && head_valid && !head_fwd;
  assign take_fwd = head_fwd && fwd_due;
  assign take = take_phy || take_fwd;
  assign pop = take && head_half_q;

  assign fwd_read_valid = take_fwd;
  assign fwd_read_idx = head.widx;
  assign fwd_read_half = head_half_q;

  // input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_kind_q <= TAG_READ;
      ret_port_q <= '0;
      ret_slot_q <= '0;
      ret_half_q <= 1'b0;
      ret_rank_q <= '0;
      ret_mrr_dst_q <= MRR_TO_REFRESH;
    end else begin
      ret_valid_q <= take;
      if (take) begin
        ret_kind_q <= head.kind;
        ret_port_q <= head.port;
        ret_slot_q <= head.slot;
        ret_half_q <= head_half_q;
        ret_rank_q <= head.rank;
        ret_mrr_dst_q <= head.mrr_dst;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ret_data_q <= take_fwd ? fwd_data : phy_rddata;
    end
  end

  // the slot decode is registered with the data, so the front end sees an arriving half from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_spot_q <= '0;
    end else begin
      ret_spot_q <= '0;
      if (take && head.kind != TAG_MRR) begin
        ret_spot_q[head.port][head.slot][head_half_q] <= 1'b1;
      end
    end
  end

endmodule
