module fly_trn_eye_bit
  import fly_pkg::*;
  import fly_trn_pkg::*;
#(
    parameter bit EDGE = 1'b0,
    localparam int WIDTH_W = CODE_W + 1
) (
  input logic clk,
  input logic rst_n,

  // set-up of the step
  input eye_mode_e              mode,
  input logic      [CODE_W-1:0] code_step,
  input logic      [CODE_W-1:0] min_width,
  input logic      [CODE_W-1:0] edge_zeros,
  input logic      [CODE_W-1:0] edge_offset,

  // runs at an end of the sweep do not count
  input logic cut_ends,

  // points, and the code of the point before
  input logic              point,
  input logic              fresh,
  input logic              final_point,
  input logic              pass,
  input logic [CODE_W-1:0] code,
  input logic [CODE_W-1:0] code_before,

  // result of the sweep that ended in the previous cycle
  input  logic               close,
  output logic               ok,
  output logic [ CODE_W-1:0] result,
  output logic [WIDTH_W-1:0] width
);

  localparam int SUM_W = CODE_W + 2;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(CODE_MAX);

  // passing runs, each weighed when it ends
  logic              in_run;
  logic              run_cut;
  logic              seen;
  logic [CODE_W-1:0] run_start;
  logic [CODE_W-1:0] best_first;
  logic [CODE_W-1:0] best_len;

  logic              live_run;
  logic              live_seen;
  logic [CODE_W-1:0] start_code;
  logic              start_cut;
  logic              ends_here;
  logic              ended;
  logic [CODE_W-1:0] end_code;
  logic [CODE_W-1:0] run_len;
  logic              counted;
  logic              longer;

  assign live_run   = in_run && !fresh;
  assign live_seen  = seen && !fresh;
  assign start_code = live_run ? run_start : code;
  assign start_cut  = live_run ? run_cut : fresh;

  // a run ends at the last point of the sweep, or at the failing point after it
  assign ends_here = pass && final_point;
  assign ended     = !pass && live_run;
  assign end_code  = ends_here ? code : code_before;
  assign run_len   = end_code - start_code;
  assign counted   = ends_here ? !cut_ends : !(cut_ends && start_cut);
  assign longer    = (ends_here || ended) && counted && (!live_seen || (run_len > best_len));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_run     <= 1'b0;
      run_cut    <= 1'b0;
      seen       <= 1'b0;
      run_start  <= '0;
      best_first <= '0;
      best_len   <= '0;
    end else if (point) begin
      in_run <= pass;
      if (pass) begin
        run_start <= start_code;
        run_cut   <= start_cut;
      end
      if (longer) begin
        seen       <= 1'b1;
        best_first <= start_code;
        best_len   <= run_len;
      end else if (fresh) begin
        seen <= 1'b0;
      end
    end
  end

  // edge after a run of zeros
  logic              found;
  logic [CODE_W-1:0] edge_code;

  if (EDGE) begin : g_edge
    logic        [CODE_W-1:0] zeros;
    logic        [CODE_W-1:0] live_zeros;
    logic                     live_found;
    logic signed [ SUM_W-1:0] edge_sum;
    logic        [CODE_W-1:0] edge_sat;

    assign live_zeros = fresh ? '0 : zeros;
    assign live_found = found && !fresh;

    // code plus a signed offset, held to the code range
    assign edge_sum   = $signed({2'b00, code}) + SUM_W'($signed(edge_offset));
    always_comb begin
      if (edge_sum < 0) begin
        edge_sat = '0;
      end else if (edge_sum > SUM_MAX) begin
        edge_sat = CODE_W'(CODE_MAX);
      end else begin
        edge_sat = edge_sum[CODE_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        zeros     <= '0;
        found     <= 1'b0;
        edge_code <= '0;
      end else if (point) begin
        found <= live_found;
        if (!live_found) begin
          if (!pass) begin
            zeros <= (live_zeros == CODE_W'(CODE_MAX)) ? live_zeros : live_zeros + 1'b1;
          end else if (live_zeros >= edge_zeros) begin
            found     <= 1'b1;
            edge_code <= edge_sat;
          end else begin
            zeros <= '0;
          end
        end
      end
    end
  end else begin : g_no_edge
    logic unused_edge;

    // the edge set-up serves only the first bit of each lane
    assign unused_edge = ^{edge_zeros, edge_offset};
    assign found       = 1'b0;
    assign edge_code   = '0;
  end

  // width and centre of the longest run
  logic [WIDTH_W-1:0] run_width;
  logic [ CODE_W-1:0] centre;
  logic               eye_ok;

  assign run_width = WIDTH_W'(best_len) + WIDTH_W'(code_step);
  assign centre    = best_first + (best_len >> 1);
  assign eye_ok    = seen && (run_width >= WIDTH_W'(min_width));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ok     <= 1'b0;
      result <= '0;
      width  <= '0;
    end else if (close) begin
      if (mode == MODE_EDGE) begin
        ok     <= found;
        result <= edge_code;
        width  <= '0;
      end else begin
        ok     <= eye_ok;
        result <= centre;
        width  <= eye_ok ? run_width : '0;
      end
    end
  end

endmodule
