interface fly_seq_regs_if;
  import fly_pkg::*;

  // microcode load port
  logic                      uc_wr;
  logic                      uc_rd;
  logic [UC_ADDR_W-1:0]      uc_addr;
  logic [UC_W-1:0]           uc_wdata;
  logic [UC_W-1:0]           uc_rdata;

  // events and entry points
  logic                      sw_start;
  logic [UC_ADDR_W-1:0]      sw_start_addr;
  logic                      fc_reg_req;
  logic [SP_W-1:0]           fc_reg_sp;
  logic [NUM_SP-1:0][UC_ADDR_W-1:0] fc_entry;
  logic [UC_ADDR_W-1:0]      phyupd_entry;

  // set point swap, applied at the edge of the marked command
  logic                      swap_valid;
  logic [SP_W-1:0]           swap_sp;

  // status and interrupt events
  logic                      idle;
  logic                      halted;
  logic                      owns_bus;
  logic [UC_ADDR_W-1:0]      pc;
  logic [31:0]               result;
  logic                      ev_fc_done;
  logic                      ev_fc_abort;
  logic                      ev_fault;

  modport regs(
    output uc_wr,
    output uc_rd,
    output uc_addr,
    output uc_wdata,
    input  uc_rdata,
    output sw_start,
    output sw_start_addr,
    output fc_reg_req,
    output fc_reg_sp,
    output fc_entry,
    output phyupd_entry,
    input  swap_valid,
    input  swap_sp,
    input  idle,
    input  halted,
    input  owns_bus,
    input  pc,
    input  result,
    input  ev_fc_done,
    input  ev_fc_abort,
    input  ev_fault
  );
  modport seq(
    input  uc_wr,
    input  uc_rd,
    input  uc_addr,
    input  uc_wdata,
    output uc_rdata,
    input  sw_start,
    input  sw_start_addr,
    input  fc_reg_req,
    input  fc_reg_sp,
    input  fc_entry,
    input  phyupd_entry,
    output swap_valid,
    output swap_sp,
    output idle,
    output halted,
    output owns_bus,
    output pc,
    output result,
    output ev_fc_done,
    output ev_fc_abort,
    output ev_fault
  );
endinterface
