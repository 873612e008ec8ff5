-- SIZES AND VARIANTS

const
  SOURCES: 3;
  REF: 0;                 -- reference source
  HW: 1;                  -- half-width of every source
  TP: 1;                  -- latest primitive time
  TE: 3;                  -- latest watermark, TP + HW + 1
  AHEAD: 1;               -- range limit ahead of now
  LATE_TIMEOUT: 1;
  NOW_MAX: 5;             -- TE + LATE_TIMEOUT + 1

  -- With the clock off, a timeout may fire at any time and sources may send any time up to TE.
  -- That covers every clocked run and is the size that finishes in five minutes.
  CLOCK: false;
  DEPTH: 2;               -- FIFO and window entries, reference source
  PEER_DEPTH: 1;          -- the same for the others
  FRAME_PRIMS: 1;

  -- A late reference source may commit references below the frontier. With the guard on, the
  -- frontier never moves back and such references are never started. Turning it off gives the
  -- rule as first written, which loses window entries.
  FRONTIER_GUARD: true;

  -- A late source rejoins at a commit whose watermark is within its timeout. Turning this on gives
  -- the rule as first written, a watermark later than the frontier, under which a source that lags
  -- the others never rejoins.
  FRONTIER_REJOIN: false;

type
  source_t: 0..SOURCES-1;
  ptime_t: 0..TP;
  wtime_t: 0..TE;
  horizon_t: -1..TE;      -- -1 when no source is in the horizon
  gone_t: -1..TP;         -- -1 before the first discard
  now_t: 0..NOW_MAX;
  slot_t: 1..DEPTH;
  fill_t: 0..DEPTH;
  prims_t: 0..FRAME_PRIMS;

  entry_state_t: enum {PENDING, LIVE, STARTED, STALE};
  entry_t: record
    time: ptime_t;
    state: entry_state_t;
  end;

  rx_t: enum {RX_HUNT, RX_FRAME, RX_HB};
  word_t: enum {HEADER, PRIMITIVE, HEARTBEAT, TRAILER_GOOD, TRAILER_BAD};

  source_state_t: record
    -- receiver
    rx: rx_t;
    rx_hb: wtime_t;       -- defined in RX_HB

    -- FIFO and window, oldest first
    q: array [slot_t] of entry_t;
    fill: fill_t;

    -- watermark and late state
    w: wtime_t;
    valid: boolean;
    late: boolean;
    committed: boolean;   -- defined while late
  end;

var
  now: now_t;
  src: array [source_t] of source_state_t;
  front: wtime_t;
  gone: gone_t;           -- latest discarded time of the other sources
  last_start: ptime_t;

-- WATERMARKS AND FRONTIER

function Max(a: wtime_t; b: wtime_t): wtime_t;
begin
  if a > b then return a; else return b; endif;
end;

function Horizon(): horizon_t;
var h: horizon_t;
begin
  h := -1;
  for s: source_t do
    if !src[s].late then
      if !src[s].valid then
        error "source in the horizon without a valid watermark";
      endif;
      if h = -1 | src[s].w < h then
        h := src[s].w;
      endif;
    endif;
  endfor;
  return h;
end;

function NextRef(): fill_t;
begin
  for k: slot_t do
    if k <= src[REF].fill then
      if src[REF].q[k].state = LIVE then
        return k;
      endif;
    endif;
  endfor;
  return 0;
end;

procedure UpdateFrontier();
var k: fill_t;
var h: horizon_t;
var f: wtime_t;
begin
  k := NextRef();
  h := Horizon();
  f := front;

  if k != 0 then
    f := src[REF].q[k].time;
  elsif src[REF].late then
    if h != -1 then
      f := h;
    endif;
  else
    if src[REF].w < h then f := src[REF].w; else f := h; endif;
  endif;

  if FRONTIER_GUARD then
    front := Max(front, f);
  else
    front := f;
  endif;
end;

function SeenLate(s: source_t; t: ptime_t): boolean;
begin
  if !src[s].late then return false; endif;
  if !src[s].valid then return true; endif;
  return t + HW >= src[s].w;
end;

-- A late source that meets the rejoin rule. Without the clock its watermark may be within its
-- timeout at any time.
function Pending(s: source_t): boolean;
begin
  return src[s].late & src[s].committed & src[s].valid &
         (!CLOCK | now <= src[s].w + LATE_TIMEOUT);
end;

function Ready(s: source_t; t: ptime_t): boolean;
begin
  if SeenLate(s, t) then return true; endif;
  if !src[s].valid then return false; endif;
  return src[s].w > t + HW;
end;

-- FIFO

procedure Commit(s: source_t);
var top: wtime_t;
begin
  top := src[s].rx_hb;
  for k: slot_t do
    if k <= src[s].fill then
      if src[s].q[k].state = PENDING then
        if FRONTIER_GUARD & s = REF & src[s].q[k].time < front then
          src[s].q[k].state := STALE;
        else
          src[s].q[k].state := LIVE;
        endif;
        top := Max(top, src[s].q[k].time);
      endif;
    endif;
  endfor;

  -- Sources never send below their watermark, so a commit that lowers it is a model error. A
  -- started reference relies on this for every primitive committed after it.
  if top < src[s].w then
    error "commit lowers the watermark";
  endif;
  src[s].w := top;
  src[s].valid := true;
  if src[s].late then
    src[s].committed := true;
  endif;
end;

procedure Rollback(s: source_t);
begin
  for k := DEPTH to 1 by -1 do
    if k <= src[s].fill then
      if src[s].q[k].state = PENDING then
        undefine src[s].q[k];
        src[s].fill := k - 1;
      endif;
    endif;
  endfor;
end;

-- RECEIVER

procedure Receive(s: source_t; word: word_t; value: wtime_t);
begin
  switch src[s].rx
  case RX_HUNT:
    if word = HEADER then
      src[s].rx := RX_FRAME;
    endif;

  case RX_FRAME:
    switch word
    case PRIMITIVE:
      if src[s].fill = DEPTH | (s != REF & src[s].fill = PEER_DEPTH) then
        Rollback(s);
        src[s].rx := RX_HUNT;
      else
        src[s].fill := src[s].fill + 1;
        src[s].q[src[s].fill].time := value;
        src[s].q[src[s].fill].state := PENDING;
      endif;
    case HEARTBEAT:
      src[s].rx := RX_HB;
      src[s].rx_hb := value;
    else
      error "receiver in a frame got an unexpected word";
    endswitch;

  case RX_HB:
    switch word
    case TRAILER_GOOD:
      Commit(s);
    case TRAILER_BAD:
      Rollback(s);
    else
      error "receiver after a heartbeat got an unexpected word";
    endswitch;
    src[s].rx := RX_HUNT;
    undefine src[s].rx_hb;
  endswitch;
end;

-- INITIAL STATE

startstate
begin
  undefine src;
  for s: source_t do
    src[s].rx := RX_HUNT;
    src[s].fill := 0;
    src[s].w := 0;
    src[s].valid := true;
    src[s].late := false;
  endfor;

  now := 0;
  front := 0;
  gone := -1;
  undefine last_start;
end;

-- TIME

rule "tick"
  CLOCK & now < NOW_MAX
==>
begin
  now := now + 1;
end;

-- LINK TRANSMITTERS

-- The merge sees nothing of a frame before its trailer, so a whole frame is sent in one step. Its
-- words still pass the receiver one at a time. A source never sends below its committed watermark,
-- which also holds while that watermark is invalid.
ruleset s: source_t; n: prims_t; a: ptime_t; b: ptime_t; v: wtime_t; good: boolean do
  rule "send frame"
    (n >= 1 | a = 0) & (n = 2 | b = 0) &
    (n = 0 | a >= src[s].w) & (n < 2 | b >= a) &
    v >= src[s].w &
    (!CLOCK | (a <= now + AHEAD & b <= now + AHEAD & v <= now + AHEAD))
  ==>
  begin
    Receive(s, HEADER, 0);
    if n >= 1 then
      Receive(s, PRIMITIVE, a);
    endif;
    if n = 2 then
      Receive(s, PRIMITIVE, b);
    endif;
    Receive(s, HEARTBEAT, v);
    if good then
      Receive(s, TRAILER_GOOD, 0);
    else
      Receive(s, TRAILER_BAD, 0);
    endif;
    UpdateFrontier();
  end;
endruleset;

-- LATE SOURCES

ruleset s: source_t do

  rule "declare late"
    !src[s].late & src[s].valid & (!CLOCK | now > src[s].w + LATE_TIMEOUT)
  ==>
  begin
    src[s].late := true;
    src[s].committed := false;
    UpdateFrontier();
  end;

  -- No commit for the arrival window, abstracted as an old watermark. The late declaration that
  -- follows in hardware is taken in the same step. A source that meets the rejoin rule rejoins
  -- within a few cycles of its commit, long before its watermark can become invalid, so it is not
  -- invalidated here. Left late, it would only be seen as late by more references.
  rule "invalidate watermark"
    src[s].valid & !Pending(s) & (!CLOCK | now > src[s].w + LATE_TIMEOUT)
  ==>
  begin
    src[s].valid := false;
    if !src[s].late then
      src[s].late := true;
      src[s].committed := false;
    endif;
    UpdateFrontier();
  end;

  rule "rejoin"
    src[s].late & src[s].committed & src[s].valid &
    (FRONTIER_REJOIN -> src[s].w > front) &
    (!FRONTIER_REJOIN -> (!CLOCK | now <= src[s].w + LATE_TIMEOUT))
  ==>
  begin
    src[s].late := false;
    undefine src[s].committed;
    UpdateFrontier();
  end;

endruleset;

-- MERGE

ruleset s: source_t do

  rule "discard"
    src[s].fill > 0 &
    src[s].q[1].state != PENDING &
    src[s].q[1].time + HW < front
  ==>
  begin
    if s = REF & src[s].q[1].state = LIVE then
      error "reference discarded before it started";
    endif;
    if s != REF & src[s].q[1].time > gone then
      gone := src[s].q[1].time;
    endif;

    for k: slot_t do
      if k < src[s].fill then
        src[s].q[k] := src[s].q[k + 1];
      endif;
    endfor;
    undefine src[s].q[src[s].fill];
    src[s].fill := src[s].fill - 1;
    UpdateFrontier();
  end;

endruleset;

rule "start reference"
  NextRef() != 0 &
  (!FRONTIER_GUARD | src[REF].q[NextRef()].time >= front) &
  forall s: source_t do Ready(s, src[REF].q[NextRef()].time) endforall
==>
var k: fill_t;
var t: ptime_t;
begin
  k := NextRef();
  t := src[REF].q[k].time;

  if !isundefined(last_start) then
    if t < last_start then
      error "references started out of time order";
    endif;
  endif;

  -- One time for both other sources keeps the state small. The check is then stricter than
  -- needed, because it also fails on a discard of a source that is seen as late for T, while a
  -- source that rejoined is checked against its own discards as it must be.
  if gone != -1 & gone + HW >= t &
     exists s: source_t do s != REF & !SeenLate(s, t) endexists then
    error "reference window needs a discarded entry";
  endif;

  for s: source_t do
    if !SeenLate(s, t) then
      if !src[s].valid then
        error "reference started with an invalid in-time watermark";
      elsif src[s].w <= t + HW then
        error "reference started before an in-time watermark passed its window";
      endif;
    endif;
  endfor;

  src[REF].q[k].state := STARTED;
  last_start := t;
  UpdateFrontier();
end;

-- END OF RUN

liveness "every reference is decided"
  NextRef() = 0;

liveness "a late source in time rejoins"
  forall s: source_t do !Pending(s) endforall;
