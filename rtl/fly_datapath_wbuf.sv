module fly_datapath_wbuf
  import fly_pkg::*;
#(
  parameter int FWD_MAX = 16,
  localparam int FWD_CNT_W = $clog2(FWD_MAX + 1),
  localparam int ADDR_W = WRQ_IDX_W + 1
) (
  input logic clk,
  input logic rst_n,

  // beats from the queue
  input logic                  beat_valid,
  input logic [ WRQ_IDX_W-1:0] beat_idx,
  input logic                  beat_half,
  input logic                  beat_first,
  input logic [AXI_DATA_W-1:0] beat_data,
  input logic [AXI_STRB_W-1:0] beat_strb,

  // issued writes and forwards
  input logic                 issue_write,
  input logic                 issue_fwd,
  input logic [WRQ_IDX_W-1:0] issue_widx,

  // phy write data, read one cycle ahead
  input  logic                  wr_read_valid,
  input  logic [ WRQ_IDX_W-1:0] wr_read_idx,
  input  logic                  wr_read_half,
  output logic                  wrdata_en_q,
  output logic [AXI_DATA_W-1:0] wrdata_q,
  output logic [AXI_STRB_W-1:0] wrdata_mask_q,

  // forward copy, combinational
  input  logic                  fwd_read_valid,
  input  logic [ WRQ_IDX_W-1:0] fwd_read_idx,
  input  logic                  fwd_read_half,
  output logic [AXI_DATA_W-1:0] fwd_data,

  output logic [WRQ_DEPTH-1:0] strb_full,
  output logic [WRQ_DEPTH-1:0] pending
);

  logic [   WRQ_DEPTH-1:0][CHUNK_STRB_W-1:0] strb_q;
  logic [CHUNK_STRB_W-1:0]                   strb_next;
  logic [   WRQ_DEPTH-1:0]                   strb_full_q;
  logic [   WRQ_DEPTH-1:0]                   wr_busy_q;
  logic [   WRQ_DEPTH-1:0][   FWD_CNT_W-1:0] fwd_cnt_q;
  logic [             1:0][      ADDR_W-1:0] ram_raddr;
  logic [             1:0][  AXI_DATA_W-1:0] ram_rdata;
  logic [  AXI_STRB_W-1:0]                   read_strb;

  // strobes of the beat's entry
  always_comb begin
    strb_next = beat_first ? '0 : strb_q[beat_idx];
    if (beat_half) begin
      strb_next[CHUNK_STRB_W-1:AXI_STRB_W] = strb_next[CHUNK_STRB_W-1:AXI_STRB_W] | beat_strb;
    end else begin
      strb_next[AXI_STRB_W-1:0] = strb_next[AXI_STRB_W-1:0] | beat_strb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strb_q <= '0;
      strb_full_q <= '0;
    end else if (beat_valid) begin
      strb_q[beat_idx] <= strb_next;
      strb_full_q[beat_idx] <= &strb_next;
    end
  end

  assign strb_full = strb_full_q;

  // data, one row per half entry, masked bytes keep stale data
  fly_ram_rf #(
    .DEPTH   (WRQ_DEPTH * 2),
    .WIDTH   (AXI_DATA_W),
    .LANES   (AXI_STRB_W),
    .RD_PORTS(2)
  ) u_data_ram (
    .clk  (clk),
    .we   (beat_valid),
    .waddr({beat_idx, beat_half}),
    .wlane(beat_strb),
    .wdata(beat_data),
    .raddr(ram_raddr),
    .rdata(ram_rdata)
  );

  assign ram_raddr[0] = {wr_read_idx, wr_read_half};
  assign ram_raddr[1] = {fwd_read_idx, fwd_read_half};
  assign fwd_data = ram_rdata[1];

  // phy write data
  assign read_strb = wr_read_half ? strb_q[wr_read_idx][CHUNK_STRB_W-1:AXI_STRB_W]
                                  : strb_q[wr_read_idx][AXI_STRB_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrdata_en_q <= 1'b0;
    end else begin
      wrdata_en_q <= wr_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_read_valid) begin
      wrdata_q <= ram_rdata[0];
      wrdata_mask_q <= ~read_strb;
    end
  end

  // pending: write data still to go out, or forwards still to copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy_q <= '0;
      fwd_cnt_q <= '0;
    end else begin
      for (int i = 0; i < WRQ_DEPTH; i++) begin
        if (issue_write && issue_widx == WRQ_IDX_W'(i)) begin
          wr_busy_q[i] <= 1'b1;
        end else if (wr_read_valid && wr_read_half && wr_read_idx == WRQ_IDX_W'(i)) begin
          wr_busy_q[i] <= 1'b0;
        end

        case ({
          issue_fwd && issue_widx == WRQ_IDX_W'(i),
          fwd_read_valid && fwd_read_half && fwd_read_idx == WRQ_IDX_W'(i)
        })
          2'b10:   fwd_cnt_q[i] <= fwd_cnt_q[i] + 1'b1;
          2'b01:   fwd_cnt_q[i] <= fwd_cnt_q[i] - 1'b1;
          default: fwd_cnt_q[i] <= fwd_cnt_q[i];
        endcase
      end
    end
  end

  for (genvar i = 0; i < WRQ_DEPTH; i++) begin : g_pending
    assign pending[i] = wr_busy_q[i] || fwd_cnt_q[i] != '0;
  end

endmodule
