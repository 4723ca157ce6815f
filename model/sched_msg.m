-- die scheduler message model: front end, scheduler, sequencer, data mover,
-- read-recovery manager and configuration bank on one CE of two LUNs

const
  NTAG: 2;
  NLUN: 2;
  NBLK: 2;
  NBUF: 2;
  BUDGET: 2;
  ABORTS: true;
  TIMEOUTS: true;
  RETRIES: true;
  HOST_ERRORS: true;
  SUSP_LIMIT: 1;
  READS_PER_SUSP: 1;
  BYPASS_LIMIT: 1;
  MAX_EPOCH: 1;
  MAX_VER: 1;
  EVQ: 6;
  GARBAGE: 7;

type
  tag_t: scalarset(NTAG);
  lun_t: 0..NLUN-1;
  blk_t: scalarset(NBLK);
  buf_t: scalarset(NBUF);
  bank_t: 0..1;
  epoch_t: 0..MAX_EPOCH;
  ver_t: 0..MAX_VER;
  stamp_t: 0..GARBAGE;
  count_t: 0..8;
  cls_t: enum { C_READ, C_PROG, C_ERASE, C_RID, C_RST };
  ep_t: enum { EP_READ, EP_PROGRAM, EP_ERASE, EP_READ_ID, EP_RESET, EP_SUSPEND,
               EP_RESUME, EP_RETRY_READ, EP_RETRY_RESTORE, EP_LUN_RESET };
  evk_t: enum { EV_DONE, EV_DOUT_DONE, EV_SUSPENDED, EV_NOT_SUSPENDED,
                EV_RESUMED, EV_TIMEOUT, EV_RESET_ABORT };
  est_t: enum { E_QUEUED, E_STAGING, E_STAGED, E_RESERVED, E_DISPATCHED };
  susp_t: enum { S_NONE, S_SUSPENDING, S_PARKED, S_RESUMING };
  rrm_t: enum { R_IDLE, R_PAGE, R_RETRY, R_RESTORE, R_LAST };

  entry_t: record
    valid: boolean;
    cls: cls_t;
    lun: lun_t;
    blk: blk_t;
    head: boolean;
    tail: boolean;
    has_next: boolean;
    next: tag_t;
    st: est_t;
    marked: boolean;
    counted: boolean;
    epoch: epoch_t;
    ver: ver_t;
    has_buf: boolean;
    buf: buf_t;
  end;

  lun_rec_t: record
    active: boolean;
    active_tag: tag_t;
    active_cls: cls_t;
    hold: boolean;
    hold_tag: tag_t;
    mate_hold: boolean;
    susp: susp_t;
    parked_tag: tag_t;
    susp_count: 0..SUSP_LIMIT;
    susp_reads: 0..READS_PER_SUSP;
    reserved: boolean;
    resetting: boolean;
    reset_pending: boolean;
    reset_tag: tag_t;
    failed: boolean;
    consec: 0..BYPASS_LIMIT;
    retry_pending: boolean;
    retry_restore: boolean;
    final_early: boolean;
    susp_epoch: epoch_t;
    reset_epoch: epoch_t;
  end;

  op_t: record
    valid: boolean;
    tag: tag_t;
    ep: ep_t;
    lun: lun_t;
    blk: blk_t;
    epoch: epoch_t;
    ver: ver_t;
    buf: buf_t;
  end;

  ctx_t: record
    valid: boolean;
    tag: tag_t;
    ep: ep_t;
    blk: blk_t;
    epoch: epoch_t;
    ver: ver_t;
    buf: buf_t;
  end;

  evt_t: record
    tag: tag_t;
    lun: lun_t;
    ep: ep_t;
    kind: evk_t;
    carries_final: boolean;
  end;

var
  -- front end and ghosts
  fe_busy: array [tag_t] of boolean;
  fe_cls: array [tag_t] of cls_t;
  fe_lun: array [tag_t] of lun_t;
  fe_blk: array [tag_t] of blk_t;
  fe_stamp: array [tag_t] of stamp_t;
  fe_final: array [tag_t] of boolean;
  fe_before: array [tag_t] of array [tag_t] of boolean;
  read_val: array [tag_t] of stamp_t;
  budget: 0..BUDGET;
  next_stamp: stamp_t;
  fe_msg: record valid: boolean; tag: tag_t; end;

  -- scheduler
  table: array [tag_t] of entry_t;
  lun: array [lun_t] of lun_rec_t;
  buf_busy: array [buf_t] of boolean;
  bank_cnt: array [bank_t] of count_t;
  ce_rec: boolean;
  ce_rec_lun: lun_t;
  op: op_t;
  assign_q: array [0..1] of record valid: boolean; buf: buf_t; tag: tag_t; prog: boolean; end;

  -- sequencer and nand
  active_ctx: array [lun_t] of ctx_t;
  parked_ctx: array [lun_t] of ctx_t;
  reset_ctx: ctx_t;
  reset_lun: lun_t;
  nand: array [lun_t] of array [blk_t] of stamp_t;
  evq: array [0..EVQ-1] of evt_t;
  evq_count: 0..EVQ;
  timeouts: 0..1;

  -- data mover and recovery
  dm_owner: array [buf_t] of record valid: boolean; tag: tag_t; prog: boolean; staged: boolean; end;
  buf_data: array [buf_t] of stamp_t;
  rrm: array [tag_t] of rrm_t;
  retries: 0..1;
  rrm_msg: record valid: boolean; tag: tag_t; final: boolean; restore: boolean; end;
  dm_end: array [buf_t] of enum { D_NONE, D_FINAL, D_ABORT };
  staged_msg: record valid: boolean; buf: buf_t; host_error: boolean; end;
  rel_msg: record valid: boolean; buf: buf_t; end;

  -- configuration bank
  epoch: epoch_t;
  bank_ver: array [bank_t] of ver_t;
  aborts: 0..1;

function bank_of(e: epoch_t): bank_t;
begin
  return e % 2;
end;

function mate(l: lun_t): lun_t;
begin
  return 1 - l;
end;

function is_block_op(c: cls_t): boolean;
begin
  return c = C_READ | c = C_PROG | c = C_ERASE;
end;

procedure push_evt(t: tag_t; l: lun_t; e: ep_t; k: evk_t; f: boolean);
begin
  assert evq_count < EVQ "event queue overflow";
  evq[evq_count].tag := t;
  evq[evq_count].lun := l;
  evq[evq_count].ep := e;
  evq[evq_count].kind := k;
  evq[evq_count].carries_final := f;
  evq_count := evq_count + 1;
end;

procedure pop_evt();
begin
  for i: 0..EVQ-2 do
    if i + 1 < evq_count then
      evq[i] := evq[i + 1];
    end;
  end;
  evq_count := evq_count - 1;
  undefine evq[evq_count];
end;

-- ghost: tag t has finished on the flash side
procedure ghost_final(t: tag_t);
begin
  assert fe_busy[t] & !fe_final[t] "final twice";
  fe_final[t] := true;
  for u: tag_t do
    fe_before[u][t] := false;
  end;
end;

-- completion to the host; every accepted tag completes exactly once
procedure complete(t: tag_t);
begin
  assert fe_busy[t] "completion of a free tag";
  if !fe_final[t] then
    ghost_final(t);
  end;
  fe_busy[t] := false;
  fe_final[t] := false;
  undefine fe_cls[t];
  undefine fe_lun[t];
  undefine fe_blk[t];
  undefine fe_stamp[t];
  undefine read_val[t];
  for u: tag_t do
    fe_before[t][u] := false;
  end;
end;

procedure bank_inc(e: epoch_t);
begin
  bank_cnt[bank_of(e)] := bank_cnt[bank_of(e)] + 1;
end;

procedure bank_dec(e: epoch_t);
begin
  assert bank_cnt[bank_of(e)] > 0 "bank count underflow";
  bank_cnt[bank_of(e)] := bank_cnt[bank_of(e)] - 1;
end;

procedure free_buf(b: buf_t);
begin
  assert buf_busy[b] "free of a free buffer";
  buf_busy[b] := false;
end;

-- entry leaves the table and releases its successor
procedure retire(t: tag_t);
begin
  assert table[t].valid "retire of a free entry";
  if table[t].has_next then
    table[table[t].next].head := true;
  end;
  if table[t].counted then
    bank_dec(table[t].epoch);
  end;
  undefine table[t];
  table[t].valid := false;
end;

function lun_idle(l: lun_t): boolean;
begin
  return !lun[l].active & !lun[l].hold & !lun[l].mate_hold & lun[l].susp = S_NONE
       & !lun[l].resetting & !lun[l].reset_pending & !lun[l].failed;
end;

function lun_free(l: lun_t): boolean;
begin
  return lun_idle(l) & !lun[l].reserved & !ce_rec;
end;

function free_buffer_exists(): boolean;
begin
  return exists b: buf_t do !buf_busy[b] endexists;
end;

function assign_slot(): 0..2;
begin
  if !assign_q[0].valid then return 0; end;
  if !assign_q[1].valid then return 1; end;
  return 2;
end;

function other_eligible(l: lun_t): boolean;
begin
  return exists u: tag_t do
    table[u].valid & table[u].head & !table[u].marked & table[u].lun = l
    & table[u].cls != C_READ & table[u].cls != C_RST
    & (table[u].st = E_QUEUED | table[u].st = E_STAGED)
  endexists;
end;

function read_waiting(l: lun_t): boolean;
begin
  return exists u: tag_t do
    table[u].valid & table[u].head & !table[u].marked & table[u].lun = l
    & table[u].cls = C_READ & table[u].st = E_QUEUED
  endexists;
end;

function staged_exists(): boolean;
begin
  return exists u: tag_t do
    table[u].valid & (table[u].st = E_STAGING | table[u].st = E_STAGED)
  endexists;
end;

procedure take_buf(t: tag_t; prog: boolean);
var s: 0..2;
begin
  s := assign_slot();
  for b: buf_t do
    if !table[t].has_buf & !buf_busy[b] then
      buf_busy[b] := true;
      table[t].has_buf := true;
      table[t].buf := b;
    end;
  end;
  if s < 2 then
    assign_q[s].valid := true;
    assign_q[s].buf := table[t].buf;
    assign_q[s].tag := t;
    assign_q[s].prog := prog;
  end;
end;

procedure send_op(t: tag_t; e: ep_t; l: lun_t; ep_epoch: epoch_t);
begin
  op.valid := true;
  op.tag := t;
  op.ep := e;
  op.lun := l;
  op.blk := table[t].blk;
  op.epoch := ep_epoch;
  op.ver := bank_ver[bank_of(ep_epoch)];
  if table[t].has_buf then
    op.buf := table[t].buf;
  else
    undefine op.buf;
  end;
end;

-- entry is dispatched: latch the epoch and count it against its bank
procedure latch_epoch(t: tag_t);
begin
  table[t].epoch := epoch;
  table[t].ver := bank_ver[bank_of(epoch)];
  table[t].counted := true;
  bank_inc(epoch);
end;

procedure end_active(l: lun_t);
begin
  lun[l].active := false;
  undefine lun[l].active_tag;
  undefine lun[l].active_cls;
end;

procedure start_lun_reset(l: lun_t; t: tag_t);
begin
  lun[l].reset_pending := true;
  lun[l].reset_tag := t;
end;

procedure end_recovery(l: lun_t);
begin
  if ce_rec & ce_rec_lun = l then
    ce_rec := false;
    undefine ce_rec_lun;
  end;
  lun[l].retry_pending := false;
  lun[l].retry_restore := false;
end;

-- a read ends on the flash side before recovery finished
procedure read_stopped(l: lun_t; t: tag_t);
begin
  if lun[l].hold & lun[l].hold_tag = t then
    lun[l].hold := false;
    undefine lun[l].hold_tag;
  end;
  end_recovery(l);
  retire(t);
end;

procedure init();
begin
  undefine fe_cls;
  undefine fe_lun;
  undefine fe_blk;
  undefine fe_stamp;
  undefine read_val;
  for t: tag_t do
    fe_busy[t] := false;
    fe_final[t] := false;
    for u: tag_t do
      fe_before[t][u] := false;
    end;
    undefine table[t];
    table[t].valid := false;
    rrm[t] := R_IDLE;
  end;
  budget := BUDGET;
  next_stamp := 1;
  undefine fe_msg;
  fe_msg.valid := false;
  undefine lun;
  for l: lun_t do
    lun[l].active := false;
    lun[l].hold := false;
    lun[l].mate_hold := false;
    lun[l].susp := S_NONE;
    lun[l].susp_count := 0;
    lun[l].susp_reads := 0;
    lun[l].reserved := false;
    lun[l].resetting := false;
    lun[l].reset_pending := false;
    lun[l].failed := false;
    lun[l].consec := 0;
    lun[l].retry_pending := false;
    lun[l].retry_restore := false;
    lun[l].final_early := false;
    undefine active_ctx[l];
    active_ctx[l].valid := false;
    undefine parked_ctx[l];
    parked_ctx[l].valid := false;
    for b: blk_t do
      nand[l][b] := 0;
    end;
  end;
  for b: buf_t do
    buf_busy[b] := false;
    undefine dm_owner[b];
    dm_owner[b].valid := false;
    buf_data[b] := 0;
  end;
  for b: bank_t do
    bank_cnt[b] := 0;
    bank_ver[b] := 0;
  end;
  ce_rec := false;
  undefine ce_rec_lun;
  undefine op;
  op.valid := false;
  undefine assign_q;
  assign_q[0].valid := false;
  assign_q[1].valid := false;
  undefine reset_ctx;
  reset_ctx.valid := false;
  undefine reset_lun;
  undefine evq;
  evq_count := 0;
  timeouts := 0;
  retries := 0;
  epoch := 0;
  aborts := 0;
  undefine rrm_msg;
  rrm_msg.valid := false;
  undefine staged_msg;
  staged_msg.valid := false;
  undefine rel_msg;
  rel_msg.valid := false;
  for b: buf_t do
    dm_end[b] := D_NONE;
  end;
end;

startstate
begin
  init();
end;

-- front end

ruleset t: tag_t; c: cls_t; l: lun_t; b: blk_t do
  rule "fe issue"
    !fe_busy[t] & budget > 0 & !fe_msg.valid
  ==>
  begin
    fe_busy[t] := true;
    fe_cls[t] := c;
    fe_lun[t] := l;
    fe_blk[t] := b;
    if c = C_PROG then
      fe_stamp[t] := next_stamp;
      next_stamp := next_stamp + 1;
    end;
    if is_block_op(c) then
      for u: tag_t do
        fe_before[t][u] := fe_busy[u] & u != t & !fe_final[u] & is_block_op(fe_cls[u])
                         & fe_lun[u] = l & fe_blk[u] = b;
      end;
    end;
    budget := budget - 1;
    fe_msg.valid := true;
    fe_msg.tag := t;
  end;
end;

-- scheduler intake: one atomic step finds the tail and links to it
rule "sched enqueue"
  fe_msg.valid
==>
var t: tag_t;
begin
  t := fe_msg.tag;
  assert !table[t].valid "enqueue onto a live entry";
  table[t].valid := true;
  table[t].cls := fe_cls[t];
  table[t].lun := fe_lun[t];
  table[t].blk := fe_blk[t];
  table[t].st := E_QUEUED;
  table[t].marked := false;
  table[t].counted := false;
  table[t].has_buf := false;
  table[t].has_next := false;
  table[t].head := true;
  table[t].tail := is_block_op(fe_cls[t]);
  if is_block_op(fe_cls[t]) then
    for u: tag_t do
      if u != t & table[u].valid & table[u].tail
         & table[u].lun = table[t].lun & table[u].blk = table[t].blk then
        table[u].tail := false;
        table[u].has_next := true;
        table[u].next := t;
        table[t].head := false;
      end;
    end;
  end;
  undefine fe_msg;
  fe_msg.valid := false;
end;

-- pick: every dispatch decision the pick pipeline can make

ruleset t: tag_t do
  rule "sched retire marked head"
    table[t].valid & table[t].head & table[t].marked
    & (table[t].st = E_QUEUED | table[t].st = E_STAGED | table[t].st = E_RESERVED)
  ==>
  begin
    if table[t].has_buf then
      free_buf(table[t].buf);
      if table[t].st = E_STAGED then
        dm_owner[table[t].buf].valid := false;
      end;
    end;
    if table[t].st = E_RESERVED then
      lun[table[t].lun].reserved := false;
    end;
    retire(t);
    complete(t);
  end;

  rule "sched retire failed lun"
    table[t].valid & table[t].head & !table[t].marked & lun[table[t].lun].failed
    & (table[t].st = E_QUEUED | table[t].st = E_STAGED | table[t].st = E_RESERVED)
  ==>
  begin
    if table[t].has_buf then
      free_buf(table[t].buf);
      if table[t].st = E_STAGED then
        dm_owner[table[t].buf].valid := false;
      end;
    end;
    if table[t].st = E_RESERVED then
      lun[table[t].lun].reserved := false;
    end;
    retire(t);
    complete(t);
  end;

  rule "sched dispatch read"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_READ
    & table[t].st = E_QUEUED & !op.valid & assign_slot() < 2 & free_buffer_exists()
    & (lun_free(table[t].lun)
       | (lun[table[t].lun].susp = S_PARKED & !lun[table[t].lun].active & !lun[table[t].lun].hold
          & !lun[table[t].lun].reserved & lun[table[t].lun].susp_reads < READS_PER_SUSP
          & !lun[table[t].lun].resetting & !lun[table[t].lun].reset_pending & !ce_rec))
    & (lun[table[t].lun].consec < BYPASS_LIMIT | !other_eligible(table[t].lun)
       | lun[table[t].lun].susp = S_PARKED)
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    take_buf(t, false);
    latch_epoch(t);
    send_op(t, EP_READ, l, table[t].epoch);
    table[t].st := E_DISPATCHED;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_READ;
    if lun[l].susp = S_PARKED then
      lun[l].susp_reads := lun[l].susp_reads + 1;
    elsif lun[l].consec < BYPASS_LIMIT then
      lun[l].consec := lun[l].consec + 1;
    end;
  end;

  -- reserved read: runs once its op is parked or has finished
  rule "sched dispatch reserved read"
    table[t].valid & table[t].st = E_RESERVED & !table[t].marked & !op.valid
    & assign_slot() < 2 & !lun[table[t].lun].active & !lun[table[t].lun].hold
    & !lun[table[t].lun].resetting & !lun[table[t].lun].reset_pending & !ce_rec
    & (lun[table[t].lun].susp = S_PARKED | lun[table[t].lun].susp = S_NONE)
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    take_buf(t, false);
    latch_epoch(t);
    send_op(t, EP_READ, l, table[t].epoch);
    table[t].st := E_DISPATCHED;
    lun[l].reserved := false;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_READ;
    if lun[l].susp = S_PARKED then
      lun[l].susp_reads := lun[l].susp_reads + 1;
    end;
  end;

  rule "sched suspend for read"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_READ
    & table[t].st = E_QUEUED & !op.valid & free_buffer_exists()
    & lun[table[t].lun].active & lun[table[t].lun].susp = S_NONE
    & (lun[table[t].lun].active_cls = C_PROG | lun[table[t].lun].active_cls = C_ERASE)
    & lun[table[t].lun].susp_count < SUSP_LIMIT & !lun[table[t].lun].reserved
    & !lun[table[t].lun].resetting & !lun[table[t].lun].reset_pending & !ce_rec
  ==>
  var l: lun_t;
  var a: tag_t;
  begin
    l := table[t].lun;
    a := lun[l].active_tag;
    for b: buf_t do
      if !table[t].has_buf & !buf_busy[b] then
        buf_busy[b] := true;
        table[t].has_buf := true;
        table[t].buf := b;
      end;
    end;
    table[t].st := E_RESERVED;
    lun[l].reserved := true;
    lun[l].susp := S_SUSPENDING;
    lun[l].susp_count := lun[l].susp_count + 1;
    bank_inc(table[a].epoch);
    lun[l].susp_epoch := table[a].epoch;
    send_op(a, EP_SUSPEND, l, table[a].epoch);
    op.ver := table[a].ver;
  end;

  rule "sched stage program"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_PROG
    & table[t].st = E_QUEUED & !staged_exists() & free_buffer_exists() & assign_slot() < 2
    & (!lun[table[t].lun].active | lun[table[t].lun].active_cls = C_READ)
    & lun[table[t].lun].susp = S_NONE & !lun[table[t].lun].failed
  ==>
  begin
    take_buf(t, true);
    latch_epoch(t);
    table[t].st := E_STAGING;
  end;

  rule "sched dispatch program"
    table[t].valid & table[t].head & !table[t].marked & table[t].st = E_STAGED
    & !op.valid & lun_free(table[t].lun)
    & (lun[table[t].lun].consec >= BYPASS_LIMIT
       | !exists u: tag_t do table[u].valid & table[u].head & !table[u].marked
            & table[u].cls = C_READ & table[u].st = E_QUEUED & table[u].lun = table[t].lun endexists)
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    send_op(t, EP_PROGRAM, l, table[t].epoch);
    op.ver := table[t].ver;
    table[t].st := E_DISPATCHED;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_PROG;
    lun[l].consec := 0;
  end;

  rule "sched dispatch erase"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_ERASE
    & table[t].st = E_QUEUED & !op.valid & lun_free(table[t].lun)
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    latch_epoch(t);
    send_op(t, EP_ERASE, l, table[t].epoch);
    table[t].st := E_DISPATCHED;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_ERASE;
    lun[l].consec := 0;
  end;

  -- target scope: both LUNs idle with nothing parked, both held
  rule "sched dispatch read id"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_RID
    & table[t].st = E_QUEUED & !op.valid & lun_free(table[t].lun)
    & (lun_free(mate(table[t].lun)) | lun[mate(table[t].lun)].failed)
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    latch_epoch(t);
    send_op(t, EP_READ_ID, l, table[t].epoch);
    table[t].st := E_DISPATCHED;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_RID;
    lun[mate(l)].mate_hold := true;
    lun[l].consec := 0;
  end;

  -- die reset goes at once, whatever the LUNs are doing
  rule "sched dispatch reset"
    table[t].valid & table[t].head & !table[t].marked & table[t].cls = C_RST
    & table[t].st = E_QUEUED & !op.valid & !lun[table[t].lun].resetting
    & !lun[mate(table[t].lun)].resetting
  ==>
  var l: lun_t;
  begin
    l := table[t].lun;
    latch_epoch(t);
    send_op(t, EP_RESET, l, table[t].epoch);
    table[t].st := E_DISPATCHED;
    lun[l].resetting := true;
    lun[mate(l)].resetting := true;
  end;
end;

ruleset l: lun_t do
  rule "sched dispatch lun reset"
    lun[l].reset_pending & !op.valid & !lun[l].resetting & !lun[mate(l)].resetting
  ==>
  begin
    bank_inc(epoch);
    lun[l].reset_epoch := epoch;
    op.valid := true;
    op.tag := lun[l].reset_tag;
    op.ep := EP_LUN_RESET;
    op.lun := l;
    undefine op.blk;
    op.epoch := epoch;
    op.ver := bank_ver[bank_of(epoch)];
    undefine op.buf;
    lun[l].reset_pending := false;
    undefine lun[l].reset_tag;
    lun[l].resetting := true;
    lun[mate(l)].resetting := true;
  end;

  rule "sched resume"
    lun[l].susp = S_PARKED & !lun[l].active & !op.valid & !lun[l].resetting
    & !lun[l].reset_pending
    & (ce_rec | (!lun[l].reserved & (lun[l].susp_reads >= READS_PER_SUSP | !read_waiting(l))))
  ==>
  begin
    bank_inc(table[lun[l].parked_tag].epoch);
    lun[l].susp_epoch := table[lun[l].parked_tag].epoch;
    send_op(lun[l].parked_tag, EP_RESUME, l, table[lun[l].parked_tag].epoch);
    op.ver := table[lun[l].parked_tag].ver;
    lun[l].susp := S_RESUMING;
  end;

  rule "sched grant recovery"
    lun[l].retry_pending & !ce_rec
  ==>
  begin
    ce_rec := true;
    ce_rec_lun := l;
  end;

  -- recovery takes the CE once the die is quiet: no parked op, mate idle
  rule "sched dispatch retry"
    lun[l].retry_pending & lun[l].hold & !op.valid & ce_rec & ce_rec_lun = l
    & !lun[l].active & lun[l].susp = S_NONE & !lun[l].resetting & !lun[l].reset_pending
    & !lun[mate(l)].active & lun[mate(l)].susp = S_NONE & !lun[mate(l)].resetting
    & !lun[mate(l)].reset_pending
  ==>
  var t: tag_t;
  begin
    t := lun[l].hold_tag;
    bank_inc(table[t].epoch);
    if lun[l].retry_restore then
      send_op(t, EP_RETRY_RESTORE, l, table[t].epoch);
    else
      send_op(t, EP_RETRY_READ, l, table[t].epoch);
    end;
    op.ver := table[t].ver;
    lun[l].retry_pending := false;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := C_READ;
  end;
end;

-- scheduler: sequencer events
rule "sched event"
  evq_count > 0
==>
var e: evt_t;
var l: lun_t;
var t: tag_t;
begin
  e := evq[0];
  pop_evt();
  l := e.lun;
  t := e.tag;
  switch e.ep
  case EP_READ, EP_RETRY_READ, EP_RETRY_RESTORE:
    assert lun[l].active & lun[l].active_tag = t "read event for a LUN not running it";
    end_active(l);
    if e.ep != EP_READ then
      bank_dec(table[t].epoch);
    end;
    if (e.ep = EP_RETRY_RESTORE & e.kind = EV_DONE) | (e.ep != EP_RETRY_RESTORE & e.kind = EV_DOUT_DONE) then
      lun[l].hold := true;
      lun[l].hold_tag := t;
      if lun[l].final_early then
        lun[l].final_early := false;
        read_stopped(l, t);
      end;
    elsif e.kind = EV_TIMEOUT then
      lun[l].final_early := false;
      read_stopped(l, t);
      start_lun_reset(l, t);
    elsif e.kind = EV_RESET_ABORT then
      lun[l].final_early := false;
      read_stopped(l, t);
    else
      error "unexpected event for a read";
    end;
  case EP_PROGRAM, EP_ERASE, EP_READ_ID:
    if lun[l].susp = S_PARKED & lun[l].parked_tag = t then
      assert e.kind = EV_RESET_ABORT "parked op ended other than by reset";
      lun[l].susp := S_NONE;
      undefine lun[l].parked_tag;
      lun[l].susp_count := 0;
    else
      assert lun[l].active & lun[l].active_tag = t "op event for a LUN not running it";
      end_active(l);
      if lun[l].susp = S_NONE then
        lun[l].susp_count := 0;
      end;
    end;
    if e.ep = EP_READ_ID then
      lun[mate(l)].mate_hold := false;
    end;
    if e.ep = EP_PROGRAM then
      free_buf(table[t].buf);
      dm_owner[table[t].buf].valid := false;
    end;
    switch e.kind
    case EV_DONE, EV_RESET_ABORT:
    case EV_TIMEOUT:
      start_lun_reset(l, t);
    else
      error "unexpected event for an op";
    end;
    retire(t);
    complete(t);
  case EP_SUSPEND:
    assert lun[l].susp = S_SUSPENDING "suspend answer while not suspending";
    switch e.kind
    case EV_SUSPENDED:
      assert lun[l].active & lun[l].active_tag = t "parked op is not the running one";
      lun[l].susp := S_PARKED;
      lun[l].parked_tag := t;
      lun[l].susp_reads := 0;
      end_active(l);
    case EV_NOT_SUSPENDED:
      lun[l].susp := S_NONE;
      lun[l].susp_count := 0;
      if lun[l].active & lun[l].active_tag = t & e.carries_final then
        end_active(l);
        if table[t].cls = C_PROG then
          free_buf(table[t].buf);
          dm_owner[table[t].buf].valid := false;
        end;
        retire(t);
        complete(t);
      end;
    else
      error "unexpected event for a suspend";
    end;
    bank_dec(lun[l].susp_epoch);
    undefine lun[l].susp_epoch;
  case EP_RESUME:
    assert lun[l].susp = S_RESUMING & e.kind = EV_RESUMED "unexpected resume event";
    lun[l].susp := S_NONE;
    lun[l].active := true;
    lun[l].active_tag := t;
    lun[l].active_cls := table[t].cls;
    undefine lun[l].parked_tag;
    bank_dec(table[t].epoch);
  case EP_RESET:
    assert lun[l].resetting "reset event while not resetting";
    lun[l].resetting := false;
    lun[mate(l)].resetting := false;
    switch e.kind
    case EV_DONE:
    case EV_TIMEOUT:
      lun[l].failed := true;
    else
      error "unexpected event for a reset";
    end;
    retire(t);
    complete(t);
  case EP_LUN_RESET:
    assert lun[l].resetting "lun reset event while not resetting";
    lun[l].resetting := false;
    lun[mate(l)].resetting := false;
    bank_dec(lun[l].reset_epoch);
    undefine lun[l].reset_epoch;
    switch e.kind
    case EV_DONE:
    case EV_TIMEOUT:
      lun[l].failed := true;
    else
      error "unexpected event for a lun reset";
    end;
  else
    error "unexpected entry point";
  end;
end;

-- scheduler: recovery manager and data mover messages

rule "sched rrm message"
  rrm_msg.valid
==>
var t: tag_t;
var l: lun_t;
begin
  t := rrm_msg.tag;
  assert table[t].valid & table[t].cls = C_READ & table[t].st = E_DISPATCHED "rrm message for no read";
  l := table[t].lun;
  if rrm_msg.final then
    if lun[l].active & lun[l].active_tag = t then
      lun[l].final_early := true;
    else
      assert lun[l].hold & lun[l].hold_tag = t "final for a read the LUN does not hold";
      read_stopped(l, t);
    end;
  else
    assert ((lun[l].hold & lun[l].hold_tag = t) | (lun[l].active & lun[l].active_tag = t))
      & !lun[l].retry_pending "retry for a read the LUN does not hold";
    lun[l].retry_pending := true;
    lun[l].retry_restore := rrm_msg.restore;
  end;
  undefine rrm_msg;
  rrm_msg.valid := false;
end;

rule "sched staged"
  staged_msg.valid
==>
var b: buf_t;
begin
  b := staged_msg.buf;
  for t: tag_t do
    if table[t].valid & table[t].st = E_STAGING & table[t].buf = b then
      if table[t].marked | staged_msg.host_error then
        free_buf(b);
        dm_owner[b].valid := false;
        retire(t);
        complete(t);
      else
        table[t].st := E_STAGED;
      end;
    end;
  end;
  undefine staged_msg;
  staged_msg.valid := false;
end;

rule "sched release"
  rel_msg.valid
==>
begin
  free_buf(rel_msg.buf);
  undefine rel_msg;
  rel_msg.valid := false;
end;

-- sequencer

function die_busy(l: lun_t): boolean;
begin
  return active_ctx[l].valid | (reset_ctx.valid);
end;

procedure check_bank(e: epoch_t; v: ver_t);
begin
  assert bank_ver[bank_of(e)] = v "op runs with a rewritten bank";
end;

procedure start_ctx(l: lun_t);
begin
  active_ctx[l].valid := true;
  active_ctx[l].tag := op.tag;
  active_ctx[l].ep := op.ep;
  active_ctx[l].blk := op.blk;
  active_ctx[l].epoch := op.epoch;
  active_ctx[l].ver := op.ver;
  if isundefined(op.buf) then
    undefine active_ctx[l].buf;
  else
    active_ctx[l].buf := op.buf;
  end;
  if isundefined(op.blk) then
    undefine active_ctx[l].blk;
  end;
end;

procedure clear_op();
begin
  undefine op;
  op.valid := false;
end;

-- reset stops every context of the CE
procedure abort_ctx(l: lun_t);
var t: tag_t;
begin
  if active_ctx[l].valid then
    t := active_ctx[l].tag;
    push_evt(t, l, active_ctx[l].ep, EV_RESET_ABORT, false);
    switch active_ctx[l].ep
    case EP_READ, EP_RETRY_READ:
      ghost_final(t);
      dm_end[active_ctx[l].buf] := D_ABORT;
      rrm[t] := R_IDLE;
    case EP_RETRY_RESTORE:
      ghost_final(t);
      dm_end[active_ctx[l].buf] := D_ABORT;
      rrm[t] := R_IDLE;
    case EP_PROGRAM, EP_ERASE:
      nand[l][active_ctx[l].blk] := GARBAGE;
      ghost_final(t);
    case EP_READ_ID:
      ghost_final(t);
    else
    end;
    undefine active_ctx[l];
    active_ctx[l].valid := false;
  end;
  if parked_ctx[l].valid then
    t := parked_ctx[l].tag;
    push_evt(t, l, parked_ctx[l].ep, EV_RESET_ABORT, false);
    nand[l][parked_ctx[l].blk] := GARBAGE;
    ghost_final(t);
    undefine parked_ctx[l];
    parked_ctx[l].valid := false;
  end;
end;

function assign_waits(): boolean;
begin
  return exists i: 0..1 do assign_q[i].valid & assign_q[i].tag = op.tag endexists;
end;

rule "seq accept op"
  op.valid & !(op.ep = EP_SUSPEND) & !assign_waits()
==>
var l: lun_t;
var t: tag_t;
begin
  l := op.lun;
  t := op.tag;
  check_bank(op.epoch, op.ver);
  switch op.ep
  case EP_READ, EP_PROGRAM, EP_ERASE:
    assert !die_busy(l) "array op to a busy LUN";
    assert !(op.ep != EP_READ & parked_ctx[l].valid) "program or erase beside a parked op";
    for u: tag_t do
      assert !fe_before[t][u] "op started ahead of an older op on its block";
    end;
    if op.ep != EP_ERASE then
      assert dm_owner[op.buf].valid & dm_owner[op.buf].tag = t "op runs on a buffer it does not own";
    end;
    start_ctx(l);
  case EP_READ_ID, EP_RETRY_READ, EP_RETRY_RESTORE:
    assert !die_busy(l) & !die_busy(mate(l)) & !parked_ctx[l].valid & !parked_ctx[mate(l)].valid
      "target-scope op while the CE is busy";
    if op.ep != EP_READ_ID then
      assert dm_owner[op.buf].valid & dm_owner[op.buf].tag = t "retry on a buffer it does not own";
    end;
    start_ctx(l);
  case EP_RESET, EP_LUN_RESET:
    assert !reset_ctx.valid "reset while resetting";
    abort_ctx(l);
    abort_ctx(mate(l));
    reset_ctx.valid := true;
    reset_ctx.tag := t;
    reset_ctx.ep := op.ep;
    reset_ctx.epoch := op.epoch;
    reset_ctx.ver := op.ver;
    reset_lun := l;
  case EP_RESUME:
    assert parked_ctx[l].valid & parked_ctx[l].tag = t & !active_ctx[l].valid "resume without a parked op";
    active_ctx[l] := parked_ctx[l];
    undefine parked_ctx[l];
    parked_ctx[l].valid := false;
    push_evt(t, l, EP_RESUME, EV_RESUMED, false);
  else
    error "unknown op";
  end;
  clear_op();
end;

rule "seq suspend parks op"
  op.valid & op.ep = EP_SUSPEND & active_ctx[op.lun].valid
==>
var l: lun_t;
begin
  l := op.lun;
  check_bank(op.epoch, op.ver);
  assert active_ctx[l].tag = op.tag "suspend names another op";
  assert !parked_ctx[l].valid "second park";
  parked_ctx[l] := active_ctx[l];
  undefine active_ctx[l];
  active_ctx[l].valid := false;
  push_evt(op.tag, l, EP_SUSPEND, EV_SUSPENDED, false);
  clear_op();
end;

procedure finish_array_op(l: lun_t);
var t: tag_t;
begin
  t := active_ctx[l].tag;
  if active_ctx[l].ep = EP_PROGRAM then
    assert buf_data[active_ctx[l].buf] = fe_stamp[t] "program data taken from a reused buffer";
    nand[l][active_ctx[l].blk] := buf_data[active_ctx[l].buf];
  else
    nand[l][active_ctx[l].blk] := 0;
  end;
  ghost_final(t);
  undefine active_ctx[l];
  active_ctx[l].valid := false;
end;

ruleset carries: boolean do
  rule "seq suspend finds op finished"
    op.valid & op.ep = EP_SUSPEND & active_ctx[op.lun].valid
  ==>
  var l: lun_t;
  var t: tag_t;
  begin
    l := op.lun;
    t := op.tag;
    check_bank(op.epoch, op.ver);
    assert active_ctx[l].tag = t "suspend names another op";
    finish_array_op(l);
    if carries then
      push_evt(t, l, EP_SUSPEND, EV_NOT_SUSPENDED, true);
    else
      push_evt(t, l, (table[t].cls = C_PROG ? EP_PROGRAM : EP_ERASE), EV_DONE, false);
      push_evt(t, l, EP_SUSPEND, EV_NOT_SUSPENDED, false);
    end;
    clear_op();
  end;
end;

-- the op is still busy but its status does not show it suspended
rule "seq suspend declines"
  op.valid & op.ep = EP_SUSPEND & active_ctx[op.lun].valid
==>
begin
  check_bank(op.epoch, op.ver);
  assert active_ctx[op.lun].tag = op.tag "suspend names another op";
  push_evt(op.tag, op.lun, EP_SUSPEND, EV_NOT_SUSPENDED, false);
  clear_op();
end;

rule "seq suspend with no op"
  op.valid & op.ep = EP_SUSPEND & !active_ctx[op.lun].valid
==>
begin
  check_bank(op.epoch, op.ver);
  push_evt(op.tag, op.lun, EP_SUSPEND, EV_NOT_SUSPENDED, false);
  clear_op();
end;

ruleset l: lun_t do
  rule "seq op ends"
    active_ctx[l].valid & evq_count < EVQ
  ==>
  var t: tag_t;
  var b: buf_t;
  begin
    t := active_ctx[l].tag;
    check_bank(active_ctx[l].epoch, active_ctx[l].ver);
    switch active_ctx[l].ep
    case EP_READ, EP_RETRY_READ:
      b := active_ctx[l].buf;
      assert dm_owner[b].valid & dm_owner[b].tag = t "read lands in a buffer it does not own";
      buf_data[b] := nand[l][active_ctx[l].blk];
      read_val[t] := nand[l][active_ctx[l].blk];
      push_evt(t, l, active_ctx[l].ep, EV_DOUT_DONE, false);
      if active_ctx[l].ep = EP_READ then
        rrm[t] := R_PAGE;
      else
        rrm[t] := R_RESTORE;
      end;
      undefine active_ctx[l];
      active_ctx[l].valid := false;
    case EP_RETRY_RESTORE:
      push_evt(t, l, EP_RETRY_RESTORE, EV_DONE, false);
      rrm[t] := R_LAST;
      undefine active_ctx[l];
      active_ctx[l].valid := false;
    case EP_PROGRAM, EP_ERASE:
      push_evt(t, l, active_ctx[l].ep, EV_DONE, false);
      finish_array_op(l);
    case EP_READ_ID:
      push_evt(t, l, EP_READ_ID, EV_DONE, false);
      ghost_final(t);
      undefine active_ctx[l];
      active_ctx[l].valid := false;
    else
      error "unknown context";
    end;
  end;

  rule "seq busy timeout"
    TIMEOUTS & active_ctx[l].valid & timeouts = 0 & evq_count < EVQ
    & (active_ctx[l].ep = EP_READ | active_ctx[l].ep = EP_PROGRAM | active_ctx[l].ep = EP_ERASE)
  ==>
  var t: tag_t;
  begin
    t := active_ctx[l].tag;
    timeouts := 1;
    push_evt(t, l, active_ctx[l].ep, EV_TIMEOUT, false);
    if active_ctx[l].ep = EP_READ then
      dm_end[active_ctx[l].buf] := D_ABORT;
      ghost_final(t);
    else
      nand[l][active_ctx[l].blk] := GARBAGE;
      ghost_final(t);
    end;
    undefine active_ctx[l];
    active_ctx[l].valid := false;
  end;
end;

ruleset timed_out: boolean do
  rule "seq reset ends"
    reset_ctx.valid & evq_count < EVQ & (timed_out -> (TIMEOUTS & timeouts = 0))
  ==>
  begin
    check_bank(reset_ctx.epoch, reset_ctx.ver);
    if timed_out then
      timeouts := 1;
      push_evt(reset_ctx.tag, reset_lun, reset_ctx.ep, EV_TIMEOUT, false);
    else
      push_evt(reset_ctx.tag, reset_lun, reset_ctx.ep, EV_DONE, false);
    end;
    if reset_ctx.ep = EP_RESET then
      ghost_final(reset_ctx.tag);
    end;
    undefine reset_ctx;
    reset_ctx.valid := false;
    undefine reset_lun;
  end;
end;

-- read-recovery manager

ruleset t: tag_t do
  rule "rrm final"
    (rrm[t] = R_PAGE | rrm[t] = R_LAST) & !rrm_msg.valid
  ==>
  begin
    rrm_msg.valid := true;
    rrm_msg.tag := t;
    rrm_msg.final := true;
    rrm_msg.restore := false;
    rrm[t] := R_IDLE;
    ghost_final(t);
    for b: buf_t do
      if dm_owner[b].valid & dm_owner[b].tag = t & !dm_owner[b].prog then
        dm_end[b] := D_FINAL;
      end;
    end;
  end;

  rule "rrm retry"
    RETRIES & rrm[t] = R_PAGE & retries = 0 & !rrm_msg.valid
  ==>
  begin
    retries := 1;
    rrm_msg.valid := true;
    rrm_msg.tag := t;
    rrm_msg.final := false;
    rrm_msg.restore := false;
    rrm[t] := R_RETRY;
  end;

  rule "rrm restore"
    rrm[t] = R_RESTORE & !rrm_msg.valid
  ==>
  begin
    rrm_msg.valid := true;
    rrm_msg.tag := t;
    rrm_msg.final := false;
    rrm_msg.restore := true;
    rrm[t] := R_RETRY;
  end;
end;

-- data mover

rule "dm assign"
  assign_q[0].valid
==>
var b: buf_t;
begin
  b := assign_q[0].buf;
  assert !dm_owner[b].valid "buffer assigned while owned";
  dm_owner[b].valid := true;
  dm_owner[b].tag := assign_q[0].tag;
  dm_owner[b].prog := assign_q[0].prog;
  dm_owner[b].staged := false;
  dm_end[b] := D_NONE;
  assign_q[0] := assign_q[1];
  undefine assign_q[1];
  assign_q[1].valid := false;
end;

ruleset b: buf_t; host_error: boolean do
  rule "dm staged"
    dm_owner[b].valid & dm_owner[b].prog & !dm_owner[b].staged & !staged_msg.valid
    & (host_error -> HOST_ERRORS)
  ==>
  begin
    buf_data[b] := fe_stamp[dm_owner[b].tag];
    dm_owner[b].staged := true;
    staged_msg.valid := true;
    staged_msg.buf := b;
    staged_msg.host_error := host_error;
  end;
end;

ruleset b: buf_t do
  rule "dm read complete"
    dm_owner[b].valid & !dm_owner[b].prog & dm_end[b] != D_NONE & !rel_msg.valid
    & !table[dm_owner[b].tag].valid
  ==>
  begin
    if dm_end[b] = D_FINAL then
      assert buf_data[b] = read_val[dm_owner[b].tag] "read data overwritten in its buffer";
    end;
    complete(dm_owner[b].tag);
    undefine dm_owner[b];
    dm_owner[b].valid := false;
    dm_end[b] := D_NONE;
    rel_msg.valid := true;
    rel_msg.buf := b;
  end;
end;

-- configuration bank

rule "cfg write shadow"
  bank_cnt[1 - bank_of(epoch)] = 0 & bank_ver[1 - bank_of(epoch)] < MAX_VER
==>
begin
  bank_ver[1 - bank_of(epoch)] := bank_ver[1 - bank_of(epoch)] + 1;
end;

rule "cfg commit"
  bank_cnt[1 - bank_of(epoch)] = 0 & epoch < MAX_EPOCH
==>
begin
  epoch := epoch + 1;
end;

rule "cfg abort"
  ABORTS & aborts = 0
==>
begin
  aborts := 1;
  for t: tag_t do
    if table[t].valid & table[t].st != E_DISPATCHED then
      table[t].marked := true;
    end;
  end;
end;

-- quiet system starts over, so a stuck state is a deadlock
rule "all done"
  budget = 0 & !fe_msg.valid & (forall t: tag_t do !fe_busy[t] endforall)
  & !op.valid & evq_count = 0 & !reset_ctx.valid & !rel_msg.valid
  & (forall l: lun_t do !lun[l].reset_pending & !lun[l].resetting endforall)
==>
begin
  for b: buf_t do
    assert !buf_busy[b] "buffer leaked";
  end;
  for k: bank_t do
    assert bank_cnt[k] = 0 "bank count leaked";
  end;
  for l: lun_t do
    assert lun_idle(l) | lun[l].failed "LUN left held";
  end;
  init();
end;
