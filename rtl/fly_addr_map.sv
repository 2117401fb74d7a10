module fly_addr_map
  import fly_pkg::*;
(
  // the byte offset and the capacity less one are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  map_cfg_t                    map,
  input  logic       [AXI_ADDR_W-1:0] addr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       [      CH_W-1:0] ch,
  output dram_addr_t                  daddr,
  output logic                        out_of_range
);

  localparam int MB_LSB = 20;
  localparam int CAP_W = $bits(map.capacity_mb);

  logic [CHUNK_ADDR_W-1:0] chunk_addr;
  logic [  MAP_FIELDS-1:0] bit_of;
  logic [       ROW_W-1:0] row;
  logic [      BANK_W-1:0] bank;

  assign chunk_addr = addr[AXI_ADDR_W-1:CHUNK_OFS_W];

  // one source bit per field, rows past the device and the rank of one-rank parts select nothing
  for (genvar f = 0; f < MAP_FIELDS; f++) begin : g_field
    assign bit_of[f] = |(chunk_addr & map.src[f]);
  end

  assign row = bit_of[MAP_ROW0+:ROW_W];

  // bank swizzle with row bits
  for (genvar b = 0; b < BANK_W; b++) begin : g_bank
    assign bank[b] = bit_of[MAP_BANK0+b] ^ (|(row & map.xor_src[b]));
  end

  assign ch = bit_of[MAP_CH];
  assign daddr.rank = bit_of[MAP_RANK];
  assign daddr.bank = bank;
  assign daddr.row = row;
  assign daddr.col = bit_of[MAP_COL0+:COL_W];

  // capacity in whole mebibytes
  assign out_of_range = {1'b0, addr[AXI_ADDR_W-1:MB_LSB]} >= CAP_W'(map.capacity_mb);

endmodule
