-- Row-count cache read-modify-write pipeline, one clock cycle per rule
--
-- Size: one rank and bank, 4 rows in 2 RCT lines of 2 rows, one group per
-- line, SETS sets of 1 way, 2 miss entries and 2 write slots. Counts run 0..3
-- with T_G = 1 and t_h - 1 = 2.
--
-- Results with the constants below (rumur v2025.02.02, 2 threads):
--   698,003 states, no error, 239 s on a loaded machine. A write
--   acknowledgement is registered for one cycle before it frees or requeues
--   its slot, as in the RTL.
-- With MAX_ACTS 4 the run found "count below the true count" at 1,116,192
-- states: a failed read replaced a count above t_h - 1 by t_h - 1, and a
-- decrement merged into the entry then took the dispatched count off it. The
-- fill now ignores merged decrements when its base came from a failed read.
-- The fixed model at MAX_ACTS 4 ran past 10 minutes (3.7M states, no error
-- by then), so the committed bound is 3 ACTs.
-- With MAX_ACTS 5, MAX_ERRORS 0, MAX_DECS 0, MAX_FLIPS 0: 129,885 states, no
-- error, about 100 s, with FIX_WB_RULE true and false alike. Two write slots
-- cannot hold both initializing writes and the write-back, so this size does
-- not reach the review case; the RTL smoke test covers it.
const
  ROWS: 4;
  ROWS_PER_LINE: 2;
  LINES: 2;
  SETS: 1;
  MISS: 2;
  WBUF: 2;
  MAXC: 3;
  TG: 1;
  TH1: 2;
  MAX_FLIPS: 1;
  MAX_ERRORS: 1;
  MAX_DECS: 1;
  MAX_ACTS: 3;
  PEND_MAX: 7;

  -- A miss is served from an initializing write only when that write is the
  -- only write to the line in the buffer. false gives the rule that ignores
  -- queued write-backs.
  FIX_WB_RULE: true;

type
  row_t: 0..ROWS-1;
  line_t: 0..LINES-1;
  set_t: 0..SETS-1;
  byte_t: 0..ROWS_PER_LINE-1;
  cnt_t: 0..MAXC;
  pend_t: 0..PEND_MAX;
  mi_t: 0..MISS-1;
  wi_t: 0..WBUF-1;
  ebit_t: 0..1;
  epoch_t: 0..MAX_FLIPS;
  err_t: 0..MAX_ERRORS;
  decs_t: 0..MAX_DECS;
  acts_t: 0..MAX_ACTS;
  tagsel_t: 0..MISS+WBUF;
  tag_t: 0..ROWS/SETS-1;

  kind_t: enum { K_INC, K_INIT, K_DEC, K_FILL, K_SCRUB };
  mstate_t: enum { M_FREE, M_WAITL, M_RREQ, M_WRSP, M_FILLR, M_FILLB, M_ZOMB, M_DROP, M_REPAIR };
  wstate_t: enum { W_FREE, W_QUEUED, W_ISSUED };
  act_t: enum { A_HIT, A_MERGE, A_SERVE, A_WAIT, A_SHARE, A_READ, A_OTHER };

  entry_t: record
    valid: boolean;
    tag: tag_t;
    cnt: cnt_t;
    dirty: boolean;
    ebit: ebit_t;
  end;

  op_t: record
    valid: boolean;
    kind: kind_t;
    row: row_t;
    set: set_t;
    amt: cnt_t;
    mi: mi_t;
    ebit: ebit_t;
    epoch: epoch_t;
  end;

  -- decision registered at the end of S1
  dec_t: record
    valid: boolean;
    op: op_t;
    act: act_t;
    old: entry_t;
    mi: mi_t;
    sval: cnt_t;
    wait: array[wi_t] of boolean;
    fincs: cnt_t;
    fdec: cnt_t;
    fbase: cnt_t;
  end;

  wr_t: record
    valid: boolean;
    set: set_t;
    ent: entry_t;
  end;

  me_t: record
    st: mstate_t;
    row: row_t;
    ebit: ebit_t;
    owner: mi_t;
    incs: cnt_t;
    dec: cnt_t;
    base: cnt_t;
    lost: boolean;
    wait: array[wi_t] of boolean;
    rep: boolean;
  end;

  wb_t: record
    st: wstate_t;
    full: boolean;
    line: line_t;
    byte: byte_t;
    val: cnt_t;
    mask: array[byte_t] of boolean;
    ebit: ebit_t;
    tried: boolean;
    tried_or_repair: boolean;
    -- older[j]: slot j was created before this one
    older: array[wi_t] of boolean;
  end;

  mreq_t: record
    valid: boolean;
    wr: boolean;
    mi: mi_t;
    wi: wi_t;
  end;

  -- write acknowledgement, registered before it frees or requeues its slot
  ack_t: record
    valid: boolean;
    wi: wi_t;
    err: boolean;
  end;

  rsp_t: record
    valid: boolean;
    wr: boolean;
    mi: mi_t;
    wi: wi_t;
    err: boolean;
    fixed: boolean;
    data: array[byte_t] of cnt_t;
  end;

var
  -- design
  ram: array[set_t] of entry_t;
  rd: entry_t;
  s1: op_t;
  s2: dec_t;
  wprev: wr_t;
  mf: array[mi_t] of me_t;
  wb: array[wi_t] of wb_t;
  mreq: mreq_t;
  mreq_wr_turn: boolean;
  rsp: rsp_t;
  ackq: ack_t;
  scrub_active: boolean;
  scrub_set: set_t;
  gct_turn: boolean;

  -- environment
  epoch: epoch_t;
  rct: array[row_t] of cnt_t;
  out_rd: array[mi_t] of boolean;
  out_wr: array[wi_t] of boolean;
  gct_op: op_t;
  dec_op: op_t;
  hot: array[line_t] of boolean;
  errors: err_t;
  decs: decs_t;
  acts: acts_t;

  -- ghosts
  tru: array[row_t] of cnt_t;
  pend: array[row_t] of pend_t;
  last: array[row_t] of cnt_t;
  lastv: array[row_t] of boolean;
  decbusy: array[row_t] of boolean;
  -- the row's count passed MAXC in this epoch, outside the modeled range
  ovf: array[row_t] of boolean;

-- Address helpers

function line_of(r: row_t): line_t;
begin
  return r / ROWS_PER_LINE;
end;

function byte_of(r: row_t): byte_t;
begin
  return r % ROWS_PER_LINE;
end;

function set_of(r: row_t): set_t;
begin
  return r % SETS;
end;

function tag_of(r: row_t): tag_t;
begin
  return r / SETS;
end;

function row_at(s: set_t; t: tag_t): row_t;
begin
  return t * SETS + s;
end;

function ebit_now(): ebit_t;
begin
  return epoch % 2;
end;

function sat_add(a: cnt_t; b: cnt_t): cnt_t;
begin
  if a + b > MAXC then return MAXC; else return a + b; endif;
end;

function sat_sub(a: cnt_t; b: cnt_t): cnt_t;
begin
  if a < b then return 0; else return a - b; endif;
end;

function cnt_max(a: cnt_t; b: cnt_t): cnt_t;
begin
  if a > b then return a; else return b; endif;
end;

function has_line(k: kind_t): boolean;
begin
  return k != K_SCRUB;
end;

function op_line(o: op_t): line_t;
begin
  return line_of(o.row);
end;

function op_set(o: op_t): set_t;
begin
  if o.kind = K_SCRUB then return o.set; else return set_of(o.row); endif;
end;

function free_mf(): 0..MISS;
var n: 0..MISS;
begin
  n := 0;
  for i: mi_t do
    if mf[i].st = M_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function free_wb(): 0..WBUF;
var n: 0..WBUF;
begin
  n := 0;
  for i: wi_t do
    if wb[i].st = W_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function first_free_wb(): wi_t;
begin
  for i: wi_t do
    if wb[i].st = W_FREE then return i; endif;
  endfor;
  error "no free write slot";
end;

-- Ghost checks on every count event

procedure Event(r: row_t; c: cnt_t; acts: pend_t);
begin
  assert pend[r] >= acts "increment resolved twice";
  pend[r] := pend[r] - acts;
  assert ovf[r] | c + pend[r] >= tru[r] "count below the true count";
  last[r] := c;
  lastv[r] := true;
end;

procedure Resolve(r: row_t; acts: pend_t);
begin
  assert pend[r] >= acts "increment resolved twice";
  pend[r] := pend[r] - acts;
end;

procedure ClearOp(var o: op_t);
begin
  undefine o;
  o.valid := false;
end;

procedure FreeMiss(i: mi_t);
begin
  undefine mf[i];
  mf[i].st := M_FREE;
end;

procedure FreeSlot(i: wi_t);
begin
  undefine wb[i];
  wb[i].st := W_FREE;
end;

-- New write at slot i, younger than every write in the buffer
procedure NewWrite(i: wi_t; full: boolean; l: line_t; b: byte_t; v: cnt_t; eb: ebit_t; tried: boolean;
                   tried_or_repair: boolean);
begin
  wb[i].st := W_QUEUED;
  wb[i].full := full;
  wb[i].line := l;
  if full then undefine wb[i].byte; else wb[i].byte := b; endif;
  wb[i].val := v;
  for k: byte_t do
    wb[i].mask[k] := full | k = b;
  endfor;
  wb[i].ebit := eb;
  wb[i].tried := tried;
  wb[i].tried_or_repair := tried_or_repair;
  for j: wi_t do
    wb[i].older[j] := j != i & wb[j].st != W_FREE;
    if j != i & wb[j].st != W_FREE then wb[j].older[i] := false; endif;
  endfor;
  -- a repair leaves the bytes of other write-backs of its line alone, while
  -- an initialization overwrites whatever an earlier epoch left there
  if full & tried_or_repair then
    for j: wi_t do
      if j != i & wb[j].st != W_FREE & wb[j].line = l & !wb[j].full then
        wb[i].mask[wb[j].byte] := false;
      endif;
    endfor;
  endif;
end;

-- Writes to one line leave in creation order, one at a time
function blocked(i: wi_t): boolean;
begin
  for j: wi_t do
    if j != i & wb[j].st != W_FREE & wb[j].line = wb[i].line
       & (wb[j].st = W_ISSUED | (wb[j].st = W_QUEUED & wb[i].older[j])) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Array write of the op in S2, also used as the forwarding source of S1

function s2_write(): wr_t;
var w: wr_t;
    e: entry_t;
    c: cnt_t;
begin
  undefine w;
  w.valid := false;
  if !s2.valid then return w; endif;
  if s2.op.kind = K_SCRUB then
    if s2.old.valid & s2.old.ebit != ebit_now() then
      w.valid := true;
      w.set := s2.op.set;
      undefine w.ent;
      w.ent.valid := false;
    endif;
    return w;
  endif;
  if s2.op.ebit != ebit_now() then return w; endif;
  if s2.op.kind = K_DEC & s2.op.epoch != epoch then return w; endif;
  if s2.op.kind = K_FILL then
    c := sat_add(sat_sub(s2.fbase, s2.fdec), s2.fincs);
  elsif s2.act = A_HIT then
    if s2.op.kind = K_INC then c := sat_add(s2.old.cnt, 1); else c := sat_sub(s2.old.cnt, s2.op.amt); endif;
  elsif s2.act = A_SERVE then
    if s2.op.kind = K_INC then c := sat_add(s2.sval, 1); else c := sat_sub(s2.sval, s2.op.amt); endif;
  else
    return w;
  endif;
  w.valid := true;
  w.set := set_of(s2.op.row);
  e.valid := true;
  e.tag := tag_of(s2.op.row);
  e.cnt := c;
  e.dirty := true;
  e.ebit := ebit_now();
  w.ent := e;
  return w;
end;

-- The write-back that S2 creates this cycle, if any
function s2_evicts(): boolean;
begin
  return s2.valid & s2.op.kind != K_SCRUB & s2.op.ebit = ebit_now()
       & !(s2.op.kind = K_DEC & s2.op.epoch != epoch)
       & (s2.op.kind = K_FILL | s2.act = A_SERVE)
       & s2.old.valid & s2.old.ebit = ebit_now() & s2.old.dirty;
end;

function may_write(k: kind_t): boolean;
begin
  return k != K_SCRUB;
end;

-- An entry whose read failed holds the line's repair until a slot is free
function repair_pending(): boolean;
begin
  for i: mi_t do
    if mf[i].st = M_REPAIR & mf[i].ebit = ebit_now() then return true; endif;
  endfor;
  return false;
end;

function repair_now(s2alloc: boolean): boolean;
begin
  return repair_pending() & !s2alloc
       & free_wb() > (s1.valid & may_write(s1.kind) ? 1 : 0) + (s2.valid & may_write(s2.op.kind) ? 1 : 0);
end;

function repair_idx(): mi_t;
begin
  for i: mi_t do
    if mf[i].st = M_REPAIR & mf[i].ebit = ebit_now() then return i; endif;
  endfor;
  error "no repair pending";
end;

-- S1: compare and look up, from the RAM word with forwarding

procedure Stage1(w2: wr_t; s2alloc: boolean; var d: dec_t);
var e: entry_t;
    r: row_t;
    l: line_t;
    n: 0..WBUF;
    nfull: 0..WBUF;
    fi: wi_t;
    found: boolean;
begin
  undefine d;
  d.valid := false;
  if !s1.valid then return; endif;
  d.valid := true;
  d.op := s1;
  e := rd;
  if wprev.valid & wprev.set = op_set(s1) then e := wprev.ent; endif;
  if w2.valid & w2.set = op_set(s1) then e := w2.ent; endif;
  d.old := e;
  if s1.kind = K_SCRUB | s1.kind = K_INIT then
    d.act := A_OTHER;
    return;
  endif;
  r := s1.row;
  l := line_of(r);
  if s1.kind = K_FILL & s1.ebit != ebit_now() then
    d.act := A_OTHER;
    return;
  endif;
  if s1.kind = K_FILL then
    assert !(e.valid & e.ebit = s1.ebit & e.tag = tag_of(r)) "filled row already cached";
    d.act := A_OTHER;
    d.fincs := mf[s1.mi].incs;
    -- t_h - 1 from a failed read stands for the lost count, decrements included
    if mf[s1.mi].lost then d.fdec := 0; else d.fdec := mf[s1.mi].dec; endif;
    d.fbase := mf[s1.mi].base;
    return;
  endif;

  -- hit
  if e.valid & e.ebit = s1.ebit & e.tag = tag_of(r) then
    d.act := A_HIT;
    return;
  endif;

  -- row in flight
  for i: mi_t do
    if mf[i].st != M_FREE & mf[i].st != M_ZOMB & mf[i].st != M_DROP & mf[i].st != M_REPAIR
       & mf[i].ebit = s1.ebit & mf[i].row = r then
      d.act := A_MERGE;
      d.mi := i;
      return;
    endif;
  endfor;

  -- writes to the line, including the write-back S2 creates this cycle
  n := 0;
  nfull := 0;
  for i: wi_t do
    d.wait[i] := false;
    if wb[i].st != W_FREE & wb[i].line = l then
      d.wait[i] := true;
      n := n + 1;
      if wb[i].full & wb[i].ebit = s1.ebit & wb[i].mask[byte_of(r)] then
        nfull := nfull + 1;
        d.sval := wb[i].val;
      endif;
    endif;
  endfor;
  if s2_evicts() & line_of(row_at(set_of(s2.op.row), s2.old.tag)) = l then
    fi := first_free_wb();
    d.wait[fi] := true;
    n := n + 1;
  endif;
  if repair_now(s2alloc) & line_of(mf[repair_idx()].row) = l then
    fi := first_free_wb();
    d.wait[fi] := true;
    n := n + 1;
  endif;
  -- a repair still waiting for a slot counts as one more value write
  for i: mi_t do
    if mf[i].st = M_REPAIR & mf[i].ebit = s1.ebit & line_of(mf[i].row) = l
       & !(repair_now(s2alloc) & i = repair_idx()) then
      n := n + 1;
      nfull := nfull + 1;
      d.sval := TH1;
    endif;
  endfor;
  if n > 0 then
    if (FIX_WB_RULE & n = 1 & nfull = 1) | (!FIX_WB_RULE & nfull > 0) then
      d.act := A_SERVE;
    else
      d.act := A_WAIT;
      undefine d.sval;
    endif;
    return;
  endif;
  undefine d.wait;

  -- line read in flight
  for i: mi_t do
    if (mf[i].st = M_RREQ | mf[i].st = M_WRSP) & mf[i].ebit = s1.ebit & line_of(mf[i].row) = l then
      d.act := A_SHARE;
      d.mi := mf[i].owner;
      return;
    endif;
  endfor;
  d.act := A_READ;
end;

-- S2: apply the decision

procedure Stage2(w2: wr_t);
var c: cnt_t;
    i: mi_t;
    found: boolean;
    r: row_t;
begin
  if !s2.valid then return; endif;
  if s2.op.kind = K_SCRUB then
    if s2.op.set = SETS - 1 then scrub_active := false; endif;
    return;
  endif;
  r := s2.op.row;

  -- ops of an earlier epoch
  if s2.op.ebit != ebit_now() | (s2.op.kind = K_DEC & s2.op.epoch != epoch) then
    if s2.op.kind = K_INC | s2.op.kind = K_INIT then Resolve(r, 1); endif;
    if s2.op.kind = K_DEC then decbusy[r] := false; endif;
    return;
  endif;

  if s2.op.kind = K_DEC then decbusy[r] := false; endif;

  if (s2.op.kind = K_FILL & sat_sub(s2.fbase, s2.fdec) + s2.fincs > MAXC)
     | (s2.op.kind = K_INC & s2.act = A_HIT & s2.old.cnt = MAXC)
     | (s2.op.kind = K_INC & s2.act = A_SERVE & s2.sval = MAXC) then
    ovf[r] := true;
  endif;

  if s2_evicts() then
    NewWrite(first_free_wb(), false, line_of(row_at(set_of(r), s2.old.tag)),
             byte_of(row_at(set_of(r), s2.old.tag)),
             s2.old.cnt, s2.old.ebit, false, false);
  endif;

  switch s2.op.kind
  case K_INIT:
    NewWrite(first_free_wb(), true, line_of(r), 0, TG, s2.op.ebit, false, false);
    Event(r, TG, 1);
  case K_FILL:
    Event(r, w2.ent.cnt, mf[s2.op.mi].incs);
    if mf[s2.op.mi].rep then
      mf[s2.op.mi].st := M_REPAIR;
      mf[s2.op.mi].incs := 0;
    else
      FreeMiss(s2.op.mi);
    endif;
  else
    switch s2.act
    case A_HIT, A_SERVE:
      if s2.op.kind = K_INC then Event(r, w2.ent.cnt, 1); else Event(r, w2.ent.cnt, 0); endif;
    case A_MERGE:
      if s2.op.kind = K_INC then
        mf[s2.mi].incs := sat_add(mf[s2.mi].incs, 1);
      else
        mf[s2.mi].dec := sat_add(mf[s2.mi].dec, s2.op.amt);
      endif;
    else
      found := false;
      for j: mi_t do
        if !found & mf[j].st = M_FREE then found := true; i := j; endif;
      endfor;
      assert found "miss entry credit broken";
      mf[i].row := r;
      mf[i].rep := false;
      mf[i].ebit := s2.op.ebit;
      if s2.op.kind = K_INC then mf[i].incs := 1; else mf[i].incs := 0; endif;
      if s2.op.kind = K_DEC then mf[i].dec := s2.op.amt; else mf[i].dec := 0; endif;
      undefine mf[i].base;
      undefine mf[i].lost;
      undefine mf[i].wait;
      if s2.act = A_WAIT then
        mf[i].st := M_WAITL;
        mf[i].owner := i;
        for k: wi_t do
          -- slots freed since S1 are not waited for
          mf[i].wait[k] := s2.wait[k] & (wb[k].st != W_FREE);
        endfor;
      elsif s2.act = A_SHARE & (mf[s2.mi].st = M_RREQ | mf[s2.mi].st = M_WRSP) then
        -- the owner's response has not been handled yet
        mf[i].st := M_WRSP;
        mf[i].owner := s2.mi;
      else
        mf[i].st := M_RREQ;
        mf[i].owner := i;
      endif;
    endswitch;
  endswitch;
end;

-- The registered acknowledgement of the cycle before. A failed write of the
-- current epoch is requeued in its slot ahead of the writes created in this
-- cycle; any other frees its slot after them, so a create cannot take it.

procedure AckRequeue();
var l: line_t;
begin
  if !ackq.valid | !ackq.err | wb[ackq.wi].ebit != ebit_now() then return; endif;
  if wb[ackq.wi].tried then
    error "repair write failed twice";
  endif;
  -- repair in place: waiters keep waiting on this slot
  l := wb[ackq.wi].line;
  NewWrite(ackq.wi, true, l, 0, cnt_max(TH1, wb[ackq.wi].val), wb[ackq.wi].ebit, true, true);
  undefine ackq;
  ackq.valid := false;
end;

procedure AckFree();
begin
  if !ackq.valid then return; endif;
  for m: mi_t do
    if mf[m].st = M_WAITL then mf[m].wait[ackq.wi] := false; endif;
  endfor;
  FreeSlot(ackq.wi);
  undefine ackq;
  ackq.valid := false;
end;

-- Responses: a write acknowledgement, or a read filled into its waiters one per cycle

procedure Response();
var found: boolean;
begin
  if !rsp.valid then return; endif;
  if rsp.wr then
    ackq.valid := true;
    ackq.wi := rsp.wi;
    ackq.err := rsp.err;
    undefine rsp;
    rsp.valid := false;
    return;
  endif;

  -- read of an entry of an earlier epoch
  if mf[rsp.mi].st = M_ZOMB then
    mf[rsp.mi].st := M_DROP;
    undefine rsp;
    rsp.valid := false;
    return;
  endif;

  -- a failed line is rewritten with t_h - 1 by its owner after the fill
  if rsp.err & mf[rsp.mi].st = M_WRSP & mf[rsp.mi].ebit = ebit_now() then
    mf[rsp.mi].rep := true;
  endif;

  found := false;
  for i: mi_t do
    if !found & mf[i].st = M_WRSP & mf[i].owner = rsp.mi then
      found := true;
      mf[i].st := M_FILLR;
      if rsp.err then mf[i].base := TH1; else mf[i].base := rsp.data[byte_of(mf[i].row)]; endif;
      mf[i].lost := rsp.err;
    endif;
  endfor;
  if !found then
    undefine rsp;
    rsp.valid := false;
  endif;
end;

-- Decided on the state at the start of the cycle, like S1
procedure Repair(go: boolean; i: mi_t);
begin
  if go then
    NewWrite(first_free_wb(), true, line_of(mf[i].row), 0, TH1, mf[i].ebit, false, true);
    FreeMiss(i);
  endif;
end;

-- Entries and queued writes of an earlier epoch

procedure Stale();
var dropped: boolean;
begin
  for i: mi_t do
    if mf[i].st != M_FREE & mf[i].st != M_ZOMB & mf[i].st != M_DROP & mf[i].ebit != ebit_now() then
      if mf[i].st = M_WRSP & mf[i].owner = i then
        mf[i].st := M_ZOMB;
      else
        mf[i].st := M_DROP;
      endif;
    endif;
  endfor;
  dropped := false;
  for i: mi_t do
    if !dropped & mf[i].st = M_DROP then
      dropped := true;
      Resolve(mf[i].row, mf[i].incs);
      FreeMiss(i);
    endif;
  endfor;
  for i: wi_t do
    if wb[i].st = W_QUEUED & wb[i].ebit != ebit_now() then
      FreeSlot(i);
    endif;
  endfor;
end;

-- Metadata request register: writes and reads take turns

procedure Request(ready: boolean);
var picked: boolean;
begin
  if mreq.valid & ready then
    if mreq.wr then out_wr[mreq.wi] := true; else out_rd[mreq.mi] := true; endif;
    undefine mreq;
    mreq.valid := false;
  endif;
  if mreq.valid then return; endif;
  for pass: 0..1 do
    if !mreq.valid then
      if (pass = 0) = mreq_wr_turn then
        for i: wi_t do
          if !mreq.valid & wb[i].st = W_QUEUED & !blocked(i) then
            wb[i].st := W_ISSUED;
            mreq.valid := true;
            mreq.wr := true;
            mreq.wi := i;
            undefine mreq.mi;
          endif;
        endfor;
      else
        for i: mi_t do
          if !mreq.valid & mf[i].st = M_RREQ then
            mf[i].st := M_WRSP;
            mreq.valid := true;
            mreq.wr := false;
            mreq.mi := i;
            undefine mreq.wi;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  if mreq.valid then mreq_wr_turn := !mreq.wr; endif;
end;

-- Waiters whose writes are all acknowledged go on to read
procedure WaitDone();
var any: boolean;
begin
  for i: mi_t do
    if mf[i].st = M_WAITL then
      any := false;
      for k: wi_t do
        if mf[i].wait[k] then any := true; endif;
      endfor;
      if !any then
        mf[i].st := M_RREQ;
        undefine mf[i].wait;
      endif;
    endif;
  endfor;
end;

-- S0: pick one op, check credits and the same-line stall, read the RAM

function may_alloc(k: kind_t): boolean;
begin
  return k = K_INC | k = K_DEC;
end;

function credits_ok(o: op_t): boolean;
var na: 0..2;
    nw: 0..3;
begin
  na := 0;
  nw := 0;
  if s1.valid & may_alloc(s1.kind) then na := na + 1; endif;
  if s2.valid & may_alloc(s2.op.kind) then na := na + 1; endif;
  if s1.valid & may_write(s1.kind) then nw := nw + 1; endif;
  if s2.valid & may_write(s2.op.kind) then nw := nw + 1; endif;
  if may_alloc(o.kind) & free_mf() <= na then return false; endif;
  if repair_pending() then nw := nw + 1; endif;
  if may_write(o.kind) & free_wb() <= nw then return false; endif;
  if o.kind != K_SCRUB & s1.valid & has_line(s1.kind) & op_line(s1) = op_line(o) then return false; endif;
  return true;
end;

procedure Issue(w2: wr_t; var nop: op_t);
var c: op_t;
    picked: boolean;
    fill: op_t;
    hasfill: boolean;
    fillmi: mi_t;
    scr: op_t;
begin
  ClearOp(nop);
  picked := false;

  undefine fill;
  hasfill := false;
  for i: mi_t do
    if !hasfill & mf[i].st = M_FILLR then
      fill.valid := true;
      fill.kind := K_FILL;
      fill.row := mf[i].row;
      fill.set := set_of(mf[i].row);
      undefine fill.amt;
      fill.mi := i;
      fill.ebit := mf[i].ebit;
      undefine fill.epoch;
      if credits_ok(fill) then hasfill := true; fillmi := i; endif;
    endif;
  endfor;

  undefine scr;
  scr.valid := false;
  if scrub_active & !(s1.valid & s1.kind = K_SCRUB & s1.set = SETS - 1)
     & !(s2.valid & s2.op.kind = K_SCRUB & s2.op.set = SETS - 1) then
    scr.valid := true;
    scr.kind := K_SCRUB;
    scr.set := scrub_set;
  endif;

  for pass: 0..1 do
    if !picked then
      if (pass = 0) = gct_turn then
        if gct_op.valid & credits_ok(gct_op) then
          nop := gct_op;
          ClearOp(gct_op);
          picked := true;
          gct_turn := false;
        endif;
      else
        if hasfill then
          nop := fill;
          mf[fillmi].st := M_FILLB;
          picked := true;
        elsif dec_op.valid & credits_ok(dec_op) then
          nop := dec_op;
          ClearOp(dec_op);
          picked := true;
        elsif scr.valid then
          nop := scr;
          picked := true;
          if scrub_set < SETS - 1 then scrub_set := scrub_set + 1; endif;
        endif;
        if picked then gct_turn := true; endif;
      endif;
    endif;
  endfor;

  -- RAM read; a write to the same word in this cycle leaves it undefined
  undefine rd;
  if nop.valid then
    if !(w2.valid & w2.set = op_set(nop)) then
      rd := ram[op_set(nop)];
    endif;
  endif;
end;

procedure Cycle(g: 0..ROWS; d: 0..ROWS; rs: tagsel_t; re: boolean; mr: boolean; fl: boolean);
var w2: wr_t;
    d1: dec_t;
    nop: op_t;
    s2alloc: boolean;
    rgo: boolean;
    ri: mi_t;
begin
  -- epoch boundary: the new number is seen from this cycle
  if fl then
    epoch := epoch + 1;
    scrub_active := true;
    scrub_set := 0;
    for l: line_t do hot[l] := false; endfor;
    for r: row_t do
      tru[r] := 0;
      ovf[r] := false;
      lastv[r] := false;
      undefine last[r];
    endfor;
  endif;

  -- new inputs
  if g < ROWS then
    gct_op.valid := true;
    gct_op.row := g;
    gct_op.set := set_of(g);
    undefine gct_op.amt;
    undefine gct_op.mi;
    gct_op.ebit := ebit_now();
    undefine gct_op.epoch;
    if hot[line_of(g)] then
      gct_op.kind := K_INC;
    else
      gct_op.kind := K_INIT;
      hot[line_of(g)] := true;
    endif;
    tru[g] := tru[g] + 1;
    pend[g] := pend[g] + 1;
    acts := acts + 1;
  endif;
  if d < ROWS then
    dec_op.valid := true;
    dec_op.kind := K_DEC;
    dec_op.row := d;
    dec_op.set := set_of(d);
    dec_op.amt := last[d];
    undefine dec_op.mi;
    dec_op.ebit := ebit_now();
    dec_op.epoch := epoch;
    decbusy[d] := true;
    decs := decs + 1;
    lastv[d] := false;
    if tru[d] < last[d] then tru[d] := 0; else tru[d] := tru[d] - last[d]; endif;
  endif;

  w2 := s2_write();
  s2alloc := s2_evicts() | (s2.valid & s2.op.kind = K_INIT & s2.op.ebit = ebit_now());
  Stage1(w2, s2alloc, d1);
  rgo := repair_now(s2alloc);
  if rgo then ri := repair_idx(); else undefine ri; endif;
  if w2.valid then ram[w2.set] := w2.ent; endif;
  AckRequeue();
  Stage2(w2);
  Repair(rgo, ri);
  AckFree();
  Response();
  Stale();
  WaitDone();
  Request(mr);

  -- response from the memory side, in any order
  if rs < MISS then
    rsp.valid := true;
    rsp.wr := false;
    rsp.mi := rs;
    undefine rsp.wi;
    rsp.err := re;
    rsp.fixed := false;
    for k: byte_t do
      rsp.data[k] := rct[line_of(mf[rs].row) * ROWS_PER_LINE + k];
    endfor;
    out_rd[rs] := false;
    if re then errors := errors + 1; endif;
  elsif rs < MISS + WBUF then
    rsp.valid := true;
    rsp.wr := true;
    undefine rsp.mi;
    rsp.wi := rs - MISS;
    rsp.err := re;
    rsp.fixed := false;
    undefine rsp.data;
    out_wr[rs - MISS] := false;
    if re then
      errors := errors + 1;
    else
      for k: byte_t do
        -- a repair may lower a count written back after the failed read; such
        -- a row is past t_h - 1, so its mitigation is already pending
        if wb[rs - MISS].mask[k] & wb[rs - MISS].full & wb[rs - MISS].tried_or_repair
           & rct[wb[rs - MISS].line * ROWS_PER_LINE + k] > wb[rs - MISS].val then
          ovf[wb[rs - MISS].line * ROWS_PER_LINE + k] := true;
        endif;
        if wb[rs - MISS].mask[k] then
          rct[wb[rs - MISS].line * ROWS_PER_LINE + k] := wb[rs - MISS].val;
        endif;
      endfor;
    endif;
  endif;

  Issue(w2, nop);
  wprev := w2;
  s2 := d1;
  s1 := nop;
end;

-- Environment choices per cycle: a GCT op, a decrement, a response (with or
-- without error) and an epoch boundary. The request port is always ready,
-- because the response order and delay are already free.
ruleset g: 0..ROWS; d: 0..ROWS; rs: tagsel_t; re: boolean; fl: boolean do
  rule "cycle"
    (g = ROWS | (!gct_op.valid & (!hot[line_of(g)] | tru[g] < MAXC) & pend[g] < PEND_MAX
                 & acts < MAX_ACTS))
    & (d = ROWS | (!dec_op.valid & lastv[d] & !decbusy[d] & !fl & decs < MAX_DECS))
    & (rs = MISS + WBUF | (!rsp.valid
         & ((rs < MISS & out_rd[rs]) | (rs >= MISS & out_wr[rs - MISS]))))
    & (!re | (rs < MISS + WBUF & errors < MAX_ERRORS))
    & (!fl | (epoch < MAX_FLIPS & !scrub_active & g = ROWS))
  ==>
    Cycle(g, d, rs, re, true, fl);
  endrule;
endruleset;

procedure Init();
begin
  for s: set_t do
    undefine ram[s];
    ram[s].valid := false;
  endfor;
  undefine rd;
  ClearOp(s1);
  undefine s2;
  s2.valid := false;
  undefine wprev;
  wprev.valid := false;
  for i: mi_t do FreeMiss(i); endfor;
  for i: wi_t do undefine wb[i]; wb[i].st := W_FREE; endfor;
  undefine mreq;
  mreq.valid := false;
  mreq_wr_turn := false;
  undefine rsp;
  rsp.valid := false;
  undefine ackq;
  ackq.valid := false;
  scrub_active := false;
  scrub_set := 0;
  gct_turn := true;
  epoch := 0;
  for r: row_t do
    rct[r] := 0;
    tru[r] := 0;
    pend[r] := 0;
    undefine last[r];
    lastv[r] := false;
    decbusy[r] := false;
    ovf[r] := false;
  endfor;
  decs := 0;
  acts := 0;
  for i: mi_t do out_rd[i] := false; endfor;
  for i: wi_t do out_wr[i] := false; endfor;
  ClearOp(gct_op);
  ClearOp(dec_op);
  for l: line_t do hot[l] := false; endfor;
  errors := 0;
end;

startstate
  Init();
endstartstate;

function quiet(): boolean;
begin
  if s1.valid | s2.valid | gct_op.valid | dec_op.valid | mreq.valid | rsp.valid | ackq.valid
     | scrub_active then
    return false;
  endif;
  for i: mi_t do
    if mf[i].st != M_FREE | out_rd[i] then return false; endif;
  endfor;
  for i: wi_t do
    if wb[i].st != W_FREE | out_wr[i] then return false; endif;
  endfor;
  return true;
end;

function est(r: row_t): cnt_t;
begin
  if ram[set_of(r)].valid & ram[set_of(r)].ebit = ebit_now() & ram[set_of(r)].tag = tag_of(r) then
    return ram[set_of(r)].cnt;
  endif;
  return rct[r];
end;

-- Once everything has settled the environment may start over, so that the
-- end of its budget is not taken for a deadlock
rule "restart"
  quiet()
==>
  Init();
endrule;

invariant "settled counts cover the true counts"
  quiet() -> forall r: row_t do pend[r] = 0 & (ovf[r] | est(r) >= tru[r]) endforall;

invariant "a row is cached or in flight, never both"
  forall i: mi_t do
    (mf[i].st = M_WAITL | mf[i].st = M_RREQ | mf[i].st = M_WRSP | mf[i].st = M_FILLR)
      & mf[i].ebit = ebit_now()
    -> !(ram[set_of(mf[i].row)].valid & ram[set_of(mf[i].row)].ebit = ebit_now()
         & ram[set_of(mf[i].row)].tag = tag_of(mf[i].row))
  endforall;

invariant "one write outstanding per line"
  forall i: wi_t do forall j: wi_t do
    (i != j & wb[i].st = W_ISSUED & wb[j].st = W_ISSUED) -> wb[i].line != wb[j].line
  endforall endforall;

liveness "pipeline drains" quiet();
