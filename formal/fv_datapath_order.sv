module fv_datapath_order
  import fly_pkg::*;
#(
  parameter int LINE = 16,
  // compare the data read out, besides the order of the fills
  parameter bit CHECK_DATA = 1'b1
) (
  input logic                                      clk,
  input logic                                      rst_n,
  input logic      [4:0]                           lat,

  input logic      [NUM_CH-1:0]                    issue_valid,
  input cmd_e      [NUM_CH-1:0]                    issue_cmd,
  input tag_kind_e [NUM_CH-1:0]                    issue_kind,
  input logic      [NUM_CH-1:0][PORT_W-1:0]        issue_port,
  input logic      [NUM_CH-1:0][SLOT_W-1:0]        issue_slot,
  input logic      [NUM_CH-1:0][RANK_W-1:0]        issue_rank,
  input mrr_dst_e  [NUM_CH-1:0]                    issue_mrr_dst,

  input logic      [NUM_PORTS-1:0][CH_W-1:0]       fe_rd_ch,
  input logic      [NUM_PORTS-1:0][SLOT_W-1:0]     fe_rd_slot,
  input logic      [NUM_PORTS-1:0]                 fe_rd_half,
  input logic      [NUM_PORTS-1:0]                 fe_release,
  input logic      [NUM_PORTS-1:0][CH_W-1:0]       fe_release_ch,
  input logic      [NUM_PORTS-1:0][SLOT_W-1:0]     fe_release_slot,

  input logic      [NUM_CH-1:0]                    phy_rddata_valid,
  input logic      [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,

  input logic      [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0] half_valid,
  input logic      [NUM_PORTS-1:0][AXI_DATA_W-1:0] rd_data,
  input logic      [NUM_CH-1:0]                    mrr_valid,
  input mrr_dst_e  [NUM_CH-1:0]                    mrr_dst,
  input logic      [NUM_CH-1:0][RANK_W-1:0]        mrr_rank,
  input logic      [NUM_CH-1:0][15:0]              mrr_data
);

  typedef struct packed {
    logic              valid;
    tag_kind_e         kind;
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
    logic [RANK_W-1:0] rank;
    mrr_dst_e          mrr_dst;
  } tag_t;

  // issued reads, forwards and mrr, one line per channel
  tag_t [NUM_CH-1:0][LINE-1:0] line_q;
  tag_t [NUM_CH-1:0]           push;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      push[c]         = '0;
      push[c].valid   = issue_valid[c] && ((issue_cmd[c] == CMD_RD) || (issue_cmd[c] == CMD_MRR));
      push[c].kind    = issue_kind[c];
      push[c].port    = issue_port[c];
      push[c].slot    = issue_slot[c];
      push[c].rank    = issue_rank[c];
      push[c].mrr_dst = issue_mrr_dst[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        line_q[c] <= {line_q[c][LINE-2:0], push[c]};
      end
    end
  end

  // expected fills, the first half one cycle after its phy data
  tag_t [NUM_CH-1:0] first_due;
  tag_t [NUM_CH-1:0] second_due;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      first_due[c]  = line_q[c][lat];
      second_due[c] = line_q[c][lat+1'b1];
    end
  end

  // model of the slots
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0]                 valid_q;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0]                 fill;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0]                 expect_valid;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0]                      busy_q;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0]                      fwd_q;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0][AXI_DATA_W-1:0] data_q;
  logic [NUM_CH-1:0][AXI_DATA_W-1:0]                                phy_data_q;
  logic [NUM_CH-1:0]                                                phy_valid_q;

  always_comb begin
    fill = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (first_due[c].valid && (first_due[c].kind != TAG_MRR)) begin
        fill[first_due[c].port][c][first_due[c].slot][0] = 1'b1;
      end
      if (second_due[c].valid && (second_due[c].kind != TAG_MRR)) begin
        fill[second_due[c].port][c][second_due[c].slot][1] = 1'b1;
      end
    end
  end

  assign expect_valid = valid_q | fill;

  always_ff @(posedge clk) begin
    phy_data_q  <= phy_rddata;
    phy_valid_q <= phy_rddata_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      busy_q  <= '0;
      fwd_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fe_release[p]) begin
          valid_q[p][fe_release_ch[p]][fe_release_slot[p]] <= '0;
          busy_q[p][fe_release_ch[p]][fe_release_slot[p]]  <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int s = 0; s < SLOTS; s++) begin
            for (int h = 0; h < 2; h++) begin
              if (fill[p][c][s][h]) begin
                valid_q[p][c][s][h] <= 1'b1;
                data_q[p][c][s][h]  <= phy_data_q[c];
              end
            end
          end
        end
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (push[c].valid && (push[c].kind != TAG_MRR)) begin
          busy_q[push[c].port][c][push[c].slot] <= 1'b1;
          fwd_q[push[c].port][c][push[c].slot]  <= push[c].kind == TAG_FWD;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin

      // the front end takes an idle slot and releases it once both halves are in
      for (int c = 0; c < NUM_CH; c++) begin
        if (push[c].valid && (push[c].kind != TAG_MRR)) begin
          assume (!busy_q[push[c].port][c][push[c].slot]);
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (fe_release[p]) begin
          assume (busy_q[p][fe_release_ch[p]][fe_release_slot[p]]);
          assume (valid_q[p][fe_release_ch[p]][fe_release_slot[p]] == 2'b11);
        end
      end

      // every read and forward fills its own slot once, at its turn
      assert (half_valid == expect_valid);

      // the data read out is the data the phy returned for that slot
      if (CHECK_DATA) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (expect_valid[p][fe_rd_ch[p]][fe_rd_slot[p]][fe_rd_half[p]]
              && !fwd_q[p][fe_rd_ch[p]][fe_rd_slot[p]]) begin
            if (fill[p][fe_rd_ch[p]][fe_rd_slot[p]][fe_rd_half[p]]) begin
              assert (rd_data[p] == phy_data_q[fe_rd_ch[p]]);
            end else begin
              assert (rd_data[p] == data_q[p][fe_rd_ch[p]][fe_rd_slot[p]][fe_rd_half[p]]);
            end
          end
        end
      end

      // a read's data came from the phy in the cycle before its fill, a forward's did not
      for (int c = 0; c < NUM_CH; c++) begin
        assert (phy_valid_q[c] == ((first_due[c].valid && (first_due[c].kind != TAG_FWD))
                                   || (second_due[c].valid && (second_due[c].kind != TAG_FWD))));
      end

      // an mrr goes to its destination with the first data word
      for (int c = 0; c < NUM_CH; c++) begin
        assert (mrr_valid[c] == (first_due[c].valid && (first_due[c].kind == TAG_MRR)));
        if (mrr_valid[c]) begin
          assert (mrr_dst[c] == first_due[c].mrr_dst);
          assert (mrr_rank[c] == first_due[c].rank);
          if (CHECK_DATA) begin
            assert (mrr_data[c] == 16'(phy_data_q[c]));
          end
        end
      end
    end
  end

endmodule
