module fly_trn_ctl_range
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,

  input  rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] tracked,
  input  logic [RANK_W-1:0]                       rank,
  input  logic [CODE_W-1:0]                       span,

  output logic [CODE_W-1:0]                       lo,
  output logic [CODE_W-1:0]                       hi
);

  localparam int GROUPS = NUM_CH * LANES;
  localparam int SUM_W = CODE_W + 1;

  logic [GROUPS-1:0][SUM_W-1:0]  lane_max;
  logic [GROUPS-1:0][CODE_W-1:0] lane_dqs;
  logic [GROUPS-1:0][SUM_W-1:0]  lane_max_q;
  logic [GROUPS-1:0][CODE_W-1:0] lane_dqs_q;
  logic [SUM_W-1:0]              top;
  logic [CODE_W-1:0]             bottom;
  logic [SUM_W-1:0]              top_q;
  logic [CODE_W-1:0]             bottom_q;
  logic [SUM_W:0]                hi_sum;

  function automatic logic [SUM_W-1:0] larger(logic [SUM_W-1:0] a, logic [SUM_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // stage 1: latest sampling position of each lane, a tree of four compares
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int l = 0; l < LANES; l++) begin
        logic [LANE_BITS-1:0][SUM_W-1:0] sum;
        for (int b = 0; b < LANE_BITS; b++) begin
          sum[b] = {1'b0, tracked[c][rank].rd_dqs[l]} + {1'b0, tracked[c][rank].rd_dq[l][b]};
        end
        lane_dqs[c*LANES+l] = tracked[c][rank].rd_dqs[l];
        lane_max[c*LANES+l] = larger(larger(larger(larger(sum[0], sum[1]), larger(sum[2], sum[3])),
                                            larger(larger(sum[4], sum[5]), larger(sum[6], sum[7]))),
                                     sum[8]);
      end
    end
  end

  // stage 2: over channels and lanes
  always_comb begin
    top    = '0;
    bottom = '1;
    for (int g = 0; g < GROUPS; g++) begin
      if (lane_max_q[g] > top) begin
        top = lane_max_q[g];
      end
      if (lane_dqs_q[g] < bottom) begin
        bottom = lane_dqs_q[g];
      end
    end
  end

  assign hi_sum = {1'b0, top_q} + {2'b0, span};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_max_q <= '0;
      lane_dqs_q <= '0;
      top_q      <= '0;
      bottom_q   <= '0;
      lo         <= '0;
      hi         <= '0;
    end else begin
      lane_max_q <= lane_max;
      lane_dqs_q <= lane_dqs;
      top_q      <= top;
      bottom_q   <= bottom;

      // stage 3: widen by the span and clamp to the code range
      lo <= (bottom_q > span) ? (bottom_q - span) : '0;
      hi <= (hi_sum > (SUM_W + 1)'(CODE_MAX)) ? CODE_W'(CODE_MAX) : hi_sum[CODE_W-1:0];
    end
  end

endmodule
