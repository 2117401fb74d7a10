module fly_trn_store_chk
  import fly_pkg::*;
  import fly_trn_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    eye_valid,
  input logic                    eye_ready,
  input logic [SP_W-1:0]         eye_sp,
  input logic [CH_W-1:0]         eye_ch,
  input logic [RANK_W-1:0]       eye_rank,
  input field_e                  eye_field,
  input logic [BIT_IDX_W-1:0]    eye_index,
  input logic                    eye_delta,
  input logic [VALUE_W-1:0]      eye_value,
  input logic                    eye_clamped,
  input logic                    trk_valid,
  input logic                    trk_ready,
  input logic [SP_W-1:0]         trk_sp,
  input logic [CH_W-1:0]         trk_ch,
  input logic [RANK_W-1:0]       trk_rank,
  input field_e                  trk_field,
  input logic [BIT_IDX_W-1:0]    trk_index,
  input logic                    trk_delta,
  input logic [VALUE_W-1:0]      trk_value,
  input logic                    trk_clamped,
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
  input logic                    fill_go,
  input logic                    loading,
  input logic                    eye_go,
  input logic                    trk_go,
  input logic                    win_go,
  input logic                    ram_op,
  input logic                    ram_load,
  input logic                    ram_writeback,
  input logic                    ram_fill,
  input logic                    ram_we,
  input logic [STORE_ADDR_W-1:0] ram_addr,
  input rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] active,
  input rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0]  offs,
  input rank_codes_t [NUM_CH-1:0][NUM_RANKS-1:0] tracked,
  input logic [NUM_CH-1:0]       rd_cmd,
  input logic [NUM_CH-1:0]       rd_inflight,
  input logic [NUM_CH-1:0]       wr_cmd,
  input logic [NUM_CH-1:0]       wr_inflight,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] drift_d,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] drift_e_rd,
  input logic [NUM_CH-1:0][NUM_RANKS-1:0][LANES-1:0][PS_W-1:0] drift_e_gate,
  input logic                    move_valid,
  input logic [CH_W-1:0]         move_ch,
  input logic [RANK_W-1:0]       move_rank,
  input logic [LANE_W-1:0]       move_lane,
  input logic                    move_gate,
  input logic [MOVE_W-1:0]       move
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // write-back, then 32 words and 24 offsets, plus a code or window access still running
  localparam int LD_LIMIT = 64;
  localparam int WB_LIMIT = 40;
  localparam int SP_WORDS = NUM_CH * NUM_RANKS * STORE_WORDS;

  localparam int KIND_WRITE = 0;
  localparam int KIND_READ = 1;
  localparam int KIND_GATE = 2;

  function automatic int offset_of(rank_offs_t value, int kind, int lane);
    logic [OFF_W-1:0] raw;
    case (kind)
      KIND_READ: raw = value.rd_dqs[lane];
      KIND_GATE: raw = value.gate[lane];
      default: raw = value.wr_dq[lane];
    endcase
    return int'($signed(raw));
  endfunction

  function automatic logic [CODE_W-1:0] clamped_code(logic [CODE_W-1:0] code, int offset);
    int sum;
    sum = int'(code) + offset;
    if (sum < 0) begin
      sum = 0;
    end
    if (sum > CODE_MAX) begin
      sum = CODE_MAX;
    end
    return CODE_W'(sum);
  endfunction

  function automatic logic wr_outside(logic [LANE_BITS-1:0][CODE_W-1:0] codes, int offset);
    int sum;
    for (int b = 0; b < LANE_BITS; b++) begin
      sum = int'(codes[b]) + offset;
      if (sum < 0 || sum > CODE_MAX) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic rank_codes_t clamped_sum(rank_codes_t trained, rank_offs_t value);
    rank_codes_t expected;
    expected = trained;
    for (int l = 0; l < LANES; l++) begin
      expected.rd_dqs[l] = clamped_code(trained.rd_dqs[l], offset_of(value, KIND_READ, l));
      expected.gate[l]   = clamped_code(trained.gate[l], offset_of(value, KIND_GATE, l));
      for (int b = 0; b < LANE_BITS; b++) begin
        expected.wr_dq[l][b] = clamped_code(trained.wr_dq[l][b], offset_of(value, KIND_WRITE, l));
      end
    end
    return expected;
  endfunction

  // codes that hold under a read burst, and under a write burst
  function automatic rank_codes_t held(rank_codes_t sum, rank_codes_t last, logic hold_rd, logic hold_wr);
    rank_codes_t keep;
    keep = '0;
    if (hold_rd) begin
      keep.rd_dqs  = '1;
      keep.gate    = '1;
      keep.rd_vref = '1;
      keep.rd_dq   = '1;
    end
    if (hold_wr) begin
      keep.wr_dq = '1;
    end
    return (last & keep) | (sum & ~keep);
  endfunction

  // the write taken this cycle, eye finder first
  logic                    taken;
  logic [SP_W-1:0]         tw_sp;
  logic [CH_W-1:0]         tw_ch;
  logic [RANK_W-1:0]       tw_rank;
  field_e                  tw_field;
  logic [BIT_IDX_W-1:0]    tw_index;
  logic                    tw_delta;
  logic [VALUE_W-1:0]      tw_value;
  logic                    tw_active;
  logic [LANE_W-1:0]       tw_lane;
  logic [LANE_W-1:0]       tw_dq_lane;

  assign taken      = (eye_valid && eye_ready) || (trk_valid && trk_ready);
  assign tw_sp      = eye_valid ? eye_sp : trk_sp;
  assign tw_ch      = eye_valid ? eye_ch : trk_ch;
  assign tw_rank    = eye_valid ? eye_rank : trk_rank;
  assign tw_field   = eye_valid ? eye_field : trk_field;
  assign tw_index   = eye_valid ? eye_index : trk_index;
  assign tw_delta   = eye_valid ? eye_delta : trk_delta;
  assign tw_value   = eye_valid ? eye_value : trk_value;
  assign tw_active  = taken && (tw_sp == active_sp);
  assign tw_lane    = tw_index[LANE_W-1:0];
  assign tw_dq_lane = LANE_W'(tw_index >= BIT_IDX_W'(LANE_BITS));

  // bursts of each channel, which hold its tracked codes
  logic [NUM_CH-1:0] hold_rd;
  logic [NUM_CH-1:0] hold_wr;

  assign hold_rd = rd_cmd | rd_inflight;
  assign hold_wr = wr_cmd | wr_inflight;

  // which offset a write may change
  logic              hit;
  int                hit_kind;
  logic [LANE_W-1:0] hit_lane;

  always_comb begin
    hit      = 1'b0;
    hit_kind = KIND_WRITE;
    hit_lane = tw_lane;
    if (tw_active) begin
      case (tw_field)
        F_WR_DQ: begin
          hit      = !tw_delta;
          hit_lane = tw_dq_lane;
        end
        F_D0: hit = !tw_delta;
        F_WR_OFF: hit = 1'b1;
        F_RD_DQS: begin
          hit      = !tw_delta;
          hit_kind = KIND_READ;
        end
        F_RD_OFF, F_RD_MOVE: begin
          hit      = 1'b1;
          hit_kind = KIND_READ;
        end
        F_GATE: begin
          hit      = !tw_delta;
          hit_kind = KIND_GATE;
        end
        F_GATE_OFF: begin
          hit      = 1'b1;
          hit_kind = KIND_GATE;
        end
        default: ;
      endcase
    end
  end

  logic step;
  logic step_up;
  int   step_kind;

  assign step      = trk_valid && trk_ready && (trk_sp == active_sp)
      && (trk_field inside {F_RD_OFF, F_GATE_OFF});
  assign step_up   = !trk_value[VALUE_W-1];
  assign step_kind = (trk_field == F_GATE_OFF) ? KIND_GATE : KIND_READ;

  // code write handshakes
  a_eye_held :
  assert property (eye_valid && !eye_ready |=> eye_valid
      && $stable({eye_sp, eye_ch, eye_rank, eye_field, eye_index, eye_delta, eye_value}))
  else $error("eye code write changed before it was taken");

  a_trk_held :
  assert property (trk_valid && !trk_ready |=> trk_valid
      && $stable({trk_sp, trk_ch, trk_rank, trk_field, trk_index, trk_delta, trk_value}))
  else $error("tracker code write changed before it was taken");

  a_eye_first :
  assert property (eye_valid |-> !trk_go)
  else $error("tracker taken ahead of the eye finder");

  // fields of each writer
  a_eye_fields :
  assert property (eye_valid && eye_ready |-> !eye_delta
      && !(eye_field inside {F_D0, F_WR_OFF, F_RD_OFF, F_GATE_OFF})
      && (eye_field != F_RD_MOVE || eye_sp == active_sp))
  else $error("eye finder wrote a change, a tracker field or a move outside the active set point");

  a_trk_active :
  assert property (trk_valid && trk_ready && (trk_field inside {F_D0, F_WR_OFF, F_RD_OFF, F_GATE_OFF})
      |-> trk_sp == active_sp)
  else $error("tracker write outside the active set point");

  a_trk_step :
  assert property (trk_valid && trk_ready |-> trk_delta == (trk_field inside {F_RD_OFF, F_GATE_OFF})
      && (!trk_delta || trk_value == VALUE_W'(1) || trk_value == '1))
  else $error("tracker change other than a read or gate step of one code");

  // offsets move only by their own writes, a load or the fill
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    for (genvar r = 0; r < NUM_RANKS; r++) begin : g_rank
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        for (genvar k = KIND_WRITE; k <= KIND_GATE; k++) begin : g_kind
          a_offset_source :
          assert property (offset_of(offs[c][r], k, l) != $past(offset_of(offs[c][r], k, l))
              |-> $past(fill_go || loading || (hit && tw_ch == CH_W'(c) && tw_rank == RANK_W'(r)
                  && hit_lane == LANE_W'(l) && hit_kind == k)))
          else $error("offset ch%0d rank%0d lane%0d kind%0d changed without a write, load or fill", c,
                      r, l, k);
        end
      end

      // tracked codes: the clamped sum of the last cycle's registers, or the held codes
      a_tracked :
      assert property (!$isunknown({active[c][r], offs[c][r], hold_rd[c], hold_wr[c], tracked[c][r]})
          |=> tracked[c][r] == held($past(clamped_sum(active[c][r], offs[c][r])), $past(tracked[c][r]),
                                    $past(hold_rd[c]), $past(hold_wr[c])))
      else $error("tracked codes of ch%0d rank%0d are neither the clamped sums nor held", c, r);

      a_read_hold :
      assert property (hold_rd[c] |=> $stable({tracked[c][r].rd_dqs, tracked[c][r].gate,
                                               tracked[c][r].rd_vref, tracked[c][r].rd_dq}))
      else $error("tracked read codes of ch%0d rank%0d moved under a read burst", c, r);

      a_write_hold :
      assert property (hold_wr[c] |=> $stable(tracked[c][r].wr_dq))
      else $error("tracked write dq codes of ch%0d rank%0d moved under a write burst", c, r);
    end
  end

  // the write of the last cycle, with the state it met
  logic                              prev_active;
  logic                              prev_eye;
  field_e                            prev_field;
  logic [CH_W-1:0]                   prev_ch;
  logic [RANK_W-1:0]                 prev_rank;
  logic [LANE_W-1:0]                 prev_lane;
  logic [LANE_W-1:0]                 prev_dq_lane;
  logic                              prev_delta;
  logic [VALUE_W-1:0]                prev_value;
  logic [PS_W-1:0]                   prev_d;
  logic [PS_W-1:0]                   prev_e_rd;
  logic [PS_W-1:0]                   prev_e_gate;
  logic [CODE_W-1:0]                 prev_rd_dqs;
  logic                              prev_at_clamp;
  rank_offs_t [NUM_CH-1:0][NUM_RANKS-1:0] offs_past_q;

  // a step is refused exactly when its code already sits at the clamp in its direction
  // The tracked outputs lag the registers and can be held, so the clamped sum is taken from them.
  logic [CODE_W-1:0] step_code;
  logic [CODE_W-1:0] step_tracked;
  int                step_offset;
  logic              at_clamp;

  assign step_code    = (step_kind == KIND_GATE) ? active[trk_ch][trk_rank].gate[trk_index[LANE_W-1:0]]
                                                 : active[trk_ch][trk_rank].rd_dqs[trk_index[LANE_W-1:0]];
  assign step_offset  = offset_of(offs[trk_ch][trk_rank], step_kind, int'(trk_index[LANE_W-1:0]));
  assign step_tracked = clamped_code(step_code, step_offset);
  assign at_clamp     = step_up ? (step_tracked == CODE_W'(CODE_MAX) || step_offset == (1 << (OFF_W - 1)) - 1)
                                : (step_tracked == '0 || step_offset == -(1 << (OFF_W - 1)));

  always_ff @(posedge clk) begin
    prev_active   <= tw_active;
    prev_eye      <= eye_valid;
    prev_field    <= tw_field;
    prev_ch       <= tw_ch;
    prev_rank     <= tw_rank;
    prev_lane     <= tw_lane;
    prev_dq_lane  <= tw_dq_lane;
    prev_delta    <= tw_delta;
    prev_value    <= tw_value;
    prev_d        <= drift_d[tw_ch][tw_rank][tw_dq_lane];
    prev_e_rd     <= drift_e_rd[tw_ch][tw_rank][tw_lane];
    prev_e_gate   <= drift_e_gate[tw_ch][tw_rank][tw_lane];
    prev_rd_dqs   <= active[tw_ch][tw_rank].rd_dqs[tw_lane];
    prev_at_clamp <= at_clamp;
    offs_past_q   <= offs;
  end

  // references and offsets set by a write, seen in the next cycle
  a_ref_write :
  assert property (prev_active && !prev_delta && prev_field == F_WR_DQ
      |-> active[prev_ch][prev_rank].d0[prev_dq_lane] == prev_d
          && offset_of(offs[prev_ch][prev_rank], KIND_WRITE, int'(prev_dq_lane)) == 0)
  else $error("write-eye result did not take d0 and clear the write offset");

  a_ref_read :
  assert property (prev_active && !prev_delta && prev_field == F_RD_DQS
      |-> active[prev_ch][prev_rank].e0_rd[prev_lane] == prev_e_rd
          && offset_of(offs[prev_ch][prev_rank], KIND_READ, int'(prev_lane)) == 0)
  else $error("read-eye result did not take e0_rd and clear the read offset");

  a_ref_gate :
  assert property (prev_active && !prev_delta && prev_field == F_GATE
      |-> active[prev_ch][prev_rank].e0_gate[prev_lane] == prev_e_gate
          && offset_of(offs[prev_ch][prev_rank], KIND_GATE, int'(prev_lane)) == 0)
  else $error("gate result did not take e0_gate and clear the gate offset");

  a_d0 :
  assert property (prev_active && !prev_delta && prev_field == F_D0
      |-> active[prev_ch][prev_rank].d0[prev_lane] == prev_value
          && offset_of(offs[prev_ch][prev_rank], KIND_WRITE, int'(prev_lane)) == 0)
  else $error("base measurement did not set d0 and clear the write offset");

  a_wr_off :
  assert property (prev_active && prev_field == F_WR_OFF
      |-> offset_of(offs[prev_ch][prev_rank], KIND_WRITE, int'(prev_lane))
          == int'($signed(prev_value[OFF_W-1:0])))
  else $error("write offset not taken");

  a_rd_move :
  assert property (prev_active && prev_field == F_RD_MOVE
      |-> offset_of(offs[prev_ch][prev_rank], KIND_READ, int'(prev_lane))
          == int'(prev_value[CODE_W-1:0]) - int'(prev_rd_dqs))
  else $error("re-centring move did not set the read offset to the new position");

  // clamp reports
  a_eye_clamped :
  assert property (!eye_clamped)
  else $error("clamp reported to the eye finder");

  a_wr_clamped :
  assert property (prev_active && !prev_eye && prev_field == F_WR_OFF
      |-> trk_clamped == wr_outside(active[prev_ch][prev_rank].wr_dq[prev_lane],
                                    offset_of(offs[prev_ch][prev_rank], KIND_WRITE, int'(prev_lane))))
  else $error("write offset clamp not reported as the new offset puts a code outside the range");

  a_clamped_cause :
  assert property (trk_clamped |-> $past(trk_valid && trk_ready && (trk_field inside {F_WR_OFF, F_RD_OFF,
      F_GATE_OFF})))
  else $error("clamp reported without a write offset or step");

  a_step_refused :
  assert property (step |=> trk_clamped == prev_at_clamp)
  else $error("read or gate step refused or applied against its clamp");

  // one move for every applied step or re-centring change, with the offset's change
  a_step_move :
  assert property (step |=> move_valid != trk_clamped)
  else $error("a step neither moved nor was refused");

  a_move_cause :
  assert property (move_valid |-> $past(step || (tw_active && tw_field == F_RD_MOVE)))
  else $error("move without a step or re-centring result");

  a_move_size :
  assert property (move_valid |-> int'($signed(move)) != 0
      && offset_of(offs[move_ch][move_rank], move_gate ? KIND_GATE : KIND_READ, int'(move_lane))
         - offset_of(offs_past_q[move_ch][move_rank], move_gate ? KIND_GATE : KIND_READ, int'(move_lane))
         == int'($signed(move)))
  else $error("move differs from the change of the offset");

  a_move_step :
  assert property (step |=> !move_valid || (int'($signed(move)) == ($past(step_up) ? 1 : -1)
      && move_gate == $past(step_kind == KIND_GATE) && move_ch == $past(trk_ch)
      && move_rank == $past(trk_rank) && move_lane == $past(trk_index[LANE_W-1:0])))
  else $error("step moved by other than one code of its own offset");

  a_move_change :
  assert property (tw_active && tw_field == F_RD_MOVE
      && int'(tw_value[CODE_W-1:0]) - int'(active[tw_ch][tw_rank].rd_dqs[tw_lane])
         != offset_of(offs[tw_ch][tw_rank], KIND_READ, int'(tw_lane))
      |=> move_valid && !move_gate)
  else $error("re-centring change sent no move");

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
  assert property ($rose(ld_req) && !ld_writeback && !fill_busy |-> ##[1:LD_LIMIT] ld_done)
  else $error("load took more than %0d cycles", LD_LIMIT);

  a_wb_bound :
  assert property ($rose(ld_req) && ld_writeback && !fill_busy |-> ##[1:WB_LIMIT] ld_done)
  else $error("write-back took more than %0d cycles", WB_LIMIT);

  // a write-back writes each word of the set point at most once
  logic [SP_WORDS-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !ram_writeback) begin
      written_q <= '0;
    end else begin
      written_q[ram_addr[$clog2(SP_WORDS)-1:0]] <= 1'b1;
    end
  end

  a_wb_once :
  assert property (ram_writeback |-> ram_we && ram_addr[STORE_ADDR_W-1-:SP_W] == ld_sp
      && !written_q[ram_addr[$clog2(SP_WORDS)-1:0]])
  else $error("write-back wrote a word twice or outside its set point");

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
  .eye_ch       (eye_code.ch),
  .eye_rank     (eye_code.rank),
  .eye_field    (eye_code.field),
  .eye_index    (eye_code.index),
  .eye_delta    (eye_code.delta),
  .eye_value    (eye_code.value),
  .eye_clamped  (eye_code.clamped),
  .trk_valid    (trk_code.valid),
  .trk_ready    (trk_code.ready),
  .trk_sp       (trk_code.sp),
  .trk_ch       (trk_code.ch),
  .trk_rank     (trk_code.rank),
  .trk_field    (trk_code.field),
  .trk_index    (trk_code.index),
  .trk_delta    (trk_code.delta),
  .trk_value    (trk_code.value),
  .trk_clamped  (trk_code.clamped),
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
  .fill_go      (fill_go),
  .loading      (state_q == S_OFFSETS),
  .eye_go       (eye_code.valid && eye_code.ready),
  .trk_go       (trk_code.valid && trk_code.ready),
  .win_go       (win_go),
  .ram_op       (ram_op),
  .ram_load     (ram_load),
  .ram_writeback(ram_writeback),
  .ram_fill     (ram_fill),
  .ram_we       (ram_we),
  .ram_addr     (ram_addr),
  .active       (act_q),
  .offs         (offs_q),
  .tracked      (tracked_q),
  .rd_cmd       (mon.rd_cmd),
  .rd_inflight  (mon.rd_inflight),
  .wr_cmd       (mon.wr_cmd),
  .wr_inflight  (mon.wr_inflight),
  .drift_d      (drift.d),
  .drift_e_rd   (drift.e_rd),
  .drift_e_gate (drift.e_gate),
  .move_valid   (drift.move_valid),
  .move_ch      (drift.move_ch),
  .move_rank    (drift.move_rank),
  .move_lane    (drift.move_lane),
  .move_gate    (drift.move_gate),
  .move         (drift.move)
);
