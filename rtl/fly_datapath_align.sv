module fly_datapath_align
  import fly_pkg::*;
#(
  localparam int WHEEL = 256,
  localparam int POS_W = $clog2(WHEEL)
) (
  input logic             clk,
  input logic             rst_n,
  input logic [POS_W-1:0] now,
  input logic [POS_W-1:0] soon,
  input logic [      7:0] wrlat,
  input logic [      7:0] rddata_en,

  input logic                 issue_write,
  input logic                 issue_read,
  input logic [WRQ_IDX_W-1:0] issue_widx,

  // write buffer read for the phy, one cycle ahead of wrdata_en
  output logic                 wr_read_valid,
  output logic [WRQ_IDX_W-1:0] wr_read_idx,
  output logic                 wr_read_half,

  output logic rddata_en_q
);

  logic [    WHEEL-1:0] wr_pend_q;
  logic [    WHEEL-1:0] rd_pend_q;
  logic [    POS_W-1:0] wr_pos;
  logic [    POS_W-1:0] rd_pos;
  logic                 wr_bypass;
  logic                 rd_bypass;
  logic [WRQ_IDX_W-1:0] wheel_widx;
  logic                 wr_soon;
  logic                 wr_due_q;
  logic [WRQ_IDX_W-1:0] wr_due_idx_q;

  logic                 wr_start;
  logic [WRQ_IDX_W-1:0] wr_start_idx;
  logic                 wr_second_q;
  logic [WRQ_IDX_W-1:0] wr_second_idx_q;
  logic                 rd_start;
  logic                 rd_second_q;

  // a latency of one leaves no room in the wheel, and zero is taken as one
  assign wr_bypass = wrlat <= 8'd1;
  assign rd_bypass = rddata_en <= 8'd1;
  assign wr_pos = now + wrlat - 1'b1;
  assign rd_pos = now + rddata_en - 1'b1;

  // event wheel, one slot per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pend_q <= '0;
      rd_pend_q <= '0;
    end else begin
      wr_pend_q[now] <= 1'b0;
      rd_pend_q[now] <= 1'b0;
      if (issue_write && !wr_bypass) begin
        wr_pend_q[wr_pos] <= 1'b1;
      end
      if (issue_read && !rd_bypass) begin
        rd_pend_q[rd_pos] <= 1'b1;
      end
    end
  end

  fly_ram_rf #(
    .DEPTH   (WHEEL),
    .WIDTH   (WRQ_IDX_W),
    .LANES   (1),
    .RD_PORTS(1)
  ) u_widx_ram (
    .clk  (clk),
    .we   (issue_write && !wr_bypass),
    .waddr(wr_pos),
    .wlane(1'b1),
    .wdata(issue_widx),
    .raddr(soon),
    .rdata(wheel_widx)
  );

  // the slot of the next cycle is read a cycle early, so the write buffer read starts from flops, and a
  // write latency of two lands in that slot in this cycle and passes by the wheel
  assign wr_soon = issue_write && (wrlat == 8'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_due_q <= 1'b0;
    end else begin
      wr_due_q <= wr_soon || wr_pend_q[soon];
    end
  end

  always_ff @(posedge clk) begin
    wr_due_idx_q <= wr_soon ? issue_widx : wheel_widx;
  end

  assign wr_start = wr_bypass ? issue_write : wr_due_q;
  assign wr_start_idx = wr_bypass ? issue_widx : wr_due_idx_q;
  assign rd_start = rd_bypass ? issue_read : rd_pend_q[now];

  // second half of each burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_second_q <= 1'b0;
      wr_second_idx_q <= '0;
      rd_second_q <= 1'b0;
      rddata_en_q <= 1'b0;
    end else begin
      wr_second_q <= wr_start;
      wr_second_idx_q <= wr_start_idx;
      rd_second_q <= rd_start;
      rddata_en_q <= rd_start || rd_second_q;
    end
  end

  assign wr_read_valid = wr_start || wr_second_q;
  assign wr_read_idx   = wr_start ? wr_start_idx : wr_second_idx_q;
  assign wr_read_half  = !wr_start;

endmodule
