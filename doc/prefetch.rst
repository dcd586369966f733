Prefetch engine
===============

The prefetch engine (``dmi_prefetch``) reads predicted blocks out of the FTQ
ahead of fetch and asks the miss unit for the lines they will need. It walks
from the FTQ's prefetch pointer, takes the one or two lines each block
touches, translates them on the ITLB's prefetch port, probes the copy of the
L1I tags and requests every line that is neither cached nor already on its
way. It never waits on fetch, and fetch never waits on it: it has its own
tag copy, its own ITLB port, and it allocates an MSHR only in a cycle that
the demand path leaves free. In variant B it also passes lines beyond its
lead to the L2 through the hint port.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - W
     - read the FTQ entry at the walk pointer (start, taken, exit offset),
       form the block's first line or, in the following cycle, its second
       line, and skip a line equal to the previous candidate
   * - T
     - ITLB lookup on port 2 (the prefetch port) with the candidate's virtual
       address
   * - Q0
     - stop on an ITLB miss or fault, read the tag copy of the line's set and
       sample that set's valid bits, PMP and PMA checks on the physical line
   * - Q1
     - stop on a PMP or PMA denial or a non-cacheable line; drop on a tag
       copy hit, a filter hit or a prefetch buffer hit; otherwise present the
       line to the miss unit, which allocates, merges or refuses it

The block covers the halfwords from its start up to its exit. Its last
halfword is at offset 15 when the block is not taken and at the exit offset
plus one (at most 15) when it is taken, which allows for a 32-bit exit
instruction. The block touches a second line when its start and its last
halfword are in different lines.

W hands one candidate a cycle to T. The engine moves its walk pointer on to
the next block once the last line of the block has gone to T, or has been
merged. Every stage holds one candidate, and a stage holds its candidate
while the one ahead of it is held.

The second line of a block is the line after the first one as W registered
it, and its candidate carries the entry of the first. W does not read the
FTQ again for it, because fetch can take the block and push the prefetch
pointer to the next entry while the second line waits for T. When the
pointer has moved past the block in that way, the engine sends no advance
for it, since the push has already counted the block, and walks on from the
pointer.

The advance and the stop leave the engine from flops (``pf_advance``,
``pf_stop_valid``, ``pf_stop_ptr``), one cycle after W or Q0/Q1 decided
them, so the FTQ's prefetch pointer never waits on the miss unit's answer
to Q1 in the same cycle. The FTQ therefore moves its pointer one cycle
after the engine. In the cycle after an advance the engine walks from the
block after the one it advanced from (the walk pointer), not from
``ftq_pf_ptr``, which still names that block. The walk keeps one block per
cycle.

The Q0 read uses only the copy of the tags (``probe_*`` ports of
``dmi_ic_tags``), so fetch never loses a cycle to it. The copy is written
together with the fetch tags by every refill tag write. In a cycle with a
tag write the Q0 read does not take place and Q0 holds its candidate for
another try, because the write takes the macro. The valid bits are sampled in
the cycle of the Q0 read, so tag and valid come from one instant, as the
miss protocol requires.

Q1 decides from the tags read in the previous cycle and from the MSHRs as
they are at the start of the cycle:

#. A valid way whose tag equals the physical page: the line is cached and is
   dropped.
#. A hit in the filter of recent prefetch lines, or (variant B) in the
   prefetch buffer: dropped.
#. The line is presented to the miss unit (``pf_valid``). Any MSHR for the
   line, live or finished, makes the miss unit refuse it with ``pf_match``,
   and the engine drops it. It is merged with the request in flight. A stale
   MSHR for the line is re-armed for the prefetch instead, as the L1I note
   describes, unless its ID owes more than 5 beats.
#. A line the miss unit neither accepts nor matches (cap reached, no free
   MSHR, fewer than two unheld ways in the set, or a demand lookup, hit
   delivery on the second line or abandon in that cycle) is kept.
   Q1 reads the tag copy again for it in the next cycle and decides again in
   the cycle after, and the stages behind it hold meanwhile.

A re-read keeps the protocol of the Murphi model (a probe decides on a tag
read of the cycle before), while a line that only waits for an MSHR is not
lost.

Pointers and lead
-----------------

The FTQ keeps the prefetch pointer with a wrap bit, and the order is
commit <= fetch <= prefetch <= predict. The entry at the prefetch pointer can
be walked when it has been written, that is when the pointer is older than
predict. W reads it only while the prefetch pointer is fewer than ``lead``
entries ahead of the fetch pointer. The FTQ moves the pointer as follows, in
priority order:

.. list-table::
   :header-rows: 1

   * - event
     - prefetch pointer
   * - reset
     - 0
   * - backend redirect or predecode correction
     - the new fetch pointer
   * - P2 or P3 override, pointer younger than the overriding entry
     - the new fetch pointer
   * - engine stop at block b (``pf_stop_valid``, b between fetch and the
       pointer)
     - b
   * - engine advance (``pf_advance``), not in the cycle after a push by
       fetch
     - pointer plus one
   * - fetch pointer younger than the result
     - the new fetch pointer (a push)

The last row keeps fetch <= prefetch, so fetch pushes the pointer along when
it catches up. The engine decided an advance that arrives in the cycle after
a push from the block that fetch took, and the push has already moved the
pointer past it, so that advance is dropped. The override row compares the
overriding entry with the pointer after the engine's advance or stop of that
cycle, because the engine may already have read the overridden block. After a redirect the fetch pointer can be one past predict
(the target is fetched straight from the port before P1 writes its entry),
and the prefetch pointer then equals it and waits until predict passes it.

A redirect, a correction, or an override that moves the pointer also
empties the engine's stages (``ftq_pf_flush``), because their candidates
belong to dropped blocks. A push by fetch does not. A redirect or a
correction moves the pointer at the end of its own cycle t, and
``ftq_pf_flush`` comes from a register in cycle t+1, which keeps the
redirect port off the engine's stage registers. The engine's advance or stop
of cycle t is ignored by the move, and the one arriving in cycle t+1 was
decided on the old path, so the FTQ drops it. The engine decides no advance
or stop in a flush cycle and clears the one it registered in the cycle
before. In cycle t+1 Q1 may hold a block of the old path, so ``pf_valid`` is
held low in every flush cycle. A request in cycle t itself is not held back
and may name a dropped block. It costs an MSHR and is never for a page that
the engine's checks refuse.

An override moves the pointer in its own cycle t, but ``ftq_pf_flush`` comes
from a register in cycle t+1, so the override stays off the engine's paths.
The advance or stop that arrives in cycle t+1 was decided in cycle t on the
old path, and the FTQ drops it. A request in cycle t+1 comes from a block
walked in cycle t-2 or earlier, which no override of cycle t drops, because
every block younger than the overridden one was written in cycle t-1 or
later. The top-level checker asserts this.

The lead starts at the initial lead of the ``LEAD`` register and moves by 2
between its minimum and maximum (the register fields, at most 32):

- An epoch ends at every 256th prefetch completion. A completion is the last
  beat of an MSHR that the engine allocated leaving the beat buffer, whether
  it was written, stale, failed, or merged into by a demand.
- In each epoch the engine counts PF_LATE events (late) and PF_UNUSED events
  (unused), each saturating at 511.
- At the end of the epoch the lead goes up by 2 when late is above 32, and
  down by 2 when unused is above 64. When both hold it stays. The result is
  limited to the minimum and maximum. Both counts then start again from zero.
- While the engine is disabled, and in any cycle in which a field of the
  ``LEAD`` register differs from the cycle before, the lead is set to the
  initial lead and the epoch starts again.

``STATUS`` bits 13:8 show the current lead.

Page rules
----------

The engine never requests a line whose page missed in the ITLB, faulted, or
is denied or not cacheable:

- Port 2 of the ITLB never starts a walk. An ITLB miss on it is final for
  that candidate.
- A miss or a fault (page fault, or access fault for an address beyond the
  physical range) found at Q0, or a PMP denial, a PMA region without the
  executable attribute or a non-cacheable region found at Q1, stops the
  engine at the candidate's block b.
- A stop empties the stages behind the candidate and sends
  ``pf_stop_valid`` with b to the FTQ in the next cycle, which puts the
  prefetch pointer back to b if b is still between fetch and the pointer.
  The engine then waits, walking nothing, until the prefetch pointer is no
  longer b (fetch passed b and pushed it) or the engine is flushed. When
  fetch has passed b before the stop arrives, the pointer stays and the
  engine goes on from it at once.
- Candidates of older blocks already in later stages go on.

sfence.vma, a ``satp`` change or a privilege change empties every stage and
the stop, because a translation taken before it may no longer hold. A request
presented in the cycle of the event is ordered before it, so the fence port
and the CSR compares stay off the request.

Q0 checks PMP and PMA against a copy of ``csr_pmpcfg``, ``csr_pmpaddr``,
``csr_pma_base``, ``csr_pma_limit`` and ``csr_pma_attr`` registered one
cycle earlier, which keeps the CSR inputs off the Q0 path. A change of any
of them in cycle t is seen in cycle t + 1. In that cycle no request
(``pf_valid``) and no hint is presented, and at its end every stage, the
stop and the hint queue are emptied, so every candidate checked under the
old configuration is dropped. A request presented in cycle t itself is
ordered before the change.

Flushes and fences
------------------

.. list-table::
   :header-rows: 1

   * - event
     - engine
   * - backend redirect, predecode correction, override that moved the pointer
       in the cycle before
     - stages emptied, stop cleared; the filter is kept
   * - fence.i
     - stages emptied, stop cleared, filter emptied, hint queue emptied
   * - sfence.vma, ``satp`` change, privilege change
     - stages emptied, stop cleared, hint queue emptied
   * - change of a PMP or PMA input, seen one cycle later
     - no request or hint in that cycle, then stages emptied, stop cleared,
       hint queue emptied
   * - prefetch enable low
     - stages emptied, stop cleared, filter emptied, lead reloaded, hint
       walk stopped; nothing is requested or hinted
   * - reset
     - everything emptied; the first request can reach the miss unit three
       cycles after W reads the first block that prediction writes

A request that the miss unit has accepted is never withdrawn. fence.i makes
it stale like any MSHR in flight, also one accepted in the fence's own cycle,
so a prefetch never makes old code valid. A later request for its line
re-arms it. The fence empties the stages at the end of its cycle, so no
request is presented in the cycle after it, in which the miss unit marks its
MSHRs stale from a register.

Filter
------

The filter holds the physical lines of the last 8 prefetches the miss unit
accepted, replaced in order, and is compared in parallel at Q1. It catches a
line that was prefetched, filled and evicted again within a short time. It is
emptied by fence.i and by the enable bit.

Prefetched marks and counters
-----------------------------

Each L1I line has a prefetched mark, a flop beside its valid bit
(``dmi_ic_mark``). In variant F:

- The mark is set when the last beat of a refill makes the line valid and
  the MSHR was allocated by the engine and no demand merged into it. An
  abandon that returns such an MSHR to the prefetch class does not make its
  line marked.
- The mark is cleared by the first demand use (an F2 packet delivered with a
  hit on the line, read after the line was filled), by the first beat of a
  refill into its way, by fence.i and by reset.

The counters of the fence and monitor unit count these events:

.. list-table::
   :header-rows: 1

   * - counter
     - event
   * - ``PF_ISSUED``
     - the miss unit accepts a prefetch request (an MSHR allocated by the
       engine, which sends one AR unless a demand lookup reclaims it first)
   * - ``PF_USED``
     - a delivered F2 packet hits a marked line, one per line, unless a
       refill or move retagged the hit way after the packet's L1I read and
       before the cycle in which it was delivered
   * - ``PF_LATE``
     - a line of an F2 demand lookup merges into a live prefetch-class MSHR
       that the engine allocated and no demand merged into before, one per
       line
   * - ``PF_UNUSED``
     - a refill's first beat retags a way holding a marked line; at a
       fence.i, every marked line, except a line that a packet uses in the
       same cycle, which counts as used only; a demand lookup reclaims an
       engine MSHR that no demand merged into and no fence.i made stale

Events come at most one a cycle for ``PF_ISSUED``, but up to two a cycle for
``PF_USED`` and ``PF_LATE`` and up to 1,024 at once for ``PF_UNUSED`` at a
fence.i. The L1I registers each cycle's events, and in the next cycle a
backlog count of each of the three takes them and passes one a cycle to the
counter and to the lead rule. Every event reaches the counter exactly once.

The backlogs never overflow. Every waiting event came from a line that was
marked or held unused in the buffer (``PF_USED``, ``PF_UNUSED``) or from an
engine MSHR that no demand had merged into (``PF_LATE``), and at most one such
line or MSHR is made a cycle. While a backlog holds events it passes one a
cycle, so the events waiting plus the lines or MSHRs that can still make one
never grow. When it is empty they are at most 1,024 marks in variant F, 16
buffer lines in variant B and 16 MSHRs, so no more than 1,025 events ever
wait. The ``PF_USED`` and ``PF_UNUSED`` backlogs are 11 bits wide and the
``PF_LATE`` backlog 5 bits, and the backlog checker asserts that none
overflows. An event is registered in its cycle t, passed to the counter by
cycle t + 1,027 at the latest, and counted two cycles later, which gives the
interface's bound of 1,030 cycles. Tests read the counters after 2,048 quiet
cycles or allow for the lag.

A prefetched line ends in exactly one of these: used (``PF_USED``), late
(``PF_LATE``, the line is then filled unmarked), unused (``PF_UNUSED``,
evicted marked or reclaimed in flight), dropped (stale after fence.i or
failed), or still marked. A reclaimed prefetch sends no completion to the
epoch count (``ic_pf_done``), and up to two are reclaimed in one cycle. Each
turns an engine MSHR that could still make one event into that event, so the
backlog bound above is unchanged. A converted MSHR
(an abandoned demand miss moved to the prefetch class) is not counted as
issued, does not mark its line, and a demand that merges into it is not
late.

The used share of target 3 is
(``PF_USED`` + ``PF_LATE``) / (``PF_USED`` + ``PF_LATE`` + ``PF_UNUSED``),
and the stall figure is ``MISS_STALL`` with ``CTRL`` bit 0 set against the
same run with it clear.

Hint path (variant B)
---------------------

With ``VARIANT`` = 1 and both ``CTRL`` bits 0 and 1 set, the engine passes
the lines of blocks beyond its lead to the L2 prefetcher:

- A hint pointer, held in the engine, walks the blocks from fetch + lead up
  to predict. When it is behind fetch + lead it jumps there. Every flush of
  the engine puts it at fetch + lead.
- W takes a hint block only in a cycle in which it has no prefetch candidate
  to hand on (lead reached, stopped, or nothing written), so hints never slow
  the prefetch walk. The hint candidate shares T and Q0 and uses ITLB port 2
  and the PMP and PMA checks. It reads no tags.
- A hint candidate whose page hits in the ITLB without fault, and whose line
  is allowed by PMP and is executable and cacheable in PMA, enters a hint
  queue of 4 lines at Q1. A failed hint candidate is dropped without a stop.
  A line equal to the previous hint is merged.
- When the queue is full the new hint is dropped and not counted. Nothing in
  prediction or fetch waits on ``m_hint_ready``, and with ready held low the
  walk goes on while the queue stays full.
- The head of the queue drives ``m_hint_valid`` and ``m_hint_addr`` (the
  line's physical address, bits 5:0 zero). Both are held until
  ``m_hint_ready``. Redirects and other flushes leave the queue alone,
  because hints are advisory.
- fence.i, sfence.vma, a ``satp`` change and a privilege change empty the
  queue at the end of their cycle and drop a hint that reaches Q1 in that
  cycle, so from the next cycle on only lines translated after the event
  are hinted. A hint presented in the cycle of the event is ordered before
  it, and one that was waiting for ``m_hint_ready`` is withdrawn.

``hint_enable`` (variant B with ``CTRL`` bits 0 and 1 set) goes to the
queue. While it is low no line is written, ``m_hint_valid`` does not rise,
and the queue keeps only a head that was presented and not taken in the cycle
before (``presented_reg``). Every line behind it is dropped, and the head
stays valid until ``m_hint_ready``, as the interface requires of a valid
hint. In variant F ``m_hint_valid`` stays low.

Variant B connections
---------------------

The prefetch buffer of variant B joins the engine at Q1:

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``pf_buffer_line``
     - out
     - 50
     - physical line at Q1, registered
   * - ``pf_buffer_hit``
     - in
     - 1
     - the buffer holds the line or has a refill for it in flight, same
       cycle; tied low in variant F

In variant B the miss unit sends prefetch refills to the buffer, and the
marks and the ``PF_USED`` and ``PF_UNUSED`` events of the buffer's lines come
from the buffer. The engine's own interface does not change.

Engine ports
------------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - meaning
   * - ``ftq_pf_ptr``, ``ftq_fetch_ptr``, ``ftq_predict_ptr``
     - in
     - FTQ pointers with wrap bits
   * - ``ftq_pf_flush``
     - in
     - the FTQ moved the prefetch pointer other than by the engine, in the cycle before
   * - ``pf_rd_ptr``; ``ftq_pf_start``, ``ftq_pf_taken``, ``ftq_pf_offset``
     - out; in
     - FTQ read port of W, same cycle
   * - ``pf_advance``, ``pf_stop_valid``, ``pf_stop_ptr``
     - out
     - pointer moves to the FTQ, registered, one cycle after the decision
   * - ``pf_tlb_valid``, ``pf_tlb_vaddr``; ``pf_tlb_hit``, ``pf_tlb_ppn``, ``pf_tlb_fault``
     - out; in
     - ITLB port 2, same cycle
   * - ``pf_probe_en``, ``pf_probe_set``; ``ic_probe_even_tags``, ``ic_probe_odd_tags``, ``ic_probe_valid``, ``ic_probe_done``
     - out; in
     - Q0 read of the tag copy (both macros at row set[7:1], the tags
       arrive the next cycle) and the valid bits of the set (same cycle);
       done is low in a cycle in which a tag write is due, also when a
       redirect read holds the write back
   * - ``pf_valid``, ``pf_line``, ``pf_set``, ``pf_crit``; ``pf_accept``, ``pf_match``
     - out; in
     - Q1 request to the miss unit, same cycle; the acceptance depends on
       the miss unit's registers and F2's registers and tag compare, never on
       the redirect port
   * - ``ic_pf_done``, ``ic_pf_late``, ``ic_pf_unused``
     - in
     - completions and lead events
   * - ``pf_lead``
     - out
     - current lead
   * - ``m_hint_valid``, ``m_hint_ready``, ``m_hint_addr``
     - out, in, out
     - hint port (variant B)

Timing
------

Every stage starts from flops. W is a 64-to-1 read of FTQ flops and an add.
T is the ITLB match of the fetch ports, which fits the cycle. Q0 runs the PMP
and PMA checks on a registered line against the registered copy of the
protection inputs, and Q1 runs a 44-bit compare per way, eight 50-bit filter
compares and the miss unit's parallel MSHR compare into the allocation. The
miss unit's answer ends on the engine's own flops and never reaches the FTQ
in the same cycle. No stage searches a RAM.

Verification
------------

- ``dmi_prefetch_checker`` (bound) checks that every request and hint comes
  from a candidate whose translation hit without fault and whose line was
  allowed and cacheable under the protection inputs of the cycle before,
  with no sfence.vma, ``satp`` or privilege change since, that no request or
  hint follows a protection change by one cycle, that the hint port is empty
  after every clearing event, that the engine is idle while disabled, that
  a block's second line is the line after its first and names the same
  entry, and that the lead stays within its bounds. The lead clears in
  reset and takes the initial lead in the second cycle after reset, and the
  checker compares it with the lead of the cycle before only from then on.
- ``make test-prefetch_events`` runs the engine alone in variant B. It fills
  the hint queue with ready low before fence.i, sfence.vma and a ``satp``
  change and checks that the port is empty in the next cycle, and it changes
  PMP and PMA with candidates in flight and checks that nothing is requested
  or hinted from the next cycle on.
- ``make formal-prefetch`` proves by k-induction, at 8 FTQ entries, that
  no request reaches the miss unit for a page that the prefetch
  port has not returned with a hit and no fault since the last context
  change, and that every request is allowed by PMP and executable and
  cacheable in PMA under the configuration of the cycle before. It uses the
  real PMP and PMA checks at 2 entries and 2 regions (the ``PMP_ENTRIES`` and
  ``PMA_REGIONS`` parameters), and the protection registers may change in any
  cycle. The same properties, with the checks at full size, are concurrent
  assertions in ``dmi_prefetch_checker``.
- The no-stale-line property after fence.i covers demand and prefetch fills
  in ``make formal-mshr`` (2 MSHRs, cap 1), whose prefetch request inputs are
  free, and the delivered data, prefetch buffer included, in
  ``make formal-fencei`` and ``make formal-fencei_b`` (bounded).
- ``make formal-ftq`` covers the pointer order with the prefetch pointer.
