module fv_sched_env
  import fly_pkg::*;
#(
  // traffic only, with no quiesce, forced refresh, power-down or self-refresh
  parameter bit TRAFFIC_ONLY = 1'b0,
  // data-path latencies small enough for the quiesce bound
  parameter bit PROFILE_LATENCY = 1'b0,
  // every timing value at most this, 0 for no limit
  parameter int TIMING_MAX = 0,
  // cycles by which tRAS exceeds tRCD in traffic-only proofs
  parameter int RAS_MARGIN = 0,
  // hold the timing bank at the test-plan values of set point 2
  parameter bit PROFILE_SP2 = 1'b0
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                past_valid,

  // queue side
  input logic       [RDQ_DEPTH-1:0]          rd_valid,
  input rdq_entry_t [RDQ_DEPTH-1:0]          rd_entry,
  input logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older,
  input logic       [WRQ_DEPTH-1:0]          wr_valid,
  input wrq_entry_t [WRQ_DEPTH-1:0]          wr_entry,
  input logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older,
  input logic       [RDQ_DEPTH-1:0][RDQ_IDX_W-1:0] rd_key,
  input logic       [WRQ_DEPTH-1:0][WRQ_IDX_W-1:0] wr_key,
  input logic                                rd_issue,
  input logic       [RDQ_IDX_W-1:0]          rd_issue_idx,
  input logic                                wr_issue,
  input logic       [WRQ_IDX_W-1:0]          wr_issue_idx,

  // refresh side
  input logic                                ref_valid,
  input cmd_e                                ref_cmd,
  input logic       [RANK_W-1:0]             ref_rank,
  input logic       [BANK_W-1:0]             ref_bank,
  input logic                                ref_forced,
  input logic                                ref_ack,
  input logic       [NUM_RANKS-1:0]          ref_rank_pd,
  input logic       [NUM_RANKS-1:0]          ref_rank_sr,
  input logic                                derate,

  // sequencer side
  input logic                                ref_hold,
  input logic                                quiesce_req,
  input logic                                quiesce_gnt,
  input logic                                rfc_busy,
  input logic                                seq_valid,
  input phy_cmd_t                            seq_cmd,
  input logic                                seq_issued,

  // configuration
  input cfg_t                                cfg,
  input timing_t                             tim
);

  logic                 past_rst_n;
  logic [RDQ_DEPTH-1:0] past_rd_keep;
  rdq_entry_t [RDQ_DEPTH-1:0] past_rd_entry;
  logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] past_rd_older;
  logic [WRQ_DEPTH-1:0] past_wr_keep;
  wrq_entry_t [WRQ_DEPTH-1:0] past_wr_entry;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] past_wr_older;
  logic                 past_hold;
  logic                 past_hold_2;
  logic                 past_req;
  logic                 past_gnt;
  logic                 past_rfc_busy;
  logic                 past_seq_valid;
  logic                 past_seq_issued;
  phy_cmd_t             past_seq_cmd;
  cfg_t                 past_cfg;
  timing_t              past_tim;
  logic                 past_derate;
  logic                 past_ref_valid;
  logic                 past_ref_ack;
  cmd_e                 past_ref_cmd;
  logic [RANK_W-1:0]    past_ref_rank;
  logic [BANK_W-1:0]    past_ref_bank;
  logic                 past_ref_forced;
  logic [4:0]           poll_gap_q;

  logic [RDQ_DEPTH-1:0] rd_issued_hot;
  logic [WRQ_DEPTH-1:0] wr_issued_hot;

  always_comb begin
    rd_issued_hot = '0;
    wr_issued_hot = '0;
    if (rd_issue) begin
      rd_issued_hot[rd_issue_idx] = 1'b1;
    end
    if (wr_issue) begin
      wr_issued_hot[wr_issue_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_rst_n      <= rst_n;
    past_rd_keep    <= rd_valid & ~rd_issued_hot;
    past_rd_entry   <= rd_entry;
    past_rd_older   <= rd_older;
    past_wr_keep    <= wr_valid & ~wr_issued_hot;
    past_wr_entry   <= wr_entry;
    past_wr_older   <= wr_older;
    past_hold       <= ref_hold;
    past_hold_2     <= past_hold;
    past_req        <= quiesce_req;
    past_gnt        <= quiesce_gnt;
    past_rfc_busy   <= rfc_busy;
    past_seq_valid  <= seq_valid;
    past_seq_issued <= seq_issued;
    past_seq_cmd    <= seq_cmd;
    past_cfg        <= cfg;
    past_tim        <= tim;
    past_derate     <= derate;
    past_ref_valid  <= ref_valid;
    past_ref_ack    <= ref_ack;
    past_ref_cmd    <= ref_cmd;
    past_ref_rank   <= ref_rank;
    past_ref_bank   <= ref_bank;
    past_ref_forced <= ref_forced;
  end

  // cycles since the last mode-register poll
  always_ff @(posedge clk) begin
    if (!rst_n || (ref_ack && (ref_cmd == CMD_MRR))) begin
      poll_gap_q <= '0;
    end else if (poll_gap_q != '1) begin
      poll_gap_q <= poll_gap_q + 1'b1;
    end
  end

  // entries that stay, and entries that are new
  logic [RDQ_DEPTH-1:0] rd_stay;
  logic [RDQ_DEPTH-1:0] rd_new;
  logic [WRQ_DEPTH-1:0] wr_stay;
  logic [WRQ_DEPTH-1:0] wr_new;

  assign rd_stay = rd_valid & past_rd_keep;
  assign rd_new  = rd_valid & ~past_rd_keep;
  assign wr_stay = wr_valid & past_wr_keep;
  assign wr_new  = wr_valid & ~past_wr_keep;

  always_comb begin
    if (rst_n) begin

      // configuration and timing bank hold still
      if (past_valid && past_rst_n) begin
        assume (cfg == past_cfg);
        assume (tim == past_tim);
        assume (derate == past_derate);
      end

      // every programmed spacing is at least one cycle
      assume (tim.rcd != '0);
      assume (tim.rp_pb != '0);
      assume (tim.rp_ab != '0);
      assume (tim.ras != '0);
      assume (tim.rc != '0);
      assume (tim.rrd != '0);
      assume (tim.faw != '0);
      assume (tim.rtp != '0);
      assume (tim.wtp != '0);
      assume (tim.wtr != '0);
      assume (tim.rtw != '0);
      assume (tim.ccd != '0);
      assume (tim.ccdmw != '0);
      assume (tim.rtrs != '0);
      assume (tim.pbr2pbr != '0);
      assume (tim.pbr2act != '0);
      assume (tim.xp != '0);
      assume (tim.cke != '0);
      assume (tim.mrr != '0);
      assume (tim.mrw != '0);
      assume (tim.rfc_ab != '0);
      assume (tim.rfc_pb != '0);
      assume (tim.xsr != '0);
      assume (tim.zqcal != '0);
      assume (tim.zqlat != '0);
      assume (tim.rddata_en != '0);
      assume (tim.wrlat != '0);
      assume (tim.rdlat != '0);

      if (TIMING_MAX != 0) begin
        assume (tim.rcd <= 8'(TIMING_MAX));
        assume (tim.rp_pb <= 8'(TIMING_MAX));
        assume (tim.rp_ab <= 8'(TIMING_MAX));
        assume (tim.ras <= 8'(TIMING_MAX));
        assume (tim.rc <= 8'(TIMING_MAX));
        assume (tim.rrd <= 8'(TIMING_MAX));
        assume (tim.faw <= 8'(TIMING_MAX));
        assume (tim.rtp <= 8'(TIMING_MAX));
        assume (tim.wtp <= 8'(TIMING_MAX));
        assume (tim.wtr <= 8'(TIMING_MAX));
        assume (tim.rtw <= 8'(TIMING_MAX));
        assume (tim.ccd <= 8'(TIMING_MAX));
        assume (tim.ccdmw <= 8'(TIMING_MAX));
        assume (tim.rtrs <= 8'(TIMING_MAX));
        assume (tim.pbr2pbr <= 8'(TIMING_MAX));
        assume (tim.pbr2act <= 8'(TIMING_MAX));
        assume (tim.mrr <= 8'(TIMING_MAX));
        assume (tim.mrw <= 8'(TIMING_MAX));
        assume (tim.rfc_ab <= 10'(TIMING_MAX));
        assume (tim.rfc_pb <= 10'(TIMING_MAX));
        assume (tim.rddata_en <= 8'(TIMING_MAX));
        assume (tim.wrlat <= 8'(TIMING_MAX));
        assume (tim.rdlat <= 8'(TIMING_MAX));
        assume (tim.d_rcd <= 4'(TIMING_MAX));
        assume (tim.d_ras <= 4'(TIMING_MAX));
        assume (tim.d_rp <= 4'(TIMING_MAX));
        assume (tim.d_rc <= 4'(TIMING_MAX));
        assume (tim.d_rrd <= 4'(TIMING_MAX));
      end

      if (PROFILE_SP2) begin
        assume (tim.rcd == 8'd3);
        assume (tim.rp_pb == 8'd3);
        assume (tim.rp_ab == 8'd3);
        assume (tim.ras == 8'd6);
        assume (tim.rc == 8'd9);
        assume (tim.rrd == 8'd1);
        assume (tim.faw == 8'd6);
        assume (tim.rtp == 8'd1);
        assume (tim.wtp == 8'd4);
        assume (tim.wtr == 8'd4);
        assume (tim.rtw == 8'd3);
        assume (tim.ccd == 8'd2);
        assume (tim.ccdmw == 8'd8);
        assume (tim.rtrs == 8'd1);
        assume (tim.pbr2pbr == 8'd12);
        assume (tim.pbr2act == 8'd1);
        assume (tim.mrr == 8'd1);
        assume (tim.mrw == 8'd2);
        assume (tim.rfc_ab == 10'd38);
        assume (tim.rfc_pb == 10'd19);
        assume (tim.rddata_en == 8'd2);
        assume (tim.wrlat == 8'd2);
        assume (tim.rdlat == 8'd2);
        assume (tim.d_rcd == 4'd1);
        assume (tim.d_ras == 4'd1);
        assume (tim.d_rp == 4'd1);
        assume (tim.d_rc == 4'd1);
        assume (tim.d_rrd == 4'd1);
      end

      if (PROFILE_LATENCY) begin
        assume ((9'(tim.rddata_en) + 9'(tim.rdlat)) <= 9'd48);
        assume (tim.wrlat <= 8'd48);
        assume (tim.cke <= 8'd48);
      end

      // any queue contents after reset, in the age order of free keys
      if (!past_rst_n) begin
        for (int i = 0; i < RDQ_DEPTH; i++) begin
          for (int j = 0; j < RDQ_DEPTH; j++) begin
            if ((i != j) && rd_valid[i] && rd_valid[j]) begin
              assume (rd_key[i] != rd_key[j]);
              assume (rd_older[i][j] == (rd_key[j] < rd_key[i]));
            end
          end
        end
        for (int i = 0; i < WRQ_DEPTH; i++) begin
          for (int j = 0; j < WRQ_DEPTH; j++) begin
            if ((i != j) && wr_valid[i] && wr_valid[j]) begin
              assume (wr_key[i] != wr_key[j]);
              assume (wr_older[i][j] == (wr_key[j] < wr_key[i]));
            end
          end
        end
      end

      // at most one new entry per queue and cycle
      if (past_rst_n) begin
        assume ((rd_new & (rd_new - 1'b1)) == '0);
        assume ((wr_new & (wr_new - 1'b1)) == '0);
      end

      // an entry leaves only by its issue
      if (past_rst_n) begin
        assume ((past_rd_keep & ~rd_valid) == '0);
        assume ((past_wr_keep & ~wr_valid) == '0);
      end

      // a waiting entry keeps its address and its place in the age order, its
      // dependencies only clear, and promotion and age only set
      for (int i = 0; i < RDQ_DEPTH; i++) begin
        assume (!rd_older[i][i]);
        if (rd_stay[i]) begin
          assume (!rd_entry[i].blocked || past_rd_entry[i].blocked);
          assume (rd_entry[i].hp || !past_rd_entry[i].hp);
          assume (rd_entry[i].old || !past_rd_entry[i].old);
          assume (rd_entry[i].addr == past_rd_entry[i].addr);
          assume (rd_entry[i].port == past_rd_entry[i].port);
          assume (rd_entry[i].slot == past_rd_entry[i].slot);
          assume (rd_entry[i].fwd == past_rd_entry[i].fwd);
          assume (rd_entry[i].fwd_idx == past_rd_entry[i].fwd_idx);
        end
        for (int j = 0; j < RDQ_DEPTH; j++) begin
          if (i != j && rd_stay[i] && rd_stay[j]) begin
            assume (rd_older[i][j] == past_rd_older[i][j]);
          end
          if (past_rst_n && (i != j) && rd_new[i] && rd_valid[j]) begin
            assume (rd_older[i][j]);
            assume (!rd_older[j][i]);
          end
        end
      end

      for (int i = 0; i < WRQ_DEPTH; i++) begin
        assume (!wr_older[i][i]);
        if (wr_stay[i]) begin
          assume (!wr_entry[i].blocked || past_wr_entry[i].blocked);
          assume (wr_entry[i].hp || !past_wr_entry[i].hp);
          assume (wr_entry[i].old || !past_wr_entry[i].old);
          assume (wr_entry[i].addr == past_wr_entry[i].addr);
          assume (wr_entry[i].full == past_wr_entry[i].full);
        end
        for (int j = 0; j < WRQ_DEPTH; j++) begin
          if (i != j && wr_stay[i] && wr_stay[j]) begin
            assume (wr_older[i][j] == past_wr_older[i][j]);
          end
          if (past_rst_n && (i != j) && wr_new[i] && wr_valid[j]) begin
            assume (wr_older[i][j]);
            assume (!wr_older[j][i]);
          end
        end
      end

      // the sequencer sets the hold two cycles before the request, and no
      // refresh runs when the request rises
      if (quiesce_req && !(past_valid && past_req)) begin
        assume (past_valid && past_hold && past_hold_2 && !past_rfc_busy && !past_gnt);
      end
      if (quiesce_req) begin
        assume (ref_hold);
      end
      if (!past_rst_n) begin
        assume (!ref_hold);
        assume (!quiesce_req);
        assume (!seq_valid);
      end

      // sequencer commands come on an owned bus and are held until issued
      if (seq_valid) begin
        assume (quiesce_req && past_gnt);
        assume (seq_cmd.cmd != CMD_NOP);
        assume ((seq_cmd.cmd != CMD_RD) && (seq_cmd.cmd != CMD_WR) && (seq_cmd.cmd != CMD_MWR));
        assume (seq_cmd.cs != '0);
        if (seq_cmd.cmd == CMD_MRR) begin
          assume ((seq_cmd.cs & (seq_cmd.cs - 1'b1)) == '0);
        end
        if (seq_cmd.cmd == CMD_MPC) begin
          assume ((seq_cmd.op == MPC_ZQCAL_START) || (seq_cmd.op == MPC_ZQCAL_LATCH));
        end
      end
      if (past_valid && past_seq_valid && !past_seq_issued) begin
        assume (quiesce_req);
        assume (seq_valid);
        assume (seq_cmd == past_seq_cmd);
      end
      if (past_valid && past_seq_issued) begin
        assume (!seq_valid);
      end

      // a refresh request is held until it is taken
      if (past_valid && past_rst_n && past_ref_valid && !past_ref_ack) begin
        assume (ref_valid);
        assume (ref_cmd == past_ref_cmd);
        assume (ref_rank == past_ref_rank);
        assume (ref_bank == past_ref_bank);
        assume (ref_forced || !past_ref_forced);
      end

      if (TRAFFIC_ONLY) begin
        // a row stays open at least its activate to read time, and a row
        // cycle covers open and precharge, as in every device
        assume (9'(tim.ras) >= (9'(tim.rcd) + 9'(RAS_MARGIN)));
        assume (tim.d_ras >= tim.d_rcd);
        assume (9'(tim.rc) >= (9'(tim.ras) + 9'(tim.rp_pb)));

        // polls come at the shortest interval of 16 cycles
        if (ref_valid && (ref_cmd == CMD_MRR)) begin
          assume (poll_gap_q >= 5'd16);
        end
        assume (cfg.traffic_en);
        assume (!ref_hold);
        assume (!quiesce_req);
        assume (!ref_forced);
        assume (ref_rank_pd == '0);
        assume (ref_rank_sr == '0);
        // the latency budget is stated for per-bank refresh mode
        if (ref_valid) begin
          assume ((ref_cmd == CMD_REFPB) || (ref_cmd == CMD_MRR));
        end
      end
    end
  end

endmodule
