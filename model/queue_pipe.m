-- One rule is one clock cycle. run.sh also checks a copy with each bypass constant
-- cleared, and each copy must fail.

const
  NPORT: 2;
  -- transactions of port 0 and port 1
  NOPS0: 3;
  NOPS1: 2;
  NRD: 2;
  NWR: 2;
  NCOPY: 2;
  NTXN: 5;

  -- an entry's hazard check counts the issue event of its own cycle
  SAME_CYCLE_ISSUE: true;
  -- a read sees the write that enters in the same cycle
  SAME_CYCLE_ENTRY: true;
  -- a write entry is not freed in a cycle in which a new read forwards from it
  FREE_GUARD: true;

type
  Port: 0..NPORT-1;
  Rd: 0..NRD-1;
  Wr: 0..NWR-1;
  CopySlot: 0..NCOPY-1;
  Lane: 0..1;
  Txn: 0..NTXN-1;
  Val: 0..NTXN;
  Age: 0..NWR-1;
  Data: array [Lane] of Val;

  WrState: enum { W_FREE, W_ALLOC, W_LIVE };
  QuiesceState: enum { Q_OFF, Q_REQ, Q_ON };

  RdEntry: record
    valid: boolean;
    dep: array [Wr] of boolean;
    fwd: boolean;
    src: Wr;
    txn: Txn;
    exp: Data;
  end;

  WrEntry: record
    state: WrState;
    full: boolean;
    issued: boolean;
    sup: boolean;
    dep_r: array [Rd] of boolean;
    dep_w: array [Wr] of boolean;
    txn: Txn;
    age: Age;
  end;

  Copy: record
    valid: boolean;
    src: Wr;
    txn: Txn;
    exp: Data;
  end;

var
  rq: array [Rd] of RdEntry;
  wq: array [Wr] of WrEntry;
  wbuf: array [Wr] of Data;
  wr_out: array [Wr] of boolean;
  fwd_out: array [Wr] of 0..NCOPY;
  copies: array [CopySlot] of Copy;
  dram: Data;
  gold: Data;
  ops: array [Port] of 0..NOPS0;
  rd_done: array [Txn] of boolean;
  wr_issued: array [Txn] of boolean;
  b_sent: array [Txn] of boolean;
  is_read: array [Txn] of boolean;
  quiesce: QuiesceState;
  quiesce_used: boolean;

function budget(p: Port): 0..NOPS0;
begin
  if p = 0 then
    return NOPS0;
  else
    return NOPS1;
  endif;
end;

function txn_of(p: Port): Txn;
begin
  if p = 0 then
    return ops[0];
  else
    return NOPS0 + ops[1];
  endif;
end;

function rd_blocked(e: Rd): boolean;
begin
  return exists w: Wr do rq[e].dep[w] endexists;
end;

function wr_blocked(w: Wr): boolean;
begin
  return (exists e: Rd do wq[w].dep_r[e] endexists)
       | (exists v: Wr do wq[w].dep_w[v] endexists);
end;

function free_rd(): boolean;
begin
  return exists e: Rd do !rq[e].valid endexists;
end;

function free_wr(): boolean;
begin
  return exists w: Wr do wq[w].state = W_FREE endexists;
end;

function free_copy(): boolean;
begin
  return exists c: CopySlot do !copies[c].valid endexists;
end;

function transfers_busy(): boolean;
begin
  return (exists w: Wr do wr_out[w] endexists)
       | (exists c: CopySlot do copies[c].valid endexists);
end;

procedure clear_rd(e: Rd);
begin
  rq[e].valid := false;
  for w: Wr do
    rq[e].dep[w] := false;
  endfor;
  rq[e].fwd := false;
  undefine rq[e].src;
  undefine rq[e].txn;
  undefine rq[e].exp;
end;

procedure clear_wr(w: Wr);
begin
  wq[w].state := W_FREE;
  undefine wq[w].full;
  wq[w].issued := false;
  wq[w].sup := false;
  for e: Rd do
    wq[w].dep_r[e] := false;
  endfor;
  for v: Wr do
    wq[w].dep_w[v] := false;
  endfor;
  undefine wq[w].txn;
  undefine wq[w].age;
  undefine wbuf[w];
end;

procedure clear_copy(c: CopySlot);
begin
  copies[c].valid := false;
  undefine copies[c].src;
  undefine copies[c].txn;
  undefine copies[c].exp;
end;

procedure reset_all();
begin
  for e: Rd do
    clear_rd(e);
  endfor;
  for w: Wr do
    clear_wr(w);
    wr_out[w] := false;
    fwd_out[w] := 0;
  endfor;
  for c: CopySlot do
    clear_copy(c);
  endfor;
  for l: Lane do
    dram[l] := 0;
    gold[l] := 0;
  endfor;
  for p: Port do
    ops[p] := 0;
  endfor;
  for t: Txn do
    rd_done[t] := false;
    wr_issued[t] := false;
    b_sent[t] := false;
    undefine is_read[t];
  endfor;
  quiesce := Q_OFF;
  quiesce_used := false;
end;

startstate "empty queue"
begin
  reset_all();
end;

-- One clock cycle. Choices: rs = 0 or a port whose read chunk is granted; ws = 0 or a
-- port and strobe kind whose write beat is granted; iss = 0, a read entry or a write
-- entry that the scheduler issues; dp = 0, a write entry whose data goes to the PHY, or
-- a forward copy that completes.
ruleset rs: 0..NPORT; ws: 0..2*NPORT; iss: 0..NRD+NWR; dp: 0..NWR+NCOPY do
rule "cycle"
  (rs = 0 | (ops[rs-1] < budget(rs-1) & free_rd()))
  & (ws = 0 | (ops[(ws-1)/2] < budget((ws-1)/2) & free_wr()))
  & (rs = 0 | ws = 0 | rs-1 != (ws-1)/2 | ops[rs-1] + 2 <= budget(rs-1))
  & (iss = 0
     | (iss <= NRD & quiesce = Q_OFF & rq[iss-1].valid & !rd_blocked(iss-1)
        & (!rq[iss-1].fwd | free_copy()))
     | (iss > NRD & quiesce = Q_OFF & wq[iss-NRD-1].state = W_LIVE
        & !wq[iss-NRD-1].issued & !wr_blocked(iss-NRD-1)))
  & (dp = 0
     | (dp <= NWR & wr_out[dp-1])
     | (dp > NWR & copies[dp-NWR-1].valid))
==>
var
  old_rq: array [Rd] of RdEntry;
  old_wq: array [Wr] of WrEntry;
  issue_rd: boolean;
  issue_wr: boolean;
  ir: Rd;
  iw: Wr;
  enter_wr: boolean;
  ew: Wr;
  freeing: array [Wr] of boolean;
  new_rd: boolean;
  ne: Rd;
  nr_fwd: boolean;
  nr_src: Wr;
  nr_dep: array [Wr] of boolean;
  nr_exp: Data;
  nr_txn: Txn;
  match: boolean;
  mw: Wr;
  nw: Wr;
  t: Txn;
  older: 0..NWR;
  p: Port;
  found: boolean;
begin
  old_rq := rq;
  old_wq := wq;

  -- events of this cycle
  issue_rd := (iss != 0 & iss <= NRD);
  issue_wr := (iss > NRD);
  if issue_rd then ir := iss - 1; endif;
  if issue_wr then iw := iss - NRD - 1; endif;

  enter_wr := false;
  for w: Wr do
    if old_wq[w].state = W_ALLOC then
      enter_wr := true;
      ew := w;
    endif;
  endfor;

  -- frees from the registered tables
  for w: Wr do
    freeing[w] := old_wq[w].state = W_LIVE & old_wq[w].issued & !wr_out[w]
                  & fwd_out[w] = 0
                  & !(exists e: Rd do old_rq[e].valid & old_rq[e].fwd & old_rq[e].src = w endexists);
  endfor;

  -- write entering: golden order first, then its own hazards
  if enter_wr then
    for l: Lane do
      if old_wq[ew].full | l = 0 then
        gold[l] := old_wq[ew].txn + 1;
      endif;
    endfor;
    for e: Rd do
      wq[ew].dep_r[e] := old_rq[e].valid & !(SAME_CYCLE_ISSUE & issue_rd & ir = e);
    endfor;
    older := 0;
    for v: Wr do
      wq[ew].dep_w[v] := v != ew & old_wq[v].state = W_LIVE & !old_wq[v].issued
                         & !(SAME_CYCLE_ISSUE & issue_wr & iw = v);
      if v != ew & old_wq[v].state = W_LIVE then
        wq[v].sup := true;
        older := older + 1;
      endif;
    endfor;
    wq[ew].state := W_LIVE;
    wq[ew].age := older;
    t := old_wq[ew].txn;
    assert !b_sent[t] "write completed twice";
    b_sent[t] := true;
  endif;

  -- read entering: raw match against the youngest live write
  new_rd := (rs != 0);
  if new_rd then
    p := rs - 1;
    nr_txn := txn_of(p);
    ops[p] := ops[p] + 1;
    is_read[nr_txn] := true;
    found := false;
    for e: Rd do
      if !found & !old_rq[e].valid then
        ne := e;
        found := true;
      endif;
    endfor;

    match := false;
    if SAME_CYCLE_ENTRY & enter_wr then
      match := true;
      mw := ew;
    else
      for w: Wr do
        if old_wq[w].state = W_LIVE & !old_wq[w].sup then
          match := true;
          mw := w;
        endif;
      endfor;
    endif;

    nr_fwd := false;
    for w: Wr do
      nr_dep[w] := false;
    endfor;
    if match then
      if old_wq[mw].full then
        nr_fwd := true;
        nr_src := mw;
        if FREE_GUARD then
          freeing[mw] := false;
        endif;
      else
        nr_dep[mw] := !old_wq[mw].issued & !(SAME_CYCLE_ISSUE & issue_wr & iw = mw);
      endif;
    endif;
    nr_exp := gold;
  endif;

  -- issue
  if issue_rd then
    t := old_rq[ir].txn;
    if old_rq[ir].fwd then
      found := false;
      for c: CopySlot do
        if !found & !copies[c].valid then
          copies[c].valid := true;
          copies[c].src := old_rq[ir].src;
          copies[c].txn := t;
          copies[c].exp := old_rq[ir].exp;
          found := true;
        endif;
      endfor;
      fwd_out[old_rq[ir].src] := fwd_out[old_rq[ir].src] + 1;
    else
      assert !rd_done[t] "read completed twice";
      assert dram = old_rq[ir].exp "read returned data other than the latest write before it";
      rd_done[t] := true;
    endif;
    clear_rd(ir);
    for w: Wr do
      if old_wq[w].state = W_LIVE then
        wq[w].dep_r[ir] := false;
      endif;
    endfor;
  endif;

  if issue_wr then
    t := old_wq[iw].txn;
    assert !wr_issued[t] "write issued twice";
    assert !(exists v: Wr do v != iw & old_wq[v].state = W_LIVE & !old_wq[v].issued
             & old_wq[v].age < old_wq[iw].age endexists) "writes issued out of entry order";
    wr_issued[t] := true;
    for l: Lane do
      if old_wq[iw].full | l = 0 then
        dram[l] := wbuf[iw][l];
      endif;
    endfor;
    wq[iw].issued := true;
    wr_out[iw] := true;
    for e: Rd do
      if old_rq[e].valid then
        rq[e].dep[iw] := false;
      endif;
    endfor;
    for v: Wr do
      if old_wq[v].state = W_LIVE then
        wq[v].dep_w[iw] := false;
      endif;
    endfor;
  endif;

  -- data path
  if dp != 0 & dp <= NWR then
    nw := dp - 1;
    assert wq[nw].state = W_LIVE & wq[nw].issued "write data sent for a freed entry";
    assert wbuf[nw][0] = wq[nw].txn + 1 "write buffer overwritten before its data went out";
    wr_out[nw] := false;
  endif;
  if dp > NWR then
    t := copies[dp-NWR-1].txn;
    nw := copies[dp-NWR-1].src;
    assert !rd_done[t] "read completed twice";
    if isundefined(wbuf[nw][0]) then
      error "forward copied from a freed write entry";
    endif;
    assert wbuf[nw] = copies[dp-NWR-1].exp
      "forward copied data other than the latest write before the read";
    rd_done[t] := true;
    fwd_out[nw] := fwd_out[nw] - 1;
    clear_copy(dp-NWR-1);
  endif;

  -- frees take effect at the edge, and younger live writes move up in age
  for w: Wr do
    if freeing[w] then
      for v: Wr do
        if v != w & wq[v].state = W_LIVE & wq[v].age > wq[w].age then
          wq[v].age := wq[v].age - 1;
        endif;
      endfor;
      clear_wr(w);
    endif;
  endfor;

  -- read entry written
  if new_rd then
    rq[ne].valid := true;
    rq[ne].dep := nr_dep;
    rq[ne].fwd := nr_fwd;
    if nr_fwd then
      rq[ne].src := nr_src;
    endif;
    rq[ne].txn := nr_txn;
    rq[ne].exp := nr_exp;
  endif;

  -- write beat allocates an entry registered free at the start of the cycle
  if ws != 0 then
    p := (ws - 1) / 2;
    t := txn_of(p);
    ops[p] := ops[p] + 1;
    is_read[t] := false;
    found := false;
    for w: Wr do
      if !found & old_wq[w].state = W_FREE then
        nw := w;
        found := true;
      endif;
    endfor;
    wq[nw].state := W_ALLOC;
    wq[nw].full := ((ws - 1) % 2 = 0);
    wq[nw].issued := false;
    wq[nw].sup := false;
    wbuf[nw][0] := t + 1;
    if wq[nw].full then
      wbuf[nw][1] := t + 1;
    else
      wbuf[nw][1] := 0;
    endif;
    wq[nw].txn := t;
  endif;
end;
endruleset;

rule "sequencer requests quiesce"
  quiesce = Q_OFF & !quiesce_used
==>
begin
  quiesce := Q_REQ;
  quiesce_used := true;
end;

rule "scheduler grants quiesce"
  quiesce = Q_REQ & !transfers_busy()
==>
begin
  quiesce := Q_ON;
end;

rule "sequencer releases"
  quiesce = Q_ON
==>
begin
  quiesce := Q_OFF;
end;

-- all work done: check the final contents and start again, so that only a real hang
-- is left without a way forward
rule "all transactions complete"
  (forall p: Port do ops[p] = budget(p) endforall)
  & (forall e: Rd do !rq[e].valid endforall)
  & (forall w: Wr do wq[w].state = W_FREE endforall)
  & !transfers_busy()
  & quiesce = Q_OFF
==>
begin
  for t: Txn do
    assert (is_read[t] & rd_done[t]) | (!is_read[t] & wr_issued[t] & b_sent[t])
      "transaction lost";
  endfor;
  assert dram = gold "memory differs from the last write in entry order";
  reset_all();
end;

invariant "read entry waits only on a live write"
  forall e: Rd do
    rq[e].valid -> forall w: Wr do rq[e].dep[w] -> wq[w].state = W_LIVE endforall
  endforall;

invariant "forward source is live"
  forall e: Rd do
    (rq[e].valid & rq[e].fwd) -> wq[rq[e].src].state = W_LIVE
  endforall;

invariant "at most one write per chunk takes new matches"
  forall v: Wr do forall w: Wr do
    (v != w & wq[v].state = W_LIVE & wq[w].state = W_LIVE) -> (wq[v].sup | wq[w].sup)
  endforall endforall;
