module fly_datapath_chk
  import fly_pkg::*;
#(
  parameter int TAG_DEPTH = 16,
  localparam int TIME_W = 9,
  localparam int SPAN = 2 ** TIME_W,
  localparam int OWED_W = 256
) (
  input logic                          clk,
  input logic                          rst_n,
  input logic [       7:0]             wrlat,
  input logic [       7:0]             rddata_en,
  input logic [       7:0]             rdlat,
  input logic [NUM_CH-1:0]             issue_write,
  input logic [NUM_CH-1:0]             issue_read,
  input logic [NUM_CH-1:0]             issue_fwd,
  input logic [NUM_CH-1:0]             fwd_read_valid,
  input logic [NUM_CH-1:0]             phy_wrdata_en,
  input logic [NUM_CH-1:0]             phy_rddata_en,
  input logic [NUM_CH-1:0]             phy_rddata_valid,
  input logic [NUM_CH-1:0]             ret_write,
  input logic [NUM_CH-1:0][PORT_W-1:0] ret_port,
  input logic [NUM_CH-1:0][SLOT_W-1:0] ret_slot,
  input logic [NUM_CH-1:0]             ret_half
);

  logic [TIME_W-1:0]           cycle_q;
  logic [NUM_CH-1:0][SPAN-1:0] expect_wrdata_en_q;
  logic [NUM_CH-1:0][SPAN-1:0] expect_rddata_en_q;
  logic [NUM_CH-1:0][SPAN-1:0] expect_rddata_valid_q;
  logic [NUM_CH-1:0][SPAN-1:0] expect_fwd_q;
  logic [NUM_CH-1:0]           wrdata_odd_q;
  logic [       7:0]           en_rdlat_q            [NUM_CH][SPAN];
  logic [NUM_CH-1:0][OWED_W-1:0] owed_q;
  logic [NUM_CH-1:0]           owed_only;
  logic [TIME_W-1:0]           wr_at;
  logic [TIME_W-1:0]           rd_at;
  logic [TIME_W-1:0]           ret_at;

  // a latency of 0 acts as 1
  assign wr_at  = cycle_q + ((wrlat == '0) ? TIME_W'(1) : TIME_W'(wrlat));
  assign rd_at  = cycle_q + ((rddata_en == '0) ? TIME_W'(1) : TIME_W'(rddata_en));
  assign ret_at = rd_at + TIME_W'(rdlat);

  // expected phy timing, built from the issue stream alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      expect_wrdata_en_q <= '0;
      expect_rddata_en_q <= '0;
      expect_rddata_valid_q <= '0;
      expect_fwd_q <= '0;
      wrdata_odd_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int c = 0; c < NUM_CH; c++) begin
        expect_wrdata_en_q[c][cycle_q] <= 1'b0;
        expect_rddata_en_q[c][cycle_q] <= 1'b0;
        expect_rddata_valid_q[c][cycle_q] <= 1'b0;
        expect_fwd_q[c][cycle_q] <= 1'b0;
        if (issue_write[c]) begin
          expect_wrdata_en_q[c][wr_at] <= 1'b1;
          expect_wrdata_en_q[c][wr_at+1'b1] <= 1'b1;
        end
        if (issue_read[c]) begin
          expect_rddata_en_q[c][rd_at] <= 1'b1;
          expect_rddata_en_q[c][rd_at+1'b1] <= 1'b1;
          expect_rddata_valid_q[c][ret_at] <= 1'b1;
          expect_rddata_valid_q[c][ret_at+1'b1] <= 1'b1;
          en_rdlat_q[c][rd_at] <= rdlat;
          en_rdlat_q[c][rd_at+1'b1] <= rdlat;
        end
        if (issue_fwd[c]) begin
          expect_fwd_q[c][ret_at] <= 1'b1;
          expect_fwd_q[c][ret_at+1'b1] <= 1'b1;
        end
        if (phy_wrdata_en[c]) begin
          wrdata_odd_q[c] <= !wrdata_odd_q[c];
        end
      end
    end
  end

  // The phy keeps its own reset, so a beat for an enable raised before a reset still comes
  // rdlat after it. These beats are kept here with bit 0 due in the current cycle, through
  // the reset and without one, and are allowed but not required.
  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      owed_q[c] <= {1'b0, owed_q[c][OWED_W-1:1]};
      if (rst_n && phy_rddata_en[c] && (en_rdlat_q[c][cycle_q] != '0)) begin
        owed_q[c][en_rdlat_q[c][cycle_q]-1'b1] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_owed
    assign owed_only[c] = owed_q[c][0] && !expect_rddata_valid_q[c][cycle_q];
  end

  // submodule state is reached by upward names from the bound instance (g_ch, g_port)
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch_chk

    // issue spacing the two-cycle bursts rely on
    a_write_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) issue_write[c] |=> !issue_write[c]);

    a_read_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_read[c] || issue_fwd[c] |=> !(issue_read[c] || issue_fwd[c]));

    // write data
    a_wrdata_en_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_wrdata_en[c] == expect_wrdata_en_q[c][cycle_q]);

    a_wrdata_en_pairs :
    assert property (@(posedge clk) disable iff (!rst_n) !phy_wrdata_en[c] |-> !wrdata_odd_q[c]);

    a_wr_read_overlap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(g_ch[c].u_align.wr_start && g_ch[c].u_align.wr_second_q));

    // write buffer entries
    a_beat_into_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ch[c].u_wbuf.beat_valid |-> !g_ch[c].u_wbuf.pending[g_ch[c].u_wbuf.beat_idx]);

    a_fwd_from_full :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_fwd[c] |-> g_ch[c].u_wbuf.strb_full[g_ch[c].u_wbuf.issue_widx]);

    // with a write latency of one the first half is read in the issue cycle
    a_pending_phy_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ch[c].u_wbuf.wr_read_valid |->
        g_ch[c].u_wbuf.pending[g_ch[c].u_wbuf.wr_read_idx]
        || issue_write[c] && g_ch[c].u_wbuf.issue_widx == g_ch[c].u_wbuf.wr_read_idx);

    a_pending_fwd_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ch[c].u_wbuf.fwd_read_valid |-> g_ch[c].u_wbuf.pending[g_ch[c].u_wbuf.fwd_read_idx]);

    a_pending_after_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_write[c] || issue_fwd[c] |=>
        g_ch[c].u_wbuf.pending[$past(
        g_ch[c].u_wbuf.issue_widx
    )]);

    // read enable and return timing
    a_rddata_en_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_en[c] == expect_rddata_en_q[c][cycle_q]);

    a_rddata_valid_due :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_valid[c] |-> expect_rddata_valid_q[c][cycle_q] || owed_q[c][0]);

    a_rddata_valid_missing :
    assert property (@(posedge clk) disable iff (!rst_n)
      expect_rddata_valid_q[c][cycle_q] |-> phy_rddata_valid[c]);

    a_rddata_valid_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_valid[c] && !owed_only[c] |-> g_ch[c].u_rret.head_valid && !g_ch[c].u_rret.head_fwd);

    // an owed beat must find the tag fifo empty, or it would be taken for a later read
    a_owed_dropped :
    assert property (@(posedge clk) disable iff (!rst_n)
      phy_rddata_valid[c] && owed_only[c] |-> !g_ch[c].u_rret.head_valid);

    a_fwd_copy_time :
    assert property (@(posedge clk) disable iff (!rst_n)
      fwd_read_valid[c] == expect_fwd_q[c][cycle_q]);

    // tag fifo
    a_tag_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ch[c].u_rret.issue_push && !g_ch[c].u_rret.pop |->
        32'(g_ch[c].u_rret.tag_count_q) < TAG_DEPTH);

    a_tag_pop_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      g_ch[c].u_rret.pop |-> g_ch[c].u_rret.tag_count_q != '0);

    // reorder slots
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_chk
      a_write_valid_half :
      assert property (@(posedge clk) disable iff (!rst_n)
        ret_write[c] && ret_port[c] == PORT_W'(p) |->
          !g_port[p].u_rob.half_valid_q[c][ret_slot[c]][ret_half[c]]);

      for (genvar s = 0; s < SLOTS; s++) begin : g_slot_chk
        a_release_full :
        assert property (@(posedge clk) disable iff (!rst_n)
          g_port[p].u_rob.released[c][s] |-> &g_port[p].u_rob.half_valid_q[c][s]);
      end
    end
  end

endmodule

bind fly_datapath fly_datapath_chk #(
  .TAG_DEPTH(TAG_DEPTH)
) u_datapath_chk (
  .clk             (clk),
  .rst_n           (rst_n),
  .wrlat           (cfg.tim.wrlat),
  .rddata_en       (cfg.tim.rddata_en),
  .rdlat           (cfg.tim.rdlat),
  .issue_write     (issue_write),
  .issue_read      (issue_read),
  .issue_fwd       (issue_fwd),
  .fwd_read_valid  (fwd_read_valid),
  .phy_wrdata_en   (phy_wrdata_en),
  .phy_rddata_en   (phy_rddata_en),
  .phy_rddata_valid(phy_rddata_valid),
  .ret_write       (ret_write),
  .ret_port        (ret_port),
  .ret_slot        (ret_slot),
  .ret_half        (ret_half)
);
