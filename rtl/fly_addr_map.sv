module fly_addr_map
  import fly_pkg::*;
(
  // only the map, device and capacity fields are read, and the byte offset is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                        cfg,
  input  logic       [AXI_ADDR_W-1:0] addr,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       [      CH_W-1:0] ch,
  output dram_addr_t                  daddr,
  output logic                        out_of_range
);

  localparam int MB_LSB = 20;
  localparam int CAP_W = $bits(cfg.capacity_mb);

  logic [CHUNK_ADDR_W-1:0] chunk_addr;
  logic [  MAP_FIELDS-1:0] bit_of;
  logic [       ROW_W-1:0] row;
  logic [      BANK_W-1:0] bank_raw;

  assign chunk_addr = addr[AXI_ADDR_W-1:CHUNK_OFS_W];

  // one source bit per field, selects past the chunk address read zero
  always_comb begin
    for (int f = 0; f < MAP_FIELDS; f++) begin
      bit_of[f] = 1'b0;
      for (int b = 0; b < CHUNK_ADDR_W; b++) begin
        if (cfg.map_sel[f] == MAP_SEL_W'(b)) begin
          bit_of[f] = chunk_addr[b];
        end
      end
    end
  end

  // rows above the device row width are zero
  always_comb begin
    for (int r = 0; r < ROW_W; r++) begin
      row[r] = bit_of[MAP_ROW0+r] & (5'(r) < cfg.row_bits);
    end
  end

  // bank swizzle with row bits
  always_comb begin
    for (int b = 0; b < BANK_W; b++) begin
      bank_raw[b] = bit_of[MAP_BANK0+b];
      if (cfg.xor_en[b]) begin
        for (int r = 0; r < ROW_W; r++) begin
          if (cfg.xor_row[b] == 5'(r)) begin
            bank_raw[b] = bit_of[MAP_BANK0+b] ^ row[r];
          end
        end
      end
    end
  end

  assign ch = bit_of[MAP_CH];
  assign daddr.rank = cfg.two_ranks ? bit_of[MAP_RANK] : 1'b0;
  assign daddr.bank = bank_raw;
  assign daddr.row = row;
  assign daddr.col = bit_of[MAP_COL0+:COL_W];

  // capacity in whole mebibytes
  assign out_of_range = {1'b0, addr[AXI_ADDR_W-1:MB_LSB]} >= CAP_W'(cfg.capacity_mb);

endmodule
