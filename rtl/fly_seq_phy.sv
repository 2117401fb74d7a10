module fly_seq_phy
  import fly_pkg::*;
#(
  parameter int TIMEOUT_W = 24
) (
  input logic clk,
  input logic rst_n,

  // from the core
  input  logic                    start,
  input  phy_op_e                 op,
  input  logic    [     SP_W-1:0] freq_sp,
  input  logic    [TIMEOUT_W-1:0] timeout,
  input  logic                    sp_write,
  input  logic    [     SP_W-1:0] sp_value,
  output logic                    busy,
  output logic                    timed_out,
  output logic                    open,

  // phy, init_complete and ctrlupd_ack registered by the caller
  input  logic            init_complete,
  input  logic            ctrlupd_ack,
  input  logic            phyupd_req,
  output logic            init_start,
  output logic [SP_W-1:0] init_freq,
  output logic            ctrlupd_req,
  output logic            phyupd_ack
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_REST,
    P_FREQ_TAKE,
    P_FREQ_DONE,
    P_CTRL_ACK,
    P_CTRL_DROP,
    P_UPD_DROP
  } phy_state_e;

  phy_state_e                 state_q;
  phy_state_e                 state_d;
  phy_op_e                    open_op_q;
  logic                       open_q;
  logic                       timed_out_q;
  logic       [TIMEOUT_W-1:0] count_q;
  logic                       init_start_q;
  logic                       ctrlupd_req_q;
  logic                       phyupd_ack_q;
  logic       [     SP_W-1:0] init_freq_q;
  logic                       step_met;
  logic                       step_expired;
  logic                       phy_quiet;
  logic                       at_rest;
  phy_state_e                 first_step;
  phy_op_e                    first_op;

  // a handshake starts only with the phy at rest, which it may not be after a withdrawn request or a reset
  assign at_rest  = init_complete && !ctrlupd_ack;
  assign first_op = (state_q == P_REST) ? open_op_q : op;

  // The phy may withdraw its update request at any time before the acknowledge, so phyupd_req
  // comes straight from the port. A registered copy would raise the acknowledge a cycle late.
  always_comb begin
    unique case (first_op)
      PHY_FREQ:    first_step = P_FREQ_TAKE;
      PHY_CTRLUPD: first_step = P_CTRL_ACK;
      default:     first_step = phyupd_req ? P_UPD_DROP : P_IDLE;
    endcase
  end

  // wait condition of each step
  always_comb begin
    step_met = 1'b0;
    unique case (state_q)
      P_REST:      step_met = at_rest;
      P_FREQ_TAKE: step_met = !init_complete;
      P_FREQ_DONE: step_met = init_complete;
      P_CTRL_ACK:  step_met = ctrlupd_ack;
      P_CTRL_DROP: step_met = !ctrlupd_ack;
      P_UPD_DROP:  step_met = !phyupd_req;
      default:     step_met = 1'b0;
    endcase
  end

  assign step_expired = (state_q != P_IDLE) && !step_met && (count_q == '0);

  // next step
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      P_IDLE: begin
        if (start) begin
          state_d = at_rest ? first_step : P_REST;
        end
      end
      P_REST:      state_d = step_met ? first_step : state_q;
      P_FREQ_TAKE: state_d = step_met ? P_FREQ_DONE : state_q;
      P_CTRL_ACK:  state_d = step_met ? P_CTRL_DROP : state_q;
      default:     state_d = step_met ? P_IDLE : state_q;
    endcase
    if (step_expired) begin
      state_d = P_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= P_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // step timer
  // the wait for rest shares its time with the first step, which keeps a handshake within two timeouts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if ((state_d != state_q) && (state_q != P_REST)) begin
      count_q <= timeout;
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // request outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_start_q  <= 1'b0;
      ctrlupd_req_q <= 1'b0;
      phyupd_ack_q  <= 1'b0;
    end else begin
      init_start_q  <= (state_d == P_FREQ_TAKE) || (state_d == P_FREQ_DONE);
      ctrlupd_req_q <= (state_d == P_CTRL_ACK);
      phyupd_ack_q  <= (state_d == P_UPD_DROP);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_freq_q <= '0;
    end else if (start && (op == PHY_FREQ)) begin
      init_freq_q <= freq_sp;
    end else if (sp_write) begin
      init_freq_q <= sp_value;
    end
  end

  // open handshake
  // after a timeout the handshake counts as open until the phy is back at rest
  always_comb begin
    unique case (open_op_q)
      PHY_FREQ:    phy_quiet = init_complete;
      PHY_CTRLUPD: phy_quiet = !ctrlupd_ack;
      default:     phy_quiet = !phyupd_req;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_op_q   <= PHY_FREQ;
      timed_out_q <= 1'b0;
    end else begin
      if (start) begin
        open_q      <= 1'b1;
        open_op_q   <= op;
        timed_out_q <= 1'b0;
      end else if (step_expired) begin
        timed_out_q <= 1'b1;
      end else if (open_q && (state_q == P_IDLE) && phy_quiet) begin
        open_q <= 1'b0;
      end
    end
  end

  assign busy        = (state_q != P_IDLE);
  assign timed_out   = timed_out_q;
  assign open        = open_q;
  assign init_start  = init_start_q;
  assign init_freq   = init_freq_q;
  assign ctrlupd_req = ctrlupd_req_q;
  assign phyupd_ack  = phyupd_ack_q;

endmodule
