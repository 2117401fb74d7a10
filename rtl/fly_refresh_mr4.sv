module fly_refresh_mr4
  import fly_pkg::*;
#(
    localparam int CODE_W  = 3,
    localparam int CODES   = 1 << CODE_W,
    localparam int ENTRY_W = 4,
    localparam int SCALE_W = 2
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                byte_mode,
    input  logic     [  CODES-1:0][ENTRY_W-1:0] table_entry,
    input  logic                                mrr_valid,
    input  mrr_dst_e                            mrr_dst,
    input  logic     [ RANK_W-1:0]              mrr_rank,
    input  logic     [ CODE_W-1:0]              code_low,
    input  logic     [ CODE_W-1:0]              code_high,
    output logic                                update_valid,
    output logic     [ RANK_W-1:0]              update_rank,
    output logic     [SCALE_W-1:0]              update_scale,
    output logic                                update_derate,
    output logic                                update_overtemp
);

  logic [ENTRY_W-1:0] entry_low;
  logic [ENTRY_W-1:0] entry_high;
  logic [SCALE_W-1:0] scale_low;
  logic [SCALE_W-1:0] scale_high;
  logic               take_high;
  logic [ENTRY_W-1:0] entry_worse;
  logic               for_refresh;

  // table entries of both dies
  assign entry_low = table_entry[code_low];
  assign entry_high = table_entry[code_high];
  assign scale_low = entry_low[MR4T_SCALE_LO+:SCALE_W];
  assign scale_high = entry_high[MR4T_SCALE_LO+:SCALE_W];
  assign for_refresh = mrr_valid && (mrr_dst == MRR_TO_REFRESH);

  // The die that needs the shorter interval wins. At equal scale the higher code is
  // taken, because codes rise with temperature and may carry derating.
  assign take_high = byte_mode && ((scale_high < scale_low)
                                   || ((scale_high == scale_low) && (code_high > code_low)));
  assign entry_worse = take_high ? entry_high : entry_low;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid    <= 1'b0;
      update_rank     <= '0;
      update_scale    <= '0;
      update_derate   <= 1'b0;
      update_overtemp <= 1'b0;
    end else begin
      update_valid    <= for_refresh;
      update_rank     <= mrr_rank;
      update_scale    <= entry_worse[MR4T_SCALE_LO+:SCALE_W];
      update_derate   <= entry_worse[MR4T_DERATE];
      update_overtemp <= for_refresh && entry_worse[MR4T_OVERTEMP];
    end
  end

endmodule
