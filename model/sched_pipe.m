-- command table and pick pipeline, one rule firing per clock

const
  NTAG: 3;
  NLUN: 2;
  NBLK: 2;
  BUDGET: 4;

type
  tag_t: 0..NTAG-1;
  lun_t: 0..NLUN-1;
  blk_t: 0..NBLK-1;
  cls_t: 0..1;
  enq_t: 0..NTAG;
  ret_t: 0..NTAG;
  count_t: 0..NTAG;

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
  end;

var
  table: array [tag_t] of entry_t;
  elig: array [lun_t] of array [cls_t] of count_t;
  lun_busy: array [lun_t] of boolean;
  p1: stage_t;
  p2: stage_t;
  p3: stage_t;
  budget: 0..BUDGET;
  before: array [tag_t] of array [tag_t] of boolean;
  pointer: array [lun_t] of array [cls_t] of tag_t;
  passed: array [tag_t] of boolean;

function in_pipe(l: lun_t): boolean;
begin
  return (p1.valid & p1.lun = l) | (p2.valid & p2.lun = l) | (p3.valid & p3.lun = l);
end;

function eligible(t: tag_t): boolean;
begin
  return table[t].valid & table[t].head & !table[t].dispatched & !table[t].marked;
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
  budget := BUDGET;
end;

startstate
begin
  init();
end;

-- one clock: an optional enqueue, an optional retire, an optional abort, the
-- pick pipeline and the round robin choice of one LUN; every read below sees
-- the state of the previous clock
ruleset enq: enq_t; el: lun_t; eb: blk_t; ec: cls_t; ret: ret_t; abort: boolean; pick: lun_t do
  rule "clock"
    (enq = NTAG | (budget > 0 & !table[enq].valid))
    & (ret = NTAG | (table[ret].valid & (table[ret].dispatched | (table[ret].marked & table[ret].head))))
    & (enq = NTAG -> (el = 0 & eb = 0 & ec = 0))
    & (pick = 0 | (!lun_busy[pick] & !in_pipe(pick) & (elig[pick][0] > 0 | elig[pick][1] > 0)))
  ==>
  var nt: array [tag_t] of entry_t;
  var ne: array [lun_t] of array [cls_t] of count_t;
  var nb: array [lun_t] of boolean;
  var n1: stage_t;
  var n2: stage_t;
  var n3: stage_t;
  var found: boolean;
  var t: tag_t;
  var ok: boolean;
  begin
    nt := table;
    ne := elig;
    nb := lun_busy;

    -- retire: the successor becomes a head
    if ret != NTAG then
      if table[ret].has_next then
        nt[table[ret].next].head := true;
        if !table[table[ret].next].marked & !abort then
          ne[table[ret].lun][table[table[ret].next].cls] := ne[table[ret].lun][table[table[ret].next].cls] + 1;
        end;
      end;
      if table[ret].dispatched then
        nb[table[ret].lun] := false;
      end;
      for u: tag_t do
        before[u][ret] := false;
      end;
      if ret = NTAG - 1 then
        for u: tag_t do
          passed[u] := false;
        end;
      end;
      undefine nt[ret];
      nt[ret].valid := false;
      nt[ret].gen := table[ret].gen;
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
        before[enq][u] := table[u].valid & table[u].lun = el & table[u].blk = eb & u != ret;
        if table[u].valid & table[u].tail & table[u].lun = el & table[u].blk = eb then
          if u != ret then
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

    -- commit: the picked entry is checked again against this clock's state
    clear_stage(n1);
    clear_stage(n2);
    clear_stage(n3);
    if p3.valid then
      t := p3.tag;
      ok := eligible(t) & table[t].lun = p3.lun & !lun_busy[p3.lun] & ret != t & !abort;
      if ok then
        assert table[t].gen = p3.gen "payload read for another command";
        for u: tag_t do
          assert !before[t][u] "entry dispatched ahead of an older entry on its block";
        end;
        nt[t].dispatched := true;
        nb[p3.lun] := true;
        ne[p3.lun][table[t].cls] := ne[p3.lun][table[t].cls] - 1;
        pointer[p3.lun][p3.cls] := (t = NTAG - 1 ? 0 : t + 1);
        -- the highest tag, the one that waits longest under a lowest-first pick, is watched
        if t = NTAG - 1 then
          for u: tag_t do
            passed[u] := false;
          end;
        elsif eligible(NTAG - 1) & table[NTAG - 1].lun = p3.lun & table[NTAG - 1].cls = p3.cls then
          assert !passed[t] "a waiting entry passed twice by the same tag";
          passed[t] := true;
        end;
      end;
    end;

    -- rotating priority encode, payload read
    if p2.valid then
      found := false;
      for u: tag_t do
        if p2.upper[u] & !found then
          found := true;
          n3.valid := true;
          n3.lun := p2.lun;
          n3.cls := p2.cls;
          n3.tag := u;
          n3.gen := table[u].gen;
        end;
      end;
      for u: tag_t do
        if p2.match[u] & !found then
          found := true;
          n3.valid := true;
          n3.lun := p2.lun;
          n3.cls := p2.cls;
          n3.tag := u;
          n3.gen := table[u].gen;
        end;
      end;
    end;

    -- LUN CAM
    if p1.valid then
      n2.valid := true;
      n2.lun := p1.lun;
      n2.cls := p1.cls;
      for u: tag_t do
        n2.match[u] := eligible(u) & table[u].lun = p1.lun & table[u].cls = p1.cls;
        n2.upper[u] := n2.match[u] & u >= pointer[p1.lun][p1.cls];
      end;
    end;

    -- round robin over free LUNs with eligible work
    if !lun_busy[pick] & !in_pipe(pick) & (elig[pick][0] > 0 | elig[pick][1] > 0) then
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
  end;
end;

rule "all done"
  budget = 0 & (forall t: tag_t do !table[t].valid endforall)
  & !p1.valid & !p2.valid & !p3.valid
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

invariant "one entry running per LUN"
  forall t: tag_t do forall u: tag_t do
    (t != u & table[t].valid & table[u].valid & table[t].dispatched & table[u].dispatched)
      -> table[t].lun != table[u].lun
  endforall endforall;
