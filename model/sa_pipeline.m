-- Ingress lookup, dispatch, commit and write-back snapshot, cycle by cycle

const
  NSA: 2;
  MAXSEQ: 3;
  WIN: 2;
  MAXARRIVE: 4;

type
  sa_t: 0..NSA-1;
  seq_t: 1..MAXSEQ;
  top_t: 0..MAXSEQ;
  cnt_t: 0..8;
  bits_t: array [0..WIN-1] of boolean;

  win_t: record
    top: top_t;
    bits: bits_t;
  end;

  op_t: enum { OP_NONE, OP_COMMIT, OP_SCRUB };

  slot_t: record
    valid: boolean;
    sa: sa_t;
    seq: seq_t;
    icv: boolean;
  end;

  cslot_t: record
    op: op_t;
    sa: sa_t;
    seq: seq_t;
    accept: boolean;
    win: win_t;
  end;

var
  mem: array [sa_t] of win_t;
  line_valid: boolean;
  line_sa: sa_t;
  line_win: win_t;
  line_count: cnt_t;
  lkp: slot_t;
  dsp: slot_t;
  fl1: slot_t;
  fl2: slot_t;
  be: slot_t;
  c0: cslot_t;
  c1: cslot_t;
  scrub_req: boolean;
  accepted: array [sa_t] of array [seq_t] of boolean;
  arrivals: 0..MAXARRIVE;

-- Window arithmetic

function precheck_ok(w: win_t; s: seq_t): boolean;
begin
  if s > w.top then
    return true;
  endif;
  if w.top - s >= WIN then
    return false;
  endif;
  return !w.bits[w.top - s];
end;

function commit_win(w: win_t; s: seq_t): win_t;
var r: win_t;
var shift: 0..MAXSEQ;
begin
  r := w;
  if s > w.top then
    shift := s - w.top;
    for i: 0..WIN-1 do
      if i >= shift then
        r.bits[i] := w.bits[i - shift];
      else
        r.bits[i] := false;
      endif;
    endfor;
    r.bits[0] := true;
    r.top := s;
  else
    r.bits[w.top - s] := true;
  endif;
  return r;
end;

procedure clear_slot(var x: slot_t);
begin
  x.valid := false;
  undefine x.sa;
  undefine x.seq;
  undefine x.icv;
end;

procedure clear_cslot(var x: cslot_t);
begin
  x.op := OP_NONE;
  undefine x.sa;
  undefine x.seq;
  undefine x.accept;
  undefine x.win;
end;

startstate
begin
  for s: sa_t do
    mem[s].top := 0;
    for i: 0..WIN-1 do
      mem[s].bits[i] := false;
    endfor;
    for q: seq_t do
      accepted[s][q] := false;
    endfor;
  endfor;
  line_valid := false;
  undefine line_sa;
  undefine line_win;
  line_count := 0;
  clear_slot(lkp);
  clear_slot(dsp);
  clear_slot(fl1);
  clear_slot(fl2);
  clear_slot(be);
  clear_cslot(c0);
  clear_cslot(c1);
  scrub_req := false;
  arrivals := 0;
end;

-- One clock cycle with nondeterministic inputs
ruleset in_en: boolean; in_sa: sa_t; in_seq: seq_t; in_icv: boolean; in_ecc: boolean do
  rule "cycle"
    (!in_en | arrivals < MAXARRIVE)
  ==>
  var n_lkp: slot_t;
  var n_dsp: slot_t;
  var n_fl1: slot_t;
  var n_fl2: slot_t;
  var n_be: slot_t;
  var n_c0: cslot_t;
  var n_c1: cslot_t;
  var rd: win_t;
  var lkp_go: boolean;
  var be_go: boolean;
  var line_busy: boolean;
  begin
    n_lkp := lkp;
    n_dsp := dsp;
    n_fl1 := fl1;
    n_fl2 := fl2;
    n_be := be;
    clear_cslot(n_c0);
    clear_cslot(n_c1);

    -- Commit write stage: the count drops only when the write lands
    if c1.op = OP_COMMIT then
      if c1.accept then
        line_win := c1.win;
        if accepted[c1.sa][c1.seq] then
          error "sequence number accepted twice";
        endif;
        accepted[c1.sa][c1.seq] := true;
      endif;
      assert line_count > 0 "count underflow at commit";
      line_count := line_count - 1;
    elsif c1.op = OP_SCRUB then
      line_win := c1.win;
    endif;

    -- Commit read stage with forwarding from the write stage
    if c0.op != OP_NONE then
      rd := line_win;
      n_c1 := c0;
      if c0.op = OP_COMMIT then
        n_c1.accept := precheck_ok(rd, c0.seq);
        if n_c1.accept then
          n_c1.win := commit_win(rd, c0.seq);
        else
          undefine n_c1.win;
        endif;
      else
        n_c1.win := rd;
        undefine n_c1.accept;
      endif;
    endif;

    -- Back editor: ICV failures drop, passes ask for a commit
    be_go := false;
    if be.valid then
      if !be.icv then
        assert line_count > 0 "count underflow at drop";
        line_count := line_count - 1;
        be_go := true;
      elsif !scrub_req then
        n_c0.op := OP_COMMIT;
        n_c0.sa := be.sa;
        n_c0.seq := be.seq;
        undefine n_c0.win;
        be_go := true;
      endif;
    endif;
    if scrub_req & n_c0.op = OP_NONE then
      n_c0.op := OP_SCRUB;
      n_c0.sa := line_sa;
      undefine n_c0.seq;
      undefine n_c0.accept;
      undefine n_c0.win;
      scrub_req := false;
    endif;

    -- Crypto latency
    if be_go | !be.valid then
      n_be := fl2;
      n_fl2 := fl1;
      clear_slot(n_fl1);
    endif;

    -- Dispatch pre-check
    if dsp.valid & !n_fl1.valid then
      if in_ecc then
        scrub_req := true;
      endif;
      if precheck_ok(line_win, dsp.seq) then
        n_fl1 := dsp;
      else
        assert line_count > 0 "count underflow at pre-check";
        line_count := line_count - 1;
      endif;
      clear_slot(n_dsp);
    endif;

    -- Lookup, miss, victim snapshot and refetch
    lkp_go := false;
    line_busy := line_count > 0 | c0.op != OP_NONE | c1.op != OP_NONE | n_c0.op != OP_NONE | scrub_req;
    if lkp.valid & !n_dsp.valid then
      if line_valid & line_sa = lkp.sa then
        line_count := line_count + 1;
        n_dsp := lkp;
        lkp_go := true;
      elsif !line_busy then
        if line_valid then
          mem[line_sa] := line_win;
        endif;
        line_valid := true;
        line_sa := lkp.sa;
        line_win := mem[lkp.sa];
      endif;
    endif;
    if lkp_go then
      clear_slot(n_lkp);
    endif;

    -- Input arrival
    if in_en & !n_lkp.valid then
      n_lkp.valid := true;
      n_lkp.sa := in_sa;
      n_lkp.seq := in_seq;
      n_lkp.icv := in_icv;
      arrivals := arrivals + 1;
    endif;

    lkp := n_lkp;
    dsp := n_dsp;
    fl1 := n_fl1;
    fl2 := n_fl2;
    be := n_be;
    c0 := n_c0;
    c1 := n_c1;
  end;
endruleset;

invariant "count covers every packet past lookup"
  line_count >= (dsp.valid ? 1 : 0) + (fl1.valid ? 1 : 0) + (fl2.valid ? 1 : 0) +
                (be.valid ? 1 : 0) + (c0.op = OP_COMMIT ? 1 : 0) + (c1.op = OP_COMMIT ? 1 : 0);

invariant "no victim while commits are in flight"
  (c0.op != OP_NONE | c1.op != OP_NONE) -> line_valid;
