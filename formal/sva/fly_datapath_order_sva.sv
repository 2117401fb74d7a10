module fly_datapath_order_sva
  import fly_pkg::*;
#(
  parameter int LINE = 64
) (
  input logic                 clk,
  input logic                 rst_n,
  fly_cfg_if.unit             cfg,
  fly_issue_if.datapath       issue [NUM_CH],
  fly_rret_if.datapath        rret  [NUM_PORTS],
  fly_mrr_if.datapath         mrr   [NUM_CH]
);

  // flattened views
  logic      [NUM_CH-1:0]                                issue_valid;
  cmd_e      [NUM_CH-1:0]                                issue_cmd;
  tag_kind_e [NUM_CH-1:0]                                issue_kind;
  logic      [NUM_CH-1:0][PORT_W-1:0]                    issue_port;
  logic      [NUM_CH-1:0][SLOT_W-1:0]                    issue_slot;
  logic      [NUM_CH-1:0]                                mrr_valid;
  logic      [NUM_PORTS-1:0]                             release_valid;
  logic      [NUM_PORTS-1:0][CH_W-1:0]                   release_ch;
  logic      [NUM_PORTS-1:0][SLOT_W-1:0]                 release_slot;
  logic      [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0] half_valid;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    assign issue_valid[c] = issue[c].valid;
    assign issue_cmd[c]   = issue[c].cmd;
    assign issue_kind[c]  = issue[c].kind;
    assign issue_port[c]  = issue[c].port;
    assign issue_slot[c]  = issue[c].slot;
    assign mrr_valid[c]   = mrr[c].valid;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign release_valid[p] = rret[p].release_valid;
    assign release_ch[p]    = rret[p].release_ch;
    assign release_slot[p]  = rret[p].release_slot;
    assign half_valid[p]    = rret[p].half_valid;
  end

  typedef struct packed {
    logic              valid;
    logic              mrr;
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  // issued reads, forwards and mrr in command order, by age
  tag_t [NUM_CH-1:0][LINE-1:0] line_q;
  logic [9:0]                  lat;

  // an rddata_en of 0 acts as 1
  assign lat = ((cfg.tim.rddata_en == '0) ? 10'd1 : 10'(cfg.tim.rddata_en)) + 10'(cfg.tim.rdlat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        tag_t push;
        push.valid = issue_valid[c] && ((issue_cmd[c] == CMD_RD) || (issue_cmd[c] == CMD_MRR));
        push.mrr   = issue_kind[c] == TAG_MRR;
        push.port  = issue_port[c];
        push.slot  = issue_slot[c];
        line_q[c] <= {line_q[c][LINE-2:0], push};
      end
    end
  end

  // slots as they must be, filled at their turn and emptied by the front end
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0] fill;
  logic [NUM_PORTS-1:0][NUM_CH-1:0][SLOTS-1:0][1:0] valid_q;
  logic [NUM_CH-1:0]                                mrr_due;

  always_comb begin
    fill    = '0;
    mrr_due = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      tag_t first;
      tag_t second;
      first  = line_q[c][lat];
      second = line_q[c][lat+1'b1];
      if (first.valid && !first.mrr) begin
        fill[first.port][c][first.slot][0] = 1'b1;
      end
      if (second.valid && !second.mrr) begin
        fill[second.port][c][second.slot][1] = 1'b1;
      end
      mrr_due[c] = first.valid && first.mrr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (release_valid[p]) begin
          valid_q[p][release_ch[p]][release_slot[p]] <= '0;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int s = 0; s < SLOTS; s++) begin
            for (int h = 0; h < 2; h++) begin
              if (fill[p][c][s][h]) begin
                valid_q[p][c][s][h] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // the expected fill times must fit the line
  a_line_fits :
  assert property (@(posedge clk) disable iff (!rst_n) lat < 10'(LINE - 1));

  // every read and forward fills its own slot once, at its turn, in command order
  a_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n) half_valid == (valid_q | fill));

  // an mrr fills no slot and reaches its destination at its turn
  a_mrr_order :
  assert property (@(posedge clk) disable iff (!rst_n) mrr_valid == mrr_due);

endmodule
