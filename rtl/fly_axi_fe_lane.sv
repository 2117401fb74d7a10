module fly_axi_fe_lane
  import fly_pkg::*;
#(
  parameter int LANE = 0,
  localparam int PAGE_W = 12,
  localparam int AR_IDX_W = $clog2(AR_ENTRIES)
) (
  input logic     clk,
  input logic     rst_n,
  input map_cfg_t map,

  // next burst of this class in the table
  input logic                                  cand_valid,
  input logic [  AR_IDX_W-1:0]                 cand_idx,
  input logic [AR_ENTRIES-1:0]                 cand_pick,
  input logic [AR_ENTRIES-1:0][  AXI_ID_W-1:0] ent_id,
  input logic [AR_ENTRIES-1:0][AXI_ADDR_W-1:0] ent_addr,
  input logic [AR_ENTRIES-1:0][ AXI_LEN_W-1:0] ent_len,
  input logic [AR_ENTRIES-1:0][           2:0] ent_size,
  input logic [AR_ENTRIES-1:0][    PAGE_W-1:0] ent_wrap_mask,
  input logic [AR_ENTRIES-1:0]                 ent_split_ok,
  input logic [AR_ENTRIES-1:0]                 ent_keep,

  // burst accepted in this cycle
  input logic                  new_valid,
  input logic [  AR_IDX_W-1:0] new_idx,
  input logic [  AXI_ID_W-1:0] new_id,
  input logic [AXI_ADDR_W-1:0] new_addr,
  input logic [ AXI_LEN_W-1:0] new_len,
  input logic [           2:0] new_size,
  input logic [    PAGE_W-1:0] new_wrap_mask,
  input logic                  new_split_free,
  input logic                  new_mark,

  // a high-priority read without marks is in the table
  input logic hp_unmarked,

  // r stalled in the previous cycle
  input logic r_stall,

  // reorder slots and queue grants
  input logic [NUM_CH-1:0]             slot_ok,
  input logic [NUM_CH-1:0][SLOT_W-1:0] slot_idx,
  input logic [NUM_CH-1:0]             rd_grant,

  output logic                     take,
  output logic                     take_new,
  output logic                     form,
  output logic      [AXI_ID_W-1:0] form_id,
  output logic      [    CH_W-1:0] form_ch,
  output logic      [  SLOT_W-1:0] form_slot,
  output logic                     form_half,
  output logic                     done,
  output logic      [AR_IDX_W-1:0] done_idx,
  output logic                     rd_valid,
  output rd_chunk_t                rd_chunk,
  output logic                     hold
);

  localparam int PAGE_NUM_W = AXI_ADDR_W - PAGE_W;
  localparam int CHUNK_NUM_W = PAGE_W - CHUNK_OFS_W;
  localparam int COUNT_W = CHUNK_OFS_W + 1;
  localparam int SPAN = 2 ** AR_IDX_W;

  // splitter state
  logic                         split_active;
  logic       [   AR_IDX_W-1:0] split_idx;
  logic       [   AXI_ID_W-1:0] split_id;
  logic       [ PAGE_NUM_W-1:0] split_page;
  logic       [     PAGE_W-1:0] split_low;
  logic       [  AXI_LEN_W-1:0] split_left;
  logic       [            2:0] split_size;
  logic       [     PAGE_W-1:0] split_wrap_mask;
  logic                         split_keep;
  logic                         chunk_keep;

  // chunk source, the splitter or the burst being accepted
  logic       [   AR_IDX_W-1:0] src_idx;
  logic       [   AXI_ID_W-1:0] src_id;
  logic       [ PAGE_NUM_W-1:0] src_page;
  logic       [     PAGE_W-1:0] src_low;
  logic       [  AXI_LEN_W-1:0] src_left;
  logic       [            2:0] src_size;
  logic       [     PAGE_W-1:0] src_wrap_mask;

  logic       [       CH_W-1:0] map_ch;
  dram_addr_t                   map_daddr;

  logic       [CHUNK_OFS_W-1:0] size_mask;
  logic       [CHUNK_OFS_W-1:0] aligned;
  logic       [CHUNK_OFS_W-1:0] to_end;
  logic       [    COUNT_W-1:0] beats;
  logic                         last_chunk;
  logic       [     PAGE_W-1:0] next_low;
  logic       [  AXI_LEN_W-1:0] next_left;

  logic                         reg_free;
  logic       [   AXI_ID_W-1:0] table_id;
  logic       [ AXI_ADDR_W-1:0] table_addr;
  logic       [  AXI_LEN_W-1:0] table_len;
  logic       [            2:0] table_size;
  logic       [     PAGE_W-1:0] table_wrap_mask;
  logic                         table_keep;
  logic                         split_form;
  logic                         bypass_form;
  logic                         lane_idle;
  logic       [       SPAN-1:0] split_ok_at;

  always_comb begin
    if (split_active) begin
      src_idx = split_idx;
      src_id = split_id;
      src_page = split_page;
      src_low = split_low;
      src_left = split_left;
      src_size = split_size;
      src_wrap_mask = split_wrap_mask;
    end else begin
      src_idx = new_idx;
      src_id = new_id;
      src_page = new_addr[AXI_ADDR_W-1:PAGE_W];
      src_low = new_addr[PAGE_W-1:0];
      src_left = new_len;
      src_size = new_size;
      src_wrap_mask = new_wrap_mask;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  fly_addr_map u_map (
    .map         (map),
    .addr        ({src_page, src_low}),
    .ch          (map_ch),
    .daddr       (map_daddr),
    .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // beats up to the chunk end, or the whole burst when its wrap window fits in one chunk
  assign size_mask = ~({CHUNK_OFS_W{1'b1}} << src_size);
  assign aligned = src_low[CHUNK_OFS_W-1:0] & ~size_mask;
  assign to_end = ~aligned;
  assign beats = COUNT_W'(to_end >> src_size) + COUNT_W'(1);
  assign last_chunk = (src_wrap_mask[PAGE_W-1:CHUNK_OFS_W] == '0)
      || ({1'b0, src_left} < (AXI_LEN_W + 1)'(beats));
  assign next_left = src_left - AXI_LEN_W'(beats);
  assign next_low = (src_low & ~src_wrap_mask)
      | ({src_low[PAGE_W-1:CHUNK_OFS_W] + CHUNK_NUM_W'(1), {CHUNK_OFS_W{1'b0}}} & src_wrap_mask);

  // forming and taking bursts
  // the split order bit padded to the index range
  assign split_ok_at = SPAN'(ent_split_ok);

  assign reg_free = !rd_valid || rd_grant[rd_chunk.ch];
  assign split_form = split_active && split_ok_at[split_idx] && reg_free && slot_ok[map_ch];
  assign lane_idle = !split_active || (split_form && last_chunk);
  assign take = lane_idle && cand_valid;
  assign take_new = lane_idle && !cand_valid && new_valid && ((LANE == 0) || new_split_free);
  assign bypass_form = take_new && !split_active && new_split_free && reg_free && slot_ok[map_ch];
  assign form = split_form || bypass_form;

  assign form_id = src_id;
  assign form_ch = map_ch;
  assign form_slot = slot_idx[map_ch];
  assign form_half = src_low[CHUNK_OFS_W-1];
  assign done = form && last_chunk;
  assign done_idx = src_idx;

  // one-hot select keeps the table read off the encoder
  always_comb begin
    table_id = '0;
    table_addr = '0;
    table_len = '0;
    table_size = '0;
    table_wrap_mask = '0;
    table_keep = 1'b0;
    for (int e = 0; e < AR_ENTRIES; e++) begin
      table_id |= ent_id[e] & {AXI_ID_W{cand_pick[e]}};
      table_addr |= ent_addr[e] & {AXI_ADDR_W{cand_pick[e]}};
      table_len |= ent_len[e] & {AXI_LEN_W{cand_pick[e]}};
      table_size |= ent_size[e] & {3{cand_pick[e]}};
      table_wrap_mask |= ent_wrap_mask[e] & {PAGE_W{cand_pick[e]}};
      table_keep |= ent_keep[e] & cand_pick[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_active <= 1'b0;
    end else if (take) begin
      split_active <= 1'b1;
    end else if (take_new) begin
      split_active <= !(bypass_form && last_chunk);
    end else if (split_form && last_chunk) begin
      split_active <= 1'b0;
    end
  end

  // An idle lane loads the burst being accepted whether or not it takes it, as the registers
  // are not read while the lane stays idle. This keeps the late AR decision to one select.
  always_ff @(posedge clk) begin
    if (take) begin
      split_idx <= cand_idx;
      split_id <= table_id;
      split_page <= table_addr[AXI_ADDR_W-1:PAGE_W];
      split_low <= table_addr[PAGE_W-1:0];
      split_left <= table_len;
      split_size <= table_size;
      split_wrap_mask <= table_wrap_mask;
    end else if (lane_idle) begin
      split_idx <= new_idx;
      split_id <= new_id;
      split_page <= new_addr[AXI_ADDR_W-1:PAGE_W];
      split_low <= bypass_form ? next_low : new_addr[PAGE_W-1:0];
      split_left <= bypass_form ? next_left : new_len;
      split_size <= new_size;
      split_wrap_mask <= new_wrap_mask;
    end else if (split_form) begin
      split_low  <= next_low;
      split_left <= next_left;
    end
  end

  // Marks are allowed for the burst being split and for the chunk in the register, each until
  // r stalls. The register may hold the last chunk of the previous burst, which stays the
  // current one for the queues until that chunk enters. A burst taken from the table loses
  // its marks if a high-priority read without them is waiting, since that read may have been
  // taken ahead of it and hold the slots it needs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_keep <= 1'b0;
    end else if (take) begin
      split_keep <= (LANE != 0) && table_keep && !hp_unmarked && !r_stall;
    end else if (lane_idle) begin
      split_keep <= (LANE != 0) && take_new && new_mark;
    end else if (r_stall) begin
      split_keep <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_keep <= 1'b0;
    end else if (form) begin
      chunk_keep <= split_active ? (split_keep && !r_stall) : ((LANE != 0) && new_mark);
    end else if (r_stall) begin
      chunk_keep <= 1'b0;
    end
  end

  assign hold = (rd_valid ? chunk_keep : (split_active && split_keep)) && !r_stall;

  // chunk register, held until its channel grants it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else if (form) begin
      rd_valid <= 1'b1;
    end else if (reg_free) begin
      rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (form) begin
      rd_chunk.ch   <= map_ch;
      rd_chunk.addr <= map_daddr;
      rd_chunk.slot <= slot_idx[map_ch];
      rd_chunk.hp   <= (LANE != 0);
      rd_chunk.last <= last_chunk;
    end
  end

endmodule
