module fly_seq_event
  import fly_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // sources
  input  logic            sw_start,
  input  logic            fc_reg_req,
  input  logic [SP_W-1:0] fc_reg_sp,
  input  logic            fc_req_valid,
  input  logic [SP_W-1:0] fc_req_sp,
  output logic            fc_req_ready,
  input  logic            phyupd_req,

  // entry points
  input logic [UC_ADDR_W-1:0]                sw_start_addr,
  input logic [   NUM_SP-1:0][UC_ADDR_W-1:0] fc_entry,
  input logic [UC_ADDR_W-1:0]                phyupd_entry,

  // dispatch
  input  logic                       enable,
  input  logic                       start_only,
  input  logic                       switch_ok,
  input  logic       [     SP_W-1:0] active_sp,
  output logic                       disp_valid,
  output seq_event_e                 disp_kind,
  output logic       [     SP_W-1:0] disp_target,
  output logic       [UC_ADDR_W-1:0] disp_entry,
  output logic                       switch_wait,

  // switches that need no script
  output logic done_now,
  output logic abort_now
);

  logic                 start_pend_q;
  logic                 upd_pend_q;
  logic                 upd_prev_q;
  logic                 port_pend_q;
  logic [     SP_W-1:0] port_sp_q;
  logic                 reg_pend_q;
  logic [     SP_W-1:0] reg_sp_q;
  logic                 boot_q;
  logic                 done_now_q;
  logic                 abort_now_q;

  logic                 pick_start;
  logic                 pick_upd;
  logic                 pick_port;
  logic                 pick_reg;
  logic                 pick_fc;
  logic                 start_only_all;
  logic                 fc_pend;
  logic                 fc_go;
  logic [     SP_W-1:0] fc_sp;
  logic                 fc_bad_sp;
  logic                 fc_needs_script;
  logic                 fc_no_script;
  logic                 port_needs_script;
  logic                 reg_needs_script;
  logic                 port_accept;
  logic [UC_ADDR_W-1:0] fc_addr;

  // after reset nothing but a software start runs until the first one has been dispatched
  assign start_only_all = start_only || boot_q;

  // set point 3 does not exist and ends as an abort
  function automatic logic needs_script(logic [SP_W-1:0] sp, logic [SP_W-1:0] active);
    return (int'(sp) < NUM_SP) && (sp != active);
  endfunction

  assign port_needs_script = needs_script(port_sp_q, active_sp);
  assign reg_needs_script  = needs_script(reg_sp_q, active_sp);

  // selection: software start, phy update, port switch, register switch
  // a switch that quiesces waits for both refresh units to allow it
  assign fc_pend         = port_pend_q || reg_pend_q;
  assign fc_sp           = port_pend_q ? port_sp_q : reg_sp_q;
  assign fc_bad_sp       = (int'(fc_sp) >= NUM_SP);
  assign fc_needs_script = port_pend_q ? port_needs_script : reg_needs_script;
  assign fc_go           = enable && !start_only_all && !start_pend_q && !upd_pend_q && fc_pend &&
                           (switch_ok || !fc_needs_script);

  assign pick_start   = enable && start_pend_q;
  assign pick_upd     = enable && !start_only_all && !start_pend_q && upd_pend_q;
  assign pick_port    = fc_go && port_pend_q;
  assign pick_reg     = fc_go && !port_pend_q;
  assign pick_fc      = fc_go;
  assign fc_no_script = fc_go && !fc_needs_script;

  // quiescing events that wait for dispatch
  assign switch_wait = upd_pend_q || (port_pend_q && port_needs_script) ||
                       (reg_pend_q && reg_needs_script);

  always_comb begin
    fc_addr = fc_entry[0];
    for (int s = 1; s < NUM_SP; s++) begin
      if (int'(fc_sp) == s) begin
        fc_addr = fc_entry[s];
      end
    end
  end

  always_comb begin
    disp_valid  = pick_start || pick_upd || (pick_fc && !fc_no_script);
    disp_kind   = EV_NONE;
    disp_target = fc_sp;
    disp_entry  = sw_start_addr;
    if (pick_start) begin
      disp_kind = EV_START;
    end else if (pick_upd) begin
      disp_kind  = EV_PHYUPD;
      disp_entry = phyupd_entry;
    end else if (pick_fc) begin
      disp_kind  = EV_FC;
      disp_entry = fc_addr;
    end
  end

  // pending events, a new request wins over the dispatch of the old one
  assign port_accept  = fc_req_valid && !port_pend_q;
  assign fc_req_ready = !port_pend_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_pend_q <= 1'b0;
      upd_pend_q   <= 1'b0;
      upd_prev_q   <= 1'b0;
      port_pend_q  <= 1'b0;
      port_sp_q    <= '0;
      reg_pend_q   <= 1'b0;
      reg_sp_q     <= '0;
      boot_q       <= 1'b1;
    end else begin
      upd_prev_q <= phyupd_req;

      if (pick_start) begin
        boot_q <= 1'b0;
      end

      if (sw_start) begin
        start_pend_q <= 1'b1;
      end else if (pick_start) begin
        start_pend_q <= 1'b0;
      end

      if (phyupd_req && !upd_prev_q) begin
        upd_pend_q <= 1'b1;
      end else if (pick_upd) begin
        upd_pend_q <= 1'b0;
      end

      if (port_accept) begin
        port_pend_q <= 1'b1;
        port_sp_q   <= fc_req_sp;
      end else if (pick_port) begin
        port_pend_q <= 1'b0;
      end

      if (fc_reg_req) begin
        reg_pend_q <= 1'b1;
        reg_sp_q   <= fc_reg_sp;
      end else if (pick_reg) begin
        reg_pend_q <= 1'b0;
      end
    end
  end

  // immediate completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_now_q  <= 1'b0;
      abort_now_q <= 1'b0;
    end else begin
      done_now_q  <= fc_no_script && !fc_bad_sp;
      abort_now_q <= fc_no_script && fc_bad_sp;
    end
  end

  assign done_now  = done_now_q;
  assign abort_now = abort_now_q;

endmodule
