module fly_trn_regs_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    psel,
  input logic                    penable,
  input logic                    pwrite,
  input logic [APB_ADDR_W-1:0]   paddr,
  input logic [APB_DATA_W-1:0]   prdata,
  input logic                    pready,
  input logic                    pslverr,
  input logic                    irq,
  input logic                    start,
  input logic                    abort,
  input logic                    fill,
  input logic                    recenter,
  input logic                    osc_now,
  input logic                    codes_busy,
  input logic                    win_req,
  input logic                    win_write,
  input logic [STORE_ADDR_W-1:0] win_addr,
  input logic [STORE_DATA_W-1:0] win_wdata,
  input logic                    win_done,
  input trn_cfg_t                cfg_word
);

  // longest code window access
  localparam int WIN_BOUND = 256;
  localparam int WAIT_W = $clog2(WIN_BOUND) + 1;
  localparam int WIN_SP_LSB = CH_W + RANK_W + STORE_WORD_W;
  localparam logic [APB_ADDR_W-1:0] ADDR_SP = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_SP_STEP = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SP_SPARE = 12'h01c;

  logic sp_spare;

  always_comb begin
    sp_spare = 1'b0;
    for (int p = 0; p < NUM_SP; p++) begin
      sp_spare = sp_spare || (paddr == ADDR_SP + APB_ADDR_W'(p) * ADDR_SP_STEP + ADDR_SP_SPARE);
    end
  end

  logic [WAIT_W-1:0] wait_q;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // apb
  a_no_wait :
  assert property (psel && penable |-> pready)
  else $error("wait state on a training register access");

  a_error_done :
  assert property (pslverr |-> psel && penable && pready)
  else $error("pslverr outside a completing access");

  a_unaligned :
  assert property (psel && penable && (paddr[1:0] != 2'b00) |-> pslverr)
  else $error("unaligned access completed without pslverr");

  a_sp_spare :
  assert property (psel && penable && sp_spare |-> pslverr)
  else $error("access to the spare word of a set point completed without pslverr");

  // configuration moves only with a completed write
  a_cfg_write :
  assert property ($past(rst_n) && !$stable(cfg_word) |-> $past(psel && penable && pwrite && !pslverr))
  else $error("configuration changed without a register write");

  a_prdata_idle :
  assert property (!(psel && penable && pready && !pwrite && !pslverr) |-> prdata == '0)
  else $error("prdata outside the completing cycle of a read");

  // command pulses last one cycle, since apb transfers are at least two cycles apart
  a_pulse :
  assert property ((start || abort || fill || recenter || osc_now)
      |=> !(start || abort || fill || recenter || osc_now))
  else $error("command pulse longer than one cycle");

  // code window handshake
  a_win_hold :
  assert property (win_req && !win_done |=> win_req)
  else $error("window request dropped before done");

  a_win_stable :
  assert property (win_req && !win_done |=> $stable({win_write, win_addr, win_wdata}))
  else $error("window request changed while waiting");

  a_win_release :
  assert property (win_done |=> !win_req)
  else $error("window request still high after done");

  a_win_done_req :
  assert property (win_done |-> win_req)
  else $error("store done without a window request");

  a_win_sp :
  assert property (win_req |-> int'(win_addr[WIN_SP_LSB+:SP_W]) < NUM_SP)
  else $error("window access to set point 3");

  a_win_write_rule :
  assert property ($rose(win_req) && win_write |-> $past(!codes_busy, 2))
  else $error("code write accepted while the codes were in use");

  a_win_bound :
  assert property (win_req |-> wait_q < WAIT_W'(WIN_BOUND))
  else $error("window access took more than %0d cycles", WIN_BOUND);

  always_ff @(posedge clk) begin
    if (!rst_n || !win_req || win_done) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // reset values
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |-> !pready && !pslverr && !irq && (prdata == '0))
  else $error("register output active in reset");

  a_reset_state :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n |=> !win_req && !(start || abort || fill || recenter || osc_now))
  else $error("window or command not cleared by reset");

endmodule

bind fly_trn_regs fly_trn_regs_chk u_chk (
  .clk       (clk),
  .rst_n     (rst_n),
  .psel      (psel),
  .penable   (penable),
  .pwrite    (pwrite),
  .paddr     (paddr),
  .prdata    (prdata),
  .pready    (pready),
  .pslverr   (pslverr),
  .irq       (irq),
  .start     (cfg.start),
  .abort     (cfg.abort),
  .fill      (cfg.fill),
  .recenter  (cfg.recenter),
  .osc_now   (cfg.osc_now),
  .codes_busy(codes_busy),
  .win_req   (win.req),
  .win_write (win.write),
  .win_addr  (win.addr),
  .win_wdata (win.wdata),
  .win_done  (win.done),
  .cfg_word  (cfg.cfg)
);
