module phy_model
  import fly_pkg::*;
#(
    parameter int CHANNELS = NUM_CH,
    parameter int RANKS    = NUM_RANKS,
    parameter bit CTRLUPD_QUIET = 1'b1,
    parameter bit SELF_TEST = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_rst_n,

    // latencies of the phy at each set point
    input logic [NUM_SP-1:0][7:0] sp_wrlat,
    input logic [NUM_SP-1:0][7:0] sp_rddata_en,
    input logic [NUM_SP-1:0][7:0] sp_rdlat,

    // controller side
    input  logic [CHANNELS-1:0]                 phy_cmd_valid,
    input  logic [CHANNELS-1:0][           3:0] phy_cmd,
    input  logic [CHANNELS-1:0][     RANKS-1:0] phy_cs,
    input  logic [CHANNELS-1:0][    BANK_W-1:0] phy_bank,
    input  logic [CHANNELS-1:0][     ROW_W-1:0] phy_row,
    input  logic [CHANNELS-1:0][     COL_W-1:0] phy_col,
    input  logic [CHANNELS-1:0][      MA_W-1:0] phy_ma,
    input  logic [CHANNELS-1:0][      OP_W-1:0] phy_op,
    input  logic [CHANNELS-1:0]                 phy_wrdata_en,
    input  logic [CHANNELS-1:0][AXI_DATA_W-1:0] phy_wrdata,
    input  logic [CHANNELS-1:0][AXI_STRB_W-1:0] phy_wrdata_mask,
    input  logic [CHANNELS-1:0]                 phy_rddata_en,
    output logic [CHANNELS-1:0]                 phy_rddata_valid,
    output logic [CHANNELS-1:0][AXI_DATA_W-1:0] phy_rddata,
    input  logic                                phy_init_start,
    input  logic [    SP_W-1:0]                 phy_init_freq,
    output logic                                phy_init_complete,
    input  logic                                phy_ctrlupd_req,
    output logic                                phy_ctrlupd_ack,
    output logic                                phy_phyupd_req,
    input  logic                                phy_phyupd_ack,

    // device side
    output logic [CHANNELS-1:0]                   dev_cmd_valid,
    output logic [CHANNELS-1:0][             3:0] dev_cmd,
    output logic [CHANNELS-1:0][       RANKS-1:0] dev_cs,
    output logic [CHANNELS-1:0][      BANK_W-1:0] dev_bank,
    output logic [CHANNELS-1:0][       ROW_W-1:0] dev_row,
    output logic [CHANNELS-1:0][       COL_W-1:0] dev_col,
    output logic [CHANNELS-1:0][        MA_W-1:0] dev_ma,
    output logic [CHANNELS-1:0][        OP_W-1:0] dev_op,
    output logic [CHANNELS-1:0]                   dev_wr_valid,
    output logic [CHANNELS-1:0][     CHUNK_W-1:0] dev_wr_data,
    output logic [CHANNELS-1:0][CHUNK_STRB_W-1:0] dev_wr_mask,
    input  logic [CHANNELS-1:0]                   dev_rd_valid,
    input  logic [CHANNELS-1:0][     CHUNK_W-1:0] dev_rd_data,

    // frequency change and handshake controls
    output logic [SP_W-1:0] sp,
    output logic [SP_W-1:0] clock_sp,
    input  logic [    15:0] init_cycles,
    input  logic            init_no_answer,
    input  logic            init_no_finish,
    input  logic [    15:0] ctrlupd_cycles,
    input  logic            ctrlupd_no_answer,
    input  logic            phyupd_request,
    input  logic [    15:0] phyupd_cycles,
    input  logic            phyupd_stuck,

    output int unsigned violations
);

  typedef struct packed {
    logic [63:0] due;
    logic        second;
    logic        full;
  } beat_t;

  typedef struct packed {
    logic [63:0]           due;
    logic [AXI_DATA_W-1:0] data;
  } ret_t;

  typedef enum logic [1:0] {
    FC_IDLE,
    FC_BUSY,
    FC_DONE,
    FC_ABORT
  } fc_state_e;

  typedef enum logic [1:0] {
    CU_IDLE,
    CU_WAIT,
    CU_ACK
  } cu_state_e;

  typedef enum logic [1:0] {
    PU_IDLE,
    PU_REQ,
    PU_UPDATE,
    PU_DONE
  } pu_state_e;

  longint unsigned                    cycle;

  beat_t                              wr_due        [CHANNELS] [$];
  beat_t                              rd_due        [CHANNELS] [$];
  logic            [     CHUNK_W-1:0] bursts        [CHANNELS] [$];
  ret_t                               returns       [CHANNELS] [$];
  logic            [     CHUNK_W-1:0] wr_buffer     [CHANNELS];
  logic            [CHUNK_STRB_W-1:0] wr_buffer_mask[CHANNELS];
  logic                               wr_done       [CHANNELS];

  fc_state_e                          fc_state;
  logic            [        SP_W-1:0] fc_target;
  int                                 fc_count;
  logic                               start_q;
  cu_state_e                          cu_state;
  int                                 cu_count;
  pu_state_e                          pu_state;
  int                                 pu_count;
  logic                               request_q;
  logic                               phyupd_ack_q;

  int                                 rule_count    [string];

  function automatic void violation(string rule, int channel, string detail);
    string message;
    violations++;
    if (rule_count.exists(rule)) rule_count[rule]++;
    else rule_count[rule] = 1;
    if (channel < 0)
      message = $sformatf("phy %s: %s at cycle %0d (%0t)", rule, detail, cycle, $realtime);
    else
      message = $sformatf(
          "phy ch%0d %s: %s at cycle %0d (%0t)", channel, rule, detail, cycle, $realtime
      );
    if (SELF_TEST) $display("%s", message);
    else $error("%s", message);
  endfunction

  function automatic int count_of(string rule);
    return rule_count.exists(rule) ? rule_count[rule] : 0;
  endfunction

  function automatic void clear_counts();
    rule_count.delete();
    violations = 0;
  endfunction

  function automatic void drop_transfers();
    for (int c = 0; c < CHANNELS; c++) begin
      wr_due[c].delete();
      rd_due[c].delete();
      bursts[c].delete();
      returns[c].delete();
    end
  endfunction

  function automatic bit transfers_pending();
    for (int c = 0; c < CHANNELS; c++) begin
      if (wr_due[c].size() != 0 || rd_due[c].size() != 0 || returns[c].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // commands pass straight through to the devices
  assign dev_cmd_valid = phy_cmd_valid;
  assign dev_cmd = phy_cmd;
  assign dev_cs = phy_cs;
  assign dev_bank = phy_bank;
  assign dev_row = phy_row;
  assign dev_col = phy_col;
  assign dev_ma = phy_ma;
  assign dev_op = phy_op;

  // expected data-enable cycles of one command
  function automatic void expect_beats(int c, bit is_read, bit full, int latency);
    beat_t first;
    beat_t second;
    first.due = cycle + longint'(latency);
    first.second = 1'b0;
    first.full = full;
    second = first;
    second.due = first.due + 1;
    second.second = 1'b1;
    if (is_read) begin
      if (rd_due[c].size() != 0 && rd_due[c][$].due >= first.due) begin
        violation("rddata_overlap", c, "read bursts share a phy_rddata_en cycle");
      end
      rd_due[c].push_back(first);
      rd_due[c].push_back(second);
    end else begin
      if (wr_due[c].size() != 0 && wr_due[c][$].due >= first.due) begin
        violation("wrdata_overlap", c, "write bursts share a phy_wrdata_en cycle");
      end
      wr_due[c].push_back(first);
      wr_due[c].push_back(second);
    end
  endfunction

  function automatic void write_beat(int c);
    beat_t beat;
    bit expected;
    expected = wr_due[c].size() != 0 && wr_due[c][0].due == cycle;
    if (!expected) begin
      if (phy_wrdata_en[c])
        violation("wrdata_en_extra", c, "phy_wrdata_en without a WR or MWR due");
      return;
    end
    beat = wr_due[c].pop_front();
    if (!beat.second) wr_buffer_mask[c] = '1;
    if (phy_wrdata_en[c]) begin
      if (beat.full && phy_wrdata_mask[c] != '0) begin
        violation("wr_mask", c, $sformatf("WR data with mask 'h%04h", phy_wrdata_mask[c]));
      end
      wr_buffer[c][AXI_DATA_W*beat.second+:AXI_DATA_W] = phy_wrdata[c];
      wr_buffer_mask[c][AXI_STRB_W*beat.second+:AXI_STRB_W] = phy_wrdata_mask[c];
    end else begin
      violation("wrdata_en_missing", c, $sformatf(
                "phy_wrdata_en low in beat %0d of a write", beat.second));
    end
    wr_done[c] = beat.second;
  endfunction

  function automatic void read_beat(int c, int latency);
    beat_t beat;
    ret_t answer;
    bit expected;
    expected = rd_due[c].size() != 0 && rd_due[c][0].due == cycle;
    answer.due = cycle + 64'(latency < 1 ? 1 : latency);
    answer.data = '0;
    if (!expected) begin
      if (phy_rddata_en[c]) begin
        violation("rddata_en_extra", c, "phy_rddata_en without a RD or MRR due");
        returns[c].push_back(answer);
      end
      return;
    end
    beat = rd_due[c].pop_front();
    if (bursts[c].size() == 0) begin
      violation("read_data_missing", c, "the device gave no burst for a RD or MRR");
    end else begin
      answer.data = bursts[c][0][AXI_DATA_W*beat.second+:AXI_DATA_W];
      if (beat.second) void'(bursts[c].pop_front());
    end
    if (phy_rddata_en[c]) begin
      returns[c].push_back(answer);
    end else begin
      violation("rddata_en_missing", c, $sformatf(
                "phy_rddata_en low in beat %0d of a read", beat.second));
    end
  endfunction

  // data path, per channel
  always @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      dev_wr_valid[c] <= 1'b0;
      phy_rddata_valid[c] <= 1'b0;
      phy_rddata[c] <= '0;
    end
    if (!rst_n || !ctrl_rst_n) begin
      drop_transfers();
    end else begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (phy_cmd_valid[c] === 1'b1) begin
          case (phy_cmd[c])
            CMD_WR: expect_beats(c, 1'b0, 1'b1, int'(sp_wrlat[sp]));
            CMD_MWR: expect_beats(c, 1'b0, 1'b0, int'(sp_wrlat[sp]));
            CMD_RD, CMD_MRR: expect_beats(c, 1'b1, 1'b0, int'(sp_rddata_en[sp]));
            default: ;
          endcase
        end
        if (dev_rd_valid[c]) bursts[c].push_back(dev_rd_data[c]);
        wr_done[c] = 1'b0;
        write_beat(c);
        if (wr_done[c]) begin
          dev_wr_valid[c] <= 1'b1;
          dev_wr_data[c]  <= wr_buffer[c];
          dev_wr_mask[c]  <= wr_buffer_mask[c];
        end
        read_beat(c, int'(sp_rdlat[sp]));
        if (returns[c].size() != 0 && returns[c][0].due == cycle + 1) begin
          phy_rddata_valid[c] <= 1'b1;
          phy_rddata[c] <= returns[c][0].data;
          void'(returns[c].pop_front());
        end
      end
    end
    cycle++;
  end

  // frequency change, controller update and phy update
  always @(posedge clk) begin
    logic bus_active;
    logic fc_open;
    bus_active = |phy_cmd_valid || |phy_wrdata_en || |phy_rddata_en;
    if (!rst_n) begin
      fc_state <= FC_IDLE;
      fc_target <= '0;
      fc_count <= 0;
      sp <= '0;
      clock_sp <= '0;
      phy_init_complete <= 1'b1;
      start_q <= 1'b0;
      cu_state <= CU_IDLE;
      cu_count <= 0;
      phy_ctrlupd_ack <= 1'b0;
      pu_state <= PU_IDLE;
      pu_count <= 0;
      phy_phyupd_req <= 1'b0;
      request_q <= 1'b0;
      phyupd_ack_q <= 1'b0;
    end else begin
      start_q <= phy_init_start;
      request_q <= phyupd_request;
      phyupd_ack_q <= phy_phyupd_ack;

      // the controller parks the set point at 0 through its reset
      if (!ctrl_rst_n && phy_init_freq !== '0) begin
        violation("init_freq_reset", -1, $sformatf("phy_init_freq %0d during the controller reset", phy_init_freq));
      end

      // frequency change
      if (phy_init_start && start_q && phy_init_freq != fc_target && fc_state == FC_BUSY) begin
        violation("init_freq_changed", -1, "phy_init_freq changed while phy_init_start was high");
      end
      fc_open = phy_init_start || fc_state != FC_IDLE;
      if (fc_open && (bus_active || (fc_state == FC_BUSY && transfers_pending()))) begin
        violation("bus_during_freq_change", -1,
                  "command or data transfer during a frequency change");
      end
      case (fc_state)
        FC_IDLE: begin
          if (phy_init_start && !start_q && !init_no_answer) begin
            if (transfers_pending()) begin
              violation("bus_during_freq_change", -1,
                        "data transfers in flight when the frequency change began");
            end
            fc_state <= FC_BUSY;
            fc_target <= phy_init_freq;
            fc_count <= int'(init_cycles);
            clock_sp <= phy_init_freq;
            phy_init_complete <= 1'b0;
          end
        end
        FC_BUSY: begin
          if (!phy_init_start) begin
            fc_state <= FC_ABORT;
            fc_count <= int'(init_cycles);
            clock_sp <= sp;
          end else if (!init_no_finish) begin
            if (fc_count == 0) begin
              fc_state <= FC_DONE;
              sp <= fc_target;
              phy_init_complete <= 1'b1;
            end else begin
              fc_count <= fc_count - 1;
            end
          end
        end
        FC_DONE: begin
          if (!phy_init_start) fc_state <= FC_IDLE;
        end
        default: begin
          if (phy_init_start && !start_q) begin
            violation("init_start_busy", -1,
                      "phy_init_start raised while phy_init_complete was low");
          end
          if (fc_count == 0) begin
            fc_state <= FC_IDLE;
            phy_init_complete <= 1'b1;
          end else begin
            fc_count <= fc_count - 1;
          end
        end
      endcase

      // controller update
      case (cu_state)
        CU_IDLE: begin
          if (phy_ctrlupd_req) begin
            cu_state <= CU_WAIT;
            cu_count <= int'(ctrlupd_cycles);
          end
        end
        CU_WAIT: begin
          if (!phy_ctrlupd_req) begin
            cu_state <= CU_IDLE;
          end else if (!ctrlupd_no_answer) begin
            if (cu_count == 0) begin
              cu_state <= CU_ACK;
              phy_ctrlupd_ack <= 1'b1;
            end else begin
              cu_count <= cu_count - 1;
            end
          end
        end
        default: begin
          if (CTRLUPD_QUIET && bus_active)
            violation("bus_during_ctrlupd", -1,
                      "command or data transfer during a controller update");
          if (!phy_ctrlupd_req) begin
            cu_state <= CU_IDLE;
            phy_ctrlupd_ack <= 1'b0;
          end
        end
      endcase

      // phy update
      if (phy_phyupd_ack && !phyupd_ack_q && !phy_phyupd_req) begin
        violation("phyupd_ack_without_request", -1,
                  "phy_phyupd_ack raised while phy_phyupd_req was low");
      end
      if (phy_phyupd_ack && phy_phyupd_req && bus_active) begin
        violation("bus_during_phyupd", -1, "command or data transfer during a phy update");
      end
      case (pu_state)
        PU_IDLE: begin
          if (phyupd_request && !request_q) begin
            pu_state <= PU_REQ;
            phy_phyupd_req <= 1'b1;
          end
        end
        PU_REQ: begin
          if (phy_phyupd_ack) begin
            pu_state <= PU_UPDATE;
            pu_count <= int'(phyupd_cycles);
          end
        end
        PU_UPDATE: begin
          if (!phy_phyupd_ack) begin
            pu_state <= PU_REQ;
          end else if (!phyupd_stuck) begin
            if (pu_count == 0) begin
              pu_state <= PU_DONE;
              phy_phyupd_req <= 1'b0;
            end else begin
              pu_count <= pu_count - 1;
            end
          end
        end
        default: begin
          if (!phy_phyupd_ack) pu_state <= PU_IDLE;
        end
      endcase
    end
  end

endmodule
