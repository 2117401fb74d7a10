module fly_trn_ctl_fc
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,

  input  logic            mc_rst_n,
  input  logic            mc_init_start,
  input  logic [SP_W-1:0] mc_init_freq,
  output logic            mc_init_complete,

  input  logic [SP_W-1:0] active_sp,

  // store load and write-back
  output logic            ld_req,
  output logic            ld_writeback,
  output logic [SP_W-1:0] ld_sp,
  input  logic            ld_done,
  input  logic            ld_partial,

  // pll handshake
  output logic            pll_go,
  output logic [SP_W-1:0] pll_sp,
  input  logic            pll_done,
  input  logic            pll_settled,

  output logic            busy,
  output logic            switched
);

  typedef enum logic [3:0] {
    FC_RECOVER,
    FC_REC_LOAD,
    FC_IDLE,
    FC_WRITEBACK,
    FC_PLL,
    FC_LOAD,
    FC_DONE,
    FC_BACK_PLL,
    FC_BACK_LOAD
  } state_e;

  state_e          state_q;
  logic [SP_W-1:0] target_q;
  logic [SP_W-1:0] old_q;
  logic            loaded_q;
  logic            withdrawn_q;
  logic            complete_q;
  logic            withdrawn;
  logic            mc_up_q;
  logic            reload;

  // the request can fall in any cycle of a sub-step, and the sub-step still finishes
  assign withdrawn = withdrawn_q || !mc_init_start;

  // the cut-off load flag has no reset and is unknown at power-up, where both resets can end in
  // the same cycle. It is trusted only if the controller was out of reset during the unit's reset
  // and still is, so an unknown flag never reaches the state register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mc_up_q <= mc_rst_n;
    end
  end

  assign reload = mc_up_q && mc_rst_n && ld_partial;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= FC_RECOVER;
      target_q    <= '0;
      old_q       <= '0;
      loaded_q    <= 1'b0;
      withdrawn_q <= 1'b0;
      complete_q  <= 1'b0;
    end else begin
      unique case (state_q)

        // After a reset of the unit alone a request that is still up is taken as a new one, and
        // otherwise a load that the reset cut off is repeated. A new change needs no repeat, because
        // the store writes nothing back while a cut load is marked and the change's own load replaces
        // every word. With the controller in reset the dram is initialized again, and its first
        // switch loads the codes anyway.
        FC_RECOVER: begin
          withdrawn_q <= 1'b0;
          if (pll_settled) begin
            if (reload && !mc_init_start) begin
              target_q <= active_sp;
              state_q  <= FC_REC_LOAD;
            end else if (mc_init_start) begin
              target_q <= mc_init_freq;
              old_q    <= active_sp;
              loaded_q <= 1'b0;
              state_q  <= FC_WRITEBACK;
            end else begin
              complete_q <= 1'b1;
              state_q    <= FC_IDLE;
            end
          end
        end
        FC_REC_LOAD: begin
          if (ld_done) begin
            if (mc_init_start) begin
              target_q <= mc_init_freq;
              old_q    <= active_sp;
              loaded_q <= 1'b0;
              state_q  <= FC_WRITEBACK;
            end else begin
              complete_q <= 1'b1;
              state_q    <= FC_IDLE;
            end
          end
        end

        // switch
        FC_IDLE: begin
          if (mc_init_start) begin
            target_q    <= mc_init_freq;
            old_q       <= active_sp;
            loaded_q    <= 1'b0;
            withdrawn_q <= 1'b0;
            complete_q  <= 1'b0;
            state_q     <= FC_WRITEBACK;
          end
        end
        FC_WRITEBACK: begin
          if (!mc_init_start) begin
            withdrawn_q <= 1'b1;
          end
          if (ld_done) begin
            if (withdrawn) begin
              complete_q <= 1'b1;
              state_q    <= FC_DONE;
            end else begin
              state_q <= FC_PLL;
            end
          end
        end
        FC_PLL: begin
          if (!mc_init_start) begin
            withdrawn_q <= 1'b1;
          end
          if (pll_done) begin
            state_q <= withdrawn ? FC_BACK_PLL : FC_LOAD;
          end
        end
        FC_LOAD: begin
          if (!mc_init_start) begin
            withdrawn_q <= 1'b1;
          end
          if (ld_done) begin
            loaded_q <= 1'b1;
            if (withdrawn) begin
              state_q <= FC_BACK_PLL;
            end else begin
              complete_q <= 1'b1;
              state_q    <= FC_DONE;
            end
          end
        end
        FC_DONE: begin
          if (!mc_init_start) begin
            state_q <= FC_IDLE;
          end
        end

        // withdrawal: back to the old set point
        FC_BACK_PLL: begin
          if (pll_done) begin
            if (loaded_q) begin
              state_q <= FC_BACK_LOAD;
            end else begin
              complete_q <= 1'b1;
              state_q    <= FC_DONE;
            end
          end
        end
        FC_BACK_LOAD: begin
          if (ld_done) begin
            complete_q <= 1'b1;
            state_q    <= FC_DONE;
          end
        end

        default: begin
          state_q <= FC_RECOVER;
        end
      endcase
    end
  end

  always_comb begin
    ld_req       = 1'b0;
    ld_writeback = 1'b0;
    ld_sp        = target_q;
    pll_go       = 1'b0;
    pll_sp       = target_q;
    unique case (state_q)
      FC_WRITEBACK: begin
        ld_req       = 1'b1;
        ld_writeback = 1'b1;
        ld_sp        = old_q;
      end
      FC_REC_LOAD,
      FC_LOAD: begin
        ld_req = 1'b1;
      end
      FC_BACK_LOAD: begin
        ld_req = 1'b1;
        ld_sp  = old_q;
      end
      FC_PLL: begin
        pll_go = 1'b1;
      end
      FC_BACK_PLL: begin
        pll_go = 1'b1;
        pll_sp = old_q;
      end
      default: begin
      end
    endcase
  end

  // a withdrawn switch is no switch, so the tracker is told only of a finished one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      switched <= 1'b0;
    end else begin
      switched <= (state_q == FC_DONE) && !mc_init_start && !withdrawn_q;
    end
  end

  assign mc_init_complete = complete_q;
  assign busy             = (state_q != FC_IDLE);

endmodule
