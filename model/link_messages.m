-- =============================================================================
-- link_messages.m : singles link messages, sorter to comparator
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  NUM_IMPORTS : 2;
  NUM_INPUTS  : 3;
  DEPTH       : 2;
  TMAX        : 1;
  TEND        : TMAX + 1;
  STALE_LIMIT : 1;
  NMAX        : TEND + 1;
  MAX_SINGLES : 1;

type
  time_t   : 0..TEND;
  now_t    : 0..NMAX;
  input_t  : 0..NUM_INPUTS-1;
  import_t : 1..NUM_IMPORTS;
  count_t  : 0..MAX_SINGLES;
  slot_t   : 0..DEPTH-1;
  fill_t   : 0..DEPTH;
  kind_t   : enum { SINGLE, WATERMARK, INVALID };
  mode_t   : enum { NORMAL, SILENT, FAULTY };

  beat_t : record
    kind : kind_t;
    t    : time_t;
  end;

  fifo_t : record
    fill  : fill_t;
    entry : array [slot_t] of beat_t;
  end;

  -- last time with its valid flag
  stamp_t : record
    valid : boolean;
    t     : time_t;
  end;

  sender_t : record
    last     : stamp_t;
    singles  : count_t;
    faulted  : boolean;
  end;

var
  now          : now_t;

  -- local sorter and its merge FIFO
  sorter       : sender_t;
  local_wm     : stamp_t;
  local_ovf    : count_t;

  -- remote senders
  mode         : array [import_t] of mode_t;
  remote       : array [import_t] of sender_t;

  -- merge inputs, index 0 is local
  input_fifo   : array [input_t] of fifo_t;
  last         : array [input_t] of stamp_t;
  stale        : array [import_t] of boolean;
  order_drop   : array [import_t] of count_t;
  delivered    : array [input_t] of count_t;

  -- merge output as the comparator sees it
  merged       : stamp_t;

-- -----------------------------------------------------------------------------
-- FIFO helpers
-- -----------------------------------------------------------------------------
procedure push(var f : fifo_t; b : beat_t);
begin
  f.entry[f.fill] := b;
  f.fill := f.fill + 1;
end;

procedure pop(var f : fifo_t);
begin
  if f.fill = 2 then
    f.entry[0] := f.entry[1];
    undefine f.entry[1];
  else
    undefine f.entry[0];
  endif;
  f.fill := f.fill - 1;
end;

function make_beat(k : kind_t; t : time_t) : beat_t;
var b : beat_t;
begin
  b.kind := k;
  b.t := t;
  return b;
end;

function later(s : stamp_t; t : time_t) : boolean;
begin
  return !s.valid | t > s.t;
end;

function not_older(s : stamp_t; t : time_t) : boolean;
begin
  return !s.valid | t >= s.t;
end;

procedure stamp(var s : stamp_t; t : time_t);
begin
  s.valid := true;
  s.t := t;
end;

-- -----------------------------------------------------------------------------
-- Full-FIFO rule of the local merge FIFO
-- -----------------------------------------------------------------------------
procedure offer(var f : fifo_t; var pending : stamp_t; b : beat_t; var drops : count_t);
begin
  if b.kind = SINGLE then
    if f.fill < DEPTH then
      push(f, b);
      undefine pending;
      pending.valid := false;
    else
      drops := drops + 1;
    endif;
  else
    if f.fill < DEPTH then
      push(f, b);
      undefine pending;
      pending.valid := false;
    else
      stamp(pending, b.t);
    endif;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Merge frontiers and membership
-- -----------------------------------------------------------------------------
function member(i : input_t) : boolean;
begin
  return i = 0 | !stale[i];
end;


-- a head beat that the leaf has to consume or drop before selection
function head_pending(i : input_t) : boolean;
var b : beat_t;
begin
  if input_fifo[i].fill = 0 then
    return false;
  endif;
  b := input_fifo[i].entry[0];
  if b.kind != SINGLE then
    return true;
  endif;
  if !not_older(last[i], b.t) then
    return true;
  endif;
  return i != 0 & !not_older(merged, b.t);
end;

-- only a head single that passed its checks sets the frontier
function head_is_single(i : input_t) : boolean;
begin
  return input_fifo[i].fill > 0 & input_fifo[i].entry[0].kind = SINGLE &
         !head_pending(i);
end;

function frontier_valid(i : input_t) : boolean;
begin
  return head_is_single(i) | last[i].valid;
end;

function frontier(i : input_t) : time_t;
begin
  if head_is_single(i) then
    return input_fifo[i].entry[0].t;
  endif;
  return last[i].t;
end;

procedure emit(k : kind_t; t : time_t);
begin
  if merged.valid & t < merged.t then
    error "merge output goes back in time";
  endif;
  if k = WATERMARK & merged.valid & t <= merged.t then
    error "merge repeats a watermark";
  endif;
  stamp(merged, t);
end;

-- an import holding a single is never marked stale for lag
function holds_single(i : input_t) : boolean;
begin
  return exists k : slot_t do
           k < input_fifo[i].fill & input_fifo[i].entry[k].kind = SINGLE
         endexists;
end;

procedure update_membership();
begin
  for i : import_t do
    if !stale[i] then
      if (!holds_single(i) & frontier_valid(i) & frontier(i) + STALE_LIMIT < now) |
         (!frontier_valid(i) & now > STALE_LIMIT) then
        stale[i] := true;
      endif;
    else
      if frontier_valid(i) & not_older(merged, frontier(i)) then
        stale[i] := false;
      endif;
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
-- import 1 is normal or silent, import 2 normal or faulty
ruleset silent : boolean; faulty : boolean do
  startstate "reset"
  begin
    now := 0;
    undefine sorter;
    sorter.last.valid := false;
    sorter.singles := 0;
    sorter.faulted := false;
    undefine local_wm;
    local_wm.valid := false;
    local_ovf := 0;
    mode[1] := silent ? SILENT : NORMAL;
    mode[2] := faulty ? FAULTY : NORMAL;
    for i : import_t do
      undefine remote[i];
      remote[i].last.valid := false;
      remote[i].singles := 0;
      remote[i].faulted := false;
      stale[i] := false;
      order_drop[i] := 0;
    endfor;
    for i : input_t do
      undefine input_fifo[i];
      input_fifo[i].fill := 0;
      undefine last[i];
      last[i].valid := false;
      delivered[i] := 0;
    endfor;
    undefine merged;
    merged.valid := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Time base
-- -----------------------------------------------------------------------------
rule "tick"
  now < NMAX
==>
begin
  now := now + 1;
end;

-- -----------------------------------------------------------------------------
-- Local sorter
-- -----------------------------------------------------------------------------
ruleset t : time_t do
  rule "sorter single"
    t <= TMAX & t <= now & not_older(sorter.last, t) & sorter.singles < MAX_SINGLES
  ==>
  begin
    stamp(sorter.last, t);
    sorter.singles := sorter.singles + 1;
    offer(input_fifo[0], local_wm, make_beat(SINGLE, t), local_ovf);
  end;

  rule "sorter watermark"
    t <= now & later(sorter.last, t)
  ==>
  var unused : count_t;
  begin
    unused := 0;
    stamp(sorter.last, t);
    offer(input_fifo[0], local_wm, make_beat(WATERMARK, t), unused);
  end;
end;

rule "local pending watermark"
  local_wm.valid & input_fifo[0].fill < DEPTH
==>
begin
  push(input_fifo[0], make_beat(WATERMARK, local_wm.t));
  undefine local_wm;
  local_wm.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Remote senders, one per import
-- -----------------------------------------------------------------------------
ruleset i : import_t; t : time_t do
  rule "remote single"
    mode[i] != SILENT & t <= TMAX & t <= now & not_older(remote[i].last, t) &
    remote[i].singles < MAX_SINGLES & input_fifo[i].fill < DEPTH
  ==>
  begin
    stamp(remote[i].last, t);
    remote[i].singles := remote[i].singles + 1;
    push(input_fifo[i], make_beat(SINGLE, t));
  end;

  rule "remote watermark"
    mode[i] != SILENT & t <= now & later(remote[i].last, t) &
    input_fifo[i].fill < DEPTH
  ==>
  begin
    stamp(remote[i].last, t);
    push(input_fifo[i], make_beat(WATERMARK, t));
  end;

  rule "remote single out of order"
    mode[i] = FAULTY & !remote[i].faulted & remote[i].last.valid &
    t < remote[i].last.t & t <= TMAX & remote[i].singles < MAX_SINGLES &
    input_fifo[i].fill < DEPTH
  ==>
  begin
    remote[i].faulted := true;
    remote[i].singles := remote[i].singles + 1;
    push(input_fifo[i], make_beat(SINGLE, t));
  end;

  rule "remote invalid beat"
    mode[i] = FAULTY & !remote[i].faulted & t = 0 & input_fifo[i].fill < DEPTH
  ==>
  begin
    remote[i].faulted := true;
    push(input_fifo[i], make_beat(INVALID, t));
  end;
end;

-- -----------------------------------------------------------------------------
-- Merge leaves
-- -----------------------------------------------------------------------------
ruleset i : input_t do
  rule "leaf head"
    head_pending(i)
  ==>
  var b : beat_t;
  begin
    b := input_fifo[i].entry[0];
    pop(input_fifo[i]);
    if b.kind = WATERMARK & not_older(last[i], b.t) &
       (i = 0 | not_older(merged, b.t)) then
      stamp(last[i], b.t);
    else
      if i = 0 then
        error "local stream breaks its order";
      endif;
      if b.kind = SINGLE then
        order_drop[i] := order_drop[i] + 1;
      endif;
    endif;
  end;
end;

-- -----------------------------------------------------------------------------
-- Merge selection
-- -----------------------------------------------------------------------------
rule "merge step"
  forall i : input_t do !head_pending(i) endforall
==>
var blocked : boolean;
var found : boolean;
var winner : input_t;
var best : time_t;
begin
  blocked := false;
  found := false;
  undefine winner;
  undefine best;
  for i : input_t do
    if member(i) then
      if !frontier_valid(i) then
        blocked := true;
      elsif !found then
        found := true;
        winner := i;
        best := frontier(i);
      elsif frontier(i) < best then
        winner := i;
        best := frontier(i);
      endif;
    endif;
  endfor;
  if !blocked & found then
    if head_is_single(winner) then
      emit(SINGLE, best);
      stamp(last[winner], best);
      pop(input_fifo[winner]);
      delivered[winner] := delivered[winner] + 1;
    elsif later(merged, best) then
      emit(WATERMARK, best);
    endif;
  endif;
  update_membership();
end;

-- -----------------------------------------------------------------------------
-- End of traffic
-- -----------------------------------------------------------------------------
function finished() : boolean;
begin
  return sorter.last.valid & sorter.last.t = TEND &
         !local_wm.valid &
         (forall i : input_t do input_fifo[i].fill = 0 endforall) &
         (forall i : import_t do
            mode[i] = SILENT | remote[i].last.valid & remote[i].last.t = TEND
          endforall) &
         merged.valid & merged.t = TEND;
end;

rule "finished"
  finished() & now = NMAX
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "no single delivered twice"
  forall i : import_t do
    delivered[i] + order_drop[i] <= remote[i].singles
  endforall &
  delivered[0] + local_ovf <= sorter.singles;

invariant "every single accounted for at the end"
  finished() ->
    (delivered[0] + local_ovf = sorter.singles &
     forall i : import_t do
       delivered[i] + order_drop[i] = remote[i].singles
     endforall);

invariant "a silent import ends stale"
  finished() -> forall i : import_t do mode[i] = SILENT -> stale[i] endforall;

invariant "members never fall below the merge output"
  forall i : input_t do
    member(i) & frontier_valid(i) -> not_older(merged, frontier(i))
  endforall;

liveness "traffic always completes"
  finished();
