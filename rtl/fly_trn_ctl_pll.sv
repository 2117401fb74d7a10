module fly_trn_ctl_pll
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  // frequency-change agent
  input  logic            fc_req,
  input  logic [SP_W-1:0] fc_freq,
  output logic            fc_done,

  // cbt excursion
  input  logic            cbt_req,
  input  logic [SP_W-1:0] cbt_freq,
  output logic            cbt_done,

  output logic            settled,

  output logic            pll_req,
  output logic [SP_W-1:0] pll_freq,
  input  logic            pll_ack
);

  typedef enum logic [2:0] {
    P_SETTLE,
    P_IDLE,
    P_REQ,
    P_DROP,
    P_DONE
  } state_e;

  state_e          state_q;
  logic            owner_cbt_q;
  logic [SP_W-1:0] freq_q;

  // a reset can land inside a handshake, so the first request waits for ack low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= P_SETTLE;
      owner_cbt_q <= 1'b0;
      freq_q      <= '0;
    end else begin
      unique case (state_q)
        P_SETTLE: begin
          if (!pll_ack) begin
            state_q <= P_IDLE;
          end
        end
        P_IDLE: begin
          if (cbt_req) begin
            owner_cbt_q <= 1'b1;
            freq_q      <= cbt_freq;
            state_q     <= P_REQ;
          end else if (fc_req) begin
            owner_cbt_q <= 1'b0;
            freq_q      <= fc_freq;
            state_q     <= P_REQ;
          end
        end
        P_REQ: begin
          if (pll_ack) begin
            state_q <= P_DROP;
          end
        end
        P_DROP: begin
          if (!pll_ack) begin
            state_q <= P_DONE;
          end
        end
        P_DONE: begin
          state_q <= P_IDLE;
        end
        default: begin
          state_q <= P_SETTLE;
        end
      endcase
    end
  end

  assign settled  = (state_q != P_SETTLE);
  assign pll_req  = (state_q == P_REQ);
  assign pll_freq = freq_q;
  assign fc_done  = (state_q == P_DONE) && !owner_cbt_q;
  assign cbt_done = (state_q == P_DONE) && owner_cbt_q;

endmodule
