-- Migration, return and remap ordering of the quarantine, at message level

-- Protocol variants. The committed model is the fixed protocol, and each
-- constant set to true brings back one version of the plan that fails.
const
  PLAN_POINTER_ORDER : false;  -- RPT[S] and FPT[X] written together
  PLAN_WARM_START    : false;  -- keep RPT entries FPT confirms, no repair
  PLAN_BLOOM_CLEAR   : false;  -- clear a filter without draining the pipeline

-- Simpler rules that the model showed to fail, kept for their traces
const
  EARLY_UNHOLD       : false;  -- drop the hold with the filter write
  HOLD_AT_FIRST_STAGE : false; -- park a positive request in its first cycle
  REPAIR_UNORDERED   : false;  -- warm-start repairs in any order

-- Sizes
const
  NUM_ROWS  : 2;
  NUM_SLOTS : 2;   -- one slot in each half, slot s lies in half s
  MOVED_ROWS : 1;  -- rows below this one can be quarantined
  WRITTEN_ROWS : 1; -- rows below this one take writes, the others reads
  EVICTIONS : false; -- pointer-cache evictions, past five minutes when on
  MAX_OUT   : 2;   -- host requests accepted and not yet performed
  FE_DEPTH  : 3;   -- front-end transfers waiting for one location

type
  row_t   : 0..NUM_ROWS-1;
  slot_t  : 0..NUM_SLOTS-1;
  half_t  : 0..1;
  copy_t  : 0..1;
  loc_t   : 0..NUM_ROWS+NUM_SLOTS-1;   -- home rows first, then slots
  fpt_t   : 0..NUM_SLOTS;              -- 0 empty, else slot + 1
  rpt_t   : 0..NUM_ROWS;               -- 0 empty, else row + 1
  pc_t    : 0..NUM_SLOTS+1;            -- 0 no entry, 1 negative, else slot + 2
  seq_t   : 0..MAX_OUT-1;
  count_t : 0..MAX_OUT;
  index_t : 0..1;                      -- row or slot index of a table entry
  op_t    : enum { RD, WR };

  req_t : record
    row : row_t;
    op  : op_t;
    val : boolean;   -- write data, or the value a read must return
    seq : seq_t;
  end;

  stage_t : record
    full     : boolean;
    req      : req_t;
    positive : boolean;
  end;

  queue_t : record
    count : count_t;
    entry : array [seq_t] of req_t;
  end;

  fe_kind_t : enum { FE_RD, FE_WR, FE_COPY_RD, FE_COPY_WR };
  fe_t : record
    kind  : fe_kind_t;
    row   : row_t;
    val   : boolean;
    ok    : boolean;   -- copy data is the row's current data
    stale : boolean;   -- issued before a reset, response dropped
  end;
  fe_queue_t : record
    count : 0..FE_DEPTH;
    item  : array [0..FE_DEPTH-1] of fe_t;
  end;

  -- a pointer write waits in rhm_meta (lost by a reset) or in the front
  -- end (performed even after a reset); undefined when none
  pw_state_t : enum { PW_META, PW_FRONT };
  fpt_write_t : record
    state : pw_state_t;
    val   : fpt_t;
  end;
  rpt_write_t : record
    state : pw_state_t;
    val   : rpt_t;
  end;

  walk_t   : enum { WALK_NONE, WALK_ACTIVE, WALK_DISCARD };
  half_st_t : enum { HALF_FREE, HALF_USED, HALF_DRAIN, HALF_CLEAR };
  mode_t   : enum { MODE_WAIT_IDLE, MODE_REPAIR, MODE_OPEN };
  phase_t  : enum { E_IDLE, E_HOLD, E_READ, E_WRITE, E_PTR_A, E_PTR_B, E_RELEASE,
                     E_CLEAR_SRC };

  move_t : record
    row : row_t;
    src : loc_t;
    dst : loc_t;
  end;

var
  -- DRAM
  data     : array [loc_t] of boolean;
  fpt      : array [copy_t] of array [row_t] of fpt_t;
  rpt      : array [copy_t] of array [slot_t] of rpt_t;

  -- checker state
  holds    : array [row_t] of array [loc_t] of boolean;
  last_wr  : array [row_t] of boolean;   -- last write accepted
  left_wr  : array [row_t] of boolean;   -- last write that left the block
  next_seq : array [row_t] of seq_t;
  head_seq : array [row_t] of seq_t;
  num_out  : count_t;

  -- front end, one queue per location
  fe       : array [loc_t] of fe_queue_t;

  -- rhm_remap
  stage_a  : stage_t;
  stage_b  : stage_t;
  stage_c  : stage_t;
  park     : array [row_t] of queue_t;
  park_loc : array [row_t] of loc_t;
  held     : array [row_t] of boolean;
  walk     : array [row_t] of walk_t;
  pcache   : array [row_t] of pc_t;
  bloom    : array [half_t] of array [row_t] of boolean;
  collide  : array [half_t] of boolean;   -- fixed per run
  clear_req : boolean;

  -- rhm_quar and rhm_meta
  mode     : mode_t;
  epoch    : half_t;
  half_st  : array [half_t] of half_st_t;
  location : array [row_t] of loc_t;
  phase    : phase_t;
  move     : move_t;
  fpt_wr   : array [copy_t] of array [row_t] of fpt_write_t;
  rpt_wr   : array [copy_t] of array [slot_t] of rpt_write_t;
  target_f : array [copy_t] of array [row_t] of fpt_t;
  target_r : array [copy_t] of array [slot_t] of rpt_t;

-- Helpers

function home(r : row_t) : loc_t;
begin
  return r;
end;

function slot_loc(s : slot_t) : loc_t;
begin
  return NUM_ROWS + s;
end;

function is_slot(l : loc_t) : boolean;
begin
  return l >= NUM_ROWS;
end;

function slot_of(l : loc_t) : slot_t;
begin
  return l - NUM_ROWS;
end;

function next_of(s : seq_t) : seq_t;
begin
  if s = MAX_OUT - 1 then return 0; else return s + 1; endif;
end;

-- Under some keys the rows share their filter bits, so a row reads positive
-- when the other row's bit is set.
function bloom_hit(r : row_t) : boolean;
begin
  return exists h : half_t do
    bloom[h][r] | (collide[h] & exists o : row_t do bloom[h][o] end)
  end;
end;

function parked(r : row_t) : boolean;
begin
  return park[r].count > 0 | walk[r] != WALK_NONE;
end;

function in_pipeline(r : row_t) : boolean;
begin
  return (stage_a.full & stage_a.req.row = r) |
         (stage_b.full & stage_b.req.row = r) |
         (stage_c.full & stage_c.req.row = r);
end;

function ptw_idle() : boolean;
begin
  return forall c : copy_t do
    (forall r : row_t do isundefined(fpt_wr[c][r].state) end) &
    (forall t : slot_t do isundefined(rpt_wr[c][t].state) end)
  end;
end;

function meta_idle() : boolean;
begin
  return ptw_idle() &
         forall l : loc_t do forall i : 0..FE_DEPTH-1 do
           i >= fe[l].count |
           (fe[l].item[i].kind != FE_COPY_RD & fe[l].item[i].kind != FE_COPY_WR)
         end end;
end;

function pc_loc(r : row_t) : loc_t;
begin
  if pcache[r] = 1 then return home(r); else return slot_loc(pcache[r] - 2); endif;
end;

function named_by_rpt(r : row_t) : boolean;
begin
  return exists c : copy_t do exists s : slot_t do rpt[c][s] = r + 1 end end;
end;

-- Pointer tables, filters and the engine's record agree, and the location
-- they name holds the row's data.
procedure check_tables();
var f : fpt_t;
begin
  for r : row_t do
    f := fpt[0][r];
    assert fpt[1][r] = f "FPT copies disagree";
    if f = 0 then
      assert !named_by_rpt(r) "RPT names a row that FPT places at home";
      assert location[r] = home(r) "engine record disagrees with FPT";
      assert holds[r][home(r)] "tables send a row home without its data";
    else
      assert rpt[0][f-1] = r + 1 & rpt[1][f-1] = r + 1 "RPT does not name the row FPT places in the slot";
      assert bloom[f-1][r] "row in a slot is missing from its filter";
      assert location[r] = slot_loc(f-1) "engine record disagrees with FPT";
      assert holds[r][slot_loc(f-1)] "tables name a slot without the row's data";
    endif;
  endfor;
  for s : slot_t do
    assert rpt[0][s] = rpt[1][s] "RPT copies disagree";
  endfor;
end;

-- Data in a location that holds no row's data is never checked, so it is
-- kept at false to fold equivalent states together.
procedure fold_data();
begin
  for l : loc_t do
    if !exists r : row_t do holds[r][l] end then data[l] := false; endif;
  endfor;
end;

-- Front end

procedure fe_push(kind : fe_kind_t; l : loc_t; r : row_t; v : boolean; ok : boolean);
var n : 0..FE_DEPTH;
begin
  n := fe[l].count;
  assert n < FE_DEPTH "front-end model too small";
  fe[l].item[n].kind := kind;
  fe[l].item[n].row := r;
  fe[l].item[n].val := v;
  fe[l].item[n].ok := ok;
  fe[l].item[n].stale := false;
  fe[l].count := n + 1;
end;

procedure fe_pop(l : loc_t);
begin
  for j : 0..FE_DEPTH-2 do
    if j + 1 < fe[l].count then fe[l].item[j] := fe[l].item[j+1]; endif;
  endfor;
  fe[l].count := fe[l].count - 1;
  undefine fe[l].item[fe[l].count];
end;

-- Request leaves rhm_remap for the front end
procedure leave(q : req_t; l : loc_t);
begin
  assert q.seq = head_seq[q.row] "requests to one row leave out of order";
  head_seq[q.row] := next_of(head_seq[q.row]);
  if head_seq[q.row] = next_seq[q.row] then
    head_seq[q.row] := 0;
    next_seq[q.row] := 0;
  endif;
  if q.op = WR then
    left_wr[q.row] := q.val;
    fe_push(FE_WR, l, q.row, q.val, true);
  else
    fe_push(FE_RD, l, q.row, q.val, true);
  endif;
end;

procedure enqueue(q : req_t);
var r : row_t;
begin
  r := q.row;
  assert park[r].count < MAX_OUT "park buffer model too small";
  park[r].entry[park[r].count] := q;
  park[r].count := park[r].count + 1;
end;

-- Pointer-table writes through rhm_meta

procedure fpt_write(c : copy_t; r : row_t; v : fpt_t);
begin
  assert isundefined(fpt_wr[c][r].state) "two writes to one FPT entry";
  fpt_wr[c][r].state := PW_META;
  fpt_wr[c][r].val := v;
end;

procedure rpt_write(c : copy_t; t : slot_t; v : rpt_t);
begin
  assert isundefined(rpt_wr[c][t].state) "two writes to one RPT entry";
  rpt_wr[c][t].state := PW_META;
  rpt_wr[c][t].val := v;
end;

procedure fpt_both(r : row_t; v : fpt_t);
begin
  fpt_write(0, r, v);
  fpt_write(1, r, v);
end;

procedure rpt_both(t : slot_t; v : rpt_t);
begin
  rpt_write(0, t, v);
  rpt_write(1, t, v);
end;

-- Migration engine

procedure start_move(r : row_t; src : loc_t; dst : loc_t);
begin
  move.row := r;
  move.src := src;
  move.dst := dst;
  held[r] := true;
  if walk[r] = WALK_ACTIVE then walk[r] := WALK_DISCARD; endif;
  phase := E_HOLD;
end;

-- Filter bit and cache entry are written first. The hold is dropped only
-- once no request that read the old filter is left in the first stage.
procedure install();
var r : row_t;
begin
  r := move.row;
  if is_slot(move.dst) then
    pcache[r] := slot_of(move.dst) + 2;
    bloom[slot_of(move.dst)][r] := true;
  else
    pcache[r] := 1;
  endif;
  location[r] := move.dst;
  phase := E_RELEASE;
end;

-- Start state is a cold start: both copies of both tables empty

startstate "cold start"
begin
  collide[0] := false;
  collide[1] := true;
  for l : loc_t do data[l] := false; endfor;
  for c : copy_t do
    for r : row_t do fpt[c][r] := 0; endfor;
    for s : slot_t do rpt[c][s] := 0; endfor;
  endfor;
  for r : row_t do
    for l : loc_t do holds[r][l] := (l = home(r)); endfor;
    last_wr[r] := false;
    left_wr[r] := false;
    next_seq[r] := 0;
    head_seq[r] := 0;
    park[r].count := 0;
    undefine park[r].entry;
    undefine park_loc[r];
    held[r] := false;
    walk[r] := WALK_NONE;
    pcache[r] := 0;
    location[r] := home(r);
  endfor;
  num_out := 0;
  for l : loc_t do fe[l].count := 0; undefine fe[l].item; endfor;
  stage_a.full := false; undefine stage_a.req; undefine stage_a.positive;
  stage_b.full := false; undefine stage_b.req; undefine stage_b.positive;
  stage_c.full := false; undefine stage_c.req; undefine stage_c.positive;
  for h : half_t do
    for r : row_t do bloom[h][r] := false; endfor;
    half_st[h] := HALF_FREE;
  endfor;
  clear_req := false;
  mode := MODE_OPEN;
  epoch := 0;
  phase := E_IDLE;
  undefine move;
  undefine fpt_wr;
  undefine rpt_wr;
  undefine target_f;
  undefine target_r;
end;

-- Host requests, one accepted per cycle

ruleset r : row_t; o : op_t do
  rule "accept request"
    mode = MODE_OPEN & !clear_req & !stage_a.full & num_out < MAX_OUT &
    (o = RD | r < WRITTEN_ROWS)
  ==>
  begin
    stage_a.full := true;
    stage_a.req.row := r;
    stage_a.req.op := o;
    if o = WR then last_wr[r] := !last_wr[r]; endif;
    stage_a.req.val := last_wr[r];
    stage_a.req.seq := next_seq[r];
    next_seq[r] := next_of(next_seq[r]);
    stage_a.positive := bloom_hit(r);
    num_out := num_out + 1;
  end;
end;

-- One clock of the remap pipeline. A Bloom-negative request leaves one cycle
-- after it is accepted, a pointer-cache hit three cycles after. A negative
-- request is compared against held and parked rows in its first cycle, a
-- positive one when its cache result is known, so that the requests to one
-- row meet the compare in the order they arrived. A row parked by the cache
-- stage in the same cycle counts for the first-cycle compare.

rule "clock"
  stage_a.full | stage_b.full | stage_c.full
==>
var q : req_t;
begin
  if stage_c.full then
    q := stage_c.req;
    if held[q.row] | parked(q.row) then
      enqueue(q);
    elsif pcache[q.row] != 0 then
      leave(q, pc_loc(q.row));
    else
      enqueue(q);
      walk[q.row] := WALK_ACTIVE;
    endif;
    stage_c.full := false; undefine stage_c.req; undefine stage_c.positive;
  endif;

  if stage_b.full then
    stage_c := stage_b;
    stage_b.full := false; undefine stage_b.req; undefine stage_b.positive;
  endif;

  if stage_a.full then
    q := stage_a.req;
    if HOLD_AT_FIRST_STAGE & (held[q.row] | parked(q.row)) then
      enqueue(q);
    elsif stage_a.positive then
      stage_b := stage_a;
    elsif held[q.row] | parked(q.row) then
      enqueue(q);
    else
      leave(q, home(q.row));
    endif;
    stage_a.full := false; undefine stage_a.req; undefine stage_a.positive;
  endif;
end;

-- FPT walk returns. The read itself is taken here, because no FPT write to
-- the row can be outstanding unless a move has marked the walk discarded.

ruleset r : row_t do
  rule "walk returns"
    walk[r] != WALK_NONE
  ==>
  begin
    if walk[r] = WALK_ACTIVE then
      if fpt[0][r] = 0 then pcache[r] := 1; else pcache[r] := fpt[0][r] + 1; endif;
      park_loc[r] := pc_loc(r);
    endif;
    walk[r] := WALK_NONE;
  end;

  rule "pointer-cache eviction"
    EVICTIONS & pcache[r] != 0
  ==>
  begin
    pcache[r] := 0;
  end;

  rule "parked request leaves"
    park[r].count > 0 & !held[r] & walk[r] = WALK_NONE
  ==>
  begin
    leave(park[r].entry[0], park_loc[r]);
    for i : seq_t do
      if i + 1 < park[r].count then park[r].entry[i] := park[r].entry[i+1]; endif;
    endfor;
    park[r].count := park[r].count - 1;
    undefine park[r].entry[park[r].count];
    if park[r].count = 0 then undefine park_loc[r]; endif;
  end;
end;

-- Front end: transfers to one location are performed in order

ruleset l : loc_t do
  rule "front end performs"
    fe[l].count > 0
  ==>
  var e : fe_t;
  begin
    e := fe[l].item[0];
    fe_pop(l);
    switch e.kind
    case FE_RD:
      assert holds[e.row][l] "request reaches a location without its data";
      assert data[l] = e.val "read does not return the last write";
      num_out := num_out - 1;
    case FE_WR:
      assert holds[e.row][l] "request reaches a location without its data";
      data[l] := e.val;
      for k : loc_t do holds[e.row][k] := (k = l); endfor;
      for k : loc_t do
        for j : 0..FE_DEPTH-1 do
          if j < fe[k].count then
            if fe[k].item[j].kind = FE_COPY_WR & fe[k].item[j].row = e.row then
              fe[k].item[j].ok := false;
              fe[k].item[j].val := false;
            endif;
          endif;
        endfor;
      endfor;
      fold_data();
      num_out := num_out - 1;
    case FE_COPY_RD:
      if !e.stale then
        assert phase = E_READ "copy data without a copy";
        fe_push(FE_COPY_WR, move.dst, e.row, data[l] & holds[e.row][l], holds[e.row][l]);
        phase := E_WRITE;
      endif;
    case FE_COPY_WR:
      data[l] := e.val;
      for r : row_t do holds[r][l] := false; endfor;
      holds[e.row][l] := e.ok;
      fold_data();
      if !e.stale then
        assert phase = E_WRITE "copy acknowledgement without a copy";
        if is_slot(move.dst) then
          rpt_both(slot_of(move.dst), move.row + 1);
          if PLAN_POINTER_ORDER then
            fpt_both(move.row, slot_of(move.dst) + 1);
          endif;
          phase := E_PTR_A;
        else
          fpt_both(move.row, 0);
          phase := E_PTR_B;
        endif;
      endif;
    endswitch;
  end;
end;

-- rhm_meta forwards a pointer write, possibly much later because its table
-- row is due, and the front end performs it. Acknowledgements return in any
-- order.

ruleset c : copy_t; i : index_t do
  rule "rhm_meta issues FPT write"
    !isundefined(fpt_wr[c][i].state) & fpt_wr[c][i].state = PW_META
  ==>
  begin
    fpt_wr[c][i].state := PW_FRONT;
  end;

  rule "FPT write performed"
    !isundefined(fpt_wr[c][i].state) & fpt_wr[c][i].state = PW_FRONT
  ==>
  begin
    fpt[c][i] := fpt_wr[c][i].val;
    undefine fpt_wr[c][i];
  end;

  rule "rhm_meta issues RPT write"
    !isundefined(rpt_wr[c][i].state) & rpt_wr[c][i].state = PW_META
  ==>
  begin
    rpt_wr[c][i].state := PW_FRONT;
  end;

  rule "RPT write performed"
    !isundefined(rpt_wr[c][i].state) & rpt_wr[c][i].state = PW_FRONT
  ==>
  begin
    rpt[c][i] := rpt_wr[c][i].val;
    undefine rpt_wr[c][i];
  end;
end;

-- Moves

ruleset r : row_t do
  rule "migrate home row"
    r < MOVED_ROWS & mode = MODE_OPEN & phase = E_IDLE & location[r] = home(r) &
    half_st[epoch] = HALF_FREE
  ==>
  begin
    half_st[epoch] := HALF_USED;
    start_move(r, home(r), slot_loc(epoch));
  end;

  rule "move quarantined row onward"
    mode = MODE_OPEN & phase = E_IDLE & is_slot(location[r]) &
    location[r] != slot_loc(epoch) & half_st[epoch] = HALF_FREE
  ==>
  begin
    half_st[epoch] := HALF_USED;
    start_move(r, location[r], slot_loc(epoch));
  end;
end;

ruleset h : half_t do
  rule "drain half"
    mode = MODE_OPEN & phase = E_IDLE & half_st[h] = HALF_DRAIN
  ==>
  begin
    if rpt[0][h] != 0 then
      start_move(rpt[0][h] - 1, slot_loc(h), home(rpt[0][h] - 1));
    else
      half_st[h] := HALF_CLEAR;
    endif;
  end;
end;

rule "hold complete, copy read issued"
  phase = E_HOLD & !in_pipeline(move.row)
==>
begin
  fe_push(FE_COPY_RD, move.src, move.row, false, false);
  phase := E_READ;
end;

rule "pointer writes acknowledged"
  phase = E_PTR_A & ptw_idle()
==>
begin
  if !PLAN_POINTER_ORDER then
    fpt_both(move.row, slot_of(move.dst) + 1);
    phase := E_PTR_B;
  else
    install();
  endif;
end;

rule "FPT writes acknowledged, pointers installed"
  phase = E_PTR_B & ptw_idle()
==>
begin
  install();
end;

rule "hold dropped, held requests released"
  phase = E_RELEASE & (EARLY_UNHOLD | !(stage_a.full & stage_a.req.row = move.row))
==>
var r : row_t;
begin
  r := move.row;
  held[r] := false;
  if park[r].count > 0 then park_loc[r] := move.dst; endif;
  if is_slot(move.src) then
    rpt_both(slot_of(move.src), 0);
    phase := E_CLEAR_SRC;
  else
    phase := E_IDLE;
    undefine move;
  endif;
end;

rule "old RPT entry cleared"
  phase = E_CLEAR_SRC & ptw_idle()
==>
begin
  phase := E_IDLE;
  undefine move;
end;

rule "epoch boundary"
  mode = MODE_OPEN
==>
begin
  if half_st[epoch] = HALF_USED then half_st[epoch] := HALF_DRAIN; endif;
  epoch := 1 - epoch;
end;

-- Clearing the filter of a drained half. The fixed protocol drops req_ready
-- and waits until no request in the pipeline will read the pointer cache,
-- because a filter that reads negative lets a later request overtake.

ruleset h : half_t do
  rule "filter clear"
    mode = MODE_OPEN & half_st[h] = HALF_CLEAR &
    (PLAN_BLOOM_CLEAR |
     (clear_req & !stage_b.full & !stage_c.full & !(stage_a.full & stage_a.positive)))
  ==>
  begin
    for r : row_t do bloom[h][r] := false; endfor;
    half_st[h] := HALF_FREE;
    clear_req := false;
  end;

  rule "filter clear requested, req_ready dropped"
    !PLAN_BLOOM_CLEAR & mode = MODE_OPEN & half_st[h] = HALF_CLEAR & !clear_req
  ==>
  begin
    clear_req := true;
  end;
end;

-- Reset of the block alone. DRAM and the front end keep their contents,
-- everything inside the block is lost.

rule "reset"
  true
==>
var dropped : count_t;
begin
  dropped := 0;
  if stage_a.full then dropped := dropped + 1; endif;
  if stage_b.full then dropped := dropped + 1; endif;
  if stage_c.full then dropped := dropped + 1; endif;
  for r : row_t do
    dropped := dropped + park[r].count;
    park[r].count := 0;
    undefine park[r].entry;
    undefine park_loc[r];
    held[r] := false;
    walk[r] := WALK_NONE;
    pcache[r] := 0;
    head_seq[r] := 0;
    next_seq[r] := 0;
    last_wr[r] := left_wr[r];
  endfor;
  num_out := num_out - dropped;
  stage_a.full := false; undefine stage_a.req; undefine stage_a.positive;
  stage_b.full := false; undefine stage_b.req; undefine stage_b.positive;
  stage_c.full := false; undefine stage_c.req; undefine stage_c.positive;
  for h : half_t do
    for r : row_t do bloom[h][r] := false; endfor;
  endfor;
  undefine half_st;
  clear_req := false;
  for l : loc_t do
    for i : 0..FE_DEPTH-1 do
      if i < fe[l].count then
        if fe[l].item[i].kind = FE_COPY_RD | fe[l].item[i].kind = FE_COPY_WR then
          fe[l].item[i].stale := true;
        endif;
      endif;
    endfor;
  endfor;
  for c : copy_t do
    for r : row_t do
      if !isundefined(fpt_wr[c][r].state) then
        if fpt_wr[c][r].state = PW_META then undefine fpt_wr[c][r]; endif;
      endif;
    endfor;
    for t : slot_t do
      if !isundefined(rpt_wr[c][t].state) then
        if rpt_wr[c][t].state = PW_META then undefine rpt_wr[c][t]; endif;
      endif;
    endfor;
  endfor;
  mode := MODE_WAIT_IDLE;
  epoch := 0;
  undefine location;
  phase := E_IDLE;
  undefine move;
  undefine target_f;
  undefine target_r;
end;

-- Warm start. rhm_meta waits until the front end holds none of the block's
-- metadata transfers, then the engine reads both tables. Nothing else writes
-- them until requests are accepted, so the reads are taken in one step.

rule "warm start scan"
  mode = MODE_WAIT_IDLE & meta_idle()
==>
var f : fpt_t;
    s : slot_t;
    r : row_t;
begin
  for h : half_t do half_st[h] := HALF_FREE; endfor;
  for q : row_t do location[q] := home(q); endfor;

  if PLAN_WARM_START then
    for t : slot_t do
      if rpt[0][t] != 0 then
        r := rpt[0][t] - 1;
        if fpt[0][r] = t + 1 then
          location[r] := slot_loc(t);
          bloom[t][r] := true;
          half_st[t] := HALF_DRAIN;
        else
          target_r[0][t] := 0;
          target_r[1][t] := 0;
        endif;
      endif;
    endfor;
  else
    -- FPT primary decides for every row an RPT entry names, then both
    -- copies of both tables are made to agree with it
    for q : row_t do
      if named_by_rpt(q) then
        f := fpt[0][q];
        if f != 0 then
          assert rpt[0][f-1] = q + 1 | rpt[1][f-1] = q + 1
            "warm start: FPT names a slot whose RPT entry does not name the row";
        endif;
        target_f[0][q] := f;
        target_f[1][q] := f;
        for t : slot_t do
          if f = t + 1 then
            assert isundefined(target_r[0][t]) "warm start: two rows claim one slot";
            target_r[0][t] := q + 1;
            target_r[1][t] := q + 1;
            location[q] := slot_loc(t);
            bloom[t][q] := true;
            half_st[t] := HALF_DRAIN;
          elsif rpt[0][t] = q + 1 | rpt[1][t] = q + 1 then
            if isundefined(target_r[0][t]) then
              target_r[0][t] := 0;
              target_r[1][t] := 0;
            endif;
          endif;
        endfor;
      endif;
    endfor;
  endif;
  mode := MODE_REPAIR;
end;

-- RPT entries are repaired only after both FPT copies, because an RPT entry
-- is what brings a row into the next scan if the repair is cut by a reset.
function fpt_repaired() : boolean;
begin
  return forall c : copy_t do forall q : row_t do
    (isundefined(target_f[c][q]) | fpt[c][q] = target_f[c][q]) &
    isundefined(fpt_wr[c][q].state)
  end end;
end;

ruleset c : copy_t; i : index_t do
  rule "warm start repairs FPT entry"
    mode = MODE_REPAIR & !isundefined(target_f[c][i]) &
    fpt[c][i] != target_f[c][i] & isundefined(fpt_wr[c][i].state)
  ==>
  begin
    fpt_write(c, i, target_f[c][i]);
  end;

  rule "warm start repairs RPT entry"
    mode = MODE_REPAIR & !isundefined(target_r[c][i]) &
    rpt[c][i] != target_r[c][i] & isundefined(rpt_wr[c][i].state) &
    (REPAIR_UNORDERED | fpt_repaired())
  ==>
  begin
    rpt_write(c, i, target_r[c][i]);
  end;
end;

rule "warm start done, requests accepted"
  mode = MODE_REPAIR & ptw_idle() &
  forall c : copy_t do forall i : index_t do
    (isundefined(target_f[c][i]) | fpt[c][i] = target_f[c][i]) &
    (isundefined(target_r[c][i]) | rpt[c][i] = target_r[c][i])
  end end
==>
begin
  check_tables();
  undefine target_f;
  undefine target_r;
  mode := MODE_OPEN;
end;

-- Properties

invariant "tables agree while the engine is idle"
  (mode = MODE_OPEN & phase = E_IDLE & ptw_idle()) ->
  forall r : row_t do
    fpt[1][r] = fpt[0][r] &
    (fpt[0][r] = 0 -> (!named_by_rpt(r) & location[r] = home(r) & holds[r][home(r)])) &
    (fpt[0][r] != 0 ->
       (rpt[0][fpt[0][r]-1] = r + 1 & rpt[1][fpt[0][r]-1] = r + 1 &
        bloom[fpt[0][r]-1][r] & location[r] = slot_loc(fpt[0][r]-1) &
        holds[r][slot_loc(fpt[0][r]-1)]))
  end;

invariant "a row's data is live in at least one location"
  forall r : row_t do exists l : loc_t do holds[r][l] end end;

liveness "every request completes and the engine returns to idle"
  mode = MODE_OPEN & phase = E_IDLE & num_out = 0;
