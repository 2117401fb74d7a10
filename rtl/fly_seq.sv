module fly_seq
  import fly_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
         fly_cfg_if.unit                cfg,
         fly_seq_regs_if.seq            regs,
         fly_seq_if.seq                 seq              [NUM_CH],
         fly_mrr_if.sink                mrr              [NUM_CH],
         fly_status_if.seq              status           [NUM_CH],
  input  logic                          fc_req_valid,
  output logic                          fc_req_ready,
  input  logic               [SP_W-1:0] fc_req_sp,
  output logic                          fc_rsp_valid,
  output logic                          fc_rsp_abort,
  output logic                          fc_rsp_fault,
  output logic                          phy_init_start,
  output logic               [SP_W-1:0] phy_init_freq,
  input  logic                          phy_init_complete,
  output logic                          phy_ctrlupd_req,
  input  logic                          phy_ctrlupd_ack,
  input  logic                          phy_phyupd_req,
  output logic                          phy_phyupd_ack,
  output logic                          dram_reset_n
);

  localparam int TIMEOUT_W = 24;
  localparam int MRR_W = 16;

  // flattened channel signals
  logic       [   NUM_CH-1:0]                quiesce_gnt;
  logic       [   NUM_CH-1:0]                cmd_issued;
  logic       [   NUM_CH-1:0]                rfc_busy;
  logic       [   NUM_CH-1:0]                cmd_valid;
  logic                                      ref_hold;
  logic                                      ref_hold_out;
  logic                                      quiesce_req;
  phy_cmd_t                                  cmd_out;
  logic       [   NUM_CH-1:0][NUM_RANKS-1:0] sched_sr;
  logic       [   NUM_CH-1:0]                debt_ch;
  logic       [   NUM_CH-1:0]                sr_ch;
  logic       [   NUM_CH-1:0]                derate_ch;

  // phy inputs
  logic                                      init_complete_q;
  logic                                      ctrlupd_ack_q;
  logic                                      phyupd_req_q;

  // event unit
  logic                                      event_enable;
  logic                                      disp_valid;
  seq_event_e                                disp_kind;
  logic       [     SP_W-1:0]                disp_target;
  logic       [UC_ADDR_W-1:0]                disp_entry;
  logic                                      fc_ready;
  logic                                      done_now;
  logic                                      abort_now;

  // core
  logic                                      core_idle;
  logic                                      fault_hold;
  logic                                      fetch_en;
  logic       [UC_ADDR_W-1:0]                fetch_addr;
  logic                                      hold_set;
  logic                                      quiesce_start;
  logic                                      release_bus;
  logic                                      cmd_start;
  phy_cmd_t                                  cmd_word;
  logic       [   NUM_CH-1:0]                cmd_ch;
  logic                                      cmd_swap;
  logic       [     SP_W-1:0]                cmd_swap_sp;
  logic                                      owns_bus;
  logic                                      cmd_busy;
  logic                                      swap_valid;
  logic       [     SP_W-1:0]                swap_sp;
  logic                                      phy_start;
  phy_op_e                                   phy_op;
  logic       [     SP_W-1:0]                phy_sp;
  logic                                      phy_sp_write;
  logic       [     SP_W-1:0]                phy_sp_value;
  logic       [TIMEOUT_W-1:0]                timeout;
  logic                                      phy_busy;
  logic                                      phy_timed_out;
  logic                                      phy_open;
  logic                                      debt_any_q;
  logic                                      self_ref_any_q;
  logic                                      derate_any_q;
  logic       [   NUM_CH-1:0]                mrr_valid_q;
  logic       [   NUM_CH-1:0][    MRR_W-1:0] mrr_data_q;
  logic       [   NUM_CH-1:0][     OP_W-1:0] mrr_value;
  logic       [   NUM_CH-1:0]                mrr_clear;
  logic                                      dram_reset_n_q;
  logic                                      ev_fc_done;
  logic                                      ev_fc_abort;
  logic                                      ev_fault;
  logic                                      rsp_valid;
  logic                                      rsp_abort;
  logic                                      rsp_fault;
  logic       [   NUM_CH-1:0]                switch_ok_ch;
  logic                                      switch_wait;

  // phy outputs before the reset gate
  logic                                      init_start_q;
  logic       [     SP_W-1:0]                init_freq_q;
  logic                                      ctrlupd_req_q;
  logic                                      phyupd_ack_q;

  // microcode ram
  logic                                      ram_en;
  logic                                      ram_we;
  logic       [UC_ADDR_W-1:0]                ram_addr;
  logic       [     UC_W-1:0]                ram_rdata;
  logic                                      load_ok;

  // no refresh can reach a dram that is still in reset
  assign ref_hold_out = ref_hold || !dram_reset_n_q;

  // channel interfaces
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign quiesce_gnt[c]     = seq[c].quiesce_gnt;
    assign cmd_issued[c]      = seq[c].cmd_issued;
    assign rfc_busy[c]        = seq[c].rfc_busy;
    assign sched_sr[c]        = seq[c].rank_sr;
    assign seq[c].ref_hold    = ref_hold_out;
    assign seq[c].quiesce_req = quiesce_req;
    assign seq[c].cmd_valid   = cmd_valid[c];
    assign seq[c].cmd         = cmd_out;

    // refresh debt is signed, pulled-in refreshes count as none owed
    always_comb begin
      debt_ch[c] = 1'b0;
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (!status[c].debt[r][3] && (status[c].debt[r] != '0)) begin
          debt_ch[c] = 1'b1;
        end
      end
    end

    assign sr_ch[c]     = (|status[c].sr) || (|sched_sr[c]);
    assign derate_ch[c] = status[c].derate;
    assign switch_ok_ch[c] = status[c].switch_ok;
    assign status[c].switch_wait = switch_wait;

    // mrr results for scripts
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mrr_valid_q[c] <= 1'b0;
        mrr_data_q[c]  <= '0;
      end else if (mrr[c].valid && (mrr[c].dst == MRR_TO_SEQ)) begin
        mrr_valid_q[c] <= 1'b1;
        mrr_data_q[c]  <= mrr[c].data;
      end else if (mrr_clear[c]) begin
        mrr_valid_q[c] <= 1'b0;
      end
    end

    assign mrr_value[c] = mrr_data_q[c][OP_W-1:0];
  end

  // phy inputs are sampled in reset too, so the first cycle after it sees the phy as it is
  always_ff @(posedge clk) begin
    init_complete_q <= phy_init_complete;
    ctrlupd_ack_q   <= phy_ctrlupd_ack;
    phyupd_req_q    <= phy_phyupd_req;
  end

  // status sampling
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      debt_any_q      <= 1'b0;
      self_ref_any_q  <= 1'b0;
      derate_any_q    <= 1'b0;
    end else begin
      debt_any_q      <= |debt_ch;
      self_ref_any_q  <= |sr_ch;
      derate_any_q    <= |derate_ch;
    end
  end

  // events
  assign event_enable = core_idle && !cfg.cfg.cfg_hold;

  fly_seq_event u_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .sw_start     (regs.sw_start),
    .fc_reg_req   (regs.fc_reg_req),
    .fc_reg_sp    (regs.fc_reg_sp),
    .fc_req_valid (fc_req_valid),
    .fc_req_sp    (fc_req_sp),
    .fc_req_ready (fc_ready),
    .phyupd_req   (phyupd_req_q),
    .sw_start_addr(regs.sw_start_addr),
    .fc_entry     (regs.fc_entry),
    .phyupd_entry (regs.phyupd_entry),
    .enable       (event_enable),
    .start_only   (fault_hold),
    .switch_ok    (&switch_ok_ch),
    .active_sp    (cfg.active_sp),
    .disp_valid   (disp_valid),
    .disp_kind    (disp_kind),
    .disp_target  (disp_target),
    .disp_entry   (disp_entry),
    .switch_wait  (switch_wait),
    .done_now     (done_now),
    .abort_now    (abort_now)
  );

  fly_seq_core #(
    .TIMEOUT_W(TIMEOUT_W)
  ) u_core (
    .clk          (clk),
    .rst_n        (rst_n),
    .disp_valid   (disp_valid),
    .disp_kind    (disp_kind),
    .disp_target  (disp_target),
    .disp_entry   (disp_entry),
    .active_sp    (cfg.active_sp),
    .two_ranks    (cfg.cfg.two_ranks),
    .idle         (core_idle),
    .halted       (regs.halted),
    .fault_hold   (fault_hold),
    .pc           (regs.pc),
    .fetch_en     (fetch_en),
    .fetch_addr   (fetch_addr),
    .fetch_data   (ram_rdata),
    .hold_set     (hold_set),
    .quiesce_start(quiesce_start),
    .release_bus  (release_bus),
    .cmd_start    (cmd_start),
    .cmd_word     (cmd_word),
    .cmd_ch       (cmd_ch),
    .cmd_swap     (cmd_swap),
    .cmd_swap_sp  (cmd_swap_sp),
    .owns_bus     (owns_bus),
    .cmd_busy     (cmd_busy),
    .swap_valid   (swap_valid),
    .phy_start    (phy_start),
    .phy_op       (phy_op),
    .phy_sp       (phy_sp),
    .phy_sp_write (phy_sp_write),
    .phy_sp_value (phy_sp_value),
    .timeout      (timeout),
    .phy_busy     (phy_busy),
    .phy_timed_out(phy_timed_out),
    .phy_open     (phy_open),
    .phy_status   ({phyupd_req_q, ctrlupd_ack_q, init_complete_q}),
    .debt_any     (debt_any_q),
    .self_ref_any (self_ref_any_q),
    .derate_any   (derate_any_q),
    .mrr_valid    (mrr_valid_q),
    .mrr_value    (mrr_value),
    .mrr_clear    (mrr_clear),
    .dram_reset_n (dram_reset_n_q),
    .ev_fc_done   (ev_fc_done),
    .ev_fc_abort  (ev_fc_abort),
    .ev_fault     (ev_fault),
    .rsp_valid    (rsp_valid),
    .rsp_abort    (rsp_abort),
    .rsp_fault    (rsp_fault)
  );

  fly_seq_bus u_bus (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold_set     (hold_set),
    .quiesce_start(quiesce_start),
    .release_bus  (release_bus),
    .cmd_start    (cmd_start),
    .cmd_word     (cmd_word),
    .cmd_ch       (cmd_ch),
    .cmd_swap     (cmd_swap),
    .cmd_swap_sp  (cmd_swap_sp),
    .quiesce_gnt  (quiesce_gnt),
    .cmd_issued   (cmd_issued),
    .rfc_busy     (rfc_busy),
    .ref_hold     (ref_hold),
    .quiesce_req  (quiesce_req),
    .cmd_valid    (cmd_valid),
    .cmd_out      (cmd_out),
    .owns_bus     (owns_bus),
    .cmd_busy     (cmd_busy),
    .swap_valid   (swap_valid),
    .swap_sp      (swap_sp)
  );

  fly_seq_phy #(
    .TIMEOUT_W(TIMEOUT_W)
  ) u_phy (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (phy_start),
    .op           (phy_op),
    .freq_sp      (phy_sp),
    .timeout      (timeout),
    .sp_write     (phy_sp_write),
    .sp_value     (phy_sp_value),
    .busy         (phy_busy),
    .timed_out    (phy_timed_out),
    .open         (phy_open),
    .init_complete(init_complete_q),
    .ctrlupd_ack  (ctrlupd_ack_q),
    .phyupd_req   (phy_phyupd_req),
    .init_start   (init_start_q),
    .init_freq    (init_freq_q),
    .ctrlupd_req  (ctrlupd_req_q),
    .phyupd_ack   (phyupd_ack_q)
  );

  // microcode ram, the load port only while no script runs
  assign load_ok  = core_idle && (regs.uc_wr || regs.uc_rd);
  assign ram_en   = fetch_en || load_ok;
  assign ram_we   = !fetch_en && core_idle && regs.uc_wr;
  assign ram_addr = fetch_en ? fetch_addr : regs.uc_addr;

  fly_ram_sp #(
    .DEPTH(UC_DEPTH),
    .WIDTH(UC_W)
  ) u_ucode (
    .clk  (clk),
    .en   (ram_en),
    .we   (ram_we),
    .addr (ram_addr),
    .wdata(regs.uc_wdata),
    .rdata(ram_rdata)
  );

  // register side
  assign regs.uc_rdata    = ram_rdata;
  assign regs.swap_valid  = swap_valid;
  assign regs.swap_sp     = swap_sp;
  assign regs.idle        = core_idle;
  assign regs.owns_bus    = owns_bus;
  assign regs.result      = {mrr_data_q[1], mrr_data_q[0]};
  assign regs.ev_fc_done  = ev_fc_done || done_now;
  assign regs.ev_fc_abort = ev_fc_abort || abort_now;
  assign regs.ev_fault    = ev_fault;

  // outputs, low while in reset
  assign fc_req_ready     = fc_ready && rst_n;
  assign fc_rsp_valid     = (rsp_valid || done_now || abort_now) && rst_n;
  assign fc_rsp_abort     = (rsp_abort || abort_now) && rst_n;
  assign fc_rsp_fault     = rsp_fault && rst_n;
  assign phy_init_start   = init_start_q && rst_n;
  assign phy_init_freq    = rst_n ? init_freq_q : '0;
  assign phy_ctrlupd_req  = ctrlupd_req_q && rst_n;
  assign phy_phyupd_ack   = phyupd_ack_q && rst_n;
  assign dram_reset_n     = dram_reset_n_q && rst_n;

endmodule
