-- =============================================================================
-- merge_pipeline.m : merge pipeline of the exchange, clock by clock
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  NUM_INPUTS  : 3;
  DEPTH       : 2;
  TMAX        : 1;
  TEND        : TMAX + 1;
  STALE_LIMIT : 1;
  NMAX        : TEND + 1;
  MAX_SINGLES : 1;

type
  time_t    : 0..TEND;
  now_t     : 0..NMAX;
  input_t   : 0..NUM_INPUTS-1;
  count_t   : 0..MAX_SINGLES;
  slot_t    : 0..DEPTH-1;
  fill_t    : 0..DEPTH;
  kind_t    : enum { SINGLE, WATERMARK };
  arrival_t : enum { NOTHING, NEW_SINGLE, NEW_WATERMARK, OLD_SINGLE };
  phase_t   : enum { SELECT, EMIT };
  case_t    : enum { ALL_NORMAL, SILENT_IMPORT, FAULTY_IMPORT, RESTART };

  beat_t : record
    kind : kind_t;
    t    : time_t;
  end;

  leaf_t : record
    fill    : fill_t;
    checked : boolean;
    entry   : array [slot_t] of beat_t;
  end;

  stamp_t : record
    valid : boolean;
    t     : time_t;
  end;

  -- registers between the select and emit clocks
  select_t : record
    blocked : boolean;
    found   : boolean;
    winner  : input_t;
    best    : time_t;
    single  : boolean;
  end;

var
  scenario  : case_t;
  now       : now_t;
  phase     : phase_t;
  chosen    : select_t;

  -- senders
  sent      : array [input_t] of stamp_t;
  produced  : array [input_t] of count_t;
  faulted   : boolean;

  -- merge tables
  leaf      : array [input_t] of leaf_t;
  last      : array [input_t] of stamp_t;
  stale     : array [input_t] of boolean;
  merged    : stamp_t;
  delivered : array [input_t] of count_t;
  dropped   : array [input_t] of count_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function not_older(s : stamp_t; t : time_t) : boolean;
begin
  return !s.valid | t >= s.t;
end;

function later(s : stamp_t; t : time_t) : boolean;
begin
  return !s.valid | t > s.t;
end;

procedure stamp(var s : stamp_t; t : time_t);
begin
  s.valid := true;
  s.t := t;
end;

procedure pop(var l : leaf_t);
begin
  if l.fill = 2 then
    l.entry[0] := l.entry[1];
    undefine l.entry[1];
  else
    undefine l.entry[0];
  endif;
  l.fill := l.fill - 1;
  l.checked := false;
end;

function member(i : input_t) : boolean;
begin
  return i = 0 | !stale[i];
end;

-- only a head single that passed its checks sets the frontier
function head_single(i : input_t) : boolean;
begin
  return leaf[i].fill > 0 & leaf[i].checked & leaf[i].entry[0].kind = SINGLE;
end;

function frontier_valid(i : input_t) : boolean;
begin
  return head_single(i) | last[i].valid;
end;

function frontier(i : input_t) : time_t;
begin
  if head_single(i) then
    return leaf[i].entry[0].t;
  endif;
  return last[i].t;
end;

-- an import holding a single is never marked stale for lag
function holds_single(i : input_t) : boolean;
begin
  return exists k : slot_t do
           k < leaf[i].fill & leaf[i].entry[k].kind = SINGLE
         endexists;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
ruleset c : case_t do
  startstate "reset"
  begin
    scenario := c;
    now := 0;
    phase := SELECT;
    undefine chosen;
    faulted := false;
    for i : input_t do
      undefine sent[i];
      sent[i].valid := false;
      produced[i] := 0;
      undefine leaf[i];
      leaf[i].fill := 0;
      leaf[i].checked := false;
      undefine last[i];
      last[i].valid := false;
      stale[i] := false;
      delivered[i] := 0;
      dropped[i] := 0;
    endfor;
    undefine merged;
    merged.valid := false;

    -- RUN rises after the local input alone has moved the merge to TMAX
    if c = RESTART then
      stamp(sent[0], TMAX);
      stamp(last[0], TMAX);
      stamp(merged, TMAX);
    endif;
  end;
end;

-- -----------------------------------------------------------------------------
-- Stimulus legality
-- -----------------------------------------------------------------------------
function legal(i : input_t; a : arrival_t; t : time_t) : boolean;
begin
  if a = NOTHING then
    return t = 0;
  endif;
  if leaf[i].fill = DEPTH | t > now then
    return false;
  endif;
  if i = 2 & scenario = SILENT_IMPORT then
    return false;
  endif;
  switch a
  case NEW_SINGLE:
    return t <= TMAX & not_older(sent[i], t) & produced[i] < MAX_SINGLES;
  case NEW_WATERMARK:
    return later(sent[i], t);
  case OLD_SINGLE:
    return i = 2 & scenario = FAULTY_IMPORT & !faulted & sent[i].valid &
           t < sent[i].t & produced[i] < MAX_SINGLES;
  endswitch;
  return false;
end;

-- -----------------------------------------------------------------------------
-- One clock
-- -----------------------------------------------------------------------------
-- At most one input receives a beat in a clock, to keep the rule count small.
ruleset source : input_t; a : arrival_t; t : time_t; tick : boolean do
  rule "clock"
    (a = NOTHING -> source = 0) &
    (a = OLD_SINGLE -> source = 2) &
    legal(source, a, t) &
    (tick -> now < NMAX)
  ==>
  var popped : array [input_t] of boolean;
  var arrival : array [input_t] of arrival_t;
  var arrival_time : array [input_t] of time_t;
  var room : array [input_t] of boolean;
  var old_merged : stamp_t;
  var b : beat_t;
  var bound : time_t;
  var found : boolean;
  var blocked : boolean;
  var winner : input_t;
  var best : time_t;
  begin
    for i : input_t do
      arrival[i] := NOTHING;
      arrival_time[i] := 0;
    endfor;
    arrival[source] := a;
    arrival_time[source] := t;
    for i : input_t do
      popped[i] := false;
      room[i] := leaf[i].fill < DEPTH;
    endfor;
    old_merged := merged;

    -- emit, from the values registered at select
    if phase = EMIT then
      if !chosen.blocked & chosen.found then
        assert (not_older(merged, chosen.best)) "selection below the merge output";
        if chosen.single then
          assert (leaf[chosen.winner].fill > 0 &
                  leaf[chosen.winner].entry[0].kind = SINGLE &
                  leaf[chosen.winner].entry[0].t = chosen.best)
                 "selected single left its leaf";
          stamp(merged, chosen.best);
          stamp(last[chosen.winner], chosen.best);
          pop(leaf[chosen.winner]);
          popped[chosen.winner] := true;
          delivered[chosen.winner] := delivered[chosen.winner] + 1;
        elsif later(merged, chosen.best) then
          stamp(merged, chosen.best);
        endif;
      endif;
    endif;

    -- stale marking, any clock
    for i : input_t do
      if i != 0 & !stale[i] then
        if (!holds_single(i) & frontier_valid(i) & frontier(i) + STALE_LIMIT < now) |
           (!frontier_valid(i) & now > STALE_LIMIT) then
          stale[i] := true;
        endif;
      endif;
    endfor;

    -- rejoin in the emit clock, against the time selected in that cycle
    if phase = EMIT then
      for i : input_t do
        if i != 0 & stale[i] & frontier_valid(i) then
          if !chosen.blocked & chosen.found then
            if frontier(i) >= chosen.best then
              stale[i] := false;
            endif;
          elsif not_older(merged, frontier(i)) then
            stale[i] := false;
          endif;
        endif;
      endfor;
    endif;

    -- select, first and second tree levels folded for three inputs
    if phase = SELECT then
      found := false;
      blocked := false;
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
      undefine chosen;
      chosen.blocked := blocked;
      chosen.found := found;
      if found & !blocked then
        chosen.winner := winner;
        chosen.best := best;
        chosen.single := head_single(winner);
      endif;
      phase := EMIT;
    else
      undefine chosen;
      phase := SELECT;
    endif;

    -- leaf heads, checked against the registered merge output time
    for i : input_t do
      if !popped[i] & leaf[i].fill > 0 then
        b := leaf[i].entry[0];
        if !leaf[i].checked then
          if !not_older(last[i], b.t) |
             i != 0 & !not_older(old_merged, b.t) then
            assert (i != 0) "local beat dropped";
            if b.kind = SINGLE then
              dropped[i] := dropped[i] + 1;
            endif;
            pop(leaf[i]);
          elsif b.kind = WATERMARK then
            stamp(last[i], b.t);
            pop(leaf[i]);
          else
            leaf[i].checked := true;
          endif;
        elsif stale[i] & !not_older(old_merged, b.t) then
          dropped[i] := dropped[i] + 1;
          pop(leaf[i]);
        endif;
      endif;
    endfor;

    -- arrivals, accepted only with room at the start of the clock
    for i : input_t do
      if arrival[i] != NOTHING then
        assert (room[i]) "arrival without room";
        undefine b;
        b.t := arrival_time[i];
        if arrival[i] = NEW_WATERMARK then
          b.kind := WATERMARK;
          stamp(sent[i], b.t);
        else
          b.kind := SINGLE;
          produced[i] := produced[i] + 1;
          if arrival[i] = OLD_SINGLE then
            faulted := true;
          else
            stamp(sent[i], b.t);
          endif;
        endif;
        leaf[i].entry[leaf[i].fill] := b;
        leaf[i].fill := leaf[i].fill + 1;
      endif;
    endfor;

    if tick then
      now := now + 1;
    endif;

    -- the comparator's view of the merge output
    if merged.valid & old_merged.valid then
      assert (merged.t >= old_merged.t) "merge output goes back in time";
    endif;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
function finished() : boolean;
begin
  return (forall i : input_t do
            (i = 2 & scenario = SILENT_IMPORT) |
            sent[i].valid & sent[i].t = TEND & leaf[i].fill = 0
          endforall) &
         merged.valid & merged.t = TEND;
end;

invariant "no single delivered twice"
  forall i : input_t do
    delivered[i] + dropped[i] <= produced[i]
  endforall;

invariant "every single accounted for at the end"
  finished() ->
    forall i : input_t do
      delivered[i] + dropped[i] = produced[i]
    endforall;

invariant "members never fall below the merge output"
  forall i : input_t do
    member(i) & frontier_valid(i) -> not_older(merged, frontier(i))
  endforall;

liveness "traffic always completes"
  finished();
