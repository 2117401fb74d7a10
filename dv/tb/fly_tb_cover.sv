module fly_tb_cover
  import fly_pkg::*;
  import fly_tb_pkg::*;
(
  input logic                                 clk,
  input logic                                 rst_n,
  input logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   awid,
  input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  awlen,
  input logic [NUM_PORTS-1:0][2:0]            awsize,
  input logic [NUM_PORTS-1:0][1:0]            awburst,
  input logic [NUM_PORTS-1:0]                 awvalid,
  input logic [NUM_PORTS-1:0]                 awready,
  input logic [NUM_PORTS-1:0][AXI_ID_W-1:0]   arid,
  input logic [NUM_PORTS-1:0][AXI_LEN_W-1:0]  arlen,
  input logic [NUM_PORTS-1:0][2:0]            arsize,
  input logic [NUM_PORTS-1:0][1:0]            arburst,
  input logic [NUM_PORTS-1:0][3:0]            arqos,
  input logic [NUM_PORTS-1:0]                 arvalid,
  input logic [NUM_PORTS-1:0]                 arready,
  input logic [NUM_PORTS-1:0][1:0]            bresp,
  input logic [NUM_PORTS-1:0]                 bvalid,
  input logic [NUM_PORTS-1:0]                 bready,
  input logic [NUM_PORTS-1:0][1:0]            rresp,
  input logic [NUM_PORTS-1:0]                 rvalid,
  input logic [NUM_PORTS-1:0]                 rready,
  input logic [NUM_CH-1:0]                    phy_cmd_valid,
  input logic [NUM_CH-1:0][3:0]               phy_cmd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0]     phy_cs,
  input logic                                 psel,
  input logic                                 penable,
  input logic                                 pwrite,
  input logic                                 pready,
  input logic                                 pslverr,
  input logic                                 fc_rsp_valid,
  input logic                                 fc_rsp_abort,
  input logic [SP_W-1:0]                      clock_sp
);

  int              port;
  logic            write;
  logic [1:0]      burst;
  logic [2:0]      size;
  logic [7:0]      len;
  logic [3:0]      id;
  logic            hp;
  logic [1:0]      resp;
  int              channel;
  logic [3:0]      command;
  logic [1:0]      cs;
  logic [SP_W-1:0] sp_from;
  logic [SP_W-1:0] sp_to;

  covergroup cg_burst;
    cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
    cp_dir: coverpoint write;
    cp_burst: coverpoint burst {bins kinds[] = {BURST_FIXED, BURST_INCR, BURST_WRAP};}
    cp_size: coverpoint size {bins sizes[] = {[0 : 4]};}
    cp_len: coverpoint len {
      bins one = {0};
      bins short_len = {[1 : 3]};
      bins mid_len = {[4 : 15]};
      bins long_len = {[16 : 255]};
    }
    cp_id: coverpoint id;
    cp_class: coverpoint hp;
    x_kind: cross cp_port, cp_dir, cp_burst;
    x_size: cross cp_burst, cp_size;
    x_len: cross cp_dir, cp_len;
    x_id: cross cp_port, cp_id;
  endgroup

  covergroup cg_resp;
    cp_port: coverpoint port {bins ports[] = {[0 : NUM_PORTS - 1]};}
    cp_dir: coverpoint write;
    cp_resp: coverpoint resp {bins okay = {RESP_OKAY}; bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};}
    x_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_command;
    cp_channel: coverpoint channel {bins channels[] = {[0 : NUM_CH - 1]};}
    cp_command: coverpoint command {bins codes[] = {[1 : 15]};}
    cp_rank: coverpoint cs {bins rank0 = {2'b01}; bins rank1 = {2'b10}; bins both = {2'b11};}
    x_command: cross cp_channel, cp_command;
  endgroup

  covergroup cg_apb;
    cp_dir: coverpoint pwrite;
    cp_err: coverpoint pslverr;
    x_err: cross cp_dir, cp_err;
  endgroup

  covergroup cg_switch;
    cp_from: coverpoint sp_from {bins sps[] = {[0 : NUM_SP - 1]};}
    cp_to: coverpoint sp_to {bins sps[] = {[0 : NUM_SP - 1]};}
    cp_abort: coverpoint fc_rsp_abort;
    x_switch: cross cp_from, cp_to;
  endgroup

  cg_burst   burst_cov = new();
  cg_resp    resp_cov = new();
  cg_command command_cov = new();
  cg_apb     apb_cov = new();
  cg_switch  switch_cov = new();

  // set point in force before the last switch began
  logic [SP_W-1:0] sp_before;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port = p;
        if (awvalid[p] && awready[p]) begin
          write = 1;
          burst = awburst[p];
          size = awsize[p];
          len = awlen[p];
          id = awid[p];
          hp = 0;
          burst_cov.sample();
        end
        if (arvalid[p] && arready[p]) begin
          write = 0;
          burst = arburst[p];
          size = arsize[p];
          len = arlen[p];
          id = arid[p];
          hp = int'(arqos[p]) >= map_cfg.qos_thr;
          burst_cov.sample();
        end
        if (bvalid[p] && bready[p]) begin
          write = 1;
          resp = bresp[p];
          resp_cov.sample();
        end
        if (rvalid[p] && rready[p]) begin
          write = 0;
          resp = rresp[p];
          resp_cov.sample();
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (phy_cmd_valid[ch]) begin
          channel = ch;
          command = phy_cmd[ch];
          cs = phy_cs[ch];
          command_cov.sample();
        end
      end
      if (psel && penable && pready) apb_cov.sample();
      if (fc_rsp_valid) begin
        sp_from = sp_before;
        sp_to = clock_sp;
        switch_cov.sample();
        sp_before <= clock_sp;
      end
    end else begin
      sp_before <= '0;
    end
  end

  final begin
    $display("cover: bursts %0.1f%%, responses %0.1f%%, commands %0.1f%%, apb %0.1f%%, switches %0.1f%%",
             burst_cov.get_coverage(), resp_cov.get_coverage(), command_cov.get_coverage(), apb_cov.get_coverage(),
             switch_cov.get_coverage());
  end

endmodule
