module trn_tb_apb
  import fly_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  output logic                    psel,
  output logic                    penable,
  output logic                    pwrite,
  output logic [APB_ADDR_W-1:0]   paddr,
  output logic [APB_DATA_W-1:0]   pwdata,
  output logic [APB_DATA_W/8-1:0] pstrb,
  output logic [2:0]              pprot,
  input  logic [APB_DATA_W-1:0]   prdata,
  input  logic                    pready,
  input  logic                    pslverr
);

  // idle cycles before each access, 0 to max_idle
  int max_idle = 0;
  int max_waits = 64;
  int waits;
  int errors;
  semaphore bus = new(1);

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '1;
    pprot = '0;
  end

  // one access, its setup cycle starting at the caller's edge when max_idle is 0
  task automatic access(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit err);
    int idle;
    bus.get();
    idle = (max_idle > 0) ? $urandom_range(max_idle) : 0;
    repeat (idle) @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    @(posedge clk);
    penable <= 1;
    waits = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waits < max_waits) begin
      waits++;
      @(posedge clk);
    end
    if (pready !== 1'b1) begin
      $error("apb %s %h: no pready after %0d waits", write ? "write" : "read", addr, waits);
      errors++;
    end
    rdata = prdata;
    err = pslverr;
    psel <= 0;
    penable <= 0;
    pwrite <= 0;
    bus.put();
  endtask

endmodule
