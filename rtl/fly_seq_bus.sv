module fly_seq_bus
  import fly_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // requests from the core
  input logic                  hold_set,
  input logic                  quiesce_start,
  input logic                  release_bus,
  input logic                  cmd_start,
  input phy_cmd_t              cmd_word,
  input logic     [NUM_CH-1:0] cmd_ch,
  input logic                  cmd_swap,
  input logic     [  SP_W-1:0] cmd_swap_sp,

  // scheduler side
  input  logic     [NUM_CH-1:0] quiesce_gnt,
  input  logic     [NUM_CH-1:0] cmd_issued,
  input  logic     [NUM_CH-1:0] rfc_busy,
  output logic                  ref_hold,
  output logic                  quiesce_req,
  output logic     [NUM_CH-1:0] cmd_valid,
  output phy_cmd_t              cmd_out,

  // state
  output logic            owns_bus,
  output logic            cmd_busy,
  output logic            swap_valid,
  output logic [SP_W-1:0] swap_sp
);

  localparam int HOLD_AGE_W = 2;
  localparam logic [HOLD_AGE_W-1:0] HOLD_SETTLED = 2'd2;

  logic                      ref_hold_q;
  logic     [HOLD_AGE_W-1:0] hold_age_q;
  logic                      quiesce_pend_q;
  logic                      quiesce_req_q;
  logic     [    NUM_CH-1:0] cmd_valid_q;
  phy_cmd_t                  cmd_q;
  logic                      swap_pend_q;
  logic     [      SP_W-1:0] swap_sp_q;
  logic                      hold_settled;
  logic                      quiesce_raise;
  logic     [    NUM_CH-1:0] cmd_left;

  // refresh hold
  // a REF picked in the cycle that ref_hold rises still issues, so rfc_busy is
  // trusted only two cycles after the hold is set
  assign hold_settled = ref_hold_q && (hold_age_q == HOLD_SETTLED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_hold_q <= 1'b0;
      hold_age_q <= '0;
    end else if (release_bus) begin
      ref_hold_q <= 1'b0;
      hold_age_q <= '0;
    end else if (hold_set || quiesce_start) begin
      ref_hold_q <= 1'b1;
    end else if (ref_hold_q && !hold_settled) begin
      hold_age_q <= hold_age_q + 1'b1;
    end
  end

  // quiesce request
  // the request waits for the grants of the previous ownership to drop
  assign quiesce_raise = quiesce_pend_q && hold_settled && !(|rfc_busy) && !(|quiesce_gnt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiesce_pend_q <= 1'b0;
      quiesce_req_q  <= 1'b0;
    end else if (release_bus) begin
      quiesce_pend_q <= 1'b0;
      quiesce_req_q  <= 1'b0;
    end else if (quiesce_start) begin
      quiesce_pend_q <= 1'b1;
    end else if (quiesce_raise) begin
      quiesce_pend_q <= 1'b0;
      quiesce_req_q  <= 1'b1;
    end
  end

  assign owns_bus = quiesce_req_q && (&quiesce_gnt);

  // command per channel
  assign cmd_left = cmd_valid_q & ~cmd_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= '0;
    end else if (cmd_start) begin
      cmd_valid_q <= cmd_ch;
    end else begin
      cmd_valid_q <= cmd_left;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_start) begin
      cmd_q <= cmd_word;
    end
  end

  // swap mark
  // the swap goes out with the last channel to issue
  assign swap_valid = swap_pend_q && (|(cmd_valid_q & cmd_issued)) && !(|cmd_left);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_pend_q <= 1'b0;
      swap_sp_q   <= '0;
    end else if (cmd_start) begin
      swap_pend_q <= cmd_swap;
      swap_sp_q   <= cmd_swap_sp;
    end else if (swap_valid) begin
      swap_pend_q <= 1'b0;
    end
  end

  assign swap_sp     = swap_sp_q;
  assign ref_hold    = ref_hold_q;
  assign quiesce_req = quiesce_req_q;
  assign cmd_valid   = cmd_valid_q;
  assign cmd_out     = cmd_q;
  assign cmd_busy    = |cmd_valid_q;

endmodule
