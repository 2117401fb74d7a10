// reference results of one step, taken over the whole list of points at once

function automatic bit takes_part(input setup_t s, input int c, input int i);
  if (!s.chs[c]) return 1'b0;
  if (s.mode == MODE_EDGE) return (i % LANE_BITS) == 0;
  if ((s.field == F_RD_DQ) || (s.field == F_WR_DQ)) return 1'b1;
  return i == 0;
endfunction

function automatic int clamp_code(input int value);
  if (value < 0) return 0;
  if (value > CODE_MAX) return CODE_MAX;
  return value;
endfunction

// one bit over one sweep
function automatic void ref_bit(input setup_t s, input point_t pts[$], input int first_pt,
                                input int last_pt, input int c, input int i, output bit ok,
                                output int code, output int width);
  int step;
  step  = (s.step == 0) ? 1 : s.step;
  ok    = 1'b0;
  code  = 0;
  width = 0;

  if (s.mode == MODE_EDGE) begin
    for (int j = first_pt; j <= last_pt; j++) begin
      if (pts[j].pass[c][i]) begin
        int zeros;
        zeros = 0;
        for (int k = j - 1; k >= first_pt && !pts[k].pass[c][i]; k--) zeros++;
        if (zeros >= s.edge_zeros) begin
          ok   = 1'b1;
          code = clamp_code(pts[j].code + s.edge_offset);
          return;
        end
      end
    end
  end else begin
    bit found;
    int best_lo;
    int best_hi;
    int lo;
    int lo_at;
    found = 1'b0;
    best_lo = 0;
    best_hi = 0;
    lo = 0;
    lo_at = 0;
    for (int j = first_pt; j <= last_pt; j++) begin
      if (pts[j].pass[c][i]) begin
        if ((j == first_pt) || !pts[j-1].pass[c][i]) begin
          lo    = pts[j].code;
          lo_at = j;
        end
        if ((j == last_pt) || !pts[j+1].pass[c][i]) begin
          // a re-centring run that touches an end of the sweep does not count
          if (s.recenter && ((lo_at == first_pt) || (j == last_pt))) continue;
          if (!found || (pts[j].code - lo > best_hi - best_lo)) begin
            found   = 1'b1;
            best_lo = lo;
            best_hi = pts[j].code;
          end
        end
      end
    end
    if (found && (best_hi - best_lo + step >= s.min_width)) begin
      ok    = 1'b1;
      code  = (best_lo + best_hi) / 2;
      width = best_hi - best_lo + step;
    end
  end
endfunction

function automatic void ref_step(input setup_t s, input point_t pts[$], output result_t r);
  int      sweep_lo[$];
  int      sweep_hi[$];
  int      lo;
  bit      ok    [][NUM_CH][CH_BITS];
  int      code  [][NUM_CH][CH_BITS];
  int      width [][NUM_CH][CH_BITS];
  int      chosen[NUM_CH][LANES];
  bit      vref_on;
  bit      lane_vref;

  // split into sweeps
  lo = 0;
  foreach (pts[j]) begin
    if (pts[j].sweep_last || pts[j].last) begin
      sweep_lo.push_back(lo);
      sweep_hi.push_back(j);
      lo = j + 1;
    end
  end

  ok    = new[sweep_lo.size()];
  code  = new[sweep_lo.size()];
  width = new[sweep_lo.size()];
  foreach (sweep_lo[k]) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) begin
        ref_bit(s, pts, sweep_lo[k], sweep_hi[k], c, i, ok[k][c][i], code[k][c][i], width[k][c][i]);
      end
    end
  end

  // a first re-centring sweep that passes at an end that can move is repeated wider
  r.widen_lo = 1'b0;
  r.widen_hi = 1'b0;
  if (s.recenter && !s.final_sweep) begin
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < CH_BITS; i++) begin
        if (!takes_part(s, c, i)) continue;
        if (pts[0].pass[c][i] && (pts[0].code != 0)) r.widen_lo = 1'b1;
        if (pts[pts.size()-1].pass[c][i] && (pts[pts.size()-1].code != CODE_MAX)) r.widen_hi = 1'b1;
      end
    end
  end
  r.writes.delete();
  if (r.widen_lo || r.widen_hi) return;

  // the first sweep whose narrowest bit in the group is widest
  vref_on   = (s.mode == MODE_EYE) && (s.vref_field != F_NONE);
  lane_vref = s.field == F_RD_DQ;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int l = 0; l < LANES; l++) begin
      int best;
      best = -1;
      chosen[c][l] = 0;
      foreach (sweep_lo[k]) begin
        int narrow;
        narrow = 1 << 30;
        for (int i = 0; i < CH_BITS; i++) begin
          if (takes_part(s, c, i) && (!lane_vref || (i / LANE_BITS == l))) begin
            if (width[k][c][i] < narrow) narrow = width[k][c][i];
          end
        end
        if (narrow > best) begin
          best = narrow;
          chosen[c][l] = k;
        end
      end
    end
  end

  // status
  r.err_eye  = 1'b0;
  r.err_edge = 1'b0;
  for (int c = 0; c < NUM_CH; c++) begin
    for (int l = 0; l < LANES; l++) begin
      int k;
      int narrow;
      k = chosen[c][l];
      r.err_lane[c][l] = 1'b0;
      narrow = 1 << 30;
      for (int i = 0; i < CH_BITS; i++) begin
        bit in_group;
        in_group = !lane_vref || (i / LANE_BITS == l);
        if (takes_part(s, c, i) && (i / LANE_BITS == l) && !ok[k][c][i]) r.err_lane[c][l] = 1'b1;
        if (takes_part(s, c, i) && in_group && (width[k][c][i] < narrow)) narrow = width[k][c][i];
      end
      if (!s.chs[c] || (narrow == (1 << 30))) narrow = 0;
      r.width[c][l] = (narrow > CODE_MAX) ? CODE_MAX : narrow;
      r.vref[c][l]  = (vref_on && s.chs[c]) ? pts[sweep_hi[k]].vref : 0;
      if (r.err_lane[c][l]) begin
        if (s.mode == MODE_EDGE) r.err_edge = 1'b1;
        else r.err_eye = 1'b1;
      end
    end
  end

  // command bus centre of each channel
  for (int c = 0; c < NUM_CH; c++) begin
    r.result_ok[c] = (s.mode == MODE_EYE) && takes_part(s, c, 0) && ok[chosen[c][0]][c][0];
    r.result[c]    = code[chosen[c][0]][c][0];
  end

  // writes
  for (int c = 0; c < NUM_CH; c++) begin
    if (!s.chs[c]) continue;
    for (int l = 0; l < LANES; l++) begin
      int k;
      int low;
      int move;
      bit any;
      k    = chosen[c][l];
      low  = CODE_MAX + 1;
      move = CODE_MAX + 1;
      any  = 1'b0;
      for (int b = 0; b < LANE_BITS; b++) begin
        int i;
        i = l * LANE_BITS + b;
        if (takes_part(s, c, i) && ok[k][c][i]) begin
          any = 1'b1;
          if (code[k][c][i] < low) low = code[k][c][i];
          if (code[k][c][i] - s.rd_dq[c][i] < move) move = code[k][c][i] - s.rd_dq[c][i];
        end
      end
      if (s.recenter) begin
        if (any) r.writes.push_back('{c, F_RD_MOVE, l, clamp_code(move)});
        continue;
      end
      for (int b = 0; b < LANE_BITS; b++) begin
        int i;
        i = l * LANE_BITS + b;
        if (!takes_part(s, c, i) || !ok[k][c][i]) continue;
        if (s.mode == MODE_EDGE) begin
          r.writes.push_back('{c, s.field, l, code[k][c][i]});
        end else if (s.field == F_RD_DQ) begin
          r.writes.push_back('{c, F_RD_DQ, i, code[k][c][i] - low});
        end else begin
          r.writes.push_back('{c, s.field, i, code[k][c][i]});
        end
      end
      if ((s.mode == MODE_EYE) && (s.field == F_RD_DQ) && any) begin
        r.writes.push_back('{c, F_RD_DQS, l, low});
      end
      if (vref_on && (lane_vref || (l == 0))) begin
        r.writes.push_back('{c, s.vref_field, l, r.vref[c][l]});
      end
    end
  end
endfunction
