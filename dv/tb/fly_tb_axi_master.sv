module fly_tb_axi_master
  import fly_pkg::*;
  import fly_tb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  output logic [AXI_ID_W-1:0]   awid,
  output logic [AXI_ADDR_W-1:0] awaddr,
  output logic [AXI_LEN_W-1:0]  awlen,
  output logic [2:0]            awsize,
  output logic [1:0]            awburst,
  output logic                  awlock,
  output logic [3:0]            awcache,
  output logic [2:0]            awprot,
  output logic [3:0]            awqos,
  output logic                  awvalid,
  input  logic                  awready,
  output logic [AXI_DATA_W-1:0] wdata,
  output logic [AXI_STRB_W-1:0] wstrb,
  output logic                  wlast,
  output logic                  wvalid,
  input  logic                  wready,
  input  logic [AXI_ID_W-1:0]   bid,
  input  logic [1:0]            bresp,
  input  logic                  bvalid,
  output logic                  bready,
  output logic [AXI_ID_W-1:0]   arid,
  output logic [AXI_ADDR_W-1:0] araddr,
  output logic [AXI_LEN_W-1:0]  arlen,
  output logic [2:0]            arsize,
  output logic [1:0]            arburst,
  output logic                  arlock,
  output logic [3:0]            arcache,
  output logic [2:0]            arprot,
  output logic [3:0]            arqos,
  output logic                  arvalid,
  input  logic                  arready,
  input  logic [AXI_ID_W-1:0]   rid,
  input  logic [AXI_DATA_W-1:0] rdata,
  input  logic [1:0]            rresp,
  input  logic                  rlast,
  input  logic                  rvalid,
  output logic                  rready
);

  fly_tb_txn aw_cur;
  fly_tb_txn ar_cur;
  fly_tb_txn w_queue[$];
  int        w_beat;
  int        aw_wait;
  int        ar_wait;
  bit        in_reset;
  bit        trace;

  logic awvalid_q;
  logic wvalid_q;
  logic arvalid_q;
  logic bready_q;
  logic rready_q;

  // held r and b for the stability checks
  logic                  r_stall;
  logic [AXI_ID_W-1:0]   r_stall_id;
  logic [AXI_DATA_W-1:0] r_stall_data;
  logic [1:0]            r_stall_resp;
  logic                  r_stall_last;
  logic                  b_stall;
  logic [AXI_ID_W-1:0]   b_stall_id;
  logic [1:0]            b_stall_resp;

  // valids reach the port only out of reset, so a request loaded during reset is offered in the first cycle after it
  assign awvalid = awvalid_q & rst_n;
  assign wvalid = wvalid_q & rst_n;
  assign arvalid = arvalid_q & rst_n;
  assign bready = bready_q;
  assign rready = rready_q;

  assign awcache = 4'b0011;
  assign awprot = 3'b000;
  assign arcache = 4'b0011;
  assign arprot = 3'b000;

  function automatic void drive_aw(fly_tb_txn t);
    awid <= t.id;
    awaddr <= t.addr;
    awlen <= AXI_LEN_W'(t.len);
    awsize <= 3'(t.size);
    awburst <= t.burst;
    awlock <= t.lock;
    awqos <= t.qos;
  endfunction

  function automatic void drive_ar(fly_tb_txn t);
    arid <= t.id;
    araddr <= t.addr;
    arlen <= AXI_LEN_W'(t.len);
    arsize <= 3'(t.size);
    arburst <= t.burst;
    arlock <= t.lock;
    arqos <= t.qos;
  endfunction

  function automatic bit chance(int pct);
    return pct >= 100 || int'($urandom_range(99)) < pct;
  endfunction

  initial begin
    trace = $test$plusargs("TRACE");
    awvalid_q = 0;
    wvalid_q = 0;
    arvalid_q = 0;
    bready_q = 0;
    rready_q = 0;
    in_reset = 0;
    r_stall = 0;
    b_stall = 0;
    {awid, awaddr, awlen, awsize, awburst, awlock, awqos} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock, arqos} = '0;
    {wdata, wstrb, wlast} = '0;
  end

  always @(posedge clk) begin
    bit w_done;
    w_done = 0;

    // reset drops whatever was in flight
    if (!rst_n) begin
      if (!in_reset) begin
        aw_cur = null;
        ar_cur = null;
        w_queue.delete();
        w_beat = 0;
        awvalid_q <= 0;
        arvalid_q <= 0;
        wvalid_q <= 0;
      end
      in_reset = 1;
      r_stall <= 0;
      b_stall <= 0;
      if (rvalid || bvalid || awready || wready || arready) begin
        tb_error($sformatf("port %0d: valid or ready output high in reset", PORT));
      end
    end else begin
      in_reset = 0;

      // handshakes at this edge
      if (trace) begin
        if (awvalid_q && awready) $display("%0d p%0d AW %s", cycle, PORT, aw_cur.describe());
        if (arvalid_q && arready) $display("%0d p%0d AR %s", cycle, PORT, ar_cur.describe());
        if (wvalid_q && wready) $display("%0d p%0d W strb %h data %h last %0d", cycle, PORT, wstrb, wdata, wlast);
        if (bvalid && bready_q) $display("%0d p%0d B id %0d resp %0d", cycle, PORT, bid, bresp);
        if (rvalid && rready_q) $display("%0d p%0d R id %0d resp %0d last %0d data %h", cycle, PORT, rid, rresp, rlast,
                                         rdata);
      end
      if (awvalid_q && awready) begin
        ref_model.aw_accept(aw_cur);
        aw_cur = null;
      end
      if (arvalid_q && arready) begin
        ref_model.ar_accept(ar_cur);
        ar_hs_cycle[PORT] = cycle;
        ar_cur = null;
      end
      if (wvalid_q && wready) begin
        w_beat++;
        if (w_beat > w_queue[0].len) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
        w_done = 1;
      end
      if (bvalid && bready_q) begin
        ref_model.b_resp(PORT, bid, bresp);
      end
      if (rvalid && rready_q) begin
        if (rvalid_first_cycle[PORT] < 0) rvalid_first_cycle[PORT] = cycle;
        ref_model.r_beat(PORT, rid, rdata, rresp, rlast);
      end

      // a valid once raised holds its payload until the handshake
      if (r_stall && !(rvalid && rid == r_stall_id && rdata == r_stall_data && rresp == r_stall_resp &&
                       rlast == r_stall_last)) begin
        tb_error($sformatf("port %0d: R changed or dropped before its handshake", PORT));
      end
      if (b_stall && !(bvalid && bid == b_stall_id && bresp == b_stall_resp)) begin
        tb_error($sformatf("port %0d: B changed or dropped before its handshake", PORT));
      end
      r_stall <= rvalid && !rready_q;
      r_stall_id <= rid;
      r_stall_data <= rdata;
      r_stall_resp <= rresp;
      r_stall_last <= rlast;
      b_stall <= bvalid && !bready_q;
      b_stall_id <= bid;
      b_stall_resp <= bresp;
    end

    // next aw
    if (aw_cur == null) begin
      awvalid_q <= 0;
      if (aw_req[PORT].size() > 0) begin
        if (aw_wait < aw_req[PORT][0].delay) begin
          aw_wait++;
        end else begin
          aw_cur = aw_req[PORT].pop_front();
          aw_wait = 0;
          aw_cur.present_cycle = cycle;
          drive_aw(aw_cur);
          awvalid_q <= 1;
          w_queue.push_back(aw_cur);
        end
      end
    end

    // next ar
    if (ar_cur == null) begin
      arvalid_q <= 0;
      if (ar_req[PORT].size() > 0) begin
        if (ar_wait < ar_req[PORT][0].delay) begin
          ar_wait++;
        end else begin
          ar_cur = ar_req[PORT].pop_front();
          ar_wait = 0;
          ar_cur.present_cycle = cycle;
          drive_ar(ar_cur);
          arvalid_q <= 1;
        end
      end
    end

    // next w beat, with gaps only between transfers
    if (w_done || !wvalid_q) begin
      if (w_queue.size() > 0 && chance(wvalid_pct[PORT])) begin
        wdata <= w_queue[0].data[w_beat];
        wstrb <= w_queue[0].strb[w_beat];
        wlast <= (w_beat == w_queue[0].len);
        wvalid_q <= 1;
      end else begin
        wvalid_q <= 0;
      end
    end

    bready_q <= chance(bready_pct[PORT]);
    rready_q <= chance(rready_pct[PORT]);
  end

endmodule
