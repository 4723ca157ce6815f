-- command table, pick pipeline with its copy stage, and the deferred commit and retire writes, one
-- rule firing per clock

const
  NTAG: 3;
  NLUN: 2;
  NBLK: 2;
  BUDGET: 4;
  TARGET: true;
  ABORTS: true;

type
  tag_t: 0..NTAG-1;
  lun_t: 0..NLUN-1;
  blk_t: 0..NBLK-1;
  cls_t: 0..1;
  enq_t: 0..NTAG;
  ret_t: 0..NTAG;
  count_t: 0..NTAG;

  -- with TARGET, class 1 has target scope: it needs both LUNs of the CE free and holds both
  entry_t: record
    valid: boolean;
    lun: lun_t;
    blk: blk_t;
    cls: cls_t;
    head: boolean;
    tail: boolean;
    has_next: boolean;
    next: tag_t;
    dispatched: boolean;
    marked: boolean;
    gen: boolean;
  end;

  stage_t: record
    valid: boolean;
    lun: lun_t;
    cls: cls_t;
    tag: tag_t;
    gen: boolean;
    match: array [tag_t] of boolean;
    upper: array [tag_t] of boolean;
    free: boolean;
    stale: boolean;
  end;

  write_t: record
    valid: boolean;
    lun: lun_t;
    cls: cls_t;
    tag: tag_t;
  end;

  retire_t: record
    valid: boolean;
    tag: tag_t;
  end;

var
  table: array [tag_t] of entry_t;
  elig: array [lun_t] of array [cls_t] of count_t;
  lun_busy: array [lun_t] of boolean;
  p1: stage_t;
  p2: stage_t;
  p3: stage_t;
  wr: write_t;
  rr: retire_t;
  budget: 0..BUDGET;
  before: array [tag_t] of array [tag_t] of boolean;
  pointer: array [lun_t] of array [cls_t] of tag_t;
  passed: array [tag_t] of boolean;

function in_pipe(l: lun_t): boolean;
begin
  return (p1.valid & p1.lun = l) | (p2.valid & p2.lun = l) | (p3.valid & p3.lun = l) | (wr.valid & wr.lun = l);
end;

function eligible(t: tag_t): boolean;
begin
  return table[t].valid & table[t].head & !table[t].dispatched & !table[t].marked;
end;

-- an entry whose take or retire is being written is in flight
function in_flight(t: tag_t): boolean;
begin
  return (wr.valid & wr.tag = t) | (rr.valid & rr.tag = t);
end;

function holds(t: tag_t; l: lun_t): boolean;
begin
  return table[t].valid & table[t].dispatched & (table[t].lun = l | (TARGET & table[t].cls = 1));
end;

function lun_free(l: lun_t; c: cls_t): boolean;
begin
  return !lun_busy[l] & (c = 0 | !TARGET | !lun_busy[1 - l]);
end;

procedure clear_stage(var s: stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure init();
begin
  for t: tag_t do
    undefine table[t];
    table[t].valid := false;
    table[t].gen := false;
    for u: tag_t do
      before[t][u] := false;
    end;
  end;
  for t: tag_t do
    passed[t] := false;
  end;
  for l: lun_t do
    lun_busy[l] := false;
    for c: cls_t do
      elig[l][c] := 0;
      pointer[l][c] := 0;
    end;
  end;
  clear_stage(p1);
  clear_stage(p2);
  clear_stage(p3);
  undefine wr;
  wr.valid := false;
  undefine rr;
  rr.valid := false;
  budget := BUDGET;
end;

startstate
begin
  init();
end;

-- One clock: an optional enqueue, an optional retire decision, an optional abort, the pick pipeline
-- and the round robin choice of one LUN. Every read below sees the state of the previous clock. The
-- two LUNs share a CE, so a change to either marks both.
ruleset enq: enq_t; el: lun_t; eb: blk_t; ec: cls_t; ret: ret_t; abort: boolean; pick: lun_t do
  rule "clock"
    (ABORTS | !abort)
    & (enq = NTAG | (budget > 0 & !table[enq].valid & !rr.valid))
    & (ret = NTAG | (table[ret].valid & !in_flight(ret)
                     & (table[ret].dispatched | (table[ret].marked & table[ret].head))))
    & (enq = NTAG -> (el = 0 & eb = 0 & ec = 0))
    & (pick = 0 | (!in_pipe(pick) & (elig[pick][0] > 0 | elig[pick][1] > 0)))
  ==>
  var nt: array [tag_t] of entry_t;
  var ne: array [lun_t] of array [cls_t] of count_t;
  var nb: array [lun_t] of boolean;
  var n1: stage_t;
  var n2: stage_t;
  var n3: stage_t;
  var nw: write_t;
  var nr: retire_t;
  var found: boolean;
  var changed: boolean;
  var t: tag_t;
  var r: tag_t;
  var ok: boolean;
  begin
    nt := table;
    ne := elig;
    nb := lun_busy;
    changed := abort | wr.valid | (rr.valid & table[rr.tag].dispatched);

    -- retire write: the successor becomes a head
    if rr.valid then
      r := rr.tag;
      assert table[r].valid "retire of a free tag";
      if table[r].has_next then
        nt[table[r].next].head := true;
        if !table[table[r].next].marked & !abort then
          ne[table[r].lun][table[table[r].next].cls] := ne[table[r].lun][table[table[r].next].cls] + 1;
        end;
      end;
      if table[r].dispatched then
        nb[table[r].lun] := false;
        if TARGET & table[r].cls = 1 then
          nb[1 - table[r].lun] := false;
        end;
      end;
      for u: tag_t do
        before[u][r] := false;
      end;
      if r = NTAG - 1 then
        for u: tag_t do
          passed[u] := false;
        end;
      end;
      undefine nt[r];
      nt[r].valid := false;
      nt[r].gen := table[r].gen;
    end;

    -- retire decision, written a clock later
    undefine nr;
    nr.valid := false;
    if ret != NTAG then
      nr.valid := true;
      nr.tag := ret;
    end;

    -- enqueue: the CAM finds the tail, a tail retiring now is forwarded
    if enq != NTAG then
      budget := budget - 1;
      nt[enq].valid := true;
      nt[enq].lun := el;
      nt[enq].blk := eb;
      nt[enq].cls := ec;
      nt[enq].tail := true;
      nt[enq].has_next := false;
      nt[enq].dispatched := false;
      nt[enq].marked := abort;
      nt[enq].gen := !table[enq].gen;
      nt[enq].head := true;
      for u: tag_t do
        before[enq][u] := table[u].valid & table[u].lun = el & table[u].blk = eb & !(rr.valid & u = rr.tag);
        if table[u].valid & table[u].tail & table[u].lun = el & table[u].blk = eb then
          if !(rr.valid & u = rr.tag) then
            nt[u].tail := false;
            nt[u].has_next := true;
            nt[u].next := enq;
            nt[enq].head := false;
          end;
        end;
      end;
      if nt[enq].head & !abort then
        ne[el][ec] := ne[el][ec] + 1;
      end;
    end;

    -- commit write: the take lands a clock after the decision, merged with this clock's retire
    if wr.valid then
      t := wr.tag;
      assert table[t].valid & !table[t].dispatched "take of an entry that is not queued";
      assert lun_free(wr.lun, wr.cls) "commit onto a busy LUN";
      for u: tag_t do
        assert !before[t][u] "entry dispatched ahead of an older entry on its block";
      end;
      nt[t].dispatched := true;
      nb[wr.lun] := true;
      if TARGET & wr.cls = 1 then
        nb[1 - wr.lun] := true;
      end;
      ne[wr.lun][wr.cls] := ne[wr.lun][wr.cls] - 1;
      pointer[wr.lun][wr.cls] := (t = NTAG - 1 ? 0 : t + 1);
      -- the highest tag, the one that waits longest under a lowest-first pick, is watched
      if t = NTAG - 1 then
        for u: tag_t do
          passed[u] := false;
        end;
      elsif eligible(NTAG - 1) & table[NTAG - 1].lun = wr.lun & table[NTAG - 1].cls = wr.cls then
        assert !passed[t] "a waiting entry passed twice by the same tag";
        passed[t] := true;
      end;
    end;

    -- commit decision from the copy and the marks since
    clear_stage(n1);
    clear_stage(n2);
    clear_stage(n3);
    undefine nw;
    nw.valid := false;
    if p3.valid then
      t := p3.tag;
      ok := !p3.stale & !changed & p3.free & eligible(t) & !in_flight(t) & table[t].lun = p3.lun & !abort;
      if ok then
        assert table[t].gen = p3.gen "payload read for another command";
        nw.valid := true;
        nw.lun := p3.lun;
        nw.cls := p3.cls;
        nw.tag := t;
      end;
    end;

    -- rotating priority encode, payload read, copy of the LUN flags
    if p2.valid then
      found := false;
      for u: tag_t do
        if p2.upper[u] & !found then
          found := true;
          n3.valid := true;
          n3.tag := u;
        end;
      end;
      for u: tag_t do
        if p2.match[u] & !found then
          found := true;
          n3.valid := true;
          n3.tag := u;
        end;
      end;
      if found then
        n3.lun := p2.lun;
        n3.cls := p2.cls;
        n3.gen := table[n3.tag].gen;
        n3.free := lun_free(p2.lun, p2.cls);
        n3.stale := changed;
      end;
    end;

    -- LUN CAM, which never matches an entry in flight
    if p1.valid then
      n2.valid := true;
      n2.lun := p1.lun;
      n2.cls := p1.cls;
      for u: tag_t do
        n2.match[u] := eligible(u) & !in_flight(u) & table[u].lun = p1.lun & table[u].cls = p1.cls;
        n2.upper[u] := n2.match[u] & u >= pointer[p1.lun][p1.cls];
      end;
    end;

    -- round robin over LUNs with eligible work
    if !in_pipe(pick) & (elig[pick][0] > 0 | elig[pick][1] > 0) then
      n1.valid := true;
      n1.lun := pick;
      n1.cls := (elig[pick][0] > 0 ? 0 : 1);
    end;

    -- abort marks every queued entry
    if abort then
      for u: tag_t do
        if nt[u].valid & !nt[u].dispatched then
          nt[u].marked := true;
        end;
      end;
      for l: lun_t do
        for c: cls_t do
          ne[l][c] := 0;
        end;
      end;
    end;

    table := nt;
    elig := ne;
    lun_busy := nb;
    p1 := n1;
    p2 := n2;
    p3 := n3;
    wr := nw;
    rr := nr;
  end;
end;

rule "all done"
  budget = 0 & (forall t: tag_t do !table[t].valid endforall)
  & !p1.valid & !p2.valid & !p3.valid & !wr.valid & !rr.valid
==>
begin
  init();
end;

invariant "eligible counts match the table"
  forall l: lun_t do forall c: cls_t do
    elig[l][c] = (eligible(0) & table[0].lun = l & table[0].cls = c ? 1 : 0)
      + (eligible(1) & table[1].lun = l & table[1].cls = c ? 1 : 0)
      + (eligible(2) & table[2].lun = l & table[2].cls = c ? 1 : 0)
  endforall endforall;

invariant "every waiting entry has a predecessor that names it"
  forall t: tag_t do
    (table[t].valid & !table[t].head)
      -> exists u: tag_t do table[u].valid & table[u].has_next & table[u].next = t endexists
  endforall;

invariant "one tail per block"
  forall t: tag_t do forall u: tag_t do
    (t != u & table[t].valid & table[u].valid & table[t].tail & table[u].tail)
      -> !(table[t].lun = table[u].lun & table[t].blk = table[u].blk)
  endforall endforall;

invariant "a LUN is held by at most one entry"
  forall t: tag_t do forall u: tag_t do forall l: lun_t do
    (t != u & holds(t, l)) -> !holds(u, l)
  endforall endforall endforall;

invariant "busy flags follow the running entries"
  forall l: lun_t do
    lun_busy[l] = exists t: tag_t do holds(t, l) endexists
  endforall;
