-- SA cache messages: fill, write-back, lease write, flush, install, reset

const
  NSA: 2;
  NLINE: 2;
  MAXSEND: 3;
  STEP: 2;
  LOWMARK: 1;
  WQLEN: 3;
  MAXRESET: 1;
  MAXNUM: 12;
  MAXFAULT: 1;

type
  sa_t: 0..NSA-1;
  line_t: 0..NLINE-1;
  num_t: 0..MAXNUM;
  wq_idx_t: 0..WQLEN-1;
  wq_cnt_t: 0..WQLEN;
  line_state_t: enum { L_INV, L_FILL, L_LEASE, L_VALID };
  wkind_t: enum { W_LEASE, W_EVICT, W_FLUSH };

  ctx_t: record
    seq: num_t;
    lease: num_t;
    co: boolean;
  end;

  line_rec_t: record
    st: line_state_t;
    sa: sa_t;
    seq: num_t;
    lease: num_t;
    dirty: boolean;
    unflushed: boolean;
    lease_busy: boolean;
    rd_sent: boolean;
    rd_data: ctx_t;
  end;

  wr_rec_t: record
    sa: sa_t;
    line: line_t;
    kind: wkind_t;
    data: ctx_t;
    owner_live: boolean;
  end;

var
  mem: array [sa_t] of ctx_t;
  line: array [line_t] of line_rec_t;
  wq: array [wq_idx_t] of wr_rec_t;
  wq_n: wq_cnt_t;
  bq: array [wq_idx_t] of wr_rec_t;
  bq_err: array [wq_idx_t] of boolean;
  bq_n: wq_cnt_t;
  pend: array [sa_t] of boolean;
  installed: array [sa_t] of boolean;
  sent_max: array [sa_t] of num_t;
  resets: 0..MAXRESET;
  faults: 0..MAXFAULT;

-- Queue helpers

function sa_cached(s: sa_t): boolean;
begin
  for l: line_t do
    if line[l].st != L_INV & line[l].sa = s then
      return true;
    endif;
  endfor;
  return false;
end;

function sa_write_outstanding(s: sa_t): boolean;
begin
  for i: wq_idx_t do
    if i < wq_n & wq[i].sa = s then
      return true;
    endif;
    if i < bq_n & bq[i].sa = s then
      return true;
    endif;
  endfor;
  return false;
end;

procedure push_write(s: sa_t; l: line_t; k: wkind_t; sq: num_t; ls: num_t; co: boolean);
begin
  assert wq_n < WQLEN "write queue overflow";
  wq[wq_n].sa := s;
  wq[wq_n].line := l;
  wq[wq_n].kind := k;
  wq[wq_n].data.seq := sq;
  wq[wq_n].data.lease := ls;
  wq[wq_n].data.co := co;
  wq[wq_n].owner_live := true;
  wq_n := wq_n + 1;
end;

procedure pop_wq();
begin
  for i: wq_idx_t do
    if i + 1 < wq_n then
      wq[i] := wq[i + 1];
    endif;
  endfor;
  wq_n := wq_n - 1;
  undefine wq[wq_n];
end;

procedure pop_bq();
begin
  for i: wq_idx_t do
    if i + 1 < bq_n then
      bq[i] := bq[i + 1];
      bq_err[i] := bq_err[i + 1];
    endif;
  endfor;
  bq_n := bq_n - 1;
  undefine bq[bq_n];
  bq_err[bq_n] := false;
end;

procedure free_line(l: line_t);
begin
  line[l].st := L_INV;
  undefine line[l].sa;
  line[l].seq := 0;
  line[l].lease := 0;
  line[l].dirty := false;
  line[l].unflushed := false;
  line[l].lease_busy := false;
  line[l].rd_sent := false;
  undefine line[l].rd_data;
end;

-- Orphan the pending responses of a line that is being reused
procedure orphan_writes(l: line_t);
begin
  for i: wq_idx_t do
    if i < wq_n & wq[i].line = l then
      wq[i].owner_live := false;
    endif;
    if i < bq_n & bq[i].line = l then
      bq[i].owner_live := false;
    endif;
  endfor;
end;

procedure fault_sa(s: sa_t);
begin
  installed[s] := false;
  pend[s] := false;
  for l: line_t do
    if line[l].st != L_INV & line[l].sa = s then
      orphan_writes(l);
      free_line(l);
    endif;
  endfor;
end;

startstate
begin
  for s: sa_t do
    mem[s].seq := 0;
    mem[s].lease := 0;
    mem[s].co := false;
    pend[s] := false;
    installed[s] := true;
    sent_max[s] := 0;
  endfor;
  for l: line_t do
    free_line(l);
  endfor;
  for i: wq_idx_t do
    undefine wq[i];
    undefine bq[i];
    bq_err[i] := false;
  endfor;
  wq_n := 0;
  bq_n := 0;
  resets := 0;
  faults := 0;
end;

-- Packet arrival
ruleset s: sa_t do
  rule "packet arrives"
    installed[s] & !pend[s] & sent_max[s] < MAXSEND
  ==>
  begin
    pend[s] := true;
  end;
endruleset;

-- Miss: take a free line or evict an idle one
ruleset s: sa_t; l: line_t do
  rule "miss allocates line"
    pend[s] & !sa_cached(s) & wq_n < WQLEN &
    (line[l].st = L_INV | (line[l].st = L_VALID & !line[l].lease_busy))
  ==>
  begin
    if line[l].st = L_VALID & line[l].dirty then
      push_write(line[l].sa, l, W_EVICT, line[l].seq, line[l].lease, false);
      wq[wq_n - 1].owner_live := false;
    endif;
    orphan_writes(l);
    free_line(l);
    line[l].st := L_FILL;
    line[l].sa := s;
  end;
endruleset;

-- Fill read waits for every write of the SA
ruleset l: line_t do
  rule "fill read issued"
    line[l].st = L_FILL & !line[l].rd_sent & !sa_write_outstanding(line[l].sa)
  ==>
  begin
    line[l].rd_sent := true;
    line[l].rd_data := mem[line[l].sa];
  end;
endruleset;

-- Fill data returns and the lease is written
ruleset l: line_t do
  rule "fill data returns"
    line[l].st = L_FILL & line[l].rd_sent & wq_n < WQLEN
  ==>
  var start: num_t;
  begin
    if line[l].rd_data.co then
      start := line[l].rd_data.lease;
    else
      start := line[l].rd_data.seq;
    endif;
    assert start + STEP <= MAXNUM "sequence range too small";
    line[l].seq := start;
    line[l].lease := start;
    line[l].dirty := true;
    line[l].rd_sent := false;
    undefine line[l].rd_data;
    line[l].st := L_LEASE;
    line[l].lease_busy := true;
    push_write(line[l].sa, l, W_LEASE, start, start + STEP, true);
  end;
endruleset;

-- Dispatch assigns the next number
ruleset l: line_t do
  rule "packet dispatched"
    line[l].st = L_VALID & pend[line[l].sa] & line[l].seq + 1 <= line[l].lease
  ==>
  var s: sa_t;
  begin
    s := line[l].sa;
    assert line[l].seq + 1 > sent_max[s] "sequence number sent twice";
    line[l].seq := line[l].seq + 1;
    sent_max[s] := line[l].seq;
    line[l].dirty := true;
    line[l].unflushed := true;
    pend[s] := false;
  end;
endruleset;

-- Lease renewal ahead of need
ruleset l: line_t do
  rule "lease renewal issued"
    line[l].st = L_VALID & !line[l].lease_busy & wq_n < WQLEN &
    line[l].lease - line[l].seq <= LOWMARK & line[l].lease + STEP <= MAXNUM
  ==>
  begin
    line[l].lease_busy := true;
    push_write(line[l].sa, l, W_LEASE, line[l].seq, line[l].lease + STEP, true);
  end;
endruleset;

-- Flush waits for a lease write in flight
ruleset l: line_t do
  rule "flush issued"
    line[l].st = L_VALID & !line[l].lease_busy & line[l].unflushed & wq_n < WQLEN
  ==>
  begin
    push_write(line[l].sa, l, W_FLUSH, line[l].seq, line[l].lease, true);
    line[l].unflushed := false;
  end;
endruleset;

-- Memory applies the oldest write
rule "memory applies write"
  wq_n > 0 & bq_n < WQLEN
==>
begin
  mem[wq[0].sa] := wq[0].data;
  bq[bq_n] := wq[0];
  bq_err[bq_n] := false;
  bq_n := bq_n + 1;
  pop_wq();
end;

rule "memory rejects write"
  wq_n > 0 & bq_n < WQLEN & faults < MAXFAULT
==>
begin
  faults := faults + 1;
  bq[bq_n] := wq[0];
  bq_err[bq_n] := true;
  bq_n := bq_n + 1;
  pop_wq();
end;

-- B response reaches the cache
rule "write response"
  bq_n > 0
==>
var l: line_t;
var s: sa_t;
begin
  l := bq[0].line;
  s := bq[0].sa;
  if bq_err[0] then
    fault_sa(s);
  elsif bq[0].kind = W_LEASE & bq[0].owner_live then
    if !(line[l].st != L_INV & line[l].sa = s & line[l].lease_busy) then
      error "lease response not expected by the line";
    endif;
    line[l].lease := bq[0].data.lease;
    line[l].lease_busy := false;
    if line[l].st = L_LEASE then
      line[l].st := L_VALID;
    endif;
  endif;
  pop_bq();
end;

-- Host reinstalls a faulted or reset SA
ruleset s: sa_t do
  rule "install"
    !installed[s]
  ==>
  begin
    for l: line_t do
      if line[l].st != L_INV & line[l].sa = s then
        orphan_writes(l);
        free_line(l);
      endif;
    endfor;
    installed[s] := true;
  end;
endruleset;

-- Block reset through the isolation bridge
ruleset full: wq_cnt_t; torn: boolean do
  rule "block reset"
    resets < MAXRESET & full <= wq_n & (!torn | full < wq_n)
  ==>
  begin
    for i: wq_idx_t do
      if i < full then
        mem[wq[i].sa] := wq[i].data;
      endif;
    endfor;
    if torn then
      mem[wq[full].sa].seq := wq[full].data.seq;
      mem[wq[full].sa].lease := wq[full].data.lease;
    endif;
    for i: wq_idx_t do
      undefine wq[i];
      undefine bq[i];
      bq_err[i] := false;
    endfor;
    wq_n := 0;
    bq_n := 0;
    for l: line_t do
      free_line(l);
    endfor;
    for s: sa_t do
      pend[s] := false;
      installed[s] := false;
    endfor;
    resets := resets + 1;
  end;
endruleset;

-- Idle once every queue is empty
rule "quiescent"
  wq_n = 0 & bq_n = 0 &
  forall s: sa_t do !pend[s] endforall &
  forall l: line_t do line[l].st = L_INV | line[l].st = L_VALID endforall
==>
begin
end;

invariant "one line per SA"
  forall a: line_t do forall b: line_t do
    (a != b & line[a].st != L_INV & line[b].st != L_INV) -> line[a].sa != line[b].sa
  endforall endforall;

invariant "cache never passes the stored lease"
  forall l: line_t do
    (line[l].st = L_VALID) ->
      (line[l].seq <= line[l].lease)
  endforall;

invariant "memory start never below a sent number"
  forall s: sa_t do
    (wq_n = 0 & bq_n = 0 & !sa_cached(s)) ->
      ((mem[s].co & mem[s].lease >= sent_max[s]) | (!mem[s].co & mem[s].seq >= sent_max[s]))
  endforall;
