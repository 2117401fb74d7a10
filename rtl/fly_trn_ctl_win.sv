module fly_trn_ctl_win
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      mc_rst_n,

  output logic                      mc_phyupd_req,
  input  logic                      mc_phyupd_ack,
  output logic                      own_take,
  input  logic                      own_owner,

  input  logic                      fc_busy,
  input  logic [GUARD_W-1:0]        guard,
  input  logic [DEADLINE_W-1:0]     trn_deadline,
  input  logic [TRK_DEADLINE_W-1:0] trk_deadline,

  // client: want is held for the whole window and dropped to release it
  input  logic                      want,
  input  logic                      want_trk,
  input  logic                      quiet,
  output logic                      granted,
  output logic                      open,
  output logic                      cut,
  output logic                      halt,
  output logic                      idle,

  output logic                      err_deadline,
  output logic                      err_withdraw
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_REQ,
    W_TAKE,
    W_GUARD,
    W_OPEN,
    W_DRAIN,
    W_RELEASE,
    W_DROP
  } state_e;

  state_e                  state_q;
  logic [DEADLINE_W-1:0]   remain_q;
  logic                    expired_q;
  logic [GUARD_W-1:0]      guard_q;
  logic                    cut_q;
  logic                    halt_q;
  logic                    ack_ok;
  logic                    held;
  logic                    withdraw;
  logic                    expire;

  assign ack_ok   = mc_phyupd_ack && mc_rst_n;
  assign held     = (state_q == W_TAKE) || (state_q == W_GUARD) || (state_q == W_OPEN)
                 || (state_q == W_DRAIN);
  assign withdraw = held && !ack_ok;
  assign expire   = expired_q && !cut_q
                 && ((state_q == W_TAKE) || (state_q == W_GUARD) || (state_q == W_OPEN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= W_IDLE;
      guard_q      <= '0;
      cut_q        <= 1'b0;
      halt_q       <= 1'b0;
      err_deadline <= 1'b0;
      err_withdraw <= 1'b0;
    end else begin
      err_deadline <= 1'b0;
      err_withdraw <= 1'b0;
      // registered to keep the acknowledge off the engines' issue path
      halt_q       <= withdraw;

      if (!want) begin
        cut_q <= 1'b0;
      end

      if (withdraw) begin
        // the owner returns at once, the client is told to stop
        cut_q        <= 1'b1;
        err_withdraw <= !cut_q;
        state_q      <= W_RELEASE;
      end else if (expire) begin
        cut_q        <= 1'b1;
        err_deadline <= 1'b1;
        state_q      <= W_DRAIN;
      end else begin
        unique case (state_q)
          W_IDLE: begin
            if (want && !cut_q && quiet && !fc_busy && mc_rst_n && !mc_phyupd_ack) begin
              state_q <= W_REQ;
            end
          end
          W_REQ: begin
            if (!want || !mc_rst_n) begin
              state_q <= W_DROP;
            end else if (mc_phyupd_ack) begin
              state_q <= W_TAKE;
            end
          end
          // the guard counts from the cycle in which the owner has switched
          W_TAKE: begin
            guard_q <= (guard == '0) ? '0 : guard - 1'b1;
            if (!want) begin
              state_q <= quiet ? W_RELEASE : W_DRAIN;
            end else if (own_owner) begin
              state_q <= W_GUARD;
            end
          end
          W_GUARD: begin
            if (!want) begin
              state_q <= quiet ? W_RELEASE : W_DRAIN;
            end else if (guard_q == '0) begin
              state_q <= W_OPEN;
            end else begin
              guard_q <= guard_q - 1'b1;
            end
          end
          W_OPEN: begin
            if (!want) begin
              state_q <= quiet ? W_RELEASE : W_DRAIN;
            end
          end
          W_DRAIN: begin
            if (quiet && !want) begin
              state_q <= W_RELEASE;
            end
          end
          // a withdrawal here keeps the results, and is still reported
          W_RELEASE: begin
            if (!ack_ok && !cut_q) begin
              err_withdraw <= 1'b1;
            end
            if (!own_owner) begin
              state_q <= W_DROP;
            end
          end
          W_DROP: begin
            if (!mc_phyupd_ack) begin
              state_q <= W_IDLE;
            end
          end
          default: begin
            state_q <= W_IDLE;
          end
        endcase
      end
    end
  end

  // deadline from the rise of the acknowledge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_q  <= '0;
      expired_q <= 1'b0;
    end else begin
      if (state_q == W_REQ) begin
        remain_q  <= want_trk ? DEADLINE_W'(trk_deadline) : trn_deadline;
        expired_q <= 1'b0;
      end else begin
        if (remain_q != '0) begin
          remain_q <= remain_q - 1'b1;
        end
        expired_q <= (remain_q == '0);
      end
    end
  end

  assign mc_phyupd_req = mc_rst_n && (state_q != W_IDLE) && (state_q != W_DROP);
  assign own_take      = held && ack_ok;
  assign granted       = held;
  assign open          = (state_q == W_OPEN) && ack_ok && own_owner && !cut_q && !expired_q;
  assign cut           = cut_q;
  assign halt          = halt_q;
  assign idle          = (state_q == W_IDLE) && !cut_q;

endmodule
