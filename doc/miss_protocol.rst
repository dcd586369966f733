Miss-handling protocol models
=============================

The miss unit's protocol is checked with two Murphi models run by rumur.
Both describe one L1I set at the smallest size at which requests collide.
What the models needed in order to pass is written below as rules that the
miss unit RTL must follow, and every counterexample is listed as a directed
test for the miss unit's testbench.

Models
------

``dv/model/miss_msg.m`` holds the messages. Every step (a demand lookup, a
probe, an AR, an R beat, a beat write, a move write, a release, a fence.i, a
redirect) is atomic, and the steps interleave freely. A lookup reads the tags
and the MSHRs and allocates in the same step. A beat that its MSHR does not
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
- the MSHRs and the move record, held visible for ``VISIBLE_CYCLES`` cycles
  after their last write.

F2 and Q1 decide on the state at the start of the cycle, and allocations,
writes and the valid clear of a fence.i take effect at its end.

Each data half carries a flag that is true while it holds the current data
of its entry's tag. A fence.i clears the flag everywhere (L1I, prefetch
buffer, beat buffer and bursts in the L2), which stands for the code store
that precedes it. An R beat carries the flag as it was when the AR was
accepted.

Both models follow the stale-record rule (rules 4, 11, 12, 18 and 19) with
the fence taken from a register. In the fence's cycle f the valid bits clear
(after any valid set of that cycle), the prefetch buffer empties and fetch and
the probe pipeline are flushed, while F2's lookup and Q1's allocation of that
cycle run without the fence. In f+1 the fence register drops f's lookup as a
redirect drops one (its new MSHRs present no AR and free, its merges return
to the prefetch class, its park goes), abandons a parked block, frees the
move record and makes every live MSHR stale, those started in f included. In
f+1 a record counts as stale for every L1I and buffer write when its stale
bit or the fence register is set, so nothing is written between the valid
clear and the stale mark. ``miss_msg`` has no cycles, so its fence is two
steps: the clear (with f's lookup run first, against the state before it)
and the register. Every step between them stands for the rest of f or for
f+1, and a write in one of them counts as stale.

A stale MSHR's way and buffer line are left undefined. A lookup or probe
that finds a stale MSHR for its line re-arms it. The rest of the stale burst
joins the bursts that its ID owes (at most ``OWED_BURSTS``, returned ahead of
the ID's own), and a beat of it that already waits in the beat buffer is
marked to drop.

Size
----

=============================  ==================  ==================
Item                           miss_msg            miss_pipe
=============================  ==================  ==================
Lines (all in one set)         3                   2
Ways                           2                   2
MSHRs                          2                   2
Demand reserve, prefetch cap   1, 1                1, 1
Prefetch buffer lines          1                   1
Move records                   1                   1
Beat buffer entries            1                   1
Owed bursts per ID             1                   1
Fetch and probe pipelines      1 and 1             1 and 1
=============================  ==================  ==================

Three lines are needed in ``miss_msg`` so that a demand can find every MSHR
or every way held by other lines. With two lines every lookup matches a live
record.

Four stale records in one set need four ways, which the two-way models
cannot hold. ``miss_msg`` therefore has two four-stale configurations with
four lines, four ways, four MSHRs (a cap of 3) and no prefetch buffer or
error responses. Both start just after a fence.i that found three engine
prefetches and a parked demand holding the four ways of the set, each with
its AR accepted, and allow no further fence.i. Blocks and probes follow
only for lines that a stale MSHR still holds, so each of the four lines can
be looked up, in any order and interleaved with the stale beats, while the
others drain. The two configurations divide the inputs:

- ``four_stale_demand`` has no probes. A new block or redirect can come in
  any step, so a block can be abandoned while it is looked up, parked or
  waiting, after a re-arm as well.
- ``four_stale_probe`` has probes in any step, but a new block only while
  fetch is idle, so no block is abandoned after the start.

Together they check each kind of request against the four stale records,
but not a run that has both a probe and an abandoned block after the
fence.i. At two ways the other ``miss_msg`` configurations check that
mixture, with fence.i at any time. Run by hand with both kinds of input in
one configuration, the search was stopped unfinished at 2,060,000 states
after 213 s.

In these configurations no later step can look up a line that is neither
stale nor fetched, because no further fence.i comes. The model therefore
releases the finished record of such a line at once, drops its L1I copy
after checking it (whole and current, one valid copy) and drops the PLRU
once no allocation can follow. This removes only states that differ in
what can never be read again, and it leaves the release of a finished
record to the other configurations. A demand to a fifth line of the set is
left to the L1I unit test. In ``miss_pipe`` the same case is checked at its
own size, with both MSHRs stale while they held both ways.

The two lines of ``miss_pipe`` are a scalarset, and every rule treats them
alike, so rumur stores one state for both namings of the lines. This halves
its state counts.

``miss_msg`` reaches the reclaim of rule 16 in variant B whenever both MSHRs
are held by a prefetch and an abandoned miss and a third line misses (its
state count rose from 437,484 to 625,056). In variant F two live MSHRs always
hold both ways, so a lookup that could reclaim finds no unheld way and
waits, and the variant F count is unchanged. In ``miss_pipe``
every record belongs to the other line, so a lookup always finds a free MSHR
and its reclaim branch is never taken at two lines. Reclaim and drain are
therefore checked in ``miss_msg``, and ``miss_pipe`` shows only that the
owed-beat path changes nothing else (its state count is unchanged).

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
                   record holds (``miss_msg``)
data               a valid L1I or buffer line holds both halves of its own
                   line, current; every delivered block is checked the same
                   way
order              beats written in order and only after they arrive; a
                   burst only for an MSHR waiting for it or owed by a
                   reclaimed or re-armed request; a drain count equal to
                   the owed beats; an MSHR frees only after its whole
                   burst, by a reclaim or by a re-arm
progress           from every state, once redirects, fences, new blocks and
                   probes stop, a state is reachable where fetch is idle,
                   every MSHR is free and no burst is outstanding
=================  ==========================================================

Progress is a rumur liveness property, so it states that a drained state can
be reached, not that every schedule reaches it (no fairness is assumed). It
is stated for quiesced states only. Every state that is not quiesced reaches
its quiesced copy in one step, and that copy is checked, so the property is
the same. rumur then has to prove it after the search for the quiesced
states alone, which halves that part of the run. Progress is the models'
deadlock check, and rumur's own deadlock detection is off because a drained
state has no step that changes it.

Cover properties show that each case of the stale-record rule is reached: a
demand re-arming a stale MSHR (with and without beats owed), a prefetch
re-arming one, a demand taking a way while as many MSHRs are stale as the set
has ways, an ID owing a burst, a last beat written between a fence.i and its
stale mark, in ``miss_msg`` an MSHR that the fence's lookup allocated and the
register freed, and in ``miss_pipe`` a refill start and a move start in the
cycle of a fence.i and a move's second write in the cycle after it. rumur
reports a cover that is never hit as an error, so a configuration that misses
one fails. A cover that some configurations cannot reach names, in
parentheses, the condition under which it applies, and is hit at once where
that condition does not hold. A prefetch re-arm applies only with probes, and
a demand allocating while as many MSHRs are stale as the set has ways applies
only with more lines than ways, because at four lines and four ways every
line then has a stale MSHR.

Configurations and results
--------------------------

``make model`` runs every configuration below. A configuration marked with
an expected failure must fail on exactly that invariant, which shows that the
model sees the hazard. Every cover must be hit in a passing configuration.
Results are from ``make model-miss_msg`` and ``make model-miss_pipe`` with two
checker threads, on the models with the fence taken from a register. The
times are wall-clock for the check alone, on a machine with a load average of
10 to 15 on 8 cores. Generating and compiling each configuration's checker
(``-O2 -mcx16``) takes another 5 to 6 s.

.. list-table::
   :header-rows: 1

   * - Model and configuration
     - Expected
     - States
     - Time
   * - miss_msg, variant B (no error responses)
     - pass
     - 1,540,888
     - 118 s
   * - miss_msg, variant F
     - pass
     - 1,317,168
     - 104 s
   * - miss_msg, four stale records in one set, no probes (``four_stale_demand``)
     - pass
     - 218,612
     - 27 s
   * - miss_msg, four stale records in one set, no abandoned block (``four_stale_probe``)
     - pass
     - 705,504
     - 72 s
   * - miss_msg, move without record
     - fails "valid line is whole and current" or "one fill per way"
     - varies
     - 3 s
   * - miss_msg, owed beats written (``DRAIN_OWED`` false)
     - fails "beat for an MSHR that does not expect it" or "valid line is whole and current"
     - varies
     - 1 s
   * - miss_msg, second MSHR beside a stale one (``STALE_REARM`` false)
     - fails "one record per line"
     - varies
     - 1 s
   * - miss_msg, stale records keep their ways (``STALE_HOLDS_WAY`` true)
     - fails "a demand waits for a way that a stale record holds"
     - varies
     - 1 s
   * - miss_msg, writes after a fence.i judged by the stale bit alone (``STALE_WINDOW`` false)
     - fails "valid line is whole and current" or "valid buffer line is whole and current"
     - varies
     - 1 s
   * - miss_pipe, variant B (probe drops a stale line, ``PROBE_REARM`` false)
     - pass
     - 370,436
     - 66 s
   * - miss_pipe, variant F
     - pass
     - 303,172
     - 54 s
   * - miss_pipe, move without record
     - fails "valid line is whole and current"
     - varies
     - 2 s
   * - miss_pipe, probe allocating beside a move start
     - fails "one fill per buffer slot"
     - varies
     - 1 s
   * - miss_pipe, records of the fence's cycle left live (``SAME_CYCLE_STALE`` false)
     - fails "valid line is whole and current"
     - varies
     - 2 s
   * - miss_pipe, second MSHR beside a stale one (``STALE_REARM`` false)
     - fails "one record per line"
     - varies
     - 1 s
   * - miss_pipe, writes in the cycle after a fence.i judged by the stale bit alone (``STALE_WINDOW`` false)
     - fails "valid line is whole and current"
     - varies
     - 1 s

Every configuration gives its expected result within the five minutes.
``make model-miss_msg`` took 373 s and ``make model-miss_pipe`` 162 s. The
fence register's window roughly doubles the states of ``miss_msg`` in
variants B and F, because every record can now be met between a fence.i and
its stale mark. The state
counts of ``miss_pipe`` can differ by a few states from run to run, because
rumur's symmetry reduction sorts the state heuristically and the two threads
race. The state counts of a failing configuration vary from run to run,
because the two threads stop at the first error either finds. For the same
reason ``miss_msg`` without the move record can stop at either of two
invariants: without the record the move's way is not held, so a demand can
take the same way ("one fill per way"), and a fence.i between the two move
writes leaves an old line valid ("valid line is whole and current"). Either
one is accepted. About half of the time of a passing run goes to the
liveness check after the search, which rumur runs on one thread.

Each four-stale configuration was also run by hand with ``STALE_REARM``
false, where it fails on "one record per line", and with ``DRAIN_OWED``
false, where it fails on "beat for an MSHR that does not expect it". These
runs are not part of ``make model``.

Left out
--------

- One set only, so aliases of a physical line in two sets, and blocks that
  touch two lines, are not modelled.
- Both beats of a burst go to their halves in order, so the critical half
  first is treated as half 0. The halves are symmetric in the model.
- PMP and PMA faults (an MSHR freed without an AR), uncached fetch and the
  hint port are left out.
- AR backpressure (ARREADY) is not modelled, so the rule that a waiting AR is
  never withdrawn is not checked. AR order is checked only as demand first.
- ``miss_pipe`` has no error responses (``miss_msg`` has them on every beat),
  keeps at most one block in the fetch pipeline and one line in the probe
  pipeline, and squashes the probe pipeline on a redirect. Younger blocks
  behind a block in F2 change no protocol state, and leaving them out kept
  the run under two minutes.
- ``miss_pipe`` has two lines, so the wait for a free MSHR or way, and the
  reclaim, are checked only in ``miss_msg``.
- ``miss_pipe`` has two ways, so four stale records in one set are checked
  only in the four-stale configurations of ``miss_msg``. They start after
  their one fence.i, have no error responses and no prefetch buffer, take
  blocks and probes only for lines that a stale MSHR holds, and their L2
  answers the lowest busy ID first, so bursts of different IDs do not
  interleave there. The other configurations interleave them freely.
- No configuration at four ways has both a probe and a block abandoned after
  the fence.i in one run (``four_stale_demand`` has no probes and
  ``four_stale_probe`` takes a new block only while fetch is idle).
- Error responses are left out of ``miss_msg`` in variant B and kept in
  variant F. With them both configurations ran past the five minutes.
- In variant B, ``miss_pipe`` lets the probe drop a line that a stale MSHR
  holds (``PROBE_REARM`` false). Run by hand with the re-arm, it had
  579,360 states and took 233 s, too close to the five minutes on a loaded
  machine.
  The prefetch re-arm is checked by ``miss_pipe`` in variant F and by
  ``miss_msg`` in both variants.
- An ID owes at most one burst (``OWED_BURSTS``), where the RTL allows up to
  5 owed beats. A re-arm that would owe a second burst waits, as a re-arm
  past 5 beats waits in the RTL. The data and response of owed beats are left undefined, because
  nothing reads them. The candidate order and the exclusion of a candidate
  that another line of the lookup matches are not modelled, because a lookup
  has one line.
- PLRU is a pointer to the next way, updated at allocation and at every hit.
- ``miss_msg`` takes no second fence.i before the register step of the
  first. ``miss_pipe`` takes fence.i in any cycle, also in f+1.
- Every write between the two fence steps of ``miss_msg`` counts as stale,
  also one that the RTL makes later in f itself. Such a write in f loses its
  valid set to the clear in the RTL, and the model reaches the same state
  by taking the write before the clear.
- The prefetch buffer has one line, so its victim choice (an invalid line
  first, then PLRU) is not modelled.
- The RTL holds back anything that would clear a buffer line (the first beat
  of a buffer refill and the release of a move) while a packet waiting for
  predecode takes that line. This only adds waits to steps that the models
  already let wait, and predecode backpressure is not modelled.

Decisions in the models
-----------------------

Writing the stale-record rule into the models needed these choices. They
agree with the rules below, and where a model allows more than the RTL
does, it checks a larger set of behaviours.

- A stale record's way and buffer line become undefined at the fence.i, so
  no later step can depend on them. "One fill per way" and "one fill per
  buffer slot" are checked among records that are not stale, and the data
  invariants then catch any write by a stale record into a reused way.
- A re-arm frees the stale request and allocates the same MSHR again, with a
  victim from the PLRU among unheld ways. The rest of the stale burst is
  owed by the ID, and a beat of it in the beat buffer is dropped there, as
  the RTL's generation count does.
- ``miss_pipe`` keeps an AR that the L2 accepts in the re-arm cycle for the
  re-armed request (rule 19). Without AR backpressure a stale MSHR never
  waits for the channel past the cycles a fence.i takes to refill F2, so the
  model reaches that branch only through the AR of the re-arm cycle.
- A demand that cannot re-arm (no unheld way, or an owed burst on the ID)
  waits for the stale MSHR to free and replays.
- The models let a prefetch re-arm whenever an allocation would be allowed
  without counting the re-armed MSHR against the cap. The RTL's compare
  counts it, which allows fewer re-arms.
- The MSHRs that the fence cycle's lookup allocated are freed at the start
  of f+1, before the AR choice, where the RTL frees them at its end. Nothing
  can see the difference, because F2 and Q1 are empty in f+1 and the MSHRs
  present no AR.
- A re-arm that ``miss_pipe`` makes in f with the stale AR accepted in that
  cycle keeps that AR, so the drop undoes it like a merge and the register
  makes it stale again. Every other dropped re-arm frees with its old burst
  owed.
- ``miss_msg`` runs the fence cycle's lookup inside the fence step, before
  the clear, so that it sees the lines valid at F0 and the buffer line it
  may move. Between the two fence steps it takes probes (a prefetch
  accepted in f) but no new block, because fetch restarts only at the
  redirect after the fence.
- PLRU is a pointer to the next way, stepped past the way an allocation or
  hit takes, so that the model runs at four ways as well as two.

Rules for the miss unit
-----------------------

These were decided to make the models pass. The miss unit RTL must follow
them.

Records and victims

1. The move of a line from the prefetch buffer into the L1I is done by a
   record like an MSHR, holding the line, the victim way and the buffer line
   it reads. It takes part in the duplicate-line and victim checks exactly
   like an MSHR, from its start until its visibility window ends. A fence.i
   frees it at the end of the cycle after the fence (rule 12).
2. A move holds the prefetch buffer line it reads until it frees. No prefetch
   refill is allocated to that line meanwhile.
3. A move starts only when the move record is free, some way of the set is
   unheld, its buffer line is held by nothing else, and no MSHR or move holds
   the line. Otherwise the block is still delivered from the buffer and the
   line stays there for a later use.
4. Every record (MSHR or move) holds its victim way or buffer line from
   allocation until it frees or becomes stale, and the victim is chosen among
   ways that no such record holds. A stale record holds no way and no buffer
   line, because it never writes again (rule 11).
5. At most one allocation (MSHR or move) is made per cycle. A probe at Q1
   drops its line in any cycle in which F2 allocates an MSHR or starts a
   move.
6. F2 and Q1 check the records as they were at the start of the cycle. A
   record allocated at the end of cycle c is seen by checks from cycle c+1.

Lookups

7. The valid bits used by F2 are sampled in the same cycle as the F0 tag and
   data read, so tag, data and valid always come from one instant.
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
   a tag copy hit, a prefetch buffer hit, any other record for the line
   (live or finished, MSHR or move), the cap, no free MSHR, fewer than two
   unheld ways (variant F) or no unheld buffer line (variant B).

The prefetch engine keeps a line that Q1 can neither allocate nor drop (cap,
no free MSHR, fewer than two unheld ways, or a demand allocation in that
cycle) and repeats its tag copy read before the next Q1 check. In the models
this is a drop followed by a new probe of the same line, which the free
choice of the probe line already covers, so the models are unchanged by it.

Refill

10. The victim's valid bit clears when the first beat is written, whatever
    its response. A beat with an error response writes no data. The valid
    bit sets with the second write only when neither beat had an error and
    the record is not stale.
11. A stale MSHR writes nothing from the cycle after the fence.i, in which
    the fence register stands in for its stale bit, but it drains its beats, keeps its line, its ID and its place in the MSHR and
    cap counts, and frees only after its last beat, unless a lookup re-arms
    it (rule 18) or a demand lookup reclaims it (rule 16).
12. A fence.i in cycle t clears the valid bits in cycle t and reaches the
    records from a register in cycle t+1. That register makes every record
    live in cycle t+1 stale, also one allocated or started in the fence's own
    cycle, and frees a stale move at the end of cycle t+1. In cycle t+1 every
    record counts as stale for every data, tag, valid and prefetch buffer
    write, so no last beat, move write or buffer refill writes between the
    valid clear and the stale bit. A fence.i in the same cycle as a second
    write wins, so the line is left invalid. A lookup or probe in cycle t+1
    would find the records live and merge into them, and one from cycle t+2
    re-arms them, so a line keeps one MSHR. F2 and the probe pipeline are
    empty in cycle t+1, because the fence flushes fetch and the prefetch
    engine in cycle t. A move leaves its line valid in the buffer until the record
    frees, so that a block that read the L1I before the second write still
    hits in the buffer. The L1I is looked up first, so the two copies, which
    hold the same data, never meet.
13. The write port takes, in order: a redirect's F0 read, the beat buffer
    head, the next move write, then an ordinary F0 read or a Q0 tag copy
    read. The probe read waits in every cycle that writes.

Wake-up and redirects

14. A parked block wakes when the last beat of its MSHR is written or
    drained and replays from F0. If that MSHR saw an error response and is
    not stale, the block is delivered with an access fault instead, without
    a replay.
15. A redirect or fence.i abandons a parked block. Its MSHR joins the
    prefetch class even when the class is at the cap, and counts against the
    cap until it frees, so the probe allocates nothing while prefetches and
    abandoned misses together fill the cap. In the RTL a backend redirect or
    a fence drops F2's block one cycle late. The lookup it drops still
    allocates, merges, re-arms and starts a move, and in the next cycle its
    new MSHRs free before their AR (an MSHR presents its AR at the earliest
    in the cycle after allocation) and its merges return to the prefetch
    class. A prefetch accepted in the fence's cycle is made stale in the
    next cycle (rule 12). The models take a redirect as one atomic step and
    do not have this cycle.

Reclaim and drain

16. A demand lookup with no free MSHR reclaims a prefetch-class MSHR that has
    had no beat of its burst and whose ID owes nothing (in the RTL, at most 5
    beats). The victim way is chosen while the reclaimed request still holds
    its own. The reclaimed request releases its line, way and buffer line
    without writing, and a request whose AR is out leaves its burst owed by
    the ID. In ``miss_pipe`` an MSHR whose AR or R beat is on the channel in
    that cycle is not reclaimed. The RTL takes its candidates from registers
    and reclaims an MSHR whose first beat arrives in the lookup cycle, which
    it then marks as owed, so it leaves out only the MSHR presenting its AR
    and those holding a line of the lookup.
17. The L2 returns the bursts of an ID in order, so owed beats come first.
    They are marked when they enter the beat buffer and leave it without the
    write port, writing nothing. With ``DRAIN_OWED`` false an owed beat is
    written as a beat of the new request, and ``miss_msg`` fails at once.

Re-arm

18. A demand or prefetch for a line that a stale MSHR holds re-arms that MSHR
    instead of waiting for it, so a line keeps at most one MSHR. The MSHR
    leaves the stale state, takes a victim way (or buffer line) and touches
    the PLRU as a new allocation does, and takes the class of the request
    that re-armed it. A demand re-arm needs an unheld way, and a prefetch
    re-arm needs what a prefetch allocation needs except a free MSHR.
19. When the stale request's AR was not accepted before the re-arm cycle, the
    re-armed MSHR keeps that AR, which the L2 accepts after the fence and
    answers with current data. Otherwise the MSHR presents a new AR at once
    on its own ID. The beats of the stale burst not yet received are added to
    the ID's drain count (rule 17), and those already received but not yet
    written leave the beat buffer without writing, because each beat carries
    the MSHR's request generation. A re-arm needs the ID to owe at most 5
    beats. Otherwise a demand waits for the stale MSHR to free and replays,
    and a prefetch drops its line.

Findings
--------

``miss_msg`` found rule 2 while it was being written: a move read its buffer
line at each write, and a prefetch refill reused that line between the two
writes, so the L1I way got half of another line. Without the move record it
finds the fence.i case of the second review (a fence.i between the two move
writes leaves an old line valid), and with the record it passes.

``miss_pipe`` found rule 5 for the move (a probe and a move start in the same
cycle took the same buffer line). Without the move record it reaches the
fence.i case in 13 cycles: the move starts at F2, its first write and the
fence.i share a cycle, and the second write sets the valid bit in the next.
A redirect read or a beat write that delays the second write gives the same
result.

The variant B top-level tests found the second half of rule 12. With the
buffer line cleared by the second move write, a redirect whose F0 read came
just before that write missed in both the L1I and the buffer, replayed, and
was delivered in cycle 9. The models then cleared the line at the same write,
and they pass with the later clear as well.

For the stale-record rule the models found the three cases of its review,
each kept as a failing configuration of ``make model``:

- With records of the fence's own cycle left live (``SAME_CYCLE_STALE``
  false), ``miss_pipe`` fails on "valid line is whole and current": a refill
  or move starts at F2 in the cycle of the fence.i and later sets the valid
  bit of a line holding old code.
- With a second MSHR allocated beside a stale one (``STALE_REARM`` false),
  both models fail on "one record per line".
- With stale records keeping their ways (``STALE_HOLDS_WAY`` true),
  ``miss_msg`` fails on "a demand waits for a way that a stale record
  holds".

Each of these is a test of the L1I unit testbench (fence_same_cycle and
four_stale_one_set below, and stale_then_demand) and of the top-level
testbench (``top_fence_i_own_cycle`` and ``top_fence_i_stale_set`` in both
variants). The models found no fault of the stale-record rule itself.

With the fence taken from a register, both models pass, and two
configurations fail as the review of the change (its row on a last beat in
the cycle after the fence) predicts:

- With writes in f+1 judged by the stale bit alone (``STALE_WINDOW`` false),
  ``miss_pipe`` fails on "valid line is whole and current" in nine cycles: a
  demand refill's second beat arrives in the fence's cycle, is written in
  f+1 before the stale mark and sets the valid bit over old code.
  ``miss_msg`` fails the same way, in variant B on "valid buffer line is
  whole and current" when the beat belongs to a buffer refill.
- With the stale mark of f+1 sparing records started in f
  (``SAME_CYCLE_STALE`` false), ``miss_pipe`` still fails on "valid line is
  whole and current": a move that F2 starts in f writes the emptied buffer
  line into the L1I in f+1 and f+2.

The first is the test fence_stale_window below, and the move of the second
is fence_same_cycle, with fence_window_move for a move's second write held
into the window. The models found no fault of the registered timing itself.
The lookup of the fence's cycle may allocate, re-arm, reclaim or merge, and
the register's drop leaves no second MSHR, no AR and no held way behind.

The following were run by hand, each by changing one line of a model, to
see that the models detect the hazards named in the architecture. They are
not part of ``make model``.

=============================================  ===================================
Change                                         Result
=============================================  ===================================
miss_msg, victim taken from PLRU alone         fails "one fill per way"
miss_msg, lookup ignores stale records         fails "one record per line"
miss_msg, release does not wake a waiting      fails "parked block waits on a
block                                          live record"
miss_msg, release does not wake a block        liveness "drained" violated
waiting for a free MSHR or way
miss_pipe, probe allocates beside a demand     fails "one record per line"
allocation
miss_pipe, probe ignores finished records      passes, because the probe read
                                               waits on every write (rule 13)
miss_pipe, ``VISIBLE_CYCLES`` of 1             passes (277,796 states)
=============================================  ===================================

With tag, data and valid sampled together at F0 (rule 7) and an ordinary
read never sharing a cycle with a write (rule 13), a block whose F0 read
missed a line reaches F2 at most one cycle after that line's last write, so
one cycle of visibility is enough in the model. The RTL keeps the two cycles
of the architecture, which also cover a valid bit registered one cycle
later.

Directed tests
--------------

Each counterexample becomes a test of the miss unit's testbench. The L2
model is set to return beats in the order given.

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
