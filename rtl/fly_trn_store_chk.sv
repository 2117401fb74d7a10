module fly_trn_store_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    eye_valid,
  input logic                    eye_ready,
  input logic [SP_W-1:0]         eye_sp,
  input field_e                  eye_field,
  input logic                    eye_delta,
  input logic [VALUE_W+BIT_IDX_W+CH_W+RANK_W-1:0] eye_rest,
  input logic                    trk_valid,
  input logic                    trk_ready,
  input logic [SP_W-1:0]         trk_sp,
  input field_e                  trk_field,
  input logic                    trk_delta,
  input logic [VALUE_W+BIT_IDX_W+CH_W+RANK_W-1:0] trk_rest,
  input logic                    win_req,
  input logic                    win_write,
  input logic [STORE_ADDR_W-1:0] win_addr,
  input logic [STORE_DATA_W-1:0] win_wdata,
  input logic                    win_done,
  input logic                    ld_req,
  input logic                    ld_writeback,
  input logic [SP_W-1:0]         ld_sp,
  input logic                    ld_done,
  input logic                    fill_busy,
  input logic [SP_W-1:0]         active_sp,
  input logic                    idle,
  input logic                    eye_go,
  input logic                    trk_go,
  input logic                    win_go,
  input logic                    ram_op,
  input logic                    ram_load,
  input logic                    ram_writeback,
  input logic                    ram_fill
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int LD_LIMIT = 40;

  // code write handshakes
  a_eye_held :
  assert property (eye_valid && !eye_ready |=> eye_valid
      && $stable({eye_sp, eye_field, eye_delta, eye_rest}))
  else $error("eye code write changed before it was taken");

  a_trk_held :
  assert property (trk_valid && !trk_ready |=> trk_valid
      && $stable({trk_sp, trk_field, trk_delta, trk_rest}))
  else $error("tracker code write changed before it was taken");

  a_eye_delta :
  assert property (eye_valid && eye_ready && eye_delta |-> (eye_sp == active_sp)
      && !(eye_field inside {F_BASE, F_K}))
  else $error("eye code change outside the active set point or on a 16-bit field");

  a_trk_delta :
  assert property (trk_valid && trk_ready && trk_delta |-> (trk_sp == active_sp)
      && !(trk_field inside {F_BASE, F_K}))
  else $error("tracker code change outside the active set point or on a 16-bit field");

  // the applied sums of word 7 are kept for the active set point only
  a_eye_trained :
  assert property (eye_valid && eye_ready && !eye_delta && (eye_field inside {F_WR_DQ, F_BASE})
      |-> eye_sp == active_sp)
  else $error("eye wr_dq or base write outside the active set point");

  a_trk_trained :
  assert property (trk_valid && trk_ready && !trk_delta && (trk_field inside {F_WR_DQ, F_BASE})
      |-> trk_sp == active_sp)
  else $error("tracker wr_dq or base write outside the active set point");

  a_eye_first :
  assert property (eye_valid |-> !trk_go)
  else $error("tracker taken ahead of the eye finder");

  // window handshake: the request holds until done
  logic win_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_busy_q <= 1'b0;
    end else if (win_go) begin
      win_busy_q <= 1'b1;
    end else if (win_done) begin
      win_busy_q <= 1'b0;
    end
  end

  a_win_held :
  assert property (win_req && !win_done |=> win_req && $stable({win_write, win_addr, win_wdata}))
  else $error("window request changed before done");

  a_win_done :
  assert property (win_done |-> win_busy_q && !win_go)
  else $error("window done without an access");

  a_win_sp :
  assert property (win_req |-> win_addr[STORE_ADDR_W-1-:SP_W] != SP_W'(NUM_SP))
  else $error("window access to a set point that does not exist");

  // load and write-back
  a_ld_held :
  assert property (ld_req && !ld_done |=> ld_req && $stable({ld_writeback, ld_sp}))
  else $error("load request changed before done");

  a_ld_done :
  assert property (ld_done |-> ld_req)
  else $error("load done without a request");

  a_ld_bound :
  assert property ($rose(ld_req) && !fill_busy |-> ##[1:LD_LIMIT] ld_done)
  else $error("load or write-back took more than %0d cycles", LD_LIMIT);

  // one write into the store and one ram user a cycle
  a_one_write :
  assert property ($onehot0({eye_go, trk_go, win_go}))
  else $error("two store writes in one cycle");

  a_write_idle :
  assert property (eye_go || trk_go || win_go |-> idle && !fill_busy)
  else $error("store write while a load, write-back or fill runs");

  a_ram_once :
  assert property ($onehot0({ram_op, ram_load, ram_writeback, ram_fill}))
  else $error("two users of the store ram in one cycle");

endmodule

bind fly_trn_store fly_trn_store_chk u_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .eye_valid    (eye_code.valid),
  .eye_ready    (eye_code.ready),
  .eye_sp       (eye_code.sp),
  .eye_field    (eye_code.field),
  .eye_delta    (eye_code.delta),
  .eye_rest     ({eye_code.value, eye_code.index, eye_code.ch, eye_code.rank}),
  .trk_valid    (trk_code.valid),
  .trk_ready    (trk_code.ready),
  .trk_sp       (trk_code.sp),
  .trk_field    (trk_code.field),
  .trk_delta    (trk_code.delta),
  .trk_rest     ({trk_code.value, trk_code.index, trk_code.ch, trk_code.rank}),
  .win_req      (win.req),
  .win_write    (win.write),
  .win_addr     (win.addr),
  .win_wdata    (win.wdata),
  .win_done     (win.done),
  .ld_req       (ld.req),
  .ld_writeback (ld.writeback),
  .ld_sp        (ld.sp),
  .ld_done      (ld.done),
  .fill_busy    (stat.fill_busy),
  .active_sp    (active_sp_q),
  .idle         (idle),
  .eye_go       (eye_go),
  .trk_go       (trk_go),
  .win_go       (win_go),
  .ram_op       (ram_op),
  .ram_load     (ram_load),
  .ram_writeback(ram_writeback),
  .ram_fill     (ram_fill)
);
