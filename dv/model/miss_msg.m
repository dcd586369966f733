-- SIZE
const
  LINES: 3;
  WAYS: 2;
  MSHRS: 2;
  DEMAND_RESERVE: 1;
  PREFETCH_CAP: MSHRS - DEMAND_RESERVE;
  SLOTS: 1;                                -- prefetch buffer lines
  MOVE: MSHRS;                             -- record index of the move
  VARIANT_B: true;
  MOVE_RECORD: true;                       -- false reproduces the unprotected move
  DRAIN_OWED: true;                        -- false writes the beats of a reclaimed request
  ERRORS: true;                            -- error responses on R beats
  OWED_BURSTS: 1;                          -- bursts one ID can owe
  STALE_REARM: true;                       -- false allocates a second MSHR beside a stale one
  STALE_HOLDS_WAY: false;                  -- true keeps a stale record's victim way
  FENCE_ONCE: false;                       -- at most one fence.i
  FOUR_STALE_START: false;                 -- start with four records holding the four ways
  SERIAL_BURSTS: false;                    -- the L2 answers the lowest busy ID first
  PROBES: true;                            -- prefetch probes
  REDIRECT_BUSY: true;                     -- false takes a new block only while fetch is idle
  STALE_WINDOW: true;                      -- false writes after a fence.i by the stale bit alone
  PENDING_VICTIM: false;                   -- true lets a prefetch refill take a pending buffer line
  USE_CANCELS: true;                       -- false leaves a refill live when a use takes its buffer line

type
  LineT: scalarset(LINES);                 -- lines of one set
  WayT: 0..WAYS-1;
  SlotT: 0..SLOTS-1;
  MshrT: 0..MSHRS-1;
  RecT: 0..MSHRS;
  MatchT: 0..MSHRS+1;                      -- MSHRS+1 means no match
  HalfT: 0..1;
  BeatCount: 0..2;
  DrainT: 0..2*OWED_BURSTS;               -- beats an ID owes for reclaimed or stale requests
  OwedT: 0..OWED_BURSTS;
  CountT: 0..MSHRS+1;

  -- A half is good when it holds the data of the entry's tag as it is after the last fence.i.
  EntryT: record
    valid: boolean;
    tag: LineT;
    good: array[HalfT] of boolean;
  end;

  RecState: enum { R_FREE, R_WAIT_AR, R_WAIT_R, R_DONE };

  -- MSHR, or the move when the index is MOVE
  RecordT: record
    state: RecState;
    line: LineT;
    demand: boolean;
    abandoned: boolean;                    -- demand miss of an abandoned block
    to_buffer: boolean;
    way: WayT;
    slot: SlotT;
    stale: boolean;
    cancelled: boolean;                    -- made stale by a use of its buffer line
    failed: boolean;
    received: BeatCount;
    written: BeatCount;
  end;

  BeatT: record
    full: boolean;
    id: MshrT;
    index: HalfT;
    failed: boolean;
    current: boolean;
    drop: boolean;                         -- owed to a reclaimed request
  end;

  BurstT: record
    busy: boolean;
    current: boolean;                      -- data as of the AR
    sent: HalfT;
  end;

  -- bursts that an ID owes, returned ahead of its own
  OwedBurstsT: record
    count: OwedT;
    sent: HalfT;                           -- beats already sent of the first
  end;

  FetchState: enum { F_IDLE, F_LOOKUP, F_PARKED, F_WAIT_FREE, F_WAIT_ANY };

  FetchT: record
    state: FetchState;
    line: LineT;
    owner: RecT;
  end;

var
  cache: array[WayT] of EntryT;
  plru: WayT;                              -- next victim
  buffer: array[SlotT] of EntryT;
  pending: array[SlotT] of boolean;        -- used, waiting for its move to release it
  rec: array[RecT] of RecordT;
  beat: BeatT;
  l2: array[MshrT] of BurstT;              -- burst of the MSHR's own request
  l2_old: array[MshrT] of OwedBurstsT;     -- bursts of reclaimed or stale requests
  drain: array[MshrT] of DrainT;
  fetch: FetchT;
  quiesce: boolean;                        -- no more blocks, probes, redirects or fences
  fenced: boolean;                         -- a fence.i was taken (FENCE_ONCE only)
  -- fence.i register, set from the fence's valid clear to its stale mark one cycle later
  fence_reg: boolean;
  fence_drop: array[MshrT] of boolean;     -- allocated by the fence cycle's lookup, freed
  fence_merge: array[MshrT] of boolean;    -- made demand by the fence cycle's lookup, undone

-- HELPERS
procedure clear_fence();
begin
  fence_reg := false;
  for m: MshrT do
    undefine fence_drop[m];
    undefine fence_merge[m];
  endfor;
end;

-- an MSHR that the fence cycle's lookup allocated presents no AR
function dropped(m: MshrT): boolean;
begin
  if !fence_reg then return false; endif;
  return fence_drop[m];
end;

function live(r: RecT): boolean;
begin
  return rec[r].state != R_FREE;
end;

function checked(r: RecT): boolean;
begin
  return live(r) & (r != MOVE | MOVE_RECORD);
end;

function holds_way(r: RecT; w: WayT): boolean;
begin
  return checked(r) & !rec[r].to_buffer & (STALE_HOLDS_WAY | !rec[r].stale) & rec[r].way = w;
end;

function way_held(w: WayT): boolean;
begin
  return exists r: RecT do holds_way(r, w) endexists;
end;

function slot_held(s: SlotT): boolean;
begin
  -- the move holds its buffer line whether or not it takes part in the checks
  return exists r: RecT do
    live(r) & (rec[r].to_buffer | r = MOVE) & (STALE_HOLDS_WAY | !rec[r].stale) & rec[r].slot = s
  endexists;
end;

-- a prefetch refill never takes a pending line
function slot_open(s: SlotT): boolean;
begin
  return !slot_held(s) & (PENDING_VICTIM | !pending[s]);
end;

function unheld_ways(): 0..WAYS;
var count: 0..WAYS;
begin
  count := 0;
  for w: WayT do
    if !way_held(w) then count := count + 1; endif;
  endfor;
  return count;
end;

procedure touch(w: WayT);
begin
  if w = WAYS - 1 then plru := 0; else plru := w + 1; endif;
end;

function pick_victim(): WayT;
begin
  if !way_held(plru) then return plru; endif;
  for w: WayT do
    if !way_held(w) then return w; endif;
  endfor;
  error "no unheld way";
end;

function prefetch_count(): CountT;
var count: CountT;
begin
  count := 0;
  for m: MshrT do
    if live(m) & !rec[m].demand then count := count + 1; endif;
  endfor;
  return count;
end;

-- prefetch MSHRs that the engine allocated and no demand has taken
function engine_count(): CountT;
var count: CountT;
begin
  count := 0;
  for m: MshrT do
    if live(m) & !rec[m].demand & !rec[m].abandoned then count := count + 1; endif;
  endfor;
  return count;
end;

function stale_count(): CountT;
var count: CountT;
begin
  count := 0;
  for m: MshrT do
    if live(m) & rec[m].stale then count := count + 1; endif;
  endfor;
  return count;
end;

function free_mshr(): CountT;
begin
  for m: MshrT do
    if !live(m) then return m; endif;
  endfor;
  return MSHRS;
end;

-- A demand lookup may take a prefetch-class MSHR that has had no beat of its burst, on an ID
-- that owes no beats.
function reclaimable(m: MshrT): boolean;
begin
  return live(m) & !rec[m].demand & rec[m].state != R_DONE & rec[m].received = 0
         & drain[m] = 0;
end;

function l2_turn(m: MshrT): boolean;
begin
  return !SERIAL_BURSTS | forall n: MshrT do n >= m | (!l2[n].busy & l2_old[n].count = 0) endforall;
end;

function reclaim_mshr(): CountT;
begin
  for m: MshrT do
    if reclaimable(m) then return m; endif;
  endfor;
  return MSHRS;
end;

function cache_hit(x: LineT): boolean;
begin
  return exists w: WayT do cache[w].valid & cache[w].tag = x endexists;
end;

function buffer_hit(x: LineT): boolean;
begin
  return VARIANT_B & exists s: SlotT do buffer[s].valid & buffer[s].tag = x endexists;
end;

function match_live(x: LineT): MatchT;
begin
  for r: RecT do
    if checked(r) & !rec[r].stale & rec[r].line = x then return r; endif;
  endfor;
  return MOVE + 1;
end;

function match_any(x: LineT): boolean;
begin
  return exists r: RecT do checked(r) & rec[r].line = x endexists;
end;

function match_stale(x: LineT): MatchT;
begin
  for r: RecT do
    if checked(r) & rec[r].stale & rec[r].line = x then return r; endif;
  endfor;
  return MOVE + 1;
end;

procedure clear_record(r: RecT);
begin
  rec[r].state := R_FREE;
  undefine rec[r].line;
  undefine rec[r].demand;
  undefine rec[r].abandoned;
  undefine rec[r].to_buffer;
  undefine rec[r].way;
  undefine rec[r].slot;
  undefine rec[r].stale;
  undefine rec[r].cancelled;
  undefine rec[r].failed;
  undefine rec[r].received;
  undefine rec[r].written;
end;

procedure allocate(m: MshrT; x: LineT; demand: boolean; to_buffer: boolean);
var
  s: SlotT;
  w: WayT;
begin
  if to_buffer then
    for t: SlotT do
      if slot_open(t) then s := t; endif;
    endfor;
    rec[m].slot := s;
  else
    w := pick_victim();
    rec[m].way := w;
    touch(w);
  endif;
  rec[m].state := R_WAIT_AR;
  rec[m].line := x;
  rec[m].demand := demand;
  rec[m].abandoned := false;
  rec[m].to_buffer := to_buffer;
  rec[m].stale := false;
  rec[m].cancelled := false;
  rec[m].failed := false;
  rec[m].received := 0;
  rec[m].written := 0;
end;

-- A parked block is abandoned, so its MSHR joins the prefetch class, also past the cap.
procedure abandon();
var r: RecT;
begin
  if fetch.state = F_PARKED | fetch.state = F_WAIT_FREE then
    r := fetch.owner;
    if r != MOVE & live(r) & rec[r].demand then
      rec[r].demand := false;
      rec[r].abandoned := true;
    endif;
  endif;
end;

-- The rest of the MSHR's burst is owed by its ID and discarded ahead of any later burst of that
-- ID. A beat of it already in the beat buffer is dropped there.
procedure owe_burst(m: MshrT);
begin
  if l2[m].busy then
    if l2_old[m].count = 0 then
      l2_old[m].sent := l2[m].sent;
    endif;
    l2_old[m].count := l2_old[m].count + 1;
    if DRAIN_OWED then
      drain[m] := drain[m] + 2 - l2[m].sent;
    endif;
    l2[m].busy := false;
    undefine l2[m].current;
    undefine l2[m].sent;
  endif;
  if beat.full & beat.id = m & !beat.drop then
    beat.drop := DRAIN_OWED;
  endif;
end;

function can_owe(m: MshrT): boolean;
begin
  return !l2[m].busy | l2_old[m].count < OWED_BURSTS;
end;

-- The reclaimed request leaves its line and way without writing.
procedure reclaim(m: MshrT);
begin
  owe_burst(m);
  clear_record(m);
end;

-- A request for the line of a stale MSHR takes it over as a new allocation would, and the
-- stale request's remaining beats are drained.
procedure rearm(m: MshrT; demand: boolean; to_buffer: boolean);
var x: LineT;
begin
  x := rec[m].line;
  owe_burst(m);
  clear_record(m);
  allocate(m, x, demand, to_buffer);
end;

procedure fetch_idle();
begin
  fetch.state := F_IDLE;
  undefine fetch.line;
  undefine fetch.owner;
end;

procedure complete(r: RecT);
begin
  rec[r].state := R_DONE;
  if fetch.state = F_PARKED & fetch.owner = r then
    if rec[r].failed & !rec[r].stale then
      -- demand error is delivered as an access fault, without replay
      assert !cache_hit(fetch.line) "faulting line is valid";
      fetch_idle();
    else
      fetch.state := F_LOOKUP;
      undefine fetch.owner;
    endif;
  endif;
end;

-- An invalid entry that no fill is writing holds nothing that can be read again.
function mid_fill_way(w: WayT): boolean;
begin
  return exists r: RecT do
    live(r) & !rec[r].stale & !rec[r].to_buffer & rec[r].way = w & rec[r].written = 1
  endexists;
end;

function mid_fill_slot(s: SlotT): boolean;
begin
  return exists r: RecT do
    live(r) & r != MOVE & !rec[r].stale & rec[r].to_buffer & rec[r].slot = s & rec[r].written = 1
  endexists;
end;

-- With FOUR_STALE_START blocks and probes come only for lines that a stale MSHR holds, and no
-- fence.i follows, so a line that is not stale and that fetch is not on is never looked up again.
-- Its finished record is released at once, its copy in the L1I is dropped once no record holds
-- it, and the PLRU is dropped once no allocation can follow. None of them can change a later
-- step. The checks of a dropped line are made here, because it leaves no state to check.
function unfetched(x: LineT): boolean;
begin
  return fetch.state = F_IDLE | fetch.state != F_WAIT_ANY & fetch.line != x;
end;

procedure drop_unread();
begin
  for r: RecT do
    if r != MOVE & rec[r].state = R_DONE & !rec[r].stale & unfetched(rec[r].line) then
      clear_record(r);
    endif;
  endfor;
  for w: WayT do
    if cache[w].valid & !match_any(cache[w].tag) & unfetched(cache[w].tag) then
      assert cache[w].good[0] & cache[w].good[1] "valid line is whole and current";
      assert forall v: WayT do v = w | !cache[v].valid | cache[v].tag != cache[w].tag endforall
        "one valid copy per line";
      cache[w].valid := false;
    endif;
  endfor;
  if stale_count() = 0 & fetch.state = F_IDLE then
    undefine plru;
  endif;
end;

procedure canonical();
begin
  if FOUR_STALE_START & fenced then
    drop_unread();
  endif;
  for w: WayT do
    if !cache[w].valid & !mid_fill_way(w) then
      undefine cache[w].tag;
      cache[w].good[0] := false;
      cache[w].good[1] := false;
    endif;
  endfor;
  for s: SlotT do
    if !buffer[s].valid & !mid_fill_slot(s) & !(live(MOVE) & rec[MOVE].slot = s) then
      undefine buffer[s].tag;
      buffer[s].good[0] := false;
      buffer[s].good[1] := false;
    endif;
  endfor;
end;

-- STARTSTATE
procedure reset_all();
begin
  for w: WayT do
    cache[w].valid := false;
    undefine cache[w].tag;
    cache[w].good[0] := false;
    cache[w].good[1] := false;
  endfor;
  plru := 0;
  for s: SlotT do
    buffer[s].valid := false;
    undefine buffer[s].tag;
    buffer[s].good[0] := false;
    buffer[s].good[1] := false;
    pending[s] := false;
  endfor;
  for r: RecT do
    clear_record(r);
  endfor;
  beat.full := false;
  undefine beat.id;
  undefine beat.index;
  undefine beat.failed;
  undefine beat.current;
  undefine beat.drop;
  for m: MshrT do
    l2[m].busy := false;
    undefine l2[m].current;
    undefine l2[m].sent;
    l2_old[m].count := 0;
    undefine l2_old[m].sent;
    drain[m] := 0;
  endfor;
  fetch.state := F_IDLE;
  undefine fetch.line;
  undefine fetch.owner;
  quiesce := false;
  fenced := false;
  clear_fence();
end;

-- With FOUR_STALE_START the check starts just after a fence.i that found three engine
-- prefetches and a parked demand holding the four ways of the set, every AR accepted. All four
-- are stale, the demand's block is abandoned and every burst carries the old code. Blocks and
-- probes come only for lines that a stale MSHR holds, which bounds the search.
ruleset a: LineT; b: LineT; c: LineT; d: LineT do
  startstate "start"
  begin
    reset_all();
    if FOUR_STALE_START & MSHRS >= 4 & WAYS = 4
       & a != b & a != c & a != d & b != c & b != d & c != d then
      for m: MshrT do
        if m < 4 then
          rec[m].state := R_WAIT_R;
          if m = 0 then rec[m].line := a;
          elsif m = 1 then rec[m].line := b;
          elsif m = 2 then rec[m].line := c;
          else rec[m].line := d;
          endif;
          rec[m].demand := false;
          rec[m].abandoned := m = 3;
          rec[m].to_buffer := false;
          rec[m].stale := true;
          rec[m].cancelled := false;
          rec[m].failed := false;
          rec[m].received := 0;
          rec[m].written := 0;
          l2[m].busy := true;
          l2[m].current := false;
          l2[m].sent := 0;
        endif;
      endfor;
      fenced := FENCE_ONCE;
    endif;
  end;
end;

-- NEW BLOCK OR REDIRECT
ruleset x: LineT do
  rule "new block or redirect"
    !quiesce & !fence_reg & (REDIRECT_BUSY | fetch.state = F_IDLE)
    & (!FOUR_STALE_START | match_stale(x) < MSHRS)
  ==>
  begin
    abandon();
    fetch.state := F_LOOKUP;
    fetch.line := x;
    undefine fetch.owner;
    canonical();
  end;
end;

-- MOVE
procedure start_move(x: LineT; s: SlotT);
begin
  rec[MOVE].way := pick_victim();
  touch(rec[MOVE].way);
  rec[MOVE].state := R_WAIT_R;
  rec[MOVE].line := x;
  rec[MOVE].to_buffer := false;
  rec[MOVE].slot := s;
  rec[MOVE].stale := false;
  rec[MOVE].cancelled := false;
  rec[MOVE].failed := false;
  rec[MOVE].written := 0;
end;

-- A use marks its buffer line pending and makes stale a prefetch refill that is about to
-- overwrite it. The move is tried first, against the records as they were before the use.
procedure use_slot(x: LineT; s: SlotT);
begin
  if !live(MOVE) & unheld_ways() > 0 & !slot_held(s) & (!MOVE_RECORD | !match_any(x)) then
    start_move(x, s);
  endif;
  pending[s] := true;
  for m: MshrT do
    if USE_CANCELS & live(m) & rec[m].to_buffer & !rec[m].stale & rec[m].state != R_DONE
       & rec[m].slot = s then
      rec[m].stale := true;
      rec[m].cancelled := true;
      if !STALE_HOLDS_WAY then
        undefine rec[m].slot;
      endif;
    endif;
  endfor;
end;

-- DEMAND LOOKUP
-- The lookup of a fence's cycle runs without the fence, and what it allocates or merges is undone
-- by the fence register.
procedure lookup(in_fence: boolean);
var
  x: LineT;
  r: MatchT;
  m: CountT;
  s: SlotT;
  w: WayT;
begin
  x := fetch.line;

  -- hit
  for w: WayT do
    if cache[w].valid & cache[w].tag = x then
      assert cache[w].good[0] & cache[w].good[1] "bad data delivered from L1I";
      touch(w);
      fetch_idle();
      canonical();
      return;
    endif;
  endfor;

  -- prefetch buffer hit
  if buffer_hit(x) then
    for t: SlotT do
      if buffer[t].valid & buffer[t].tag = x then s := t; endif;
    endfor;
    assert buffer[s].good[0] & buffer[s].good[1] "bad data delivered from buffer";
    use_slot(x, s);
    fetch_idle();
    return;
  endif;

  -- live record for the line
  r := match_live(x);
  if r <= MOVE then
    if rec[r].state = R_DONE | r = MOVE then
      fetch.state := F_WAIT_FREE;
    else
      if !rec[r].demand then
        rec[r].demand := true;             -- late prefetch
        if in_fence then fence_merge[r] := true; endif;
      endif;
      fetch.state := F_PARKED;
    endif;
    fetch.owner := r;
    return;
  endif;

  -- stale MSHR for the line is re-armed, or with the old rule a second one is allocated
  r := match_stale(x);
  if r <= MOVE & STALE_REARM then
    assert r != MOVE "stale move still live";
    -- with no unheld way, or too many beats owed on its ID, wait for it to free
    if unheld_ways() = 0 | !can_owe(r) then
      assert unheld_ways() > 0 | forall v: WayT do
          exists n: RecT do holds_way(n, v) & !rec[n].stale endexists
        endforall "a demand waits for a way that a stale record holds";
      fetch.state := F_WAIT_FREE;
      fetch.owner := r;
      return;
    endif;
    cover "a demand re-arms a stale MSHR" true;
    cover "a demand takes a way with as many MSHRs stale as ways" stale_count() >= WAYS;
    cover "a demand re-arms a stale MSHR with beats owed" l2[r].busy;
    cover "a demand re-arms a refill made stale by a use (variant B)" !VARIANT_B | rec[r].cancelled;
    rearm(r, true, false);
    if in_fence then fence_drop[r] := true; endif;
    fetch.state := F_PARKED;
    fetch.owner := r;
    return;
  endif;

  -- allocate, reclaiming a prefetch-class MSHR when none is free
  m := free_mshr();
  if m = MSHRS then
    m := reclaim_mshr();
  endif;
  assert m < MSHRS | forall n: MshrT do
      rec[n].state = R_DONE | rec[n].received > 0 | drain[n] > 0
    endforall "a demand lookup found no free MSHR beside one it could reclaim";
  if m < MSHRS & unheld_ways() = 0 then
    assert forall v: WayT do exists n: RecT do holds_way(n, v) & !rec[n].stale endexists endforall
      "a demand waits for a way that a stale record holds";
  endif;
  if m = MSHRS | unheld_ways() = 0 then
    fetch.state := F_WAIT_ANY;
    return;
  endif;
  cover "a demand allocates with as many MSHRs stale as ways (when LINES > WAYS)"
    LINES <= WAYS | stale_count() >= WAYS;
  if live(m) then
    -- the victim is chosen while the reclaimed request still holds its way
    w := pick_victim();
    reclaim(m);
    allocate(m, x, true, false);
    rec[m].way := w;
    touch(w);
  else
    allocate(m, x, true, false);
  endif;
  if in_fence then fence_drop[m] := true; endif;
  fetch.state := F_PARKED;
  fetch.owner := m;
end;

rule "demand lookup"
  fetch.state = F_LOOKUP & !fence_reg
==>
begin
  lookup(false);
end;

-- PREFETCH PROBE
-- A probe that misses re-arms a stale MSHR for its line as a prefetch would allocate, except that
-- it needs no free MSHR.
function prefetch_rearms(x: LineT): boolean;
var r: MatchT;
begin
  if cache_hit(x) | buffer_hit(x) | !STALE_REARM | match_live(x) <= MOVE then
    return false;
  endif;
  r := match_stale(x);
  if r >= MSHRS then
    return false;
  endif;
  return (!rec[r].abandoned & !rec[r].demand | engine_count() < PREFETCH_CAP) & can_owe(r)
         & (VARIANT_B -> exists s: SlotT do slot_open(s) endexists)
         & (!VARIANT_B -> unheld_ways() >= 2);
end;

ruleset x: LineT do
  rule "prefetch probe"
    !quiesce & (!FOUR_STALE_START | match_stale(x) < MSHRS)
  ==>
  var
    m: CountT;
    r: MatchT;
  begin
    cover "a prefetch re-arms a stale MSHR (when PROBES)" !PROBES | prefetch_rearms(x);
    cover "a prefetch re-arms a refill made stale by a use (variant B with PROBES)"
      !VARIANT_B | !PROBES | prefetch_rearms(x) & rec[match_stale(x)].cancelled;
    if !PROBES | cache_hit(x) | buffer_hit(x) then return; endif;

    r := match_stale(x);
    if r < MSHRS & STALE_REARM & match_live(x) > MOVE then
      if prefetch_rearms(x) then
        rearm(r, false, VARIANT_B);
      endif;
      return;
    endif;

    if match_any(x) then return; endif;
    if prefetch_count() >= PREFETCH_CAP then return; endif;
    m := free_mshr();
    if m = MSHRS then return; endif;
    if VARIANT_B then
      if forall s: SlotT do !slot_open(s) endforall then return; endif;
      allocate(m, x, false, true);
    else
      -- a prefetch never takes the last unheld way
      if unheld_ways() < 2 then return; endif;
      allocate(m, x, false, false);
    endif;
  end;
end;

-- AR
ruleset m: MshrT do
  rule "send AR"
    rec[m].state = R_WAIT_AR & !dropped(m)
    & (rec[m].demand | !exists n: MshrT do rec[n].state = R_WAIT_AR & rec[n].demand endexists)
  ==>
  begin
    assert !l2[m].busy "AR on an ID with a burst outstanding";
    l2[m].busy := true;
    l2[m].current := true;
    l2[m].sent := 0;
    rec[m].state := R_WAIT_R;
  end;
end;

-- R BEAT INTO THE BEAT BUFFER
-- The bursts of one ID come in order, so an owed burst goes first and is marked to drop. Its
-- data and response play no part, so they are left undefined.
ruleset m: MshrT do
  rule "R beat of an owed burst"
    l2_old[m].count > 0 & !beat.full & l2_turn(m)
  ==>
  begin
    beat.full := true;
    beat.id := m;
    beat.index := l2_old[m].sent;
    beat.failed := false;
    beat.current := false;
    beat.drop := DRAIN_OWED;
    if DRAIN_OWED then
      drain[m] := drain[m] - 1;
    endif;
    if l2_old[m].sent = 1 then
      l2_old[m].count := l2_old[m].count - 1;
      if l2_old[m].count = 0 then
        undefine l2_old[m].sent;
      else
        l2_old[m].sent := 0;
      endif;
    else
      l2_old[m].sent := 1;
    endif;
  end;
end;

ruleset m: MshrT; err: boolean do
  rule "R beat"
    l2[m].busy & l2_old[m].count = 0 & !beat.full & (ERRORS | !err) & l2_turn(m)
  ==>
  begin
    assert rec[m].state = R_WAIT_R & rec[m].received = l2[m].sent & drain[m] = 0
      "unexpected R beat";
    beat.full := true;
    beat.id := m;
    beat.index := l2[m].sent;
    beat.failed := err;
    beat.current := l2[m].current;
    beat.drop := false;
    rec[m].received := rec[m].received + 1;
    if l2[m].sent = 1 then
      l2[m].busy := false;
      undefine l2[m].current;
      undefine l2[m].sent;
    else
      l2[m].sent := 1;
    endif;
  end;
end;

-- BEAT WRITE
rule "drop owed beat"
  beat.full & beat.drop
==>
begin
  beat.full := false;
  undefine beat.id;
  undefine beat.index;
  undefine beat.failed;
  undefine beat.current;
  undefine beat.drop;
end;

rule "beat write"
  beat.full & !beat.drop
==>
var
  m: MshrT;
  h: HalfT;
begin
  m := beat.id;
  h := beat.index;
  assert rec[m].state = R_WAIT_R & rec[m].written = h "beat for an MSHR that does not expect it";
  cover "a last beat is written before the stale mark of a fence.i (when fences come)"
    FENCE_ONCE | fence_reg & h = 1;
  if beat.failed then
    rec[m].failed := true;
  endif;

  if !rec[m].stale & !(STALE_WINDOW & fence_reg) then
    if rec[m].to_buffer then
      alias e: buffer[rec[m].slot] do
        if h = 0 then
          e.valid := false;
          e.tag := rec[m].line;
          e.good[1] := false;
        endif;
        e.good[h] := !beat.failed & beat.current;
        if h = 1 & !rec[m].failed then
          e.valid := true;
        endif;
      endalias;
    else
      alias e: cache[rec[m].way] do
        if h = 0 then
          e.valid := false;                -- victim dies on the first beat
          e.tag := rec[m].line;
          e.good[1] := false;
        endif;
        e.good[h] := !beat.failed & beat.current;
        if h = 1 & !rec[m].failed then
          e.valid := true;
        endif;
      endalias;
    endif;
  endif;

  rec[m].written := rec[m].written + 1;
  beat.full := false;
  undefine beat.id;
  undefine beat.index;
  undefine beat.failed;
  undefine beat.current;
  undefine beat.drop;
  if rec[m].written = 2 then
    complete(m);
  endif;
  canonical();
end;

-- MOVE WRITE
rule "move write"
  rec[MOVE].state = R_WAIT_R
==>
var h: HalfT;
begin
  h := rec[MOVE].written;
  if !rec[MOVE].stale & !(STALE_WINDOW & fence_reg) then
    alias e: cache[rec[MOVE].way] do
      alias b: buffer[rec[MOVE].slot] do
        if h = 0 then
          e.valid := false;
          e.tag := rec[MOVE].line;
          e.good[1] := false;
        endif;
        e.good[h] := b.good[h] & b.tag = rec[MOVE].line;
        if h = 1 then
          e.valid := true;
        endif;
      endalias;
    endalias;
  endif;
  rec[MOVE].written := rec[MOVE].written + 1;
  if rec[MOVE].written = 2 then
    complete(MOVE);
  endif;
  canonical();
end;

-- PENDING MOVE
-- The lowest pending line moves in a step of its own once the move record, a way and its buffer
-- line are free.
ruleset s: SlotT do
  rule "pending move"
    pending[s] & !live(MOVE) & !fence_reg & unheld_ways() > 0 & !slot_held(s)
    & forall t: SlotT do t >= s | !pending[t] endforall
  ==>
  begin
    start_move(buffer[s].tag, s);
    canonical();
  end;
end;

-- RELEASE
ruleset r: RecT do
  rule "release"
    rec[r].state = R_DONE
  ==>
  begin
    -- the moved line leaves the buffer when its record frees
    if r = MOVE & !rec[r].stale then
      assert !MOVE_RECORD | fence_reg
             | cache[rec[r].way].valid & cache[rec[r].way].tag = rec[r].line
        "a moved line is valid in the L1I when its record frees";
      buffer[rec[r].slot].valid := false;
      pending[rec[r].slot] := false;
    endif;
    clear_record(r);
    if (fetch.state = F_WAIT_FREE & fetch.owner = r) | fetch.state = F_WAIT_ANY then
      fetch.state := F_LOOKUP;
      undefine fetch.owner;
    endif;
    canonical();
  end;
end;

-- FENCE.I
-- The fence clears the valid bits at once and marks the records stale one cycle later, from its
-- register. Between the two only beats, moves, probes and releases of the fence's cycle and the
-- next can happen, and a write by any record then counts as stale. A block in F2 in the fence's
-- cycle may look up first, against the state before the clear.
ruleset with_lookup: boolean do
  rule "fence.i"
    !quiesce & !fenced & !fence_reg & (with_lookup -> fetch.state = F_LOOKUP)
  ==>
  begin
    fenced := FENCE_ONCE;
    fence_reg := true;
    for m: MshrT do
      fence_drop[m] := false;
      fence_merge[m] := false;
    endfor;
    if with_lookup then
      lookup(true);
    endif;
    for w: WayT do
      cache[w].valid := false;
      cache[w].good[0] := false;
      cache[w].good[1] := false;
    endfor;
    for s: SlotT do
      buffer[s].valid := false;
      buffer[s].good[0] := false;
      buffer[s].good[1] := false;
      pending[s] := false;
    endfor;
    if beat.full then beat.current := false; endif;
    for m: MshrT do
      if l2[m].busy then l2[m].current := false; endif;
    endfor;
    canonical();
  end;
end;

-- The fence register drops the fence cycle's lookup as a redirect drops one, frees the move and
-- makes every live MSHR stale, those started in the fence's cycle too. No stale record holds a
-- way or buffer line.
rule "fence.i register"
  fence_reg
==>
begin
  for m: MshrT do
    if fence_merge[m] & live(m) then
      rec[m].demand := false;
    endif;
    if fence_drop[m] & live(m) then
      assert rec[m].state = R_WAIT_AR "dropped MSHR presented its AR";
      clear_record(m);
    endif;
  endfor;
  abandon();
  fetch_idle();
  for r: RecT do
    if checked(r) then
      if r = MOVE then
        clear_record(r);
      else
        rec[r].stale := true;
        if !STALE_HOLDS_WAY then
          undefine rec[r].way;
          undefine rec[r].slot;
        endif;
      endif;
    endif;
  endfor;
  clear_fence();
  canonical();
end;

rule "quiesce"
  !quiesce
==>
begin
  quiesce := true;
end;

-- OWNERSHIP
invariant "one record per line"
  forall r1: RecT do forall r2: RecT do
    (r1 != r2 & checked(r1) & checked(r2)) -> rec[r1].line != rec[r2].line
  endforall endforall;

invariant "one fill per way"
  forall r1: RecT do forall r2: RecT do
    (r1 != r2 & live(r1) & live(r2) & !rec[r1].to_buffer & !rec[r2].to_buffer
     & !rec[r1].stale & !rec[r2].stale)
      -> rec[r1].way != rec[r2].way
  endforall endforall;

invariant "one fill per buffer slot"
  forall r1: RecT do forall r2: RecT do
    (r1 != r2 & live(r1) & live(r2) & (rec[r1].to_buffer | r1 = MOVE) & (rec[r2].to_buffer | r2 = MOVE)
     & !rec[r1].stale & !rec[r2].stale)
      -> rec[r1].slot != rec[r2].slot
  endforall endforall;

invariant "no stale move"
  MOVE_RECORD -> (live(MOVE) -> !rec[MOVE].stale);

invariant "one valid copy per line"
  forall w1: WayT do forall w2: WayT do
    (w1 != w2 & cache[w1].valid & cache[w2].valid) -> cache[w1].tag != cache[w2].tag
  endforall endforall;

invariant "prefetch cap"
  engine_count() <= PREFETCH_CAP;

-- DATA
invariant "valid line is whole and current"
  forall w: WayT do
    cache[w].valid -> (cache[w].good[0] & cache[w].good[1])
  endforall;

invariant "valid buffer line is whole and current"
  forall s: SlotT do
    buffer[s].valid -> (buffer[s].good[0] & buffer[s].good[1])
  endforall;

invariant "a used buffer line stays until it moves"
  forall s: SlotT do
    pending[s] -> buffer[s].valid
  endforall;

invariant "a refill made stale by a use is a stale prefetch refill"
  forall m: MshrT do
    (live(m) & rec[m].cancelled) -> (rec[m].stale & rec[m].to_buffer)
  endforall;

-- ORDER
invariant "beats written in order"
  forall m: MshrT do
    live(m) -> (rec[m].written <= rec[m].received
                & (rec[m].state = R_WAIT_AR -> rec[m].received = 0)
                & (rec[m].state = R_DONE -> rec[m].written = 2))
  endforall;

invariant "burst belongs to a waiting MSHR"
  forall m: MshrT do
    l2[m].busy -> (rec[m].state = R_WAIT_R & rec[m].received = l2[m].sent)
  endforall;

invariant "drain count covers the owed beats"
  forall m: MshrT do
    DRAIN_OWED -> drain[m] = (l2_old[m].count > 0 ? 2 * l2_old[m].count - l2_old[m].sent : 0)
  endforall;

invariant "parked block waits on a live record"
  (fetch.state = F_PARKED -> (live(fetch.owner) & rec[fetch.owner].state != R_DONE
                              & !rec[fetch.owner].stale))
  & (fetch.state = F_WAIT_FREE -> live(fetch.owner));

-- PROGRESS
-- Only a quiesced state has to reach the drained state. Every other state reaches its quiesced
-- copy in one step and so passes exactly when that copy does.
liveness "drained"
  quiesce -> (fetch.state = F_IDLE & !beat.full
              & forall s: SlotT do !pending[s] endforall
              & forall r: RecT do rec[r].state = R_FREE endforall
              & forall m: MshrT do !l2[m].busy & l2_old[m].count = 0 endforall);

-- COVERS
cover "as many MSHRs stale as ways"
  stale_count() >= WAYS;

cover "a used line waits for the move record (variant B)"
  !VARIANT_B | exists s: SlotT do pending[s] & !live(MOVE) endexists;

cover "a pending line moves beside the refill that its use made stale (variant B)"
  !VARIANT_B | live(MOVE) & exists m: MshrT do live(m) & rec[m].cancelled endexists;

cover "an ID owes every burst it can"
  exists m: MshrT do l2_old[m].count = OWED_BURSTS endexists;

cover "the lookup of a fence's cycle allocates an MSHR that the register frees (when fences come)"
  FENCE_ONCE | exists m: MshrT do dropped(m) endexists;
