interface fly_trn_win_if;
  import fly_pkg::*;
  import fly_trn_pkg::*;

  // one code-store word access from the register window
  logic                    req;
  logic                    write;
  logic [STORE_ADDR_W-1:0] addr;
  logic [STORE_DATA_W-1:0] wdata;
  logic                    done;
  logic [STORE_DATA_W-1:0] rdata;

  modport regs(
    output req,
    output write,
    output addr,
    output wdata,
    input  done,
    input  rdata
  );
  modport store(
    input  req,
    input  write,
    input  addr,
    input  wdata,
    output done,
    output rdata
  );
endinterface
