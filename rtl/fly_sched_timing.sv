module fly_sched_timing
  import fly_pkg::*;
#(
    parameter int CNT_W = 10
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // refresh intervals belong to the refresh unit
    input  timing_t                                            tim,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               derate,
    input  logic     [          9:0]                           idle_close,
    input  logic                                               cmd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // column and mode-register address do not affect timing
    input  phy_cmd_t                                           cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                               fwd_valid,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            act_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            pre_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            rd_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            wr_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            mwr_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            refpb_ok,
    output logic     [NUM_RANKS-1:0]                           preab_ok,
    output logic     [NUM_RANKS-1:0]                           refab_ok,
    output logic     [NUM_RANKS-1:0]                           sre_ok,
    output logic     [NUM_RANKS-1:0]                           pde_ok,
    output logic     [NUM_RANKS-1:0]                           pdx_ok,
    output logic     [NUM_RANKS-1:0]                           srx_ok,
    output logic     [NUM_RANKS-1:0]                           mrr_ok,
    output logic     [NUM_RANKS-1:0]                           mrw_ok,
    output logic     [NUM_RANKS-1:0]                           zqlatch_ok,
    output logic                                               fwd_ok,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_open,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] bank_row,
    output logic     [NUM_RANKS-1:0][NUM_BANKS-1:0]            bank_idle,
    output logic     [NUM_RANKS-1:0]                           rank_pd,
    output logic     [NUM_RANKS-1:0]                           rank_sr,
    output logic     [NUM_RANKS-1:0]                           rank_pd_q,
    output logic     [NUM_RANKS-1:0]                           rank_sr_q,
    output logic                                               xfer_idle,
    output logic                                               rfc_busy
);

  typedef logic [CNT_W-1:0] cnt_t;

  // effective limits, each one less than the programmed value because a
  // counter is loaded one edge after its command reaches the phy
  typedef struct packed {
    cnt_t rcd;
    cnt_t rp_pb;
    cnt_t rp_ab;
    cnt_t ras;
    cnt_t rc;
    cnt_t rrd;
    cnt_t faw;
    cnt_t rtp;
    cnt_t wtp;
    cnt_t ccd;
    cnt_t ccd_wtr;
    cnt_t ccd_rtrs;
    cnt_t ccd_rtw;
    cnt_t ccd_rtw_rtrs;
    cnt_t ccdmw;
    cnt_t pbr2pbr;
    cnt_t pbr2act;
    cnt_t xp;
    cnt_t cke;
    cnt_t mrr;
    cnt_t mrw;
    cnt_t mrw_zqlat;
    cnt_t rfc_ab;
    cnt_t rfc_pb;
    cnt_t xsr;
    cnt_t zqcal;
    cnt_t rd_xfer;
    cnt_t wr_xfer;
  } limit_t;

  limit_t limit_q;
  limit_t limit_d;

  // derate adders applied to running timers when derating turns on
  typedef struct packed {
    cnt_t rcd;
    cnt_t ras;
    cnt_t act;
    cnt_t rrd;
    cnt_t rp;
  } extend_t;

  extend_t adder_q;
  extend_t extend;
  logic    derate_q;
  logic    derate_rise;

  function automatic cnt_t less_one(input logic [CNT_W:0] value);
    return (value == '0) ? '0 : cnt_t'(value - 1'b1);
  endfunction

  function automatic cnt_t widen(input logic [9:0] value);
    return cnt_t'(value);
  endfunction

  function automatic cnt_t max2(input cnt_t a, input cnt_t b);
    return (a > b) ? a : b;
  endfunction

  // counter step: count down, or load the larger of the rest and the new limit
  function automatic cnt_t step(input cnt_t count, input logic load, input cnt_t value);
    cnt_t down;
    down = (count == '0) ? '0 : count - 1'b1;
    return (load && (value > down)) ? value : down;
  endfunction

  // step, then push the result out by a derate adder, saturating
  function automatic cnt_t step_add(input cnt_t count, input logic load, input cnt_t value,
                                    input cnt_t extra);
    logic [CNT_W:0] sum;
    sum = (CNT_W + 1)'(step(count, load, value)) + (CNT_W + 1)'(extra);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // legal at the edge after next
  function automatic logic ready(input cnt_t count, input logic load, input cnt_t value);
    return (count <= cnt_t'(2)) && !(load && (value > cnt_t'(1)));
  endfunction

  // limits with derating
  always_comb begin
    logic [CNT_W:0] d_rcd;
    logic [CNT_W:0] d_ras;
    logic [CNT_W:0] d_rp;
    logic [CNT_W:0] d_rc;
    logic [CNT_W:0] d_rrd;
    d_rcd                = derate ? (CNT_W + 1)'(tim.d_rcd) : '0;
    d_ras                = derate ? (CNT_W + 1)'(tim.d_ras) : '0;
    d_rp                 = derate ? (CNT_W + 1)'(tim.d_rp) : '0;
    d_rc                 = derate ? (CNT_W + 1)'(tim.d_rc) : '0;
    d_rrd                = derate ? (CNT_W + 1)'(tim.d_rrd) : '0;

    limit_d.rcd          = less_one((CNT_W + 1)'(tim.rcd) + d_rcd);
    limit_d.rp_pb        = less_one((CNT_W + 1)'(tim.rp_pb) + d_rp);
    limit_d.rp_ab        = less_one((CNT_W + 1)'(tim.rp_ab) + d_rp);
    limit_d.ras          = less_one((CNT_W + 1)'(tim.ras) + d_ras);
    limit_d.rc           = less_one((CNT_W + 1)'(tim.rc) + d_rc);
    limit_d.rrd          = less_one((CNT_W + 1)'(tim.rrd) + d_rrd);
    limit_d.faw          = less_one((CNT_W + 1)'(tim.faw));
    limit_d.rtp          = less_one((CNT_W + 1)'(tim.rtp));
    limit_d.wtp          = less_one((CNT_W + 1)'(tim.wtp));
    limit_d.ccd          = less_one((CNT_W + 1)'(tim.ccd));
    limit_d.ccd_wtr      = max2(limit_d.ccd, less_one((CNT_W + 1)'(tim.wtr)));
    limit_d.ccd_rtrs     = max2(limit_d.ccd, less_one((CNT_W + 1)'(tim.rtrs)));
    limit_d.ccd_rtw      = max2(limit_d.ccd, less_one((CNT_W + 1)'(tim.rtw)));
    limit_d.ccd_rtw_rtrs = max2(limit_d.ccd_rtw, limit_d.ccd_rtrs);
    limit_d.ccdmw        = less_one((CNT_W + 1)'(tim.ccdmw));
    limit_d.pbr2pbr      = less_one((CNT_W + 1)'(tim.pbr2pbr));
    limit_d.pbr2act      = less_one((CNT_W + 1)'(tim.pbr2act));
    limit_d.xp           = less_one((CNT_W + 1)'(tim.xp));
    limit_d.cke          = less_one((CNT_W + 1)'(tim.cke));
    limit_d.mrr          = less_one((CNT_W + 1)'(tim.mrr));
    limit_d.mrw          = less_one((CNT_W + 1)'(tim.mrw));
    limit_d.mrw_zqlat    = max2(limit_d.mrw, less_one((CNT_W + 1)'(tim.zqlat)));
    limit_d.rfc_ab       = less_one((CNT_W + 1)'(tim.rfc_ab));
    limit_d.rfc_pb       = less_one((CNT_W + 1)'(tim.rfc_pb));
    limit_d.xsr          = less_one((CNT_W + 1)'(tim.xsr));
    limit_d.zqcal        = less_one((CNT_W + 1)'(tim.zqcal));

    // last data beat plus the return pipeline
    limit_d.rd_xfer      = widen(10'(tim.rddata_en) + 10'(tim.rdlat) + 10'd4);
    limit_d.wr_xfer      = widen(10'(tim.wrlat) + 10'd3);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit_d;
    end
  end

  // A pair whose first command was timed without derating is covered by pushing the
  // running timers out at the edge where derating turns on, and a timer that has run
  // out starts again from its adder. The poll's MRR issues one cycle later at the
  // earliest, so every command after it sees the pushed timers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adder_q  <= '0;
      derate_q <= 1'b0;
    end else begin
      adder_q.rcd <= cnt_t'(tim.d_rcd);
      adder_q.ras <= cnt_t'(tim.d_ras);
      adder_q.act <= (tim.d_rc > tim.d_rp) ? cnt_t'(tim.d_rc) : cnt_t'(tim.d_rp);
      adder_q.rrd <= cnt_t'(tim.d_rrd);
      adder_q.rp  <= cnt_t'(tim.d_rp);
      derate_q    <= derate;
    end
  end

  assign derate_rise = derate && !derate_q;
  assign extend      = derate_rise ? adder_q : '0;

  // command decode
  logic is_act;
  logic is_rd;
  logic is_wr;
  logic is_pre;
  logic is_preab;
  logic is_refab;
  logic is_refpb;
  logic is_mrw;
  logic is_mrr;
  logic is_pde;
  logic is_pdx;
  logic is_sre;
  logic is_srx;
  logic is_mpc;
  logic is_zq_start;
  logic is_zq_latch;
  logic is_dq_cas;

  assign is_act      = cmd_valid && (cmd.cmd == CMD_ACT);
  assign is_rd       = cmd_valid && (cmd.cmd == CMD_RD);
  assign is_wr       = cmd_valid && ((cmd.cmd == CMD_WR) || (cmd.cmd == CMD_MWR));
  assign is_pre      = cmd_valid && (cmd.cmd == CMD_PRE);
  assign is_preab    = cmd_valid && (cmd.cmd == CMD_PREAB);
  assign is_refab    = cmd_valid && (cmd.cmd == CMD_REFAB);
  assign is_refpb    = cmd_valid && (cmd.cmd == CMD_REFPB);
  assign is_mrw      = cmd_valid && (cmd.cmd == CMD_MRW);
  assign is_mrr      = cmd_valid && (cmd.cmd == CMD_MRR);
  assign is_pde      = cmd_valid && (cmd.cmd == CMD_PDE);
  assign is_pdx      = cmd_valid && (cmd.cmd == CMD_PDX);
  assign is_sre      = cmd_valid && (cmd.cmd == CMD_SRE);
  assign is_srx      = cmd_valid && (cmd.cmd == CMD_SRX);
  assign is_mpc      = cmd_valid && (cmd.cmd == CMD_MPC);
  assign is_zq_start = is_mpc && (cmd.op == MPC_ZQCAL_START);
  assign is_zq_latch = is_mpc && (cmd.op == MPC_ZQCAL_LATCH);
  assign is_dq_cas   = is_rd || is_wr || is_mrr;

  // per bank counters
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_act_q;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_rcd_q;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_pre_q;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_mwr_q;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_idle_q;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_open_q;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0][ROW_W-1:0] bank_row_q;

  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] act_load;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] rcd_load;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] pre_load;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] mwr_load;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] act_value;
  cnt_t [NUM_RANKS-1:0][NUM_BANKS-1:0] pre_value;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_act_ready;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_rcd_ready;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_pre_ready;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_mwr_ready;
  logic [NUM_RANKS-1:0][NUM_BANKS-1:0] bank_touch;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic hit;
        logic rank_hit;
        rank_hit = cmd.cs[r];
        hit = rank_hit && (cmd.bank == BANK_W'(b));

        act_load[r][b] = (is_act && hit) || (is_pre && hit) || (is_preab && rank_hit)
                       || (is_refpb && hit) || (is_refab && rank_hit);
        if (is_act) begin
          act_value[r][b] = limit_q.rc;
        end else if (is_pre) begin
          act_value[r][b] = limit_q.rp_pb;
        end else if (is_preab) begin
          act_value[r][b] = limit_q.rp_ab;
        end else if (is_refpb) begin
          act_value[r][b] = limit_q.rfc_pb;
        end else begin
          act_value[r][b] = limit_q.rfc_ab;
        end

        rcd_load[r][b] = is_act && hit;

        pre_load[r][b] = (is_act || is_rd || is_wr) && hit;
        if (is_act) begin
          pre_value[r][b] = limit_q.ras;
        end else if (is_rd) begin
          pre_value[r][b] = limit_q.rtp;
        end else begin
          pre_value[r][b] = limit_q.wtp;
        end

        mwr_load[r][b] = is_wr && hit;

        bank_touch[r][b] = (is_act || is_rd || is_wr) && hit;

        bank_act_ready[r][b] = ready(bank_act_q[r][b], act_load[r][b], act_value[r][b]);
        bank_rcd_ready[r][b] = ready(bank_rcd_q[r][b], rcd_load[r][b], limit_q.rcd);
        bank_pre_ready[r][b] = ready(bank_pre_q[r][b], pre_load[r][b], pre_value[r][b]);
        bank_mwr_ready[r][b] = ready(bank_mwr_q[r][b], mwr_load[r][b], limit_q.ccdmw);

        // bank table, next state
        if (is_act && hit) begin
          bank_open[r][b] = 1'b1;
          bank_row[r][b]  = cmd.row;
        end else begin
          bank_open[r][b] = bank_open_q[r][b] && !((is_pre && hit) || (is_preab && rank_hit));
          bank_row[r][b]  = bank_row_q[r][b];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_act_q  <= '0;
      bank_rcd_q  <= '0;
      bank_pre_q  <= '0;
      bank_mwr_q  <= '0;
      bank_idle_q <= '0;
      bank_open_q <= '0;
      bank_row_q  <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          bank_act_q[r][b] <= step_add(bank_act_q[r][b], act_load[r][b], act_value[r][b],
                                       extend.act);
          bank_rcd_q[r][b] <= step_add(bank_rcd_q[r][b], rcd_load[r][b], limit_q.rcd, extend.rcd);
          bank_pre_q[r][b] <= step_add(bank_pre_q[r][b], pre_load[r][b], pre_value[r][b],
                                       extend.ras);
          bank_mwr_q[r][b] <= step(bank_mwr_q[r][b], mwr_load[r][b], limit_q.ccdmw);
          if (bank_touch[r][b] || !bank_open_q[r][b]) begin
            bank_idle_q[r][b] <= '0;
          end else if (bank_idle_q[r][b] != '1) begin
            bank_idle_q[r][b] <= bank_idle_q[r][b] + 1'b1;
          end
        end
      end
      bank_open_q <= bank_open;
      bank_row_q  <= bank_row;
    end
  end

  // idle close
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_idle[r][b] = bank_open_q[r][b] && (idle_close != '0) &&
            (bank_idle_q[r][b] >= widen(idle_close));
      end
    end
  end

  // per rank counters
  cnt_t [NUM_RANKS-1:0] rank_any_q;
  cnt_t [NUM_RANKS-1:0] rank_act_q;
  cnt_t [NUM_RANKS-1:0] rank_refpb_q;
  cnt_t [NUM_RANKS-1:0] rank_exit_q;
  cnt_t [NUM_RANKS-1:0] rank_zq_q;
  cnt_t [NUM_RANKS-1:0] rank_rd_q;
  cnt_t [NUM_RANKS-1:0] rank_wr_q;
  cnt_t [NUM_RANKS-1:0] rank_rfc_q;
  cnt_t [NUM_RANKS-1:0][3:0] rank_faw_q;
  logic [NUM_RANKS-1:0] rank_pd_r;
  logic [NUM_RANKS-1:0] rank_sr_r;

  logic [NUM_RANKS-1:0] any_load;
  logic [NUM_RANKS-1:0] ract_load;
  logic [NUM_RANKS-1:0] refpb_load;
  logic [NUM_RANKS-1:0] exit_load;
  logic [NUM_RANKS-1:0] zq_load;
  logic [NUM_RANKS-1:0] rd_load;
  logic [NUM_RANKS-1:0] wr_load;
  logic [NUM_RANKS-1:0] rfc_load;
  logic [NUM_RANKS-1:0] faw_load;
  cnt_t [NUM_RANKS-1:0] any_value;
  cnt_t [NUM_RANKS-1:0] ract_value;
  cnt_t [NUM_RANKS-1:0] rd_value;
  cnt_t [NUM_RANKS-1:0] wr_value;
  cnt_t [NUM_RANKS-1:0] rfc_value;
  logic [NUM_RANKS-1:0] rank_any_ready;
  logic [NUM_RANKS-1:0] rank_act_ready;
  logic [NUM_RANKS-1:0] rank_refpb_ready;
  logic [NUM_RANKS-1:0] rank_exit_ready;
  logic [NUM_RANKS-1:0] rank_zq_ready;
  logic [NUM_RANKS-1:0] rank_rd_ready;
  logic [NUM_RANKS-1:0] rank_wr_ready;
  logic [NUM_RANKS-1:0] rank_faw_ready;

  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic mine;
      mine = cmd.cs[r];

      any_load[r] = mine && (is_refab || is_pdx || is_mrr || is_mrw || is_mpc || is_srx
                          || is_preab);
      if (is_refab) begin
        any_value[r] = limit_q.rfc_ab;
      end else if (is_pdx) begin
        any_value[r] = limit_q.xp;
      end else if (is_mrr) begin
        any_value[r] = limit_q.mrr;
      end else if (is_zq_latch) begin
        any_value[r] = limit_q.mrw_zqlat;
      end else if (is_mrw || is_mpc) begin
        any_value[r] = limit_q.mrw;
      end else if (is_srx) begin
        any_value[r] = limit_q.xsr;
      end else begin
        any_value[r] = limit_q.rp_ab;
      end

      ract_load[r]  = mine && (is_act || is_refpb);
      ract_value[r] = is_act ? limit_q.rrd : limit_q.pbr2act;
      refpb_load[r] = mine && is_refpb;
      exit_load[r]  = mine && (is_pde || is_sre);
      zq_load[r]    = mine && is_zq_start;
      faw_load[r]   = mine && is_act;

      // column commands share the data bus of the channel
      rd_load[r] = is_dq_cas || fwd_valid;
      if (fwd_valid) begin
        rd_value[r] = limit_q.ccd;
      end else if (!mine) begin
        rd_value[r] = limit_q.ccd_rtrs;
      end else if (is_wr) begin
        rd_value[r] = limit_q.ccd_wtr;
      end else begin
        rd_value[r] = limit_q.ccd;
      end

      wr_load[r] = is_dq_cas;
      if (is_wr) begin
        wr_value[r] = mine ? limit_q.ccd : limit_q.ccd_rtrs;
      end else begin
        wr_value[r] = mine ? limit_q.ccd_rtw : limit_q.ccd_rtw_rtrs;
      end

      rfc_load[r] = mine && (is_refab || is_refpb || is_srx);
      if (is_refab) begin
        rfc_value[r] = limit_q.rfc_ab;
      end else if (is_refpb) begin
        rfc_value[r] = limit_q.rfc_pb;
      end else begin
        rfc_value[r] = limit_q.xsr;
      end

      rank_any_ready[r]   = ready(rank_any_q[r], any_load[r], any_value[r]);
      rank_act_ready[r]   = ready(rank_act_q[r], ract_load[r], ract_value[r]);
      rank_refpb_ready[r] = ready(rank_refpb_q[r], refpb_load[r], limit_q.pbr2pbr);
      rank_exit_ready[r]  = ready(rank_exit_q[r], exit_load[r], limit_q.cke);
      rank_zq_ready[r]    = ready(rank_zq_q[r], zq_load[r], limit_q.zqcal);
      rank_rd_ready[r]    = ready(rank_rd_q[r], rd_load[r], rd_value[r]);
      rank_wr_ready[r]    = ready(rank_wr_q[r], wr_load[r], wr_value[r]);

      // fifth act waits for the fourth most recent one
      if (faw_load[r]) begin
        rank_faw_ready[r] = rank_faw_q[r][2] <= cnt_t'(2);
      end else begin
        rank_faw_ready[r] = rank_faw_q[r][3] <= cnt_t'(2);
      end

      // power state, next
      rank_pd[r] = (rank_pd_r[r] || (mine && is_pde)) && !(mine && is_pdx);
      rank_sr[r] = (rank_sr_r[r] || (mine && is_sre)) && !(mine && is_srx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_any_q   <= '0;
      rank_act_q   <= '0;
      rank_refpb_q <= '0;
      rank_exit_q  <= '0;
      rank_zq_q    <= '0;
      rank_rd_q    <= '0;
      rank_wr_q    <= '0;
      rank_rfc_q   <= '0;
      rank_faw_q   <= '0;
      rank_pd_r    <= '0;
      rank_sr_r    <= '0;
    end else begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        rank_any_q[r]   <= step_add(rank_any_q[r], any_load[r], any_value[r], extend.rp);
        rank_act_q[r]   <= step_add(rank_act_q[r], ract_load[r], ract_value[r], extend.rrd);
        rank_refpb_q[r] <= step(rank_refpb_q[r], refpb_load[r], limit_q.pbr2pbr);
        rank_exit_q[r]  <= step(rank_exit_q[r], exit_load[r], limit_q.cke);
        rank_zq_q[r]    <= step(rank_zq_q[r], zq_load[r], limit_q.zqcal);
        rank_rd_q[r]    <= step(rank_rd_q[r], rd_load[r], rd_value[r]);
        rank_wr_q[r]    <= step(rank_wr_q[r], wr_load[r], wr_value[r]);
        rank_rfc_q[r]   <= step(rank_rfc_q[r], rfc_load[r], rfc_value[r]);
        if (faw_load[r]) begin
          rank_faw_q[r][0] <= limit_q.faw;
          for (int k = 1; k < 4; k++) begin
            rank_faw_q[r][k] <= step(rank_faw_q[r][k-1], 1'b0, '0);
          end
        end else begin
          for (int k = 0; k < 4; k++) begin
            rank_faw_q[r][k] <= step(rank_faw_q[r][k], 1'b0, '0);
          end
        end
      end
      rank_pd_r <= rank_pd;
      rank_sr_r <= rank_sr;
    end
  end

  // per channel counters
  cnt_t fwd_q;
  cnt_t xfer_q;
  logic fwd_load;
  logic xfer_load;
  cnt_t xfer_value;

  assign fwd_load   = is_rd || is_mrr || fwd_valid;
  assign xfer_load  = is_dq_cas || fwd_valid;
  assign xfer_value = is_wr ? limit_q.wr_xfer : limit_q.rd_xfer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_q  <= '0;
      xfer_q <= '0;
    end else begin
      fwd_q  <= step(fwd_q, fwd_load, limit_q.ccd);
      xfer_q <= step(xfer_q, xfer_load, xfer_value);
    end
  end

  assign fwd_ok    = ready(fwd_q, fwd_load, limit_q.ccd);
  assign xfer_idle = (xfer_q == '0) && !xfer_load;

  always_comb begin
    rfc_busy = is_refab || is_refpb || is_srx;
    for (int r = 0; r < NUM_RANKS; r++) begin
      rfc_busy = rfc_busy || (rank_rfc_q[r] != '0);
    end
  end

  assign rank_pd_q = rank_pd_r;
  assign rank_sr_q = rank_sr_r;

  // legal commands at the edge after next
  always_comb begin
    for (int r = 0; r < NUM_RANKS; r++) begin
      logic awake;
      logic all_pre;
      logic all_closed;
      awake      = !rank_pd[r] && !rank_sr[r];
      all_pre    = 1'b1;
      all_closed = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_ok[r][b] = awake && !bank_open[r][b] && bank_act_ready[r][b] && rank_act_ready[r]
                     && rank_faw_ready[r] && rank_any_ready[r];
        refpb_ok[r][b] = awake && !bank_open[r][b] && bank_act_ready[r][b]
                       && rank_refpb_ready[r] && rank_any_ready[r];
        pre_ok[r][b] = awake && bank_pre_ready[r][b] && rank_any_ready[r];
        rd_ok[r][b] = awake && bank_open[r][b] && bank_rcd_ready[r][b] && rank_rd_ready[r]
                    && rank_any_ready[r];
        wr_ok[r][b] = awake && bank_open[r][b] && bank_rcd_ready[r][b] && rank_wr_ready[r]
                    && rank_any_ready[r];
        mwr_ok[r][b] = wr_ok[r][b] && bank_mwr_ready[r][b];
        all_pre = all_pre && bank_pre_ready[r][b];
        all_closed = all_closed && !bank_open[r][b] && bank_act_ready[r][b];
      end
      preab_ok[r]   = awake && all_pre && rank_any_ready[r];
      refab_ok[r]   = awake && all_closed && rank_any_ready[r];
      sre_ok[r]     = refab_ok[r] && xfer_idle;
      pde_ok[r]     = preab_ok[r] && xfer_idle;
      pdx_ok[r]     = rank_pd[r] && rank_exit_ready[r];
      srx_ok[r]     = rank_sr[r] && !rank_pd[r] && rank_exit_ready[r];
      mrr_ok[r]     = awake && rank_any_ready[r] && rank_rd_ready[r];
      mrw_ok[r]     = awake && rank_any_ready[r];
      zqlatch_ok[r] = mrw_ok[r] && rank_zq_ready[r];
    end
  end

endmodule
