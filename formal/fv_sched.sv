module fv_sched
  import fly_pkg::*;
#(
  // 0 bus ownership, 1 timing rules, 2 high-priority latency, 3 grant time
  parameter int PROOF = 0,
  parameter int HP_SLACK = 16,
  parameter int HP_TIMING_MAX = 4,
  parameter int HP_RAS_MARGIN = 0,
  parameter bit HP_PROFILE_SP2 = 1'b0,
  // 0 the whole high-priority wait, 1 the wait for its row, 2 the rest
  parameter int HP_PART = 0
) (
  input logic                                clk,

  // queue entries, free each cycle
  input logic       [RDQ_DEPTH-1:0]          rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0]          rd_entry,
  input logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older,
  input logic       [WRQ_DEPTH-1:0]          wr_valid,
  input wrq_entry_t [WRQ_DEPTH-1:0]          wr_entry,
  input logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older,
  input logic       [WRQ_IDX_W:0]            wr_count,
  input logic       [NUM_RANKS-1:0][NUM_BANKS-1:0] rd_hp_keep,
  input logic       [RDQ_DEPTH-1:0][RDQ_IDX_W-1:0] rd_key,
  input logic       [WRQ_DEPTH-1:0][WRQ_IDX_W-1:0] wr_key,

  // refresh unit requests
  input logic                                ref_valid,
  input cmd_e                                ref_cmd,
  input logic       [RANK_W-1:0]             ref_rank,
  input logic       [BANK_W-1:0]             ref_bank,
  input logic                                ref_forced,
  input logic       [NUM_RANKS-1:0]          ref_rank_pd,
  input logic       [NUM_RANKS-1:0]          ref_rank_sr,

  // sequencer requests
  input logic                                ref_hold,
  input logic                                quiesce_req,
  input logic                                seq_valid,
  input phy_cmd_t                            seq_cmd,

  // watched high-priority entry
  input logic                                watch_start,
  input logic       [RDQ_IDX_W-1:0]          watch_idx
);

  // reset in the first cycle only
  logic past_valid = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  assign rst_n = past_valid;

  // configuration, a free constant
  cfg_t    cfg_q;
  timing_t tim_q;
  logic    derate_q;

  always_ff @(posedge clk) begin
    cfg_q    <= cfg_q;
    tim_q    <= tim_q;
    derate_q <= derate_q;
  end

  fly_cfg_if   u_cfg ();
  fly_qs_if    u_qs ();
  fly_issue_if u_issue ();
  fly_ref_if   u_ref ();
  fly_seq_if   u_seq ();

  // the latency proofs tie what their environment never uses to constants, so
  // that those paths leave the model
  localparam bit HP = PROOF == 2;

  cfg_t    cfg_dut;
  timing_t tim_dut;
  logic    derate_dut;

  always_comb begin
    cfg_dut    = cfg_q;
    tim_dut    = tim_q;
    derate_dut = derate_q;
    if (HP) begin
      cfg_dut.traffic_en      = 1'b1;
      cfg_dut.idle_close[9:4] = '0;
    end
    if (HP && !HP_PROFILE_SP2) begin
      tim_dut.rp_ab           = 8'd1;
      tim_dut.xp              = 8'd1;
      tim_dut.cke             = 8'd1;
      tim_dut.mrw             = 8'd1;
      tim_dut.rfc_ab          = 10'd1;
      tim_dut.xsr             = 10'd1;
      tim_dut.zqcal           = 10'd1;
      tim_dut.zqlat           = 8'd1;
      tim_dut.rddata_en       = 8'd1;
      tim_dut.wrlat           = 8'd1;
      tim_dut.rdlat           = 8'd1;
      tim_dut.refi            = 16'd1;
      tim_dut.refi_pb         = 16'd1;
      // derating only adds to the programmed values, which are free here
      derate_dut              = 1'b0;
    end
  end

  assign u_cfg.cfg       = cfg_dut;
  assign u_cfg.tim       = tim_dut;
  assign u_cfg.active_sp = '0;

  assign u_qs.rd_valid = rd_valid;
  assign u_qs.rd_entry = rd_entry;
  assign u_qs.rd_older = rd_older;
  assign u_qs.wr_valid = wr_valid;
  assign u_qs.wr_entry = wr_entry;
  assign u_qs.wr_older = wr_older;
  assign u_qs.wr_count = wr_count;
  assign u_qs.rd_hp_keep = rd_hp_keep;

  // refresh and sequencer inputs, the latency proofs keeping per-bank refresh
  // and polls only
  logic                 ref_forced_dut;
  logic [NUM_RANKS-1:0] ref_rank_pd_dut;
  logic [NUM_RANKS-1:0] ref_rank_sr_dut;
  cmd_e                 ref_cmd_dut;
  logic                 ref_hold_dut;
  logic                 quiesce_req_dut;
  logic                 seq_valid_dut;

  assign ref_forced_dut  = HP ? 1'b0 : ref_forced;
  assign ref_rank_pd_dut = HP ? '0 : ref_rank_pd;
  assign ref_rank_sr_dut = HP ? '0 : ref_rank_sr;
  assign ref_cmd_dut     = (HP && (ref_cmd != CMD_MRR)) ? CMD_REFPB : ref_cmd;
  assign ref_hold_dut    = HP ? 1'b0 : ref_hold;
  assign quiesce_req_dut = HP ? 1'b0 : quiesce_req;
  assign seq_valid_dut   = HP ? 1'b0 : seq_valid;

  assign u_ref.req_valid  = ref_valid;
  assign u_ref.req_cmd    = ref_cmd_dut;
  assign u_ref.req_rank   = ref_rank;
  assign u_ref.req_bank   = ref_bank;
  assign u_ref.req_forced = ref_forced_dut;
  assign u_ref.rank_pd    = ref_rank_pd_dut;
  assign u_ref.rank_sr    = ref_rank_sr_dut;
  assign u_ref.derate     = derate_dut;

  assign u_seq.ref_hold    = ref_hold_dut;
  assign u_seq.quiesce_req = quiesce_req_dut;
  assign u_seq.cmd_valid   = seq_valid_dut;
  assign u_seq.cmd         = seq_cmd;

  logic     phy_cmd_valid;
  phy_cmd_t phy_cmd;

  fly_sched u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg          (u_cfg),
    .qs           (u_qs),
    .issue        (u_issue),
    .refr         (u_ref),
    .seq          (u_seq),
    .phy_cmd_valid(phy_cmd_valid),
    .phy_cmd      (phy_cmd)
  );

  fv_sched_env #(
    .TRAFFIC_ONLY   (PROOF == 2),
    .PROFILE_LATENCY(PROOF == 3),
    .TIMING_MAX     (((PROOF == 2) && !HP_PROFILE_SP2) ? HP_TIMING_MAX : 0),
    .RAS_MARGIN     (HP_RAS_MARGIN),
    .PROFILE_SP2    (HP_PROFILE_SP2)
  ) u_env (
    .clk         (clk),
    .rst_n       (rst_n),
    .past_valid  (past_valid),
    .rd_valid    (rd_valid),
    .rd_entry    (rd_entry),
    .rd_older    (rd_older),
    .wr_valid    (wr_valid),
    .wr_entry    (wr_entry),
    .wr_older    (wr_older),
    .rd_key      (rd_key),
    .wr_key      (wr_key),
    .rd_issue    (u_qs.rd_issue),
    .rd_issue_idx(u_qs.rd_issue_idx),
    .wr_issue    (u_qs.wr_issue),
    .wr_issue_idx(u_qs.wr_issue_idx),
    .ref_valid   (ref_valid),
    .ref_cmd     (ref_cmd_dut),
    .ref_rank    (ref_rank),
    .ref_bank    (ref_bank),
    .ref_forced  (ref_forced_dut),
    .ref_ack     (u_ref.req_ack),
    .ref_rank_pd (ref_rank_pd_dut),
    .ref_rank_sr (ref_rank_sr_dut),
    .derate      (derate_dut),
    .ref_hold    (ref_hold_dut),
    .quiesce_req (quiesce_req_dut),
    .quiesce_gnt (u_seq.quiesce_gnt),
    .rfc_busy    (u_seq.rfc_busy),
    .seq_valid   (seq_valid_dut),
    .seq_cmd     (seq_cmd),
    .seq_issued  (u_seq.cmd_issued),
    .cfg         (cfg_dut),
    .tim         (tim_dut)
  );

  if ((PROOF == 0) || (PROOF == 3)) begin : g_own
    fv_sched_own #(
      .CHECK_OWNER     (PROOF == 0),
      .CHECK_GRANT_TIME(PROOF == 3)
    ) u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .tim          (tim_q),
      .quiesce_req  (quiesce_req),
      .quiesce_gnt  (u_seq.quiesce_gnt),
      .seq_valid    (seq_valid),
      .seq_cmd      (seq_cmd),
      .seq_issued   (u_seq.cmd_issued),
      .rd_issue     (u_qs.rd_issue),
      .wr_issue     (u_qs.wr_issue),
      .ref_ack      (u_ref.req_ack),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd      (phy_cmd)
    );
  end

  if (PROOF == 1) begin : g_timing
    fv_sched_timing u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .tim          (tim_q),
      .derate       (derate_q),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd      (phy_cmd)
    );
  end

  if (PROOF == 2) begin : g_hp
    fv_sched_hp #(
      .SLACK(HP_SLACK),
      .PART (HP_PART)
    ) u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .tim         (tim_dut),
      .derate      (derate_dut),
      .rd_valid    (rd_valid),
      .rd_entry    (rd_entry),
      .wr_valid    (wr_valid),
      .wr_entry    (wr_entry),
      .rd_issue    (u_qs.rd_issue),
      .rd_issue_idx(u_qs.rd_issue_idx),
      .wr_issue    (u_qs.wr_issue),
      .wr_issue_idx(u_qs.wr_issue_idx),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd     (phy_cmd),
      .watch_start (watch_start),
      .watch_idx   (watch_idx)
    );
  end

endmodule
