module fly_tb_phy_mon
  import fly_pkg::*;
  import fly_tb_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [NUM_CH-1:0]                    phy_cmd_valid,
  input logic [NUM_CH-1:0][3:0]               phy_cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]     phy_cs,
  input logic [NUM_CH-1:0][BANK_W-1:0]        phy_bank,
  input logic [NUM_CH-1:0][ROW_W-1:0]         phy_row,
  input logic [NUM_CH-1:0][COL_W-1:0]         phy_col,
  input logic [NUM_CH-1:0][MA_W-1:0]          phy_ma,
  input logic [NUM_CH-1:0][OP_W-1:0]          phy_op,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_wrdata,
  input logic [NUM_CH-1:0][AXI_STRB_W-1:0]    phy_wrdata_mask,
  input logic [NUM_CH-1:0][AXI_DATA_W-1:0]    phy_rddata,
  input logic [NUM_CH-1:0]                    phy_wrdata_en,
  input logic [NUM_CH-1:0]                    phy_rddata_en,
  input logic [NUM_CH-1:0]                    phy_rddata_valid,
  input logic                                 phy_init_start,
  input logic                                 phy_ctrlupd_req,
  input logic                                 phy_phyupd_ack,
  input logic                                 dram_reset_n
);

  longint refresh_until[NUM_CH];
  bit     trace;

  initial trace = $test$plusargs("TRACE");

  // command and data trace for failure reports
  always @(posedge clk) begin
    cmd_e code;
    if (trace && rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch]) begin
          code = cmd_e'(phy_cmd[ch]);
          $display("%0d ch%0d %s cs %b bank %0d row %h col %h ma %0d op %h", cycle, ch, code.name(), phy_cs[ch],
                   phy_bank[ch], phy_row[ch], phy_col[ch], phy_ma[ch], phy_op[ch]);
        end
        if (phy_wrdata_en[ch]) begin
          $display("%0d ch%0d wrdata mask %h data %h", cycle, ch, phy_wrdata_mask[ch], phy_wrdata[ch]);
        end
        if (phy_rddata_valid[ch]) $display("%0d ch%0d rddata %h", cycle, ch, phy_rddata[ch]);
      end
    end
  end

  initial begin
    for (int ch = 0; ch < NUM_CH; ch++) refresh_until[ch] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (|phy_cmd_valid || |phy_wrdata_en || |phy_rddata_en || phy_init_start || phy_ctrlupd_req ||
          phy_phyupd_ack || dram_reset_n !== 1'b0) begin
        tb_error("phy request output or dram_reset_n not in its reset state during reset");
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch]) begin
          cmd_count[ch][phy_cmd[ch]]++;
          case (cmd_e'(phy_cmd[ch]))
            CMD_ACT: begin
              if (phy_cs[ch][1]) rank1_act_count++;
              act_cycle[ch] = cycle;
              act_loc[ch].ch = CH_W'(ch);
              act_loc[ch].addr.rank = phy_cs[ch][1];
              act_loc[ch].addr.bank = phy_bank[ch];
              act_loc[ch].addr.row = phy_row[ch];
              act_loc[ch].addr.col = '0;
            end
            CMD_REFAB: begin
              refab_cycle = cycle;
              if (cycle + tim_bank[active_sp].rfc_ab > refresh_until[ch]) begin
                refresh_until[ch] = cycle + tim_bank[active_sp].rfc_ab;
              end
            end
            CMD_SRX: srx_cycle[ch] = cycle;
            CMD_REFPB: begin
              refpb_cycle = cycle;
              if (cycle + tim_bank[active_sp].rfc_pb > refresh_until[ch]) begin
                refresh_until[ch] = cycle + tim_bank[active_sp].rfc_pb;
              end
            end
            default: ;
          endcase
          if (phy_cmd[ch] inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MWR}) begin
            last_traffic_cycle = cycle;
            if (first_traffic_after[ch] < 0) first_traffic_after[ch] = cycle;
          end
          if (phy_cmd[ch] == CMD_NOP) tb_error($sformatf("ch%0d: NOP sent with phy_cmd_valid", ch));
        end
        if (phy_rddata_valid[ch] && rddata_first_cycle[ch] < 0) rddata_first_cycle[ch] = cycle;

        // data-bus use from the first data cycle, refresh windows left out
        if (count_window && phy_rddata_valid[ch]) window_open = 1;
      end
      if (window_open) begin
        window_cycles++;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (cycle < refresh_until[ch]) refresh_cycles[ch]++;
          else if (phy_rddata_valid[ch]) rddata_cycles[ch]++;
        end
        if (|phy_rddata_valid) begin
          window_last = window_cycles;
          refresh_last = refresh_cycles;
        end
      end
    end
  end

endmodule
