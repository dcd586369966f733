Prefetch engine
===============

The prefetch engine (``dmi_prefetch``) reads predicted blocks out of the FTQ
ahead of fetch and asks the miss unit for the lines they will need. It walks
from the FTQ's prefetch pointer, takes the one or two lines each block
touches, translates them on the ITLB's prefetch port, probes the copy of the
L1I tags and requests every line that is neither cached nor on its way. Fetch
never waits on it: it has its own tag copy and ITLB port, and it allocates an
MSHR only in a cycle that the demand path leaves free. In variant B it also
passes lines beyond its lead to the L2 through the hint port.

Pipeline
--------

=====  ======================================================================
stage  work
=====  ======================================================================
W      read the FTQ entry at the walk pointer (start, taken, exit offset),
       form the block's first line or, in the next cycle, its second, and
       skip a line equal to the previous candidate
T      ITLB lookup on port 2 with the candidate's virtual address
Q0     stop on an ITLB miss or fault; read the tag copy of the line's set and
       sample its valid bits; PMP and PMA checks on the physical line
Q1     stop on a PMP or PMA denial or a non-cacheable line; drop on a tag
       copy, filter or prefetch buffer hit; otherwise present the line to
       the miss unit
=====  ======================================================================

A block covers the halfwords from its start to its exit. Its last halfword is
at offset 15 when not taken, and at the exit offset plus one (at most 15) when
taken, which allows for a 32-bit exit instruction. It touches a second line
when its start and its last halfword are in different lines. W hands one
candidate a cycle to T and moves on to the next block once the block's last
line has gone to T or been merged. Every stage holds one candidate, and holds
it while the one ahead is held.

The second line is the line after the first as W registered it, and its
candidate carries the first one's entry. W does not read the FTQ again for
it, because fetch can take the block and push the prefetch pointer on while
the second line waits. When that has happened the engine sends no advance for
the block, since the push already counted it, and walks on from the pointer.

The advance and the stop leave the engine from flops (``pf_advance``,
``pf_stop_valid``, ``pf_stop_ptr``) one cycle after they are decided, so the
FTQ's pointer never waits on the miss unit's answer to Q1. In the cycle after
an advance the engine walks from its own walk pointer, not from
``ftq_pf_ptr``, which still names the old block, so the walk keeps one block a
cycle.

The Q0 read uses only the tag copy (``probe_*`` ports of ``dmi_ic_tags``),
which every refill tag write also writes. In a cycle with a tag write the read
does not take place and Q0 holds its candidate, because the write takes the
macro. The valid bits are sampled in the cycle of the read, so tag and valid
come from one instant, as the miss protocol requires. Q1 decides from those
tags and from the MSHRs at the start of the cycle:

#. A valid way whose tag equals the physical page: cached, dropped.
#. A hit in the filter or, in variant B, in the prefetch buffer: dropped.
#. Otherwise the line is presented (``pf_valid``). Any MSHR for the line,
   live or finished, makes the miss unit refuse it with ``pf_match``, and the
   engine drops it. A stale MSHR for the line is re-armed for the prefetch
   instead, as the L1I note describes, unless its ID owes more than 5 beats.
#. A line neither accepted nor matched (cap reached, no free MSHR, fewer than
   two unheld ways in the set, or a demand lookup, second-line hit delivery,
   ``fence.i`` or abandon in that cycle) is kept. Q1 reads the tag copy again
   and decides again in the cycle after, and the stages behind it hold.

The re-read keeps the rule of the Murphi model that a probe decides on a tag
read of the cycle before, while a line that only waits for an MSHR is not
lost.

Pointers and lead
-----------------

The FTQ keeps the prefetch pointer with a wrap bit, and commit <= fetch <=
prefetch <= predict. The entry at the pointer can be walked once written,
that is while the pointer is older than predict, and W reads it only while the
pointer is fewer than ``lead`` entries ahead of fetch. The FTQ moves the
pointer by the first row that applies:

============================================================================  ================================
event                                                                         prefetch pointer
============================================================================  ================================
reset                                                                         0
backend redirect or predecode correction                                      the new fetch pointer
P2 or P3 override, pointer younger than the overriding entry                  the new fetch pointer
engine stop at block b (``pf_stop_valid``), b between fetch and the pointer   b
engine advance (``pf_advance``), not in the cycle after a push by fetch       pointer plus one
fetch pointer younger than the result                                         the new fetch pointer (a push)
============================================================================  ================================

The last row keeps fetch <= prefetch, so fetch pushes the pointer when it
catches up, and an advance that arrives in the cycle after such a push was for
the block fetch took and is dropped. The override row compares the overriding
entry with the pointer after that cycle's advance or stop. After a redirect
the fetch pointer can be one past predict, and the prefetch pointer then
equals it and waits until predict passes it.

A redirect, a correction, or an override that moves the pointer also empties
the engine's stages (``ftq_pf_flush``), because their candidates belong to
dropped blocks. A push by fetch does not. ``ftq_pf_flush`` comes from a
register in the cycle after the move, which keeps the redirect port and the
overrides off the engine's stage registers. The advance or stop arriving in
that cycle was decided on the old path, and the FTQ drops it. The engine
decides no advance or stop in a flush cycle, clears the one it registered
before, and holds ``pf_valid`` low, because Q1 may hold an old-path block. A
request in the redirect's own cycle is not held back and may name a dropped
block. It costs an MSHR and is never for a page that the checks refuse. A
request in the cycle after an override comes from a block walked two cycles
before it or earlier, which that override never drops, and the top-level
checker asserts this.

The lead starts at the initial lead of the ``LEAD`` register and moves by 2
between its minimum and maximum (register fields, at most 32):

- An epoch ends at every 256th prefetch completion. A completion is the last
  beat of an MSHR that the engine allocated leaving the beat buffer, whether
  it was written, stale, failed or merged into.
- In each epoch the engine counts PF_LATE events (late) and PF_UNUSED events
  (unused), each saturating at 511.
- At the end of the epoch the lead goes up by 2 when late is above 32 and down
  by 2 when unused is above 64, stays when both hold, and is limited to the
  minimum and maximum. Both counts then restart from zero.
- While the engine is disabled, and in any cycle in which a ``LEAD`` field
  differs from the cycle before, the lead is set to the initial lead and the
  epoch restarts.

``STATUS`` bits 13:8 show the current lead.

Page rules
----------

The engine never requests a line whose page missed in the ITLB, faulted, or
is denied or not cacheable:

- Port 2 of the ITLB never starts a walk, and a miss on it is final for the
  candidate.
- A miss or fault at Q0, or a PMP denial, a non-executable PMA region or a
  non-cacheable region at Q1, stops the engine at the candidate's block b.
- A stop empties the stages behind the candidate and sends ``pf_stop_valid``
  with b in the next cycle, which puts the pointer back to b if b is still
  between fetch and the pointer. The engine then walks nothing until the
  pointer is no longer b (fetch passed b) or it is flushed. When fetch passed
  b before the stop arrived, the engine goes on from the pointer at once.
- Candidates of older blocks already in later stages go on.

``sfence.vma``, a ``satp`` change or a privilege change empties every stage
and the stop, because a translation taken before it may no longer hold. A
request presented in the cycle of the event is ordered before it.

Q0 checks PMP and PMA against a copy of ``csr_pmpcfg``, ``csr_pmpaddr``,
``csr_pma_base``, ``csr_pma_limit`` and ``csr_pma_attr`` registered one cycle
earlier, which keeps the CSR inputs off the Q0 path. A change in cycle t is
seen in cycle t + 1. In that cycle no request and no hint is presented, and at
its end every stage, the stop and the hint queue are emptied. A request in
cycle t itself is ordered before the change.

Flushes and fences
------------------

.. list-table::
   :header-rows: 1

   * - event
     - engine
   * - backend redirect, predecode correction, override that moved the pointer in the cycle before
     - stages emptied, stop cleared; the filter is kept
   * - ``fence.i``
     - stages, stop, filter and hint queue emptied
   * - ``sfence.vma``, ``satp`` change, privilege change
     - stages, stop and hint queue emptied
   * - change of a PMP or PMA input, seen one cycle later
     - no request or hint in that cycle, then stages, stop and hint queue emptied
   * - prefetch enable low
     - stages, stop and filter emptied, lead reloaded, hint walk stopped; nothing requested or hinted
   * - reset
     - everything emptied; the first request can reach the miss unit three cycles after W reads the first block

A request that the miss unit has accepted is never withdrawn. ``fence.i``
makes it stale like any MSHR in flight, so a prefetch never makes old code
valid, and a later request for its line re-arms it.

The filter holds the physical lines of the last 8 prefetches the miss unit
accepted, replaced in order and compared in parallel at Q1. It catches a line
prefetched, filled and evicted again within a short time, and is emptied by
``fence.i`` and by the enable bit.

Prefetched marks and counters
-----------------------------

Each L1I line has a prefetched mark, a flop beside its valid bit
(``dmi_ic_mark``). In variant F the mark is set when the last beat of a refill
makes the line valid and the MSHR was allocated by the engine with no demand
merged into it. An abandon that returns such an MSHR to the prefetch class
does not mark its line. The mark is cleared by the first demand use (an F2
packet delivered with a hit on the line, read after the fill), by the first
beat of a refill into its way, by ``fence.i`` and by reset. In variant B the
marks and the ``PF_USED`` and ``PF_UNUSED`` events of buffer lines come from
the prefetch buffer.

.. list-table::
   :header-rows: 1

   * - counter
     - event
   * - ``PF_ISSUED``
     - the miss unit accepts a prefetch request (an engine MSHR, which sends one AR unless a demand lookup reclaims it first)
   * - ``PF_USED``
     - a delivered F2 packet hits a marked line, once per line, unless a refill or move retagged the hit way between the packet's L1I read and its delivery
   * - ``PF_LATE``
     - a line of an F2 demand lookup merges into a live prefetch-class MSHR that the engine allocated and no demand merged into before, once per line
   * - ``PF_UNUSED``
     - a refill's first beat retags a way holding a marked line; at ``fence.i``, every marked line except one a packet uses in that cycle, which counts as used only; a demand lookup reclaims an engine MSHR that no demand merged into and no ``fence.i`` made stale

A converted MSHR (an abandoned demand miss moved to the prefetch class) is
not counted as issued, does not mark its line, and a demand that merges into
it is not late. A reclaimed prefetch sends no completion to the epoch count
(``ic_pf_done``).

``PF_ISSUED`` has at most one event a cycle, ``PF_USED`` and ``PF_LATE`` up to
two, and ``PF_UNUSED`` up to 1,024 at once at a ``fence.i``. The L1I registers
each cycle's events, and in the next cycle a backlog of each of the three
takes them and passes one a cycle to the counter and to the lead rule, so
every event reaches the counter exactly once.

The backlogs never overflow. Every waiting event came from a line that was
marked or held unused in the buffer, or from an engine MSHR that no demand had
merged into, and at most one such line or MSHR is made a cycle. While a
backlog holds events it passes one a cycle, so the events waiting plus the
lines or MSHRs that can still make one never grow. When it is empty they are
at most 1,024 marks in variant F, 16 buffer lines in variant B and 16 MSHRs,
so no more than 1,025 events ever wait. Up to two reclaims in a cycle each
turn such an MSHR into its event, which leaves the bound unchanged. The
``PF_USED`` and ``PF_UNUSED`` backlogs are 11 bits wide and ``PF_LATE`` 5 bits,
and the backlog checker asserts that none overflows. An event registered in
cycle t is passed to the counter by cycle t + 1,027 and counted two cycles
later, which gives the interface's bound of 1,030 cycles. Tests read the
counters after 2,048 quiet cycles or allow for the lag.

A prefetched line ends in exactly one of: used, late (then filled unmarked),
unused (evicted marked, or reclaimed in flight), dropped (stale after
``fence.i`` or failed), or still marked. The used share of target 3 is
(``PF_USED`` + ``PF_LATE``) / (``PF_USED`` + ``PF_LATE`` + ``PF_UNUSED``), and
the stall figure is ``MISS_STALL`` with ``CTRL`` bit 0 set against the same
run with it clear.

Hint path (variant B)
---------------------

With ``VARIANT`` = 1 and ``CTRL`` bits 0 and 1 set, the engine passes the
lines of blocks beyond its lead to the L2 prefetcher:

- A hint pointer walks the blocks from fetch + lead up to predict, jumps to
  fetch + lead when it is behind, and is put there by every flush of the
  engine.
- W takes a hint block only in a cycle with no prefetch candidate to hand on
  (lead reached, stopped, or nothing written), so hints never slow the
  prefetch walk. The hint candidate shares T and Q0, the ITLB port and the
  PMP and PMA checks, and reads no tags.
- A hint candidate whose page hits without fault and whose line is allowed by
  PMP and executable and cacheable in PMA enters a queue of 4 lines at Q1. A
  failed one is dropped without a stop, and a line equal to the previous hint
  is merged.
- When the queue is full the new hint is dropped. Nothing in prediction or
  fetch waits on ``m_hint_ready``, and with ready low the walk goes on.
- The queue head drives ``m_hint_valid`` and ``m_hint_addr`` (the line's
  physical address, bits 5:0 zero), held until ``m_hint_ready``. Redirects and
  other flushes leave the queue alone, because hints are advisory.
- ``fence.i``, ``sfence.vma``, a ``satp`` change and a privilege change empty
  the queue at the end of their cycle and drop a hint reaching Q1 then, so
  from the next cycle only lines translated after the event are hinted. A
  hint presented in the cycle of the event is ordered before it, and one
  waiting for ``m_hint_ready`` is withdrawn.

``hint_enable`` (variant B with ``CTRL`` bits 0 and 1 set) goes to the queue.
While it is low no line is written, ``m_hint_valid`` does not rise, and the
queue keeps only a head that was presented and not taken in the cycle before,
which stays valid until ``m_hint_ready`` as the interface requires. In variant
F ``m_hint_valid`` stays low.

Ports
-----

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
     - pointer moves to the FTQ, registered
   * - ``pf_tlb_valid``, ``pf_tlb_vaddr``; ``pf_tlb_hit``, ``pf_tlb_ppn``, ``pf_tlb_fault``
     - out; in
     - ITLB port 2, same cycle
   * - ``pf_probe_en``, ``pf_probe_set``; ``ic_probe_even_tags``, ``ic_probe_odd_tags``, ``ic_probe_valid``, ``ic_probe_done``
     - out; in
     - Q0 read of the tag copy (both macros at row set[7:1], tags the next cycle) and the set's valid bits (same cycle); done is low in a cycle with a tag write due, also when a redirect read holds the write back
   * - ``pf_valid``, ``pf_line``, ``pf_set``, ``pf_crit``; ``pf_accept``, ``pf_match``
     - out; in
     - Q1 request to the miss unit, same cycle; the acceptance depends on the miss unit's and F2's registers and tag compare, never on the redirect port
   * - ``pf_buffer_line``; ``pf_buffer_hit``
     - out; in
     - physical line at Q1 (50 bits, registered); the buffer holds it or has a refill for it in flight (tied low in variant F)
   * - ``ic_pf_done``, ``ic_pf_late``, ``ic_pf_unused``
     - in
     - completions and lead events
   * - ``pf_lead``
     - out
     - current lead
   * - ``m_hint_valid``, ``m_hint_ready``, ``m_hint_addr``
     - out, in, out
     - hint port (variant B)

Every stage starts from flops. W is a 64-to-1 read of FTQ flops and an add, T
the ITLB match of the fetch ports, Q0 the PMP and PMA checks on a registered
line and the registered protection copy, and Q1 a 44-bit compare per way,
eight 50-bit filter compares and the miss unit's MSHR compare into the
allocation. The miss unit's answer ends on the engine's own flops and never
reaches the FTQ in the same cycle.

Verification
------------

- ``dmi_prefetch_checker`` (bound) checks that every request and hint comes
  from a candidate whose translation hit without fault and whose line was
  allowed and cacheable under the protection inputs of the cycle before, with
  no ``sfence.vma``, ``satp`` or privilege change since, that nothing is
  requested or hinted in the cycle after a protection change, that the hint
  port is empty after every clearing event, that the engine is idle while
  disabled, that a second line is the line after its block's first, and that
  the lead stays within its bounds (from the second cycle after reset, when it
  takes the initial lead).
- ``make test-prefetch_unit`` and its variant B forms run the engine with the
  L1I and an FTQ stand-in (see the verification note).
- ``make test-prefetch_events`` runs the engine alone in variant B with the
  hint queue full before each fence and protection change.
- ``make formal-prefetch`` proves by k-induction at 8 FTQ entries that no
  request reaches the miss unit for a page that the prefetch port has not
  returned with a hit and no fault since the last context change, and that
  every request is allowed by PMP and executable and cacheable in PMA under
  the configuration of the cycle before. It uses the real checks at 2 PMP
  entries and 2 PMA regions, with protection registers that may change in any
  cycle. The checker holds the same properties at full size.
- The no-stale-line property covers demand and prefetch fills in
  ``make formal-mshr`` (2 MSHRs, cap 1), and the delivered data, prefetch
  buffer included, in ``make formal-fencei`` and ``make formal-fencei_b``
  (bounded). ``make formal-ftq`` covers the pointer order with the prefetch
  pointer.
