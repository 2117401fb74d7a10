module fly_axi_fe_wr
  import fly_pkg::*;
#(
  localparam int PAGE_W = 12
) (
  input logic     clk,
  input logic     rst_n,
  input map_cfg_t map,

  // aw, already decoded
  input  logic                  aw_valid,
  input  logic [  AXI_ID_W-1:0] aw_id,
  input  logic [AXI_ADDR_W-1:0] aw_addr,
  input  logic [ AXI_LEN_W-1:0] aw_len,
  input  logic [           2:0] aw_size,
  input  logic [    PAGE_W-1:0] aw_wrap_mask,
  input  logic [           1:0] aw_resp,
  output logic                  aw_ready,

  // w
  input  logic                  w_valid,
  input  logic [AXI_DATA_W-1:0] w_data,
  input  logic [AXI_STRB_W-1:0] w_strb,
  output logic                  w_ready,

  // b
  output logic                b_valid,
  output logic [AXI_ID_W-1:0] b_id,
  output logic [         1:0] b_resp,
  input  logic                b_ready,

  // beats to the channel queues
  output logic                  wr_valid,
  output wr_beat_t              wr_beat,
  input  logic     [NUM_CH-1:0] wr_grant
);

  localparam int AW_IDX_W = $clog2(AW_DEPTH);
  localparam int PAGE_NUM_W = AXI_ADDR_W - PAGE_W;

  logic       [  AW_DEPTH-1:0]                 ent_valid;
  logic       [  AW_DEPTH-1:0]                 ent_done;
  logic       [  AW_DEPTH-1:0][  AXI_ID_W-1:0] ent_id;
  logic       [  AW_DEPTH-1:0][AXI_ADDR_W-1:0] ent_addr;
  logic       [  AW_DEPTH-1:0][ AXI_LEN_W-1:0] ent_len;
  logic       [  AW_DEPTH-1:0][           2:0] ent_size;
  logic       [  AW_DEPTH-1:0][    PAGE_W-1:0] ent_wrap_mask;
  logic       [  AW_DEPTH-1:0][           1:0] ent_resp;

  logic       [  AW_IDX_W-1:0]                 aw_tail;
  logic       [  AW_IDX_W-1:0]                 w_ptr;
  logic       [  AW_IDX_W-1:0]                 b_ptr;

  // burst taking w beats
  logic                                        burst_active;
  logic       [PAGE_NUM_W-1:0]                 burst_page;
  logic       [    PAGE_W-1:0]                 burst_low;
  logic       [ AXI_LEN_W-1:0]                 burst_left;
  logic       [           2:0]                 burst_size;
  logic       [    PAGE_W-1:0]                 burst_wrap_mask;
  logic                                        burst_err;
  logic                                        chunk_open;

  logic                                        aw_fire;
  logic                                        w_fire;
  logic       [  AW_IDX_W-1:0]                 w_next;
  logic                                        next_in_table;
  logic                                        next_arriving;

  logic                                        load;
  logic       [AXI_ADDR_W-1:0]                 load_addr;
  logic       [      CH_W-1:0]                 load_ch;
  dram_addr_t                                  load_daddr;
  logic       [      CH_W-1:0]                 step_ch;
  dram_addr_t                                  step_daddr;
  logic       [      CH_W-1:0]                 beat_ch;
  dram_addr_t                                  beat_daddr;
  logic       [    PAGE_W-1:0]                 step_low;
  logic                                        step_last;
  logic                                        step_chunk_end;

  assign aw_ready = !ent_valid[aw_tail];
  assign aw_fire  = aw_valid && aw_ready;

  // The next beat is mapped a cycle ahead, both as the next beat of this burst and as the first
  // of the next burst, so the w handshake and the queues see the chunk from flops and the late
  // handshake only picks one.
  assign load = (w_fire && step_last && (next_in_table || next_arriving)) || (!burst_active && aw_fire);
  assign load_addr = (burst_active && next_in_table) ? ent_addr[w_next] : aw_addr;

  /* verilator lint_off PINCONNECTEMPTY */
  fly_addr_map u_load_map (
    .map         (map),
    .addr        (load_addr),
    .ch          (load_ch),
    .daddr       (load_daddr),
    .out_of_range()
  );

  fly_addr_map u_step_map (
    .map         (map),
    .addr        ({burst_page, step_low}),
    .ch          (step_ch),
    .daddr       (step_daddr),
    .out_of_range()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (load) begin
      beat_ch    <= load_ch;
      beat_daddr <= load_daddr;
    end else if (w_fire) begin
      beat_ch    <= step_ch;
      beat_daddr <= step_daddr;
    end
  end

  fly_axi_fe_beat u_step (
    .low      (burst_low),
    .size     (burst_size),
    .wrap_mask(burst_wrap_mask),
    .next_low (step_low)
  );

  assign step_last = (burst_left == '0);
  assign step_chunk_end = step_last
      || (step_low[PAGE_W-1:CHUNK_OFS_W] != burst_low[PAGE_W-1:CHUNK_OFS_W]);

  // error bursts drain their beats without reaching a queue
  assign wr_valid = burst_active && !burst_err && w_valid;
  assign w_ready = burst_active && (burst_err || wr_grant[beat_ch]);
  assign w_fire = w_valid && w_ready;

  assign wr_beat.ch = beat_ch;
  assign wr_beat.addr = beat_daddr;
  assign wr_beat.half = burst_low[CHUNK_OFS_W-1];
  assign wr_beat.first = !chunk_open;
  assign wr_beat.last = step_chunk_end;
  assign wr_beat.data = w_data;
  assign wr_beat.strb = w_strb;

  assign w_next = w_ptr + 1'b1;
  assign next_in_table = ent_valid[w_next] && !ent_done[w_next];
  assign next_arriving = aw_fire && (aw_tail == w_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_active <= 1'b0;
      chunk_open <= 1'b0;
      w_ptr <= '0;
    end else if (w_fire && step_last) begin
      burst_active <= next_in_table || next_arriving;
      chunk_open <= 1'b0;
      w_ptr <= w_next;
    end else if (w_fire) begin
      chunk_open <= !step_chunk_end;
    end else if (!burst_active && aw_fire) begin
      burst_active <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire && step_last && next_in_table) begin
      burst_page <= ent_addr[w_next][AXI_ADDR_W-1:PAGE_W];
      burst_low <= ent_addr[w_next][PAGE_W-1:0];
      burst_left <= ent_len[w_next];
      burst_size <= ent_size[w_next];
      burst_wrap_mask <= ent_wrap_mask[w_next];
      burst_err <= (ent_resp[w_next] != 2'b00);
    end else if ((w_fire && step_last && next_arriving) || (!burst_active && aw_fire)) begin
      burst_page <= aw_addr[AXI_ADDR_W-1:PAGE_W];
      burst_low <= aw_addr[PAGE_W-1:0];
      burst_left <= aw_len;
      burst_size <= aw_size;
      burst_wrap_mask <= aw_wrap_mask;
      burst_err <= (aw_resp != 2'b00);
    end else if (w_fire) begin
      burst_low  <= step_low;
      burst_left <= burst_left - 1'b1;
    end
  end

  // aw table in order, b from the head once its last beat is in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid <= '0;
      ent_done <= '0;
      aw_tail <= '0;
      b_ptr <= '0;
    end else begin
      if (w_fire && step_last) begin
        ent_done[w_ptr] <= 1'b1;
      end
      if (b_valid && b_ready) begin
        ent_valid[b_ptr] <= 1'b0;
        ent_done[b_ptr] <= 1'b0;
        b_ptr <= b_ptr + 1'b1;
      end
      if (aw_fire) begin
        ent_valid[aw_tail] <= 1'b1;
        ent_done[aw_tail] <= 1'b0;
        aw_tail <= aw_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      ent_id[aw_tail] <= aw_id;
      ent_addr[aw_tail] <= aw_addr;
      ent_len[aw_tail] <= aw_len;
      ent_size[aw_tail] <= aw_size;
      ent_wrap_mask[aw_tail] <= aw_wrap_mask;
      ent_resp[aw_tail] <= aw_resp;
    end
  end

  assign b_valid = ent_valid[b_ptr] && ent_done[b_ptr];
  assign b_id = ent_id[b_ptr];
  assign b_resp = ent_resp[b_ptr];

endmodule
