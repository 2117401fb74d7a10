module fv_seq
  import fly_pkg::*;
#(
  // scheduler answers assumed here; the grant bound is proved on the scheduler
  parameter int GRANT_MAX = 64,
  parameter int ISSUE_MAX = 8,
  parameter int RFC_MAX = 8
) (
  input logic                              clk,

  // register side, free
  input logic                              cfg_hold,
  input logic                              two_ranks,
  input logic                              sw_start,
  input logic [UC_ADDR_W-1:0]              sw_start_addr,
  input logic                              fc_reg_req,
  input logic [SP_W-1:0]                   fc_reg_sp,
  input logic [NUM_SP-1:0][UC_ADDR_W-1:0]  fc_entry,
  input logic [UC_ADDR_W-1:0]              phyupd_entry,
  input logic                              uc_wr,
  input logic                              uc_rd,
  input logic [UC_ADDR_W-1:0]              uc_addr,
  input logic [UC_W-1:0]                   uc_wdata,
  input logic [SP_W-1:0]                   active_sp,

  // switch request port
  input logic                              fc_req_valid,
  input logic [SP_W-1:0]                   fc_req_sp,

  // schedulers, refresh units and mrr results
  input logic [NUM_CH-1:0]                 quiesce_gnt,
  input logic [NUM_CH-1:0]                 cmd_issued,
  input logic [NUM_CH-1:0]                 rfc_busy,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]  sched_rank_sr,
  input logic [NUM_CH-1:0]                 mrr_valid,
  input logic [NUM_CH-1:0]                 mrr_dst,
  input logic [NUM_CH-1:0][15:0]           mrr_data,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][3:0] debt,
  input logic [NUM_CH-1:0]                 derate,
  input logic [NUM_CH-1:0]                 switch_ok,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]  rank_sr,

  // the phy is free and may answer late, never, or out of turn
  input logic                              phy_init_complete,
  input logic                              phy_ctrlupd_ack,
  input logic                              phy_phyupd_req
);

  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  fly_cfg_if      u_cfg ();
  fly_seq_regs_if u_regs ();
  fly_seq_if      u_seq [NUM_CH] ();
  fly_mrr_if      u_mrr [NUM_CH] ();
  fly_status_if   u_status [NUM_CH] ();

  always_comb begin
    u_cfg.cfg           = '0;
    u_cfg.cfg.cfg_hold  = cfg_hold;
    u_cfg.cfg.two_ranks = two_ranks;
  end

  assign u_cfg.tim       = '0;
  assign u_cfg.active_sp = active_sp;

  assign u_regs.uc_wr         = uc_wr;
  assign u_regs.uc_rd         = uc_rd;
  assign u_regs.uc_addr       = uc_addr;
  assign u_regs.uc_wdata      = uc_wdata;
  assign u_regs.sw_start      = sw_start;
  assign u_regs.sw_start_addr = sw_start_addr;
  assign u_regs.fc_reg_req    = fc_reg_req;
  assign u_regs.fc_reg_sp     = fc_reg_sp;
  assign u_regs.fc_entry      = fc_entry;
  assign u_regs.phyupd_entry  = phyupd_entry;

  logic [NUM_CH-1:0] quiesce_req;
  logic [NUM_CH-1:0] ref_hold;
  logic [NUM_CH-1:0] cmd_valid;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign u_seq[c].quiesce_gnt = quiesce_gnt[c];
    assign u_seq[c].cmd_issued  = cmd_issued[c];
    assign u_seq[c].rfc_busy    = rfc_busy[c];
    assign u_seq[c].rank_sr     = sched_rank_sr[c];
    assign quiesce_req[c]       = u_seq[c].quiesce_req;
    assign ref_hold[c]          = u_seq[c].ref_hold;
    assign cmd_valid[c]         = u_seq[c].cmd_valid;

    assign u_mrr[c].valid = mrr_valid[c];
    assign u_mrr[c].dst   = mrr_dst_e'(mrr_dst[c]);
    assign u_mrr[c].rank  = '0;
    assign u_mrr[c].data  = mrr_data[c];

    assign u_status[c].debt        = debt[c];
    assign u_status[c].derate      = derate[c];
    assign u_status[c].pd          = '0;
    assign u_status[c].sr          = rank_sr[c];
    assign u_status[c].ev_overtemp = 1'b0;
    assign u_status[c].ev_overdue  = 1'b0;
    assign u_status[c].rdq_count   = '0;
    assign u_status[c].wrq_count   = '0;
    assign u_status[c].switch_ok   = switch_ok[c];
  end

  logic            fc_req_ready;
  logic            fc_rsp_valid;
  logic            fc_rsp_abort;
  logic            fc_rsp_fault;
  logic            phy_init_start;
  logic [SP_W-1:0] phy_init_freq;
  logic            phy_ctrlupd_req;
  logic            phy_phyupd_ack;
  logic            dram_reset_n;

  fly_seq u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (u_cfg),
    .regs             (u_regs),
    .seq              (u_seq),
    .mrr              (u_mrr),
    .status           (u_status),
    .fc_req_valid     (fc_req_valid),
    .fc_req_ready     (fc_req_ready),
    .fc_req_sp        (fc_req_sp),
    .fc_rsp_valid     (fc_rsp_valid),
    .fc_rsp_abort     (fc_rsp_abort),
    .fc_rsp_fault     (fc_rsp_fault),
    .phy_init_start   (phy_init_start),
    .phy_init_freq    (phy_init_freq),
    .phy_init_complete(phy_init_complete),
    .phy_ctrlupd_req  (phy_ctrlupd_req),
    .phy_ctrlupd_ack  (phy_ctrlupd_ack),
    .phy_phyupd_req   (phy_phyupd_req),
    .phy_phyupd_ack   (phy_phyupd_ack),
    .dram_reset_n     (dram_reset_n)
  );

  // the schedulers grant within GRANT_MAX cycles, drop the grant a cycle
  // after the request, issue a held command within ISSUE_MAX cycles, and end
  // a running refresh within RFC_MAX cycles of the hold
  localparam int CNT_W = 8;

  logic [NUM_CH-1:0]            past_req;
  logic [NUM_CH-1:0]            past_cmd_valid;
  logic [NUM_CH-1:0]            past_gnt;
  logic [NUM_CH-1:0]            past_hold;
  logic [NUM_CH-1:0][CNT_W-1:0] req_age_q;
  logic [NUM_CH-1:0][CNT_W-1:0] cmd_age_q;
  logic [NUM_CH-1:0][CNT_W-1:0] hold_age_q;

  always_ff @(posedge clk) begin
    past_req       <= quiesce_req;
    past_cmd_valid <= cmd_valid;
    past_gnt       <= quiesce_gnt;
    past_hold      <= ref_hold;
    for (int c = 0; c < NUM_CH; c++) begin
      if (!rst_n || !quiesce_req[c] || quiesce_gnt[c]) begin
        req_age_q[c] <= '0;
      end else if (req_age_q[c] != '1) begin
        req_age_q[c] <= req_age_q[c] + 1'b1;
      end
      if (!rst_n || !cmd_valid[c] || cmd_issued[c]) begin
        cmd_age_q[c] <= '0;
      end else if (cmd_age_q[c] != '1) begin
        cmd_age_q[c] <= cmd_age_q[c] + 1'b1;
      end
      if (!rst_n || !ref_hold[c]) begin
        hold_age_q[c] <= '0;
      end else if (hold_age_q[c] != '1) begin
        hold_age_q[c] <= hold_age_q[c] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (quiesce_gnt[c]) begin
          assume (past_valid && past_req[c]);
        end
        if (past_gnt[c] && past_req[c] && quiesce_req[c]) begin
          assume (quiesce_gnt[c]);
        end
        if (req_age_q[c] >= CNT_W'(GRANT_MAX)) begin
          assume (quiesce_gnt[c]);
        end
        if (cmd_issued[c]) begin
          assume (cmd_valid[c]);
        end
        if (cmd_age_q[c] >= CNT_W'(ISSUE_MAX)) begin
          assume (!cmd_valid[c] || cmd_issued[c]);
        end
        if (hold_age_q[c] >= CNT_W'(RFC_MAX)) begin
          assume (!rfc_busy[c]);
        end
      end
    end
  end

  fv_seq_progress #(
    .GRANT_MAX(GRANT_MAX),
    .ISSUE_MAX(ISSUE_MAX),
    .RFC_MAX  (RFC_MAX)
  ) u_prop (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (u_dut.u_core.state_q),
    .timeout        (u_dut.u_core.timeout_q),
    .phy_busy       (u_dut.u_phy.busy),
    .phy_timed_out  (u_dut.u_phy.timed_out),
    .phy_init_start (phy_init_start),
    .phy_ctrlupd_req(phy_ctrlupd_req),
    .phy_phyupd_ack (phy_phyupd_ack),
    .quiesce_req    (quiesce_req),
    .ref_hold       (ref_hold),
    .cmd_valid      (cmd_valid)
  );

endmodule
