module fly_refresh_arb
  import fly_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [NUM_RANKS-1:0]             cand_valid,
    input  cmd_e [NUM_RANKS-1:0]             cand_cmd,
    input  logic [NUM_RANKS-1:0][BANK_W-1:0] cand_bank,
    input  logic [NUM_RANKS-1:0]             cand_forced,
    input  logic [NUM_RANKS-1:0]             cand_owed,
    input  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] row_kept,
    input  logic [NUM_RANKS-1:0]             in_pd,
    input  logic [NUM_RANKS-1:0]             in_sr,
    input  logic [NUM_RANKS-1:0]             rank_enable,
    input  logic                             req_ack,
    output logic                             req_valid,
    output cmd_e                             req_cmd,
    output logic [   RANK_W-1:0]             req_rank,
    output logic [   BANK_W-1:0]             req_bank,
    output logic                             req_forced
);

  localparam int GAP_W = 1;
  localparam logic [GAP_W-1:0] ACK_GAP = GAP_W'(1);

  logic [RANK_W-1:0] next_q;
  logic [RANK_W-1:0] pick;
  logic              pick_valid;
  logic [ GAP_W-1:0] gap_q;
  logic              stale;
  logic              hold;
  logic              valid_q;
  cmd_e              cmd_q;
  logic [RANK_W-1:0] rank_q;
  logic [BANK_W-1:0] bank_q;
  logic              forced_q;

  // forced first, then owed refresh, then round robin from next_q
  always_comb begin
    logic [NUM_RANKS-1:0] eligible;
    logic [RANK_W-1:0]    rank;
    if (|(cand_valid & cand_forced)) begin
      eligible = cand_valid & cand_forced;
    end else if (|(cand_valid & cand_owed)) begin
      eligible = cand_valid & cand_owed;
    end else begin
      eligible = cand_valid;
    end
    pick_valid = |eligible;
    pick       = next_q;
    for (int i = NUM_RANKS - 1; i >= 0; i--) begin
      rank = RANK_W'(next_q + RANK_W'(i));
      if (eligible[rank]) begin
        pick = rank;
      end
    end
  end

  // A held request goes stale when a command from another source (a script) moves its
  // rank into or out of power-down or self-refresh. It is withdrawn rather than left for
  // a scheduler that will never issue it.
  always_comb begin
    unique case (cmd_q)
      CMD_PDX: stale = !in_pd[rank_q] || in_sr[rank_q];
      CMD_SRX: stale = !in_sr[rank_q] || in_pd[rank_q];
      default: stale = in_pd[rank_q] || in_sr[rank_q];
    endcase
  end

  // A forced poll is not held, so that a forced refresh of any rank can take its place
  // while the scheduler waits for a slot on the data bus for the MRR. A forced refresh is
  // dropped once its rank no longer needs it, as when a switch that it paid for has been
  // dispatched and its script has refreshed the rank. A REFpb picked just before a
  // high-priority ACT to its bank is dropped as well, so that it does not close that row.
  assign hold = valid_q && forced_q && !stale && (cmd_q != CMD_MRR)
             && cand_valid[rank_q] && cand_forced[rank_q]
             && !((cmd_q == CMD_REFPB) && row_kept[rank_q][bank_q]);

  // The request stays off for two cycles after an acknowledge, so the broadcast of the
  // issued command has reached the rank state before the next candidate is taken. The
  // scheduler may broadcast in the acknowledge cycle or one cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      cmd_q    <= CMD_NOP;
      rank_q   <= '0;
      bank_q   <= '0;
      forced_q <= 1'b0;
      gap_q    <= '0;
      next_q   <= '0;
    end else if (valid_q && req_ack) begin
      valid_q  <= 1'b0;
      forced_q <= 1'b0;
      gap_q    <= ACK_GAP;
      next_q   <= RANK_W'(rank_q + RANK_W'(1));
    end else if (gap_q != '0) begin
      gap_q <= gap_q - GAP_W'(1);
    end else if (!hold) begin
      valid_q  <= pick_valid;
      cmd_q    <= cand_cmd[pick];
      rank_q   <= pick;
      bank_q   <= cand_bank[pick];
      forced_q <= pick_valid && cand_forced[pick];
    end
  end

  // the pick is a cycle old, so a rank turned off by DEV.TWO_RANKS in that cycle is masked here
  assign req_valid  = valid_q && rank_enable[rank_q];
  assign req_cmd    = cmd_q;
  assign req_rank   = rank_q;
  assign req_bank   = bank_q;
  assign req_forced = forced_q;

endmodule
