module fly_axi_fe_decode
  import fly_pkg::*;
#(
  localparam int PAGE_W = 12
) (
  input  logic [          14:0] capacity_less,
  input  logic [AXI_ADDR_W-1:0] addr,
  input  logic [ AXI_LEN_W-1:0] len,
  input  logic [           2:0] size,
  input  logic [           1:0] burst,
  input  logic                  first_out_of_range,
  output logic [    PAGE_W-1:0] wrap_mask,
  output logic [           1:0] resp
);

  localparam int MB_LSB = 20;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [2:0] MAX_SIZE = 3'($clog2(AXI_STRB_W));

  logic [PAGE_W-1:0] size_mask;
  logic              wrap_len_ok;
  logic [  PAGE_W:0] last_in_page;
  logic              crosses_mb;
  logic              last_out_of_range;
  logic              malformed;

  assign size_mask = ~({PAGE_W{1'b1}} << size);

  // wrap window is a power of two, so no adder is needed
  assign wrap_mask = (burst == BURST_WRAP) ? ((PAGE_W'(len) << size) | size_mask) : {PAGE_W{1'b1}};

  assign wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);

  // a burst that leaves its 4 KB page can only cross capacity at a MiB boundary, and the next MiB is out
  // of range when this one is at or above the capacity less one
  assign last_in_page = {1'b0, addr[PAGE_W-1:0] | size_mask} + ((PAGE_W + 1)'(len) << size);
  assign crosses_mb = (burst == BURST_INCR) && last_in_page[PAGE_W] && (&addr[MB_LSB-1:PAGE_W]);
  assign last_out_of_range = crosses_mb && ({1'b0, addr[AXI_ADDR_W-1:MB_LSB]} >= capacity_less);

  assign malformed = (size > MAX_SIZE)
      || ((burst != BURST_INCR) && (burst != BURST_WRAP))
      || ((burst == BURST_WRAP) && (!wrap_len_ok || ((addr[PAGE_W-1:0] & size_mask) != '0)));

  always_comb begin
    if (first_out_of_range || last_out_of_range) begin
      resp = RESP_DECERR;
    end else if (malformed) begin
      resp = RESP_SLVERR;
    end else begin
      resp = RESP_OKAY;
    end
  end

endmodule
