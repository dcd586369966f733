-- SIZE
const
  WAYS: 2;
  MSHRS: 2;
  DEMAND_RESERVE: 1;
  PREFETCH_CAP: MSHRS - DEMAND_RESERVE;
  SLOTS: 1;                                -- prefetch buffer lines
  MOVE: MSHRS;                             -- record index of the move
  VISIBLE_CYCLES: 2;                       -- record checked this long after its last write
  VARIANT_B: true;
  MOVE_RECORD: true;                       -- false reproduces the unprotected move
  PROBE_YIELDS_TO_MOVE: true;              -- false lets a probe allocate beside a move start
  OWED_BURSTS: 1;                          -- bursts one ID can owe
  STALE_REARM: true;                       -- false allocates a second MSHR beside a stale one
  PROBE_REARM: true;                       -- false lets the probe drop a line a stale MSHR holds
  SAME_CYCLE_STALE: true;                  -- false spares records started in the fence's cycle
  STALE_WINDOW: true;                      -- false writes in the cycle after a fence.i by the stale bit alone
  PENDING_VICTIM: false;                   -- true lets a prefetch refill take a pending buffer line
  USE_CANCELS: true;                       -- false leaves a refill live when a use takes its buffer line

type
  LineT: scalarset(2);                     -- two lines of one set
  DrainT: 0..2*OWED_BURSTS;               -- beats an ID owes for reclaimed or stale requests
  OwedT: 0..OWED_BURSTS;
  WayT: 0..WAYS-1;
  SlotT: 0..SLOTS-1;
  MshrT: 0..MSHRS-1;
  RecT: 0..MSHRS;
  MatchT: 0..MSHRS+1;                      -- MSHRS+1 means no match
  BeatChoice: 0..MSHRS;                    -- MSHRS means no beat
  HalfT: 0..1;
  BeatCount: 0..2;
  CountT: 0..MSHRS+1;
  HoldT: 1..VISIBLE_CYCLES;

  -- A half is good when it holds the data of the entry's tag as it is after the last fence.i.
  EntryT: record
    valid: boolean;
    tag: LineT;
    good: array[HalfT] of boolean;
  end;

  RecState: enum { R_FREE, R_WAIT_AR, R_WAIT_R, R_DONE };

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
    hold: HoldT;                           -- cycles left in R_DONE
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

  -- stage register with the tag read result
  StageT: record
    valid: boolean;
    line: LineT;
    hit: boolean;
    good: boolean;
  end;

  ParkState: enum { P_NONE, P_PARKED, P_WAIT_FREE, P_REPLAY };

  ParkT: record
    state: ParkState;
    line: LineT;
    owner: RecT;
  end;

  FrontT: enum { IN_NONE, IN_BLOCK, IN_REDIRECT, IN_FENCE };

var
  cache: array[WayT] of EntryT;
  plru: WayT;
  buffer: array[SlotT] of EntryT;
  pending: array[SlotT] of boolean;        -- used, waiting for its move to release it
  rec: array[RecT] of RecordT;
  beat: BeatT;
  l2: array[MshrT] of BurstT;              -- burst of the MSHR's own request
  l2_old: array[MshrT] of OwedBurstsT;     -- bursts of reclaimed or stale requests
  drain: array[MshrT] of DrainT;
  f0: StageT;
  f1: StageT;
  f2: StageT;
  park: ParkT;
  q0: StageT;
  q1: StageT;
  quiesce: boolean;
  -- fence.i register, high in the cycle after the fence, with what that cycle undoes
  fence_reg: boolean;
  fence_new: array[RecT] of boolean;       -- started in the fence's cycle
  fence_drop: array[MshrT] of boolean;     -- allocated by the fence cycle's lookup, freed
  fence_merge: array[MshrT] of boolean;    -- made demand by the fence cycle's lookup, undone

-- HELPERS
function live(r: RecT): boolean;
begin
  return rec[r].state != R_FREE;
end;

function checked(r: RecT): boolean;
begin
  return live(r) & (r != MOVE | MOVE_RECORD);
end;

-- a stale record holds no way and no buffer line
function way_held(w: WayT): boolean;
begin
  return exists r: RecT do
    checked(r) & !rec[r].stale & !rec[r].to_buffer & rec[r].way = w
  endexists;
end;

function slot_held(s: SlotT): boolean;
begin
  return exists r: RecT do
    live(r) & !rec[r].stale & (rec[r].to_buffer | r = MOVE) & rec[r].slot = s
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

function free_slot(): SlotT;
begin
  for s: SlotT do
    if slot_open(s) then return s; endif;
  endfor;
  error "no unheld buffer line";
end;

-- the probe takes the highest free MSHR and a demand the lowest
function free_mshr_high(): CountT;
var found: CountT;
begin
  found := MSHRS;
  for m: MshrT do
    if !live(m) then found := m; endif;
  endfor;
  return found;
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
-- that owes no beats, unless its AR or an R beat for its ID is on the channel in that cycle.
function reclaim_mshr(ar_sent: boolean; ar_id: MshrT; rbeat: CountT): CountT;
begin
  for m: MshrT do
    if live(m) & !rec[m].demand & rec[m].state != R_DONE & rec[m].received = 0 & drain[m] = 0
       & !(ar_sent & ar_id = m) & rbeat != m then
      return m;
    endif;
  endfor;
  return MSHRS;
end;

function buffer_slot(x: LineT): CountT;
begin
  if VARIANT_B then
    for s: SlotT do
      if buffer[s].valid & buffer[s].tag = x then return s; endif;
    endfor;
  endif;
  return SLOTS;
end;

function match_live(x: LineT): MatchT;
begin
  for r: RecT do
    if checked(r) & !rec[r].stale & rec[r].line = x then return r; endif;
  endfor;
  return MSHRS + 1;
end;

function match_stale(x: LineT): MatchT;
begin
  for r: RecT do
    if checked(r) & rec[r].stale & rec[r].line = x then return r; endif;
  endfor;
  return MSHRS + 1;
end;

function match_any(x: LineT): boolean;
begin
  return exists r: RecT do checked(r) & rec[r].line = x endexists;
end;

procedure clear_stage(var s: StageT);
begin
  s.valid := false;
  undefine s.line;
  undefine s.hit;
  undefine s.good;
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
  undefine rec[r].hold;
end;

procedure clear_fence();
begin
  fence_reg := false;
  for r: RecT do undefine fence_new[r]; endfor;
  for m: MshrT do
    undefine fence_drop[m];
    undefine fence_merge[m];
  endfor;
end;

-- a record counts as stale for its writes in the cycle after a fence.i
function writes_stale(r: RecT): boolean;
begin
  if rec[r].stale then return true; endif;
  if !STALE_WINDOW | !fence_reg then return false; endif;
  return SAME_CYCLE_STALE | !fence_new[r];
end;

procedure clear_park();
begin
  park.state := P_NONE;
  undefine park.line;
  undefine park.owner;
end;

procedure allocate(m: MshrT; x: LineT; demand: boolean; to_buffer: boolean);
var w: WayT;
begin
  if to_buffer then
    rec[m].slot := free_slot();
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

procedure start_move(x: LineT; s: SlotT);
var w: WayT;
begin
  w := pick_victim();
  touch(w);
  rec[MOVE].state := R_WAIT_R;
  rec[MOVE].line := x;
  rec[MOVE].to_buffer := false;
  rec[MOVE].way := w;
  rec[MOVE].slot := s;
  rec[MOVE].stale := false;
  rec[MOVE].cancelled := false;
  rec[MOVE].failed := false;
  rec[MOVE].written := 0;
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
    drain[m] := drain[m] + 2 - l2[m].sent;
    l2[m].busy := false;
    undefine l2[m].current;
    undefine l2[m].sent;
  endif;
  if beat.full & beat.id = m then
    beat.drop := true;
  endif;
end;

function can_owe(m: MshrT): boolean;
begin
  return !l2[m].busy | l2_old[m].count < OWED_BURSTS;
end;

-- A parked block is abandoned, so its MSHR joins the prefetch class, also past the cap.
procedure abandon();
var r: RecT;
begin
  if park.state = P_PARKED | park.state = P_WAIT_FREE then
    r := park.owner;
    if r != MOVE & live(r) & rec[r].demand then
      rec[r].demand := false;
      rec[r].abandoned := true;
    endif;
  endif;
  clear_park();
end;

procedure complete(r: RecT);
begin
  rec[r].state := R_DONE;
  rec[r].hold := VISIBLE_CYCLES;
  if park.state = P_PARKED & park.owner = r then
    if rec[r].failed & !rec[r].stale then
      clear_park();                        -- delivered as an access fault
    else
      park.state := P_REPLAY;
      undefine park.owner;
    endif;
  endif;
end;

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

-- An invalid entry that no fill is writing holds nothing that can be read again.
procedure canonical();
begin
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
startstate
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
  clear_stage(f0);
  clear_stage(f1);
  clear_stage(f2);
  clear_park();
  clear_stage(q0);
  clear_stage(q1);
  quiesce := false;
  clear_fence();
end;

-- CLOCK CYCLE
-- A line parameter that the cycle does not use equals the other one, so that the lines stay
-- symmetric without firing the same cycle twice.
ruleset
  front: FrontT;
  x: LineT;
  probe: boolean;
  p: LineT;
  rbeat: BeatChoice
do
  rule "cycle"
    (quiesce -> (front = IN_NONE & !probe))
    & (front = IN_BLOCK -> (!f0.valid & !f1.valid & !f2.valid & park.state = P_NONE))
    & (probe -> (!q0.valid & !q1.valid))
    & ((front = IN_NONE | front = IN_FENCE | !probe) -> x = p)
    & (rbeat < MSHRS -> ((l2[rbeat].busy | l2_old[rbeat].count > 0) & !beat.full))
  ==>
  var
    probe_alloc: boolean;
    probe_rearm: boolean;
    probe_done: boolean;
    alloc_mshr: MshrT;
    stale_mshr: MatchT;
    probe_mshr: MshrT;
    probe_slot: SlotT;
    probe_way: WayT;
    ar_sent: boolean;
    ar_id: MshrT;
    redirect_read: boolean;
    write_go: boolean;
    write_move: boolean;
    demand_alloc: boolean;
    lookup_merge: MatchT;                  -- made demand without a new AR
    move_late: boolean;
    beat_late: boolean;
    move_started: boolean;
    use_valid: boolean;
    use_slot: SlotT;
    beat_gated: boolean;
    pend_go: boolean;
    pend_slot: SlotT;
    pend_started: boolean;
    f0_next: StageT;
    f1_next: StageT;
    drop_now: boolean;
    replay_line: LineT;
    replay: boolean;
    flush: boolean;
    r: MatchT;
    m: CountT;
    s: CountT;
    w: WayT;
    h: HalfT;
    hit: boolean;
  begin
    -- REGISTERED FENCE.I, DROP OF THE FENCE CYCLE'S LOOKUP
    -- The lookup of the fence's cycle is dropped as a redirect drops one: its new MSHRs present no
    -- AR and free with their ways, and its merges return to the prefetch class. Nothing looks them
    -- up in this cycle, because F2 and Q1 are empty, so they are freed before the AR choice.
    if fence_reg then
      for n: MshrT do
        if fence_merge[n] & live(n) then
          rec[n].demand := false;
        endif;
        if fence_drop[n] & live(n) then
          clear_record(n);
        endif;
      endfor;
      abandon();
    endif;

    -- PENDING MOVE AND BUFFER USE
    -- The lowest pending line is registered, so its move is decided on the state at the start of
    -- the cycle. A use of a buffer line holds back the first beat of a refill that has taken it.
    pend_go := false;
    if !fence_reg & !live(MOVE) & unheld_ways() > 0 then
      for t: SlotT do
        if !pend_go & pending[t] then
          pend_go := !slot_held(t);
          pend_slot := t;
        endif;
      endfor;
    endif;
    use_valid := false;
    if f2.valid & !f2.hit & buffer_slot(f2.line) < SLOTS then
      use_valid := true;
      use_slot := buffer_slot(f2.line);
    endif;
    beat_gated := USE_CANCELS & use_valid & beat.full & !beat.drop
                  & rec[beat.id].to_buffer & !rec[beat.id].stale & rec[beat.id].state != R_DONE
                  & rec[beat.id].slot = use_slot;

    -- AR, ONE A CYCLE, DEMAND FIRST
    ar_sent := false;
    for n: MshrT do
      if !ar_sent & rec[n].state = R_WAIT_AR & rec[n].demand then
        ar_sent := true;
        ar_id := n;
      endif;
    endfor;
    for n: MshrT do
      if !ar_sent & rec[n].state = R_WAIT_AR then
        ar_sent := true;
        ar_id := n;
      endif;
    endfor;
    if ar_sent then
      assert !l2[ar_id].busy "AR on an ID with a burst outstanding";
      l2[ar_id].busy := true;
      l2[ar_id].current := true;
      l2[ar_id].sent := 0;
      rec[ar_id].state := R_WAIT_R;
    endif;

    -- PORT ARBITRATION
    redirect_read := front = IN_REDIRECT;
    write_move := false;
    write_go := false;
    drop_now := beat.full & beat.drop;     -- an owed beat leaves without the port
    if !redirect_read then
      if beat.full & !beat.drop & !beat_gated then
        write_go := true;
      elsif rec[MOVE].state = R_WAIT_R then
        write_go := true;
        write_move := true;
      endif;
    endif;

    -- F0 READ
    -- Tag, data and valid bits are sampled together, before this cycle's write.
    clear_stage(f0_next);
    clear_stage(f1_next);
    if f0.valid then
      if redirect_read | !write_go then
        f1_next.valid := true;
        f1_next.line := f0.line;
        f1_next.hit := false;
        for v: WayT do
          if cache[v].valid & cache[v].tag = f0.line then
            f1_next.hit := true;
            f1_next.good := cache[v].good[0] & cache[v].good[1];
            touch(v);
          endif;
        endfor;
      else
        f0_next := f0;                     -- ordinary read waits for the write
      endif;
    endif;

    -- PROBE Q1 CHECK
    -- Decided on the state at the start of the cycle, as F2 is. A stale MSHR for the line is
    -- re-armed as a prefetch.
    probe_alloc := false;
    probe_rearm := false;
    if q1.valid & STALE_REARM & PROBE_REARM & !q1.hit & buffer_slot(q1.line) = SLOTS then
      stale_mshr := match_stale(q1.line);
      if stale_mshr < MSHRS then
        if (!rec[stale_mshr].abandoned & !rec[stale_mshr].demand | engine_count() < PREFETCH_CAP)
           & can_owe(stale_mshr) then
          if VARIANT_B then
            if exists t: SlotT do slot_open(t) endexists then
              probe_rearm := true;
              probe_mshr := stale_mshr;
              probe_slot := free_slot();
            endif;
          elsif unheld_ways() >= 2 then
            probe_rearm := true;
            probe_mshr := stale_mshr;
            probe_way := pick_victim();
          endif;
        endif;
      endif;
    endif;
    if q1.valid & !q1.hit & buffer_slot(q1.line) = SLOTS & !match_any(q1.line)
       & prefetch_count() < PREFETCH_CAP & free_mshr() < MSHRS then
      probe_mshr := free_mshr_high();
      if VARIANT_B then
        if exists t: SlotT do slot_open(t) endexists then
          probe_alloc := true;
          probe_slot := free_slot();
        endif;
      elsif unheld_ways() >= 2 then
        probe_alloc := true;
        probe_way := pick_victim();
      endif;
    endif;

    -- F2 COMPARE AND MSHR CHECK
    demand_alloc := false;
    lookup_merge := MSHRS + 1;
    move_late := false;
    beat_late := false;
    probe_done := false;
    move_started := false;
    replay := false;
    flush := false;
    if f2.valid then
      if f2.hit then
        assert f2.good "bad data delivered from L1I";
      else
        s := buffer_slot(f2.line);
        r := match_live(f2.line);
        if s < SLOTS then
          -- a use marks its line pending and makes stale a refill that has taken it
          assert buffer[s].good[0] & buffer[s].good[1] "bad data delivered from buffer";
          if !live(MOVE) & unheld_ways() > 0 & !slot_held(s) & (!MOVE_RECORD | !match_any(f2.line)) then
            start_move(f2.line, s);
            move_started := true;
          endif;
          pending[s] := true;
          for n: MshrT do
            if USE_CANCELS & live(n) & rec[n].to_buffer & !rec[n].stale & rec[n].state != R_DONE
               & rec[n].slot = s then
              rec[n].stale := true;
              rec[n].cancelled := true;
              undefine rec[n].slot;
            endif;
          endfor;
        elsif r <= MSHRS then
          flush := true;
          if rec[r].state = R_DONE | r = MOVE then
            replay := true;                -- line is being written, read it again
            replay_line := f2.line;
          else
            if !rec[r].demand then
              rec[r].demand := true;       -- late prefetch
              lookup_merge := r;
            endif;
            park.state := P_PARKED;
            park.line := f2.line;
            park.owner := r;
          endif;
        else
          flush := true;
          r := match_stale(f2.line);
          if r <= MSHRS & STALE_REARM then
            -- re-arm: a new victim and a new AR on the same ID, the old beats drained
            assert r != MOVE "stale move still live";
            if unheld_ways() = 0 | !can_owe(r) then
              park.state := P_WAIT_FREE;
              park.line := f2.line;
              park.owner := r;
            elsif ar_sent & ar_id = r then
              -- the AR accepted in this cycle follows the fence, so it serves the new request
              w := pick_victim();
              touch(w);
              rec[r].way := w;
              rec[r].demand := true;
              rec[r].abandoned := false;
              rec[r].to_buffer := false;
              rec[r].stale := false;
              rec[r].cancelled := false;
              demand_alloc := true;
              alloc_mshr := r;
              lookup_merge := r;
              park.state := P_PARKED;
              park.line := f2.line;
              park.owner := r;
            else
              cover "a demand re-arms a stale MSHR" true;
              cover "a demand takes a way with as many MSHRs stale as ways" stale_count() >= WAYS;
              cover "a demand re-arms a stale MSHR with beats owed" l2[r].busy;
              cover "a demand re-arms a refill made stale by a use (variant B)"
                !VARIANT_B | rec[r].cancelled;
              owe_burst(r);
              clear_record(r);
              allocate(r, f2.line, true, false);
              demand_alloc := true;
              alloc_mshr := r;
              park.state := P_PARKED;
              park.line := f2.line;
              park.owner := r;
            endif;
          else
            m := free_mshr();
            if m = MSHRS then
              m := reclaim_mshr(ar_sent, ar_id, rbeat);
            endif;
            if m = MSHRS | unheld_ways() = 0 then
              replay := true;
              replay_line := f2.line;
            else
              if live(m) then
                -- the victim is chosen while the reclaimed request still holds its way
                w := pick_victim();
                owe_burst(m);
                clear_record(m);
                allocate(m, f2.line, true, false);
                rec[m].way := w;
                touch(w);
              else
                allocate(m, f2.line, true, false);
              endif;
              demand_alloc := true;
              alloc_mshr := m;
              park.state := P_PARKED;
              park.line := f2.line;
              park.owner := m;
            endif;
          endif;
        endif;
      endif;
    endif;

    -- PROBE Q1 ALLOCATION
    -- A probe waits in any cycle with a buffer use. PROBE_YIELDS_TO_MOVE false lets it allocate
    -- beside a use that starts a move.
    if use_valid & (PROBE_YIELDS_TO_MOVE | !move_started) then
      probe_alloc := false;
      probe_rearm := false;
    endif;
    if probe_rearm & !demand_alloc & !(PROBE_YIELDS_TO_MOVE & move_started) then
      assert rec[probe_mshr].stale "probe re-arms an MSHR that is not stale";
      owe_burst(probe_mshr);
      clear_record(probe_mshr);
    endif;
    if (probe_alloc | probe_rearm) & !demand_alloc & !(PROBE_YIELDS_TO_MOVE & move_started) then
      assert rec[probe_mshr].state = R_FREE "probe allocates a live MSHR";
      probe_done := true;
      rec[probe_mshr].state := R_WAIT_AR;
      rec[probe_mshr].line := q1.line;
      rec[probe_mshr].demand := false;
      rec[probe_mshr].abandoned := false;
      rec[probe_mshr].to_buffer := VARIANT_B;
      if VARIANT_B then
        rec[probe_mshr].slot := probe_slot;
      else
        rec[probe_mshr].way := probe_way;
        touch(probe_way);
      endif;
      rec[probe_mshr].stale := false;
      rec[probe_mshr].cancelled := false;
      rec[probe_mshr].failed := false;
      rec[probe_mshr].received := 0;
      rec[probe_mshr].written := 0;
    endif;
    cover "a prefetch re-arms a stale MSHR (when PROBE_REARM)" !PROBE_REARM | probe_rearm & probe_done;
    clear_stage(q1);

    -- A pending line moves in a cycle with no lookup, use or prefetch allocation.
    pend_started := false;
    if pend_go & !(f2.valid & !f2.hit) & !probe_done then
      start_move(buffer[pend_slot].tag, pend_slot);
      pend_started := true;
    endif;

    -- PROBE Q0 READ OF THE TAG COPY
    if q0.valid & !write_go then
      q1.valid := true;
      q1.line := q0.line;
      q1.hit := exists v: WayT do cache[v].valid & cache[v].tag = q0.line endexists;
      clear_stage(q0);
    endif;

    -- VISIBILITY WINDOW AND RELEASE
    for n: RecT do
      if rec[n].state = R_DONE then
        if rec[n].hold <= 1 then
          -- the moved line leaves the buffer when its record frees
          if n = MOVE & !rec[n].stale then
            assert !MOVE_RECORD | fence_reg
                   | cache[rec[n].way].valid & cache[rec[n].way].tag = rec[n].line
              "a moved line is valid in the L1I when its record frees";
            buffer[rec[n].slot].valid := false;
            pending[rec[n].slot] := false;
          endif;
          clear_record(n);
          if park.state = P_WAIT_FREE & park.owner = n then
            park.state := P_REPLAY;
            undefine park.owner;
          endif;
        else
          rec[n].hold := rec[n].hold - 1;
        endif;
      endif;
    endfor;

    -- REFILL WRITE
    if write_go & write_move then
      h := rec[MOVE].written;
      move_late := fence_reg & h = 1;
      if !writes_stale(MOVE) then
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
    elsif write_go & beat.drop then
      -- the beat's MSHR was re-armed in this cycle
      beat.full := false;
      undefine beat.id;
      undefine beat.index;
      undefine beat.failed;
      undefine beat.current;
      undefine beat.drop;
    elsif write_go then
      m := beat.id;
      h := beat.index;
      assert rec[m].state = R_WAIT_R & rec[m].written = h "beat for an MSHR that does not expect it";
      if beat.failed then
        rec[m].failed := true;
      endif;
      beat_late := fence_reg & h = 1;
      if !writes_stale(m) then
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
              e.valid := false;            -- victim dies on the first beat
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
    endif;

    if drop_now then
      beat.full := false;
      undefine beat.id;
      undefine beat.index;
      undefine beat.failed;
      undefine beat.current;
      undefine beat.drop;
    endif;

    -- R BEAT, RREADY IS LOW WHILE THE BUFFER IS FULL
    -- The bursts of one ID come in order, so an owed burst goes first and is marked to drop.
    if rbeat < MSHRS & l2_old[rbeat].count > 0 then
      assert drain[rbeat] > 0 "owed beat on an ID with no drain count";
      beat.full := true;
      beat.id := rbeat;
      beat.index := l2_old[rbeat].sent;
      beat.failed := false;
      beat.current := false;
      beat.drop := true;
      drain[rbeat] := drain[rbeat] - 1;
      if l2_old[rbeat].sent = 1 then
        l2_old[rbeat].count := l2_old[rbeat].count - 1;
        if l2_old[rbeat].count = 0 then
          undefine l2_old[rbeat].sent;
        else
          l2_old[rbeat].sent := 0;
        endif;
      else
        l2_old[rbeat].sent := 1;
      endif;
    elsif rbeat < MSHRS then
      assert rec[rbeat].state = R_WAIT_R & rec[rbeat].received = l2[rbeat].sent & drain[rbeat] = 0
        "unexpected R beat";
      beat.full := true;
      beat.id := rbeat;
      beat.index := l2[rbeat].sent;
      beat.failed := false;
      beat.current := l2[rbeat].current;
      beat.drop := false;
      rec[rbeat].received := rec[rbeat].received + 1;
      if l2[rbeat].sent = 1 then
        l2[rbeat].busy := false;
        undefine l2[rbeat].current;
        undefine l2[rbeat].sent;
      else
        l2[rbeat].sent := 1;
      endif;
    endif;

    -- PIPELINE ADVANCE
    if flush then
      clear_stage(f0_next);
      clear_stage(f1_next);
    endif;
    f2 := f1;
    if flush then
      clear_stage(f2);
    endif;
    f1 := f1_next;
    f0 := f0_next;
    if replay then
      f0.valid := true;
      f0.line := replay_line;
      undefine f0.hit;
      undefine f0.good;
    endif;
    if park.state = P_REPLAY then
      f0.valid := true;
      f0.line := park.line;
      undefine f0.hit;
      undefine f0.good;
      clear_park();
    endif;
    if front = IN_BLOCK & !f0.valid then
      f0.valid := true;
      f0.line := x;
      undefine f0.hit;
      undefine f0.good;
    endif;
    if probe then
      q0.valid := true;
      q0.line := p;
      undefine q0.hit;
      undefine q0.good;
    endif;

    -- REDIRECT
    if front = IN_REDIRECT then
      abandon();
      clear_stage(f1);
      clear_stage(f2);
      clear_stage(q0);
      clear_stage(q1);
      f0.valid := true;
      f0.line := x;
      undefine f0.hit;
      undefine f0.good;
    endif;

    cover "a last beat is written in the cycle after a fence.i" beat_late;
    cover "a move writes its second half in the cycle after a fence.i (variant B)"
      !VARIANT_B | move_late;

    -- REGISTERED FENCE.I, STALE MARK AT THE END OF THE CYCLE AFTER THE FENCE
    -- Every live record becomes stale, those started in the fence's cycle too. A stale move
    -- frees, and no stale record holds a way or buffer line.
    if fence_reg then
      for n: RecT do
        if checked(n) & (SAME_CYCLE_STALE | !fence_new[n]) then
          if n = MOVE then
            clear_record(n);
          else
            rec[n].stale := true;
            undefine rec[n].way;
            undefine rec[n].slot;
          endif;
        endif;
      endfor;
      clear_fence();
    endif;

    -- FENCE.I, AFTER ANY WRITE OF THE SAME CYCLE
    -- The valid clear wins over a valid set of the cycle. F2's lookup and Q1's allocation of this
    -- cycle ran without the fence, and the fence register handles them in the next cycle.
    if front = IN_FENCE then
      clear_stage(f0);
      clear_stage(f1);
      clear_stage(f2);
      clear_stage(q0);
      clear_stage(q1);
      for v: WayT do
        cache[v].valid := false;
        cache[v].good[0] := false;
        cache[v].good[1] := false;
      endfor;
      for t: SlotT do
        buffer[t].valid := false;
        buffer[t].good[0] := false;
        buffer[t].good[1] := false;
        pending[t] := false;
      endfor;
      if move_started | pend_started | demand_alloc | probe_done then
        cover "a record starts in the fence's cycle" true;
      endif;
      cover "a move starts in the fence's cycle (variant B)" !VARIANT_B | move_started | pend_started;
      cover "a refill starts in the fence's cycle" demand_alloc;
      fence_reg := true;
      for n: RecT do
        fence_new[n] := n = MOVE & (move_started | pend_started) | demand_alloc & n = alloc_mshr
                        | probe_done & n = probe_mshr;
      endfor;
      for n: MshrT do
        fence_drop[n] := demand_alloc & n = alloc_mshr & lookup_merge != n;
        fence_merge[n] := lookup_merge = n;
      endfor;
      if beat.full then beat.current := false; endif;
      for n: MshrT do
        if l2[n].busy then l2[n].current := false; endif;
      endfor;
    endif;

    canonical();
  end;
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
    drain[m] = (l2_old[m].count > 0 ? 2 * l2_old[m].count - l2_old[m].sent : 0)
  endforall;

invariant "parked block waits on a live record"
  (park.state = P_PARKED -> (live(park.owner) & rec[park.owner].state != R_DONE & !rec[park.owner].stale))
  & (park.state = P_WAIT_FREE -> live(park.owner))
  & park.state != P_REPLAY;

-- PROGRESS
-- Only a quiesced state has to reach the drained state. Every other state reaches its quiesced
-- copy in one step and so passes exactly when that copy does.
liveness "drained"
  quiesce -> (park.state = P_NONE & !f0.valid & !f1.valid & !f2.valid & !q0.valid & !q1.valid
              & !beat.full & forall s: SlotT do !pending[s] endforall
              & forall r: RecT do rec[r].state = R_FREE endforall
              & forall m: MshrT do !l2[m].busy & l2_old[m].count = 0 endforall);

-- COVERS
cover "a used line waits for the move record (variant B)"
  !VARIANT_B | exists s: SlotT do pending[s] & !live(MOVE) endexists;

cover "a pending line moves beside the refill that its use made stale (variant B)"
  !VARIANT_B | live(MOVE) & exists m: MshrT do live(m) & rec[m].cancelled endexists;

cover "two buffer lines pending (when SLOTS > 1)"
  SLOTS = 1 | exists s: SlotT do exists t: SlotT do s != t & pending[s] & pending[t] endexists endexists;

cover "every MSHR stale"
  forall m: MshrT do live(m) & rec[m].stale endforall;
