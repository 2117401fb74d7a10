-- Messages are delivered in any order, and a receiver that does not expect a message
-- in its state raises an error. A transaction has at most one message in flight, so the
-- network is kept per transaction and per write entry.

-- Transactions, read entries and write entries are scalarsets. The model keeps no state
-- per port, so which port sent a transaction is not recorded, and a free entry holds no
-- defined field, so taking the first free entry loses no state.

const
  NTXN: 4;
  NRD: 2;
  NWR: 2;

type
  Txn: scalarset(NTXN);
  Rd: scalarset(NRD);
  Wr: scalarset(NWR);
  Lane: 0..1;
  Age: 0..NWR-1;

  -- a lane holds the device's initial value or the value of one write
  Value: record
    written: boolean;
    txn: Txn;
  end;
  Data: array [Lane] of Value;

  TxnMsg: enum {
    T_NONE,
    RD_REQ,     -- port to queue: read chunk, sent with a read credit
    WR_BEAT,    -- port to queue: write chunk, sent with a write credit
    B_RESP,     -- queue to port: write entered
    RD_CMD,     -- scheduler to port: read issued, device data on its way back
    FWD_CMD,    -- scheduler to data path: forward issued, copy from the buffer
    RD_DATA     -- data path to port: read data
  };

  EntryMsg: enum {
    E_NONE,
    WR_CMD,     -- scheduler to data path: write issued, send the buffer
    PEND_CLR    -- data path to queue: write data gone to the phy
  };

  QuiesceMsg: enum {
    Q_NONE,
    Q_REQ,      -- sequencer to scheduler
    Q_GNT,      -- scheduler to sequencer
    Q_REL       -- sequencer to scheduler
  };

  -- a write is done once it is both acknowledged and issued, in either order
  TxnState: enum { T_IDLE, T_READ, T_WRITE, T_ISSUED, T_ACKED, T_DONE };
  WrState: enum { W_FREE, W_ALLOC, W_LIVE };
  SchedState: enum { S_RUN, S_STOP, S_GRANTED };
  SeqState: enum { SQ_IDLE, SQ_WAIT, SQ_OWNS, SQ_DONE };

  RdEntry: record
    valid: boolean;
    dep: array [Wr] of boolean;
    fwd: boolean;
    src: Wr;
    txn: Txn;
  end;

  -- age counts the live writes entered before this one, so it stays canonical
  WrEntry: record
    state: WrState;
    full: boolean;
    issued: boolean;
    sup: boolean;
    dep_r: array [Rd] of boolean;
    dep_w: array [Wr] of boolean;
    txn: Txn;
    age: Age;
    wr_out: boolean;
    fwd_out: 0..NTXN;
  end;

var
  -- network
  tmsg: array [Txn] of TxnMsg;
  tfull: array [Txn] of boolean;
  tsrc: array [Txn] of Wr;
  tdata: array [Txn] of Data;
  emsg: array [Wr] of EntryMsg;
  edata: array [Wr] of Data;
  fwd_done: array [Wr] of 0..NTXN;
  qmsg: QuiesceMsg;

  -- ports
  tstate: array [Txn] of TxnState;
  rd_credit: 0..NRD;
  wr_credit: 0..NWR;

  -- queue
  rq: array [Rd] of RdEntry;
  wq: array [Wr] of WrEntry;

  -- data path and device
  wbuf: array [Wr] of Data;
  dram: Data;
  inflight: 0..NTXN;

  -- scheduler and sequencer
  sched: SchedState;
  seq: SeqState;

  -- reference
  gold: Data;
  expect: array [Txn] of Data;

function rd_blocked(e: Rd): boolean;
begin
  return exists w: Wr do rq[e].dep[w] endexists;
end;

function wr_blocked(w: Wr): boolean;
begin
  return (exists e: Rd do wq[w].dep_r[e] endexists)
       | (exists v: Wr do wq[w].dep_w[v] endexists);
end;

procedure put_txn(t: Txn; m: TxnMsg);
begin
  assert tmsg[t] = T_NONE "second message in flight for one transaction";
  tmsg[t] := m;
end;

procedure take_txn(t: Txn);
begin
  tmsg[t] := T_NONE;
  undefine tfull[t];
  undefine tsrc[t];
  undefine tdata[t];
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
  wq[w].wr_out := false;
  wq[w].fwd_out := 0;
  undefine wbuf[w];
end;

procedure reset_all();
begin
  for t: Txn do
    take_txn(t);
    tstate[t] := T_IDLE;
    undefine expect[t];
  endfor;
  for w: Wr do
    emsg[w] := E_NONE;
    undefine edata[w];
    fwd_done[w] := 0;
    clear_wr(w);
  endfor;
  qmsg := Q_NONE;
  rd_credit := NRD;
  wr_credit := NWR;
  for e: Rd do
    clear_rd(e);
  endfor;
  for l: Lane do
    dram[l].written := false;
    undefine dram[l].txn;
  endfor;
  gold := dram;
  inflight := 0;
  sched := S_RUN;
  seq := SQ_IDLE;
end;

startstate "empty queue"
begin
  reset_all();
end;

-- ports

ruleset t: Txn do
  rule "port sends a read"
    tstate[t] = T_IDLE & rd_credit > 0
  ==>
  begin
    rd_credit := rd_credit - 1;
    tstate[t] := T_READ;
    put_txn(t, RD_REQ);
  end;

  ruleset full: boolean do
    rule "port sends a write"
      tstate[t] = T_IDLE & wr_credit > 0
    ==>
    begin
      wr_credit := wr_credit - 1;
      tstate[t] := T_WRITE;
      put_txn(t, WR_BEAT);
      tfull[t] := full;
    end;
  endruleset;

  rule "port receives"
    tmsg[t] = B_RESP | tmsg[t] = RD_DATA | tmsg[t] = RD_CMD
  ==>
  begin
    if tmsg[t] = B_RESP then
      if tstate[t] = T_WRITE then
        tstate[t] := T_ACKED;
      elsif tstate[t] = T_ISSUED then
        tstate[t] := T_DONE;
      else
        error "write response for a transaction that is not an outstanding write";
      endif;
    else
      if tstate[t] != T_READ then
        error "read data for a transaction that is not an outstanding read";
      endif;
      assert tdata[t] = expect[t] "read returned data other than the latest write before it";
      undefine expect[t];
      if tmsg[t] = RD_CMD then
        inflight := inflight - 1;
      endif;
      tstate[t] := T_DONE;
    endif;
    take_txn(t);
  end;
endruleset;

-- queue: entry and hazard checks

ruleset t: Txn do
  rule "queue takes a read"
    tmsg[t] = RD_REQ
  ==>
  var
    e: Rd;
    found: boolean;
    match: boolean;
    mw: Wr;
  begin
    found := false;
    for r: Rd do
      if !found & !rq[r].valid then
        e := r;
        found := true;
      endif;
    endfor;
    if !found then
      error "read request without a free entry";
    endif;

    match := false;
    for w: Wr do
      if wq[w].state = W_LIVE & !wq[w].sup then
        match := true;
        mw := w;
      endif;
    endfor;

    rq[e].valid := true;
    rq[e].txn := t;
    if match then
      if wq[mw].full then
        rq[e].fwd := true;
        rq[e].src := mw;
      else
        rq[e].dep[mw] := !wq[mw].issued;
      endif;
    endif;
    expect[t] := gold;
    take_txn(t);
  end;

  rule "queue takes a write"
    tmsg[t] = WR_BEAT
  ==>
  var
    w: Wr;
    found: boolean;
  begin
    found := false;
    for v: Wr do
      if !found & wq[v].state = W_FREE then
        w := v;
        found := true;
      endif;
    endfor;
    if !found then
      error "write without a free entry";
    endif;
    wq[w].state := W_ALLOC;
    wq[w].full := tfull[t];
    wq[w].txn := t;
    wbuf[w][0].written := true;
    wbuf[w][0].txn := t;
    if tfull[t] then
      wbuf[w][1] := wbuf[w][0];
    endif;
    take_txn(t);
  end;
endruleset;

-- a write is entered after its last beat, so reads may pass it until then
ruleset w: Wr do
  rule "queue enters a write"
    wq[w].state = W_ALLOC
  ==>
  var
    older: 0..NWR;
  begin
    for l: Lane do
      if wq[w].full | l = 0 then
        gold[l] := wbuf[w][l];
      endif;
    endfor;
    for e: Rd do
      wq[w].dep_r[e] := rq[e].valid;
    endfor;
    older := 0;
    for u: Wr do
      if u != w & wq[u].state = W_LIVE then
        wq[w].dep_w[u] := !wq[u].issued;
        wq[u].sup := true;
        older := older + 1;
      endif;
    endfor;
    wq[w].state := W_LIVE;
    wq[w].age := older;
    put_txn(wq[w].txn, B_RESP);
  end;

  rule "queue frees a write"
    wq[w].state = W_LIVE & wq[w].issued & !wq[w].wr_out & wq[w].fwd_out = 0
    & !(exists e: Rd do rq[e].valid & rq[e].fwd & rq[e].src = w endexists)
  ==>
  begin
    for v: Wr do
      if wq[v].state = W_LIVE & wq[v].age > wq[w].age then
        wq[v].age := wq[v].age - 1;
      endif;
    endfor;
    clear_wr(w);
    wr_credit := wr_credit + 1;
  end;

  rule "queue receives write data done"
    emsg[w] = PEND_CLR
  ==>
  begin
    if wq[w].state != W_LIVE | !wq[w].issued | !wq[w].wr_out then
      error "write data done for an entry that is not sending";
    endif;
    wq[w].wr_out := false;
    emsg[w] := E_NONE;
  end;

  rule "queue receives forward done"
    fwd_done[w] > 0
  ==>
  begin
    if wq[w].state != W_LIVE | wq[w].fwd_out = 0 then
      error "forward done for an entry that holds no forward";
    endif;
    wq[w].fwd_out := wq[w].fwd_out - 1;
    fwd_done[w] := fwd_done[w] - 1;
  end;
endruleset;

-- scheduler: an issue and the queue update are one step, as at the clock edge

ruleset e: Rd do
  rule "scheduler issues a read"
    sched = S_RUN & rq[e].valid & !rd_blocked(e)
  ==>
  var
    t: Txn;
    w: Wr;
  begin
    t := rq[e].txn;
    if rq[e].fwd then
      w := rq[e].src;
      wq[w].fwd_out := wq[w].fwd_out + 1;
      put_txn(t, FWD_CMD);
      tsrc[t] := w;
    else
      put_txn(t, RD_CMD);
      tdata[t] := dram;
    endif;
    inflight := inflight + 1;
    for v: Wr do
      wq[v].dep_r[e] := false;
    endfor;
    clear_rd(e);
    rd_credit := rd_credit + 1;
  end;
endruleset;

ruleset w: Wr do
  rule "scheduler issues a write"
    sched = S_RUN & wq[w].state = W_LIVE & !wq[w].issued & !wr_blocked(w)
  ==>
  var
    t: Txn;
  begin
    t := wq[w].txn;
    if tstate[t] = T_WRITE then
      tstate[t] := T_ISSUED;
    elsif tstate[t] = T_ACKED then
      tstate[t] := T_DONE;
    else
      error "write issued twice";
    endif;
    assert !(exists v: Wr do v != w & wq[v].state = W_LIVE & !wq[v].issued
             & wq[v].age < wq[w].age endexists) "writes issued out of entry order";
    for l: Lane do
      if wq[w].full | l = 0 then
        dram[l] := wbuf[w][l];
      endif;
    endfor;
    wq[w].issued := true;
    wq[w].wr_out := true;
    for r: Rd do
      rq[r].dep[w] := false;
    endfor;
    for v: Wr do
      wq[v].dep_w[w] := false;
    endfor;
    assert emsg[w] = E_NONE "write data message still in flight for a reused entry";
    emsg[w] := WR_CMD;
    edata[w] := wbuf[w];
    inflight := inflight + 1;
  end;
endruleset;

-- data path

ruleset w: Wr do
  rule "data path sends write data"
    emsg[w] = WR_CMD
  ==>
  begin
    if wq[w].state != W_LIVE | !wq[w].issued | !wq[w].wr_out then
      error "write data for an entry that is not waiting for it";
    endif;
    assert wbuf[w] = edata[w] "write buffer changed before its data went out";
    emsg[w] := PEND_CLR;
    undefine edata[w];
    inflight := inflight - 1;
  end;
endruleset;

ruleset t: Txn do
  rule "data path copies a forward"
    tmsg[t] = FWD_CMD
  ==>
  var
    w: Wr;
  begin
    w := tsrc[t];
    if wq[w].state != W_LIVE | wq[w].fwd_out = 0 then
      error "forward copy from an entry that is not held for it";
    endif;
    take_txn(t);
    put_txn(t, RD_DATA);
    tdata[t] := wbuf[w];
    fwd_done[w] := fwd_done[w] + 1;
    inflight := inflight - 1;
  end;
endruleset;

-- quiesce

rule "sequencer requests quiesce"
  seq = SQ_IDLE
==>
begin
  seq := SQ_WAIT;
  assert qmsg = Q_NONE "quiesce channel busy";
  qmsg := Q_REQ;
end;

rule "scheduler receives a quiesce request"
  qmsg = Q_REQ
==>
begin
  if sched != S_RUN then
    error "quiesce request while not running";
  endif;
  sched := S_STOP;
  qmsg := Q_NONE;
end;

rule "scheduler grants after the data transfers"
  sched = S_STOP & inflight = 0 & qmsg = Q_NONE
==>
begin
  sched := S_GRANTED;
  qmsg := Q_GNT;
end;

rule "sequencer receives the grant"
  qmsg = Q_GNT
==>
begin
  if seq != SQ_WAIT then
    error "grant without a request";
  endif;
  seq := SQ_OWNS;
  qmsg := Q_NONE;
end;

rule "sequencer releases"
  seq = SQ_OWNS
==>
begin
  seq := SQ_DONE;
  qmsg := Q_REL;
end;

rule "scheduler receives the release"
  qmsg = Q_REL
==>
begin
  if sched != S_GRANTED then
    error "release without a grant";
  endif;
  sched := S_RUN;
  qmsg := Q_NONE;
end;

-- all work done: check the final contents and start again, so that only a real hang
-- is left without a way forward
rule "all transactions complete"
  (forall t: Txn do tstate[t] != T_IDLE & tmsg[t] = T_NONE endforall)
  & (forall e: Rd do !rq[e].valid endforall)
  & (forall w: Wr do wq[w].state = W_FREE & emsg[w] = E_NONE & fwd_done[w] = 0 endforall)
  & qmsg = Q_NONE & sched = S_RUN & seq = SQ_DONE
==>
begin
  for t: Txn do
    assert tstate[t] = T_DONE "transaction lost";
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

invariant "no command while the sequencer owns the bus"
  seq = SQ_OWNS -> (sched = S_GRANTED & inflight = 0);
