Miss-handling protocol models
=============================

The miss unit's protocol is checked with two Murphi models run by rumur.
Both describe one L1I set at the smallest size at which requests collide.
What the models need in order to pass is written below as rules that the
miss unit RTL must follow, and every counterexample is a directed test of
the miss unit's testbench.

Models
------

``dv/model/miss_msg.m`` holds the messages. Every step (a demand lookup, a
probe, an AR, an R beat, a beat write, a move start from a pending line, a
move write, a release, a fence.i, a redirect) is atomic, and the steps
interleave freely. A lookup reads the tags and the MSHRs and allocates in
the same step. A beat that its MSHR does not
expect, an AR on an ID with a burst outstanding, or a parked block waiting on
something that will not wake it is an error.

``dv/model/miss_pipe.m`` is the same protocol clocked. One rule firing is one
cycle, and its parameters are the inputs of that cycle (block or redirect
into F0, fence.i, a probe line into Q0, an R beat and its ID). It holds:

- the fetch pipeline, with the tag, data and valid read at F0, F1, and the
  compare, prefetch buffer lookup, MSHR check and allocation at F2;
- the probe pipeline, with the tag copy read at Q0 and the check and
  allocation at Q1;
- the AR issue (one a cycle, demand first), the L2 returning beats of either
  ID in any order, the one-entry beat buffer with RREADY low while it is full,
  and the shared write port of the data and tag macros;
- the MSHRs and the move record, visible for ``VISIBLE_CYCLES`` cycles after
  their last write.

F2 and Q1 decide on the state at the start of the cycle, and allocations,
writes and the valid clear of a fence.i take effect at its end.

Each data half carries a flag that is true while it holds the current data
of its entry's tag. A fence.i clears the flag everywhere (L1I, prefetch
buffer, beat buffer and bursts in the L2), which stands for the code store
that precedes it. An R beat carries the flag as it was when the AR was
accepted.

Both models take the fence from a register (rules 11 and 12). In the fence's
cycle f the valid bits clear, the prefetch buffer empties and fetch and the
probe pipeline are flushed, while F2's lookup and Q1's allocation of that
cycle run without the fence. In f+1 the register drops f's lookup as a
redirect drops one, abandons a parked block, frees the move record and makes
every live MSHR stale. ``miss_msg`` has no cycles, so its fence is two steps,
the clear (with f's lookup run first, against the state before it) and the
register, and a write in any step between them counts as stale.

A stale MSHR's way and buffer line become undefined, so no later step can
depend on them. "One fill per way" and "one fill per buffer slot" are checked
among records that are not stale, and the data invariants catch any write by
a stale record into a reused way. A lookup or probe that finds a stale MSHR
for its line re-arms it: the stale request is freed and the same MSHR
allocated again, the rest of the stale burst is owed by the ID (at most
``OWED_BURSTS``, returned ahead of the ID's own), and a beat of it in the
beat buffer is marked to drop.

In variant B a buffer hit is a use of its line. The use marks the buffer line
pending and starts a move when the move record is free, the set has an
unheld way, no record holds the buffer line and no record holds the line.
Otherwise the line moves later from its mark, once the move record, a way
and the buffer line are free. In ``miss_msg`` that move is a step of its
own. In ``miss_pipe`` it is decided on the state at the start of a cycle
with no F2 lookup and no probe allocation, because the RTL registers the
lowest pending line. The move's release clears the mark with the buffer
line, and a fence.i clears every mark.

A prefetch refill that holds the used line as its victim and is not done
becomes stale in the use and is marked as made stale by a use. A lookup or
probe of its line re-arms it as it re-arms a record that a fence.i made
stale. In ``miss_pipe`` its first beat waits in the use cycle. No prefetch
allocation or prefetch re-arm takes a pending line, and in ``miss_pipe`` a
probe waits in any cycle with a use.

Size
----

=============================  ==================  ==================
Item                           miss_msg            miss_pipe
=============================  ==================  ==================
Lines (all in one set)         3                   2
Ways                           2                   2
MSHRs                          2                   2
Demand reserve, prefetch cap   1, 1                1, 1
Prefetch buffer lines          1                   1 (2 in ``two_buffer_lines``)
Move records                   1                   1
Beat buffer entries            1                   1
Owed bursts per ID             1                   1
Fetch and probe pipelines      1 and 1             1 and 1
=============================  ==================  ==================

``miss_msg`` needs three lines so that a demand can find every MSHR or every
way held by other lines. With two lines every lookup matches a live record,
so in ``miss_pipe`` a lookup always finds a free MSHR and never reclaims.
``miss_msg`` reaches the reclaim of rule 16 in variant B when both MSHRs are
held by a prefetch and an abandoned miss and a third line misses. In variant
F two live MSHRs always hold both ways, so such a lookup finds no unheld way
and waits. The two lines of ``miss_pipe`` are a scalarset, which halves its
state counts.

``miss_pipe`` also runs variant B with two prefetch buffer lines
(``two_buffer_lines``), so that both lines can be pending at once and the
move from a pending line takes the lower one.

Four stale records in one set need four ways. ``miss_msg`` therefore has two
four-stale configurations with four lines, four ways, four MSHRs (a cap of 3)
and no prefetch buffer or error responses. Both start just after a fence.i
that found three engine prefetches and a parked demand holding the four ways
of the set, each with its AR accepted, and allow no further fence.i. Blocks
and probes come only for lines that a stale MSHR still holds, so each line
can be looked up in any order while the others drain:

- ``four_stale_demand`` has no probes. A new block or redirect can come in
  any step, so a block can be abandoned while it is looked up, parked or
  waiting, after a re-arm as well.
- ``four_stale_probe`` has probes in any step, but a new block only while
  fetch is idle, so no block is abandoned after the start.

Because no further fence.i comes, no later step can look up a line that is
neither stale nor fetched. These configurations therefore release the
finished record of such a line at once, drop its L1I copy after checking it
(whole and current, one valid copy) and drop the PLRU once no allocation can
follow. This removes only states that differ in what can never be read again.

Properties
----------

=================  ==========================================================
Kind               Checked
=================  ==========================================================
ownership          at most one record (MSHR or move) per line, stale ones
                   included; one fill per way and per prefetch buffer line
                   among records that are not stale; no live move is
                   stale; no line valid in two ways; at most the cap of
                   prefetch MSHRs that the probe allocated and no demand
                   took over; a demand lookup with no MSHR to take or
                   reclaim finds every MSHR finished, receiving or owing
                   beats; a demand never waits for a way that a stale
                   record holds (``miss_msg``); a refill made stale by a
                   use is a stale prefetch refill until it is re-armed
data               a valid L1I or buffer line holds both halves of its own
                   line, current; every delivered block is checked the same
                   way; a pending buffer line stays valid until its move
                   frees or a fence.i clears it; a moved line is valid in
                   the L1I when its record frees, unless a fence.i came
order              beats written in order and only after they arrive; a
                   burst only for an MSHR waiting for it or owed by a
                   reclaimed or re-armed request; a drain count equal to
                   the owed beats; an MSHR frees only after its whole
                   burst, by a reclaim or by a re-arm
progress           from every state, once redirects, fences, new blocks and
                   probes stop, a state is reachable where fetch is idle,
                   every MSHR is free, no buffer line is pending and no
                   burst is outstanding
=================  ==========================================================

Progress is a rumur liveness property, so it states that a drained state can
be reached, not that every schedule reaches it (no fairness is assumed). It
is stated for quiesced states only. Every other state reaches its quiesced
copy in one step, so the property is the same, and rumur proves it on half
the states. Progress is the models' deadlock check, and rumur's own deadlock
detection is off because a drained state has no step that changes it.

Cover properties show that each case of the stale-record rule is reached: a
demand re-arming a stale MSHR (with and without beats owed), a prefetch
re-arming one, a demand taking a way while as many MSHRs are stale as the set
has ways, an ID owing a burst, a last beat written between a fence.i and its
stale mark, in ``miss_msg`` an MSHR that the fence's lookup allocated and the
register freed, and in ``miss_pipe`` a refill start and a move start in the
cycle of a fence.i and a move's second write in the cycle after it. Three
more show the pending mark at work: a used line waiting for the move record,
a demand re-arming a refill that a use made stale (and in ``miss_msg`` a
prefetch re-arming one), and a pending line moving while that refill
drains. rumur reports a cover that is never hit as an error. A cover that some configurations cannot reach names, in
parentheses, the condition under which it applies, and is hit at once where
it does not hold. A prefetch re-arm applies only with probes, a demand
allocating beside as many stale MSHRs as ways only with more lines than
ways, the pending mark only in variant B, and two pending buffer lines only
with two buffer lines.

Configurations and results
--------------------------

``make model`` runs every configuration below. A configuration with an
expected failure must fail on exactly that invariant, which shows that the
model sees the hazard, and every cover must be hit in a passing
configuration. Results are from ``make model-miss_msg`` and
``make model-miss_pipe`` with two checker threads. Times are wall-clock for the
check alone, at a load average of 2 to 15 on 8 cores. Generating and
compiling each checker (``-O2 -mcx16``) takes another 5 to 8 s.

=======================================================================  =========  =====
Passing configuration                                                    States     Time
=======================================================================  =========  =====
miss_msg, variant B (no error responses)                                 2,835,892  136 s
miss_msg, variant F                                                      1,317,168  71 s
miss_msg, four stale records, no probes (``four_stale_demand``)          218,612    21 s
miss_msg, four stale records, no abandoned block (``four_stale_probe``)  705,504    44 s
miss_pipe, variant B (probe drops a stale line, ``PROBE_REARM`` false)   438,396    64 s
miss_pipe, variant F                                                     303,172    103 s
miss_pipe, variant B, two buffer lines (``two_buffer_lines``)            538,068    130 s
=======================================================================  =========  =====

The failing configurations stop within 7 s, each on the invariant given:

.. list-table::
   :header-rows: 1

   * - Model and configuration
     - Expected failure
   * - miss_msg, move without record
     - "valid line is whole and current" or "one fill per way"
   * - miss_msg, owed beats written (``DRAIN_OWED`` false)
     - "beat for an MSHR that does not expect it" or "valid line is whole
       and current"
   * - miss_msg, second MSHR beside a stale one (``STALE_REARM`` false)
     - "one record per line"
   * - miss_msg, stale records keep their ways (``STALE_HOLDS_WAY`` true)
     - "a demand waits for a way that a stale record holds"
   * - miss_msg, writes after a fence.i judged by the stale bit alone
       (``STALE_WINDOW`` false)
     - "valid line is whole and current" or "valid buffer line is whole and
       current"
   * - miss_pipe, move without record
     - "valid line is whole and current"
   * - miss_pipe, probe allocating beside a move start
     - "one fill per buffer slot"
   * - miss_pipe, records of the fence's cycle left live
       (``SAME_CYCLE_STALE`` false)
     - "valid line is whole and current"
   * - miss_pipe, second MSHR beside a stale one (``STALE_REARM`` false)
     - "one record per line"
   * - miss_msg, a pending line taken as a refill victim
       (``PENDING_VICTIM`` true)
     - "a used buffer line stays until it moves"
   * - miss_msg, a use leaves the refill holding its line live
       (``USE_CANCELS`` false)
     - "a used buffer line stays until it moves"
   * - miss_pipe, writes in the cycle after a fence.i judged by the stale
       bit alone (``STALE_WINDOW`` false)
     - "valid line is whole and current" or "valid buffer line is whole and
       current"
   * - miss_pipe, a pending line taken as a refill victim
       (``PENDING_VICTIM`` true)
     - "a used buffer line stays until it moves"
   * - miss_pipe, a use leaves the refill holding its line live
       (``USE_CANCELS`` false)
     - "a used buffer line stays until it moves"

Every configuration gives its expected result within five minutes.
``make model-miss_msg`` took about 370 s and ``make model-miss_pipe`` about
350 s. A third to a half of each passing check is the liveness check, which
rumur runs on one thread. The state counts of ``miss_pipe`` can differ by a few
states between runs, because rumur's symmetry reduction sorts the state
heuristically and the two threads race. A failing configuration stops at
the first error either thread finds, so its count varies. ``miss_msg``
without the move record may stop at either of its two invariants (a demand
takes the move's way, or a fence.i between the two move writes leaves an
old line valid), and the fence window configurations of both models at a
demand refill or a buffer refill.

The failing configurations show these hazards:

- Without the move record, a fence.i between the two move writes leaves an
  old line valid. ``miss_pipe`` reaches it in 13 cycles, the move starting
  at F2, its first write sharing a cycle with the fence.i and the second
  write setting the valid bit in the next.
- A probe and a move start in one cycle take the same buffer line.
- With records of the fence's cycle left live, a refill or a move that F2
  starts in f later sets the valid bit of a line holding old code.
- With writes in f+1 judged by the stale bit alone, a demand refill's second
  beat arrives in f and is written in f+1 over old code (nine cycles in
  ``miss_pipe``, and in ``miss_msg`` variant B a buffer refill).
- A second MSHR beside a stale one breaks "one record per line", and stale
  records that keep their ways make a demand wait on them.
- A prefetch refill that may take a pending line overwrites it before it
  moves. In ``miss_msg`` (13 steps) a demand uses line X while the record of
  X's own refill is done, so the move waits, the record frees and a probe
  takes X's buffer line ahead of the pending move.
- A use that leaves a refill holding its line live lets that refill's first
  beat overwrite the line. In ``miss_msg`` a probe takes the buffer line of
  an unused line X, a demand uses X, and the probe's first beat comes before
  any move.

Each is a test of the L1I unit testbench (below) and of the top-level
testbench (``top_fence_i_own_cycle`` and ``top_fence_i_stale_set`` in both
variants). The lookup of the fence's cycle may allocate, re-arm, reclaim or
merge, and the register's drop leaves no second MSHR, no AR and no held way.
The two pending-mark hazards are covered by ``victim_use`` and by the bound
prefetch buffer checker, which asserts that no refill takes or writes a
pending line.

These runs are made by hand and are not part of ``make model``:

======================================================================  =============================================================
Change                                                                  Result
======================================================================  =============================================================
four-stale configurations, ``STALE_REARM`` false                        fails "one record per line"
four-stale configurations, ``DRAIN_OWED`` false                         fails "beat for an MSHR that does not expect it"
one configuration with probes and abandoned blocks at four ways         stopped unfinished at 2,060,000 states after 213 s
miss_pipe, variant B with the probe re-arm (``PROBE_REARM`` true)       579,360 states, 233 s
miss_msg, victim taken from PLRU alone                                  fails "one fill per way"
miss_msg, lookup ignores stale records                                  fails "one record per line"
miss_msg, release does not wake a waiting block                         fails "parked block waits on a live record"
miss_msg, release does not wake a block waiting for a free MSHR or way  liveness "drained" violated
miss_pipe, probe allocates beside a demand allocation                   fails "one record per line"
miss_pipe, probe ignores finished records                               passes, because the probe read waits on every write (rule 13)
miss_pipe, ``VISIBLE_CYCLES`` of 1                                      passes (277,796 states)
miss_msg, pending move while a record holds its buffer line             fails "one record per line" (use in the refill's done window)
miss_pipe, pending move while a record holds its buffer line            passes (428,556 states), though a use in the done window is reached
miss_pipe, variant B with no move from a pending line                   liveness "drained" violated
======================================================================  =============================================================

With tag, data and valid sampled together at F0 (rule 7) and an ordinary
read never sharing a cycle with a write (rule 13), a block whose F0 read
missed a line reaches F2 at most one cycle after that line's last write, so
one cycle of visibility is enough in the model. The RTL keeps two cycles,
which also cover a valid bit registered one cycle later.

Left out
--------

Both models:

- One set only, so aliases of a physical line in two sets, and blocks that
  touch two lines, are not modelled.
- Both beats of a burst go to their halves in order, so the critical half
  first is treated as half 0. The halves are symmetric in the model.
- PMP and PMA faults (an MSHR freed without an AR), uncached fetch and the
  hint port.
- AR backpressure (ARREADY), so the rule that a waiting AR is never
  withdrawn is not checked. AR order is checked only as demand first.
- An ID owes at most one burst (``OWED_BURSTS``), where the RTL allows up to
  5 owed beats. A re-arm that would owe a second burst waits, as a re-arm
  past 5 beats waits in the RTL. The data and response of owed beats are
  undefined, because nothing reads them.
- The candidate order and the exclusion of a candidate that the other line
  of the lookup matches, because a lookup has one line.
- PLRU is a pointer to the next way, stepped past the way an allocation or
  hit takes, so that the model runs at four ways as well as two.
- A refill takes the lowest buffer line that is neither held nor pending,
  so the RTL's victim choice among such lines (an invalid line first, then
  PLRU) is not modelled.
- A block touches one line, so a block whose two lines are pending and move
  one after the other is not modelled. The unit test ``victim_use`` covers
  it.
- A use is the F2 buffer hit, where the RTL takes it when the packet is
  accepted.
- The beat generation is not modelled, and the beat buffer has one entry,
  so the rule that a re-arm waits while a beat three re-arms old is in the
  beat buffer is not checked. The MSHR proof and the miss checker cover it.
- Predecode backpressure, so the RTL's hold on clearing a buffer line that a
  waiting packet takes only adds waits to steps that may already wait.
- A prefetch re-arm is allowed whenever an allocation would be, without
  counting the re-armed MSHR against the cap. The RTL counts it, which allows
  fewer re-arms.
- The MSHRs that the fence cycle's lookup allocated are freed at the start
  of f+1, before the AR choice, where the RTL frees them at its end. Nothing
  can see the difference, because F2 and Q1 are empty in f+1.
- A redirect is one atomic step, without the RTL's one-cycle-late drop of
  F2's block.
- The prefetch engine's retry of a line that Q1 can neither allocate nor
  drop is a drop followed by a new probe of the same line, which the free
  choice of the probe line already covers.

``miss_msg``:

- No second fence.i before the register step of the first. Every write
  between the two fence steps counts as stale, also one that the RTL makes
  later in f itself, which loses its valid set to the clear in the RTL.
- The fence cycle's lookup runs inside the fence step, before the clear, so
  that it sees the lines valid at F0 and the buffer line it may move. Between
  the two steps it takes probes (a prefetch accepted in f) but no new block.
- No error responses in variant B (variant F has them on every beat). With
  them both variants ran past five minutes.
- The four-stale configurations have no error responses and no prefetch
  buffer, take blocks and probes only for lines that a stale MSHR holds, and
  their L2 answers the lowest busy ID first, so bursts of different IDs do
  not interleave there. No four-way configuration has both a probe and a
  block abandoned after the fence.i. That mixture is checked at two ways.
- A demand to a fifth line of a four-stale set is left to the L1I unit test.

``miss_pipe``:

- Beats of buffer refills take the shared write port, where the RTL writes
  them on the buffer's own port. A first beat held back by a use lets a move
  write go in that cycle.
- A pending move waits in every cycle in which F2 looks up a block that
  misses the L1I, which includes the RTL's demand lookups and uses.
- No error responses, at most one block in the fetch pipeline and one line
  in the probe pipeline, and the probe pipeline squashed on a redirect.
  Younger blocks behind F2 change no protocol state, and leaving them out
  keeps the run under two minutes.
- Two lines, so the wait for a free MSHR or way and the reclaim are checked
  only in ``miss_msg``.
- Two ways, so four stale records in one set are checked only in the
  four-stale configurations of ``miss_msg``. Its own stale case has both
  MSHRs stale while they hold both ways.
- In variant B the probe drops a line that a stale MSHR holds
  (``PROBE_REARM`` false), because the run with the re-arm is too close to
  five minutes on a loaded machine. The prefetch re-arm is checked by
  ``miss_pipe`` in variant F and by ``miss_msg`` in both variants.
- fence.i comes in any cycle, also in f+1. An AR that the L2 accepts in the
  re-arm cycle is kept for the re-armed request (rule 19), the only way the
  model reaches that branch without AR backpressure. A re-arm in f with its
  stale AR accepted in that cycle is undone like a merge and made stale
  again. Every other dropped re-arm frees with its old burst owed.

Rules for the miss unit
-----------------------

The miss unit RTL must follow these rules, which the models need to pass.

Records and victims

1. The move of a line from the prefetch buffer into the L1I is done by a
   record like an MSHR, holding the line, the victim way and the buffer line
   it reads. It takes part in the duplicate-line and victim checks like an
   MSHR from its start until its visibility window ends. A fence.i frees it
   at the end of the cycle after the fence (rule 12).
2. A move holds the prefetch buffer line it reads until it frees. No prefetch
   refill is allocated to that line meanwhile.
3. A move starts only when the move record is free, some way of the set is
   unheld, its buffer line is held by nothing else, and no MSHR or move holds
   the line. Otherwise the block is still delivered from the buffer, and the
   line moves later. Every use marks its buffer line pending until its move
   releases it or a fence.i clears it. A pending line is never a refill
   victim, a prefetch MSHR that holds it and is not done becomes stale in the
   use cycle and is re-armed like any stale MSHR (rule 18), and no beat
   writes the line in that cycle. A pending line that
   did not move on its use starts a move under the same conditions in a
   later cycle with no use, lookup, second-line hit or prefetch allocation.
   A refill beat never waits on a move beyond the use cycle.
4. Every record holds its victim way or buffer line from allocation until it
   frees or becomes stale, and victims are chosen among ways that no such
   record holds. A stale record holds no way and no buffer line.
5. At most one allocation (MSHR or move) is made per cycle. A probe at Q1
   drops its line in any cycle in which F2 allocates an MSHR or starts a
   move.
6. F2 and Q1 check the records as they were at the start of the cycle. A
   record allocated at the end of cycle c is seen by checks from cycle c+1.

Lookups

7. The valid bits used by F2 are sampled in the same cycle as the F0 tag and
   data read.
8. F2 decides in this order. An L1I hit delivers. A prefetch buffer hit
   delivers (and may start a move). A live MSHR for the line that has not
   finished writing takes a merge (a prefetch MSHR becomes demand, and counts
   as late on the first merge into one the engine allocated) and the block
   parks on it. A stale MSHR for the line is re-armed (rule 18) and the block
   parks on it. A record that has finished writing and is not stale, or a
   live move, makes the block replay from F0. With no free MSHR or no unheld
   way the block replays. Otherwise an MSHR is allocated and the block parks.
9. Q1 re-arms a stale MSHR for its line when a prefetch allocation would be
   allowed apart from the free MSHR (rule 18). Otherwise it drops its line on
   a tag copy hit, a prefetch buffer hit, any other record for the line, the
   cap, no free MSHR, fewer than two unheld ways (variant F) or no unheld
   buffer line (variant B).

Refill

10. The victim's valid bit clears when the first beat is written, whatever
    its response. A beat with an error response writes no data. The valid
    bit sets with the second write only when neither beat had an error and
    the record is not stale.
11. A stale MSHR writes nothing from the cycle after the fence.i, in which
    the fence register stands in for its stale bit. It drains its beats,
    keeps its line, its ID and its place in the MSHR and cap counts, and
    frees only after its last beat, unless it is re-armed (rule 18) or
    reclaimed (rule 16).
12. A fence.i in cycle t clears the valid bits in cycle t and wins over a
    second write of that cycle. It reaches the records from a register in
    cycle t+1, which makes every record live in t+1 stale, also one started
    in t, and frees a stale move at the end of t+1. In t+1 every record
    counts as stale for every data, tag, valid and prefetch buffer write. A
    move leaves its line valid in the buffer until the record frees, so that
    a block that read the L1I before the second write still hits in the
    buffer. The L1I is looked up first, so the two copies never meet.
13. The write port takes, in order: a redirect's F0 read or the head
    block's F0 read in the cycle after its park ends, the beat buffer head,
    the next move write, then any other F0 read or a Q0 tag copy read. The probe read waits in every cycle that writes.

Wake-up and redirects

14. A parked block wakes when the last beat of its MSHR is written or
    drained and replays from F0. If that MSHR saw an error response and is
    not stale, the block is delivered with an access fault instead.
15. A redirect or fence.i abandons a parked block. Its MSHR joins the
    prefetch class even past the cap and counts against the cap until it
    frees.

Reclaim and drain

16. A demand lookup with no free MSHR reclaims a prefetch-class MSHR that has
    had no beat of its burst and whose ID owes nothing (in the RTL, at most 5
    beats). The victim way is chosen while the reclaimed request still holds
    its own. The reclaimed request releases its line, way and buffer line
    without writing, and a request whose AR is out leaves its burst owed by
    the ID. In ``miss_pipe`` an MSHR whose AR or R beat is on the channel in
    that cycle is not reclaimed. The RTL also reclaims an MSHR whose first
    beat arrives in the lookup cycle and marks that beat as owed.
17. The L2 returns the bursts of an ID in order, so owed beats come first.
    They are marked when they enter the beat buffer and leave it without the
    write port, writing nothing.

Re-arm

18. A demand or prefetch for a line that a stale MSHR holds re-arms that MSHR
    instead of waiting for it, whether a fence.i or a buffer use (rule 3)
    made it stale. The MSHR takes a victim way (or buffer line),
    touches the PLRU and takes the class of the request, as a new allocation
    does. A demand re-arm needs an unheld way, and a prefetch re-arm needs
    what a prefetch allocation needs except a free MSHR.
19. When the stale request's AR was not accepted before the re-arm cycle, the
    re-armed MSHR keeps that AR. Otherwise it presents a new AR at once on
    its own ID, the unreceived stale beats are added to the ID's drain count
    and the received but unwritten ones leave the beat buffer without
    writing, by the request generation. A re-arm needs the ID to owe at most
    5 beats and, when it steps the generation, no waiting beat three re-arms
    old. Otherwise a demand waits for the stale MSHR to free and replays,
    and a prefetch drops its line.

Directed tests
--------------

Each counterexample is a test of the miss unit's testbench, with the L2
model returning beats in the order given.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected outcome
   * - move_buffer_line_held
     - Variant B. Prefetch line B into the buffer line that PLRU will pick
       next. Demand B hits the buffer and starts a move. Hold the move with
       redirect reads, prefetch line A and return its first beat before the
       move's first write.
     - A is not allocated to B's buffer line. The L1I way holds B in both
       halves when it becomes valid.
   * - move_fence_between_writes
     - Variant B. Demand X hits the buffer and starts a move. Issue fence.i
       in the cycle of the first move write, and in a second run one cycle
       later with the second write held off by a redirect read. Then store
       new code to X and fetch X.
     - No way holding X is valid after the fence. The fetch misses, and the
       block carries the new code from the L2.
   * - probe_beside_move
     - Variant B. F2 hits in the buffer and starts a move in the same cycle
       that Q1 would allocate a prefetch MSHR to the same buffer line.
     - The probe allocates nothing that cycle. The move completes with the
       line intact.
   * - probe_beside_demand
     - F2 misses on line A and Q1 misses on A in the same cycle.
     - One MSHR and one AR for A. The probe is dropped.
   * - victim_held
     - Variant F. Misses to three lines of one set with two held ways and
       interleaved bursts.
     - No two live MSHRs hold one way. Each way becomes valid with its own
       line.
   * - stale_then_demand
     - Prefetch X in flight, fence.i, demand X before the prefetch burst
       ends.
     - The demand re-arms the stale MSHR, whose new AR for X is on the
       channel in the cycle after the lookup, on the same ID. The stale
       beats are discarded. X becomes valid with the new code only.
   * - wake_on_free
     - Demand X finds a stale MSHR for X whose ID owes more than 5 beats.
     - The block waits, replays when that MSHR frees, and is delivered.
   * - fence_same_cycle
     - fence.i raised in the cycle in which F2 allocates an MSHR for X, in
       which the miss unit accepts a prefetch of X, and (variant B) in which
       a buffer hit on X starts a move. Then a demand for X.
     - No way holds X valid from the old code. The demand's AR for X follows
       its detection within 2 cycles, and X is delivered with the new
       code.
   * - fence_stale_window
     - fence.i raised in the cycle in which the last R beat of a demand miss
       of X is accepted, and in a second run of a prefetch of X (a buffer
       refill in variant B), so that the beat is written in the cycle after
       the fence. Then a demand for X.
     - The beat writes nothing, X is left invalid in the L1I and the buffer,
       and X is delivered with the new code from a new AR.
   * - four_stale_one_set
     - Three prefetches (variant F) or three abandoned demand misses
       (variant B) and a parked demand hold the four ways of one set, then
       fence.i, then a demand to a fifth line of that set and one to the
       parked line.
     - The stale MSHRs hold no way, so the first demand allocates and the
       second re-arms at once, and each AR follows its detection within 2
       cycles.
   * - victim_use
     - Variant B. Fill all 16 buffer lines, then prefetch a seventeenth line
       and hold its beats, so that its refill holds a valid unused line X.
       Demand X before that refill's first beat. Then demand X again, and
       demand a block whose two lines both come from the buffer.
     - The refill turns stale and writes nothing. X moves into the L1I and
       its second fetch hits with no AR. Both lines of the crossing block
       move after its one use, the second from its pending mark.
   * - use_stale_rearm
     - Variant B. Fill all 16 buffer lines, then prefetch two more lines Y
       and Z and hold every burst, so that their refills hold valid unused
       lines. Demand both lines before the refills' first beats. With the
       stale bursts still held, demand Y, then prefetch Z.
     - Both refills turn stale. The demand re-arms Y's MSHR and its AR for
       Y follows its detection within 2 cycles, and the prefetch re-arms
       Z's MSHR within 2 cycles. The stale beats are discarded, and Y and
       Z are delivered from their new bursts.
   * - fence_window_move
     - Variant B. A move of X writes its first half in the cycle before a
       fence.i, and its second write is held to the cycle after it.
     - The second write counts as stale and X stays invalid. The move
       frees, and a fetch of X misses.
   * - wake_on_resources
     - Both MSHRs live for other lines of the set (one of them an abandoned
       demand), then demand a third line.
     - The lookup reclaims one of them and allocates at once, or, when both
       are receiving their bursts, replays when an MSHR frees. The block is
       delivered with the line's data from its own burst.
