module fly_regs_chk
  import fly_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
  input logic            psel,
  input logic            penable,
  input logic            pwrite,
  input logic            pready,
  input logic            pslverr,
  input logic [APB_DATA_W-1:0] prdata,
  input logic            uc_data_sel,
  input logic            uc_read_first,
  input logic            uc_wr,
  input logic            uc_rd,
  input logic            cfg_hold,
  input logic            seq_idle,
  input logic            swap_valid,
  input logic [SP_W-1:0] swap_sp,
  input logic [SP_W-1:0] active_sp,
  input logic            irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // apb
  a_error_done :
  assert property (pslverr |-> psel && penable && pready)
  else $error("pslverr outside a completing access");

  a_uc_wait :
  assert property (uc_read_first |=> pready)
  else $error("UC_DATA read took more than one wait state");

  a_wait_only_uc :
  assert property (psel && penable && !pready |-> !pwrite && uc_data_sel)
  else $error("wait state on an access other than a UC_DATA read");

  // load port
  a_uc_wr_rule :
  assert property (uc_wr |-> cfg_hold && seq_idle)
  else $error("microcode write without hold or while the sequencer runs");

  a_uc_rd_rule :
  assert property (uc_rd |-> cfg_hold && seq_idle)
  else $error("microcode read without hold or while the sequencer runs");

  // set point
  a_sp_range :
  assert property (int'(active_sp) < NUM_SP)
  else $error("active set point out of range");

  a_swap_range :
  assert property (swap_valid |-> int'(swap_sp) < NUM_SP)
  else $error("swap to a set point that does not exist");

  a_sp_swap_only :
  assert property (!swap_valid |=> $stable(active_sp))
  else $error("active set point changed without a swap");

  a_sp_swap_edge :
  assert property (swap_valid |=> active_sp == $past(swap_sp))
  else $error("active set point missed the swap edge");

  a_prdata_idle :
  assert property (!(psel && penable && pready && !pwrite && !pslverr) |-> prdata == '0)
  else $error("prdata outside the completing cycle of a read");

  // reset values
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready && !irq)
  else $error("register output active in reset");

endmodule

bind fly_regs fly_regs_chk u_regs_chk (
  .clk          (clk),
  .rst_n        (rst_n),
  .psel         (psel),
  .penable      (penable),
  .pwrite       (pwrite),
  .pready       (pready),
  .pslverr      (pslverr),
  .prdata       (prdata),
  .uc_data_sel  (uc_data_sel),
  .uc_read_first(uc_read_first),
  .uc_wr        (seq.uc_wr),
  .uc_rd        (seq.uc_rd),
  .cfg_hold     (cfg_hold_q),
  .seq_idle     (seq.idle),
  .swap_valid   (seq.swap_valid),
  .swap_sp      (seq.swap_sp),
  .active_sp    (cfg.active_sp),
  .irq          (irq)
);
