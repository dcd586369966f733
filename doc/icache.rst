L1 instruction cache and miss unit
==================================

The L1I (``dmi_icache``) holds 64 KiB in 4 ways of 256 sets with 64-byte
lines. It is indexed by virtual address bits 13:6 and tagged with the
physical page number. Each way keeps its line as two 32-byte halves in two
data macros (``dmi_ic_data``), so a fetch window that crosses a line reads the
upper half of set s and the lower half of set s+1 in one cycle. Tags sit in
even and odd macros (``dmi_ic_tags``) so that both sets of a crossing window
are read together, and a second copy of the tags, written by every fill, is
kept for the prefetch engine's probes. Valid bits (``dmi_ic_valid``) and the
tree PLRU bits (``dmi_ic_plru``) are flops. The miss unit (``dmi_miss``) holds
the MSHRs, picks victims, drives the AXI4 read port and writes refills through
a beat buffer (``dmi_ic_beat_buf``).

``dmi_icache`` itself keeps the redirect read, the registered drop and the
wiring between its parts, which sit in their own modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``dmi_ic_fetch_buf``
     - fetch buffer, its flush search and its read pointer
   * - ``dmi_ic_pipe``
     - F0 read, F1 translation, the walk cancel and the F1 and F2 registers
   * - ``dmi_ic_arrays``
     - valid bits, tag and data macros with their fetch, probe and fill ports
   * - ``dmi_ic_f2``
     - F2 lookup, translation and faults per line, the F2 outcome, the
       packet, the prefetch buffer uses and the prefetch yield
   * - ``dmi_ic_park``
     - park, wake and abandon of the head block, sticky faults, the
       registered protection result (placed inside ``dmi_ic_f2``)
   * - ``dmi_ic_window``
     - F2 window select from the ways, the prefetch buffer and the uncached
       line buffers
   * - ``dmi_ic_refill``
     - the miss unit, the prefetch buffer of variant B and the prefetch
       events
   * - ``dmi_ic_events``
     - prefetched marks and the used, late, unused, issued and done pulses
   * - ``dmi_miss_mshr``
     - MSHR fields, their state decode and next state
   * - ``dmi_miss_convert`` (in ``dmi_miss_mshr``)
     - abandon register and the conversion of abandoned demand MSHRs
   * - ``dmi_miss_ar`` (in ``dmi_miss_mshr``)
     - AR select and the lock that holds an AR until it is accepted
   * - ``dmi_miss_alloc``
     - line match, free and reclaimable MSHRs, demand and prefetch
       allocation, buffer lines held by records, the lookup record for a
       dropped lookup and the victims' prefetched marks
   * - ``dmi_miss_victim`` (in ``dmi_miss_alloc``)
     - ways held by records in flight, victim choice and the PLRU ports
   * - ``dmi_miss_origin`` (in ``dmi_miss_alloc``)
     - origin and untouched bits of each MSHR
   * - ``dmi_miss_beat``
     - beat buffer, drain of owed beats, and the refill writes to the L1I
       and the prefetch buffer
   * - ``dmi_miss_uncached`` (in ``dmi_miss_beat``)
     - the two uncached line buffers
   * - ``dmi_miss_move``
     - move record of variant B

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - F0
     - pick the block (redirect, fetch buffer or the FTQ request straight from
       the port), launch the tag and data reads, sample the valid bits of both
       sets
   * - F1
     - macro outputs, ITLB lookup of one or two pages, rotation of each way's
       64-byte view by the window offset
   * - F2
     - tag compare on the physical pages, way and line select, PMP and PMA
       checks, packet to predecode, or park and MSHR allocation on a miss

A redirect transferred in cycle 0 reads the macros in cycle 0, is in F1 in
cycle 1 and drives its packet from F2 in cycle 2. Its read goes ahead of any
refill write, which waits in the beat buffer. An ordinary read waits for every
refill write.

The redirect read is launched from the port, not from the FTQ's request.
Whenever ``s_redirect_valid`` and ``s_redirect_ready`` are high, F0 reads at
``s_redirect_target`` and every refill and move write waits. Such a redirect
always transfers, because the interface allows only live entries, so the
read is the one that the FTQ's request restarts the fetch buffer with. A
redirect held with ``s_redirect_ready`` low is not read, so refills of its
target line complete while it waits. Otherwise a predecode correction
(``ftq_f0_pdr``) is read at ``ftq_f0_read_start``. The macro address and the
write decision therefore wait only on the ready's compare with the youngest
entry, not on the FTQ's arbitration.

In its own cycle a backend redirect (``ftq_flush_all`` with the F0 request)
or a fence (``ftq_flush_all`` alone) reaches only the macro read and the write yield, the fetch buffer's restart
and the F1 and F2 valid bits. F2's lookup and packet leave it out, and the
icache registers ``ftq_flush_all`` (``flush_all_reg``) to drop F2's block in
the next cycle:

- F2's packet may go to predecode in the redirect cycle, and delivery drops
  it with its own registered flush. Its hits touch the PLRU, clear
  prefetched marks and use prefetch buffer lines, and these stand.
- F2's lookup may allocate and merge. The miss unit keeps the allocated MSHR
  mask and the merged mask for one cycle. With ``flush_all_reg`` high it
  frees the allocated MSHRs instead of checking them, so they never present
  an AR, and returns the merged ones to the prefetch class and to untouched,
  and the late count of the lookup is dropped. No prefetch is accepted in
  that cycle.
- A park made by the lookup, or one already active, is abandoned in the next
  cycle. The park's ``DEMAND_MISS`` pulse and the ``MISS_STALL`` cycle of that
  cycle are not counted, and a normal read is not held back by a park that is
  being dropped.
- A walk request set up by the block that F1 looked up in the redirect cycle
  is withdrawn in its first cycle.

A ``fence.i`` is dropped in F2 in the same way. Its clear of the valid bits
and its effect on the records are in "fence.i timing" below.

F2 flops hold the four rotated way windows (1,024 bits) and the eight tags,
rather than the raw macro outputs (2,048 bits). The line select in F2 then only
picks, per halfword, the hit way of the first or the second line.

Fetch buffer and replay
-----------------------

Blocks accepted from the FTQ wait in a 4-entry fetch buffer until F2 hands
them to predecode. ``ic_f0_ready`` is high while the buffer has room, so it
does not depend on anything in F1 or F2. F0 reads the entry at the read
pointer, or the request on the port when no entry is waiting.

A redirect is read in the cycle it is offered. Any other block is read in the
first cycle that has no redirect read, ``ftq_flush_all`` or ``fence.i``, no
active park, room in F1 (F1 empty, F2 empty or ``dl_pkt_ready`` high) and no
refill write to the macros. A block may therefore be read several cycles
after it was accepted. A read also goes ahead in the cycle of
``ftq_partial_flush``, because the FTQ raises it for an override one cycle
late, together with the request for the override's new target. It waits only
when the buffer entry it would read next is one of those flushed.

A block in F1 that ``ftq_partial_flush`` names raises no ``ic_tlb_valid``, so
it starts no ITLB walk. This covers a block that F0 launched in the cycle of
an override that dropped it, which is still in F1 when the override's
registered flush arrives. A block that was already in F1 in the cycle of an
override, a backend redirect, ``ftq_flush_all`` or ``fence.i`` has looked up
the ITLB by then, and a miss has set up a walk whose request reaches the port
in the next cycle. The icache therefore keeps the pointer of each cycle's F1
block for one cycle and raises ``ic_tlb_cancel`` when the partial flush names
that block or when ``flush_all_reg`` or the registered ``fence.i`` is high.
The ITLB withdraws a request in its first cycle on it, before
``m_tlb_req_valid`` rises, and may start the walk of that cycle's lookup in
its place. The terms are registers or come from them, so they add nothing to
the redirect path. A block in F2 is never younger than an override of its
cycle, so no MSHR, PLRU update or mark write is made for a block that an
override drops.
F2 decides hit or miss on the tags, valid bits and data read at F0. A line
whose way a first beat retags after that read still hits, and the packet
carries the old copy, which holds the line it asked for.

Such a hit is not a use of the line now in the way. A block held in F2 by
predecode backpressure can wait while a prefetch (variant F), an abandoned
demand miss or a move (variant B) refills the way it hit, and the new line
must keep its prefetched mark and the touch of its own allocation. F1 and F2
therefore keep a mask of the ways of both sets that a first beat or a move's
first write retagged in the cycles from the one after the read
(``f1_retag_reg``, ``f2_retag_reg``). When the packet is accepted, a line that
hit one of those ways makes no PLRU touch and clears no mark, so it counts
no ``PF_USED``. The old copy was evicted before any fetch took it and has
already counted as unused if it was marked. A retag in the cycle of the
handshake is not in the mask, so that line is used and then evicted, as for
any use in the cycle of an eviction.

When the block in F2 cannot be delivered, it parks: the read pointer returns
to it, the block in F1 and the read launched in that cycle are dropped, and
all of them are read again from the buffer once the park ends. Only the block
at the head of the buffer can therefore allocate MSHRs, and fetch is blocking
without any request to the FTQ being repeated.

.. list-table:: Park conditions
   :header-rows: 1

   * - F2 finds
     - the block waits for
   * - an ITLB miss on a line it needs
     - ``tlb_walk_done`` (or one seen while the block was in F1 or F2)
   * - a miss, and an MSHR for the line still receiving data
     - that MSHR's last write (a prefetch MSHR becomes demand)
   * - a miss, and a stale MSHR for the line
     - the MSHR it re-arms (that MSHR to free when it cannot be re-armed)
   * - a miss, and an MSHR for the line that has finished writing
     - that MSHR to free
   * - a miss, no MSHR for the line
     - the MSHR it allocates
   * - a miss, and no free or reclaimable MSHR, or no unheld way in the set
     - any MSHR to free or become reclaimable
   * - a miss after a line of one of its sets became valid while it was held
       in F1 or F2
     - nothing, it replays at once

The last row closes a hole in the two-cycle visibility rule: a block held by
predecode backpressure can reach F2 long after its read, when the MSHR of a
line that was filling has already freed. The replay mark is one bit for the
whole block. It is set by a valid bit set in the set of the first line, or of
the second when the block crosses a line, in any cycle from the one after the
F0 read to the one before the F2 decision. A valid bit set in the F2 cycle
itself is covered by the MSHR, which is still receiving data in that cycle. A
marked block allocates nothing, does not pulse ``ic_demand_miss``, parks for
one cycle and is read again.

A block that waits for any MSHR learns of a free one cycle after it. The
miss unit registers each MSHR that frees (after its done state or on a
denial), the move record's release and each MSHR that becomes reclaimable,
and the park takes them from these registers. F2's lookup and allocation of
a cycle therefore never reach the park's update. The block then wakes one
cycle after the free that releases it, and no free is missed:

- the lookup that parks the block in cycle t reads the MSHR states, the
  reclaimable mask, the held ways and the move record from registers, which
  already show every free of cycle t-1 and before;
- the park reads the frees of cycle t and later from cycle t+1 on, while it
  waits, so a free in the cycle of the lookup also wakes the block.

Each missing line of a block is decided on its own in the same F2 cycle, by
the rules below. One line may therefore allocate while the other merges,
waits or finds no room, and the block parks until all its conditions are met.
No line allocates while either line waits for an ITLB walk.

.. list-table:: Lookup of one missing line
   :header-rows: 1

   * - the line finds
     - outcome
   * - a live MSHR that is receiving data and not stale
     - merge (the MSHR becomes demand)
   * - a stale MSHR, an unheld way in its set and at most 5 beats owed on its ID
     - re-arm it (below)
   * - a stale MSHR that cannot be re-armed, or one that has finished writing
     - wait for it to free, no allocation
   * - no MSHR, a free or reclaimable MSHR and an unheld way in its set
     - allocate, reclaiming when no MSHR is free
   * - no MSHR, and no free or reclaimable MSHR, or no unheld way
     - wait for any MSHR to free

The first line takes the lowest-numbered free MSHR. The second line takes the
highest-numbered free MSHR when the first allocates in the same cycle, and the
lowest otherwise, so it needs a second free MSHR only in that case. When too
few are free, reclaimable MSHRs take their place, as the MSHR section
describes.

A replay is a fresh lookup, so a replay that misses again allocates again. A
flush that drops the parked block abandons it, and its MSHRs become prefetch
MSHRs, also when that takes the prefetch class past the cap. A fence comes
with ``ftq_flush_all``, which empties the buffer and F1 and F2 in its cycle,
and F2's lookup of that cycle is dropped one cycle later like any other (see
"fence.i timing" below).

A flush drops the head block when one compare finds the head entry younger
than ``ftq_partial_flush_ptr``, and one cycle after ``ftq_flush_all``, from
``flush_all_reg``. The search over the whole buffer only sets how many blocks
the flush keeps, and it feeds the tail and read pointers alone. The miss unit
registers the abandon with the parked block's MSHR mask and converts every
busy demand MSHR of the mask in the next cycle, so a backend redirect in
cycle t converts the parked block's demand MSHRs in cycle t+2. The interface states no cycle
for the change of class, and it shows at the ports only in the order of ARs,
because an abandoned MSHR still competes as a demand miss in the cycle
between abandon and conversion.

Faults
------

Faults are kept per line. A line is faulting when the ITLB reports a fault,
when PMP or PMA deny execution, or when its demand fill returned SLVERR or
DECERR. A faulting line is never fetched. Delivery ends a block at a fault in
its first line, so ``ic_pkt_fault_hi`` and the bytes of the second line are
undefined whenever ``ic_pkt_fault_lo`` is not ``NONE``. When the first line
has an ITLB fault or an error fault, the second line is not looked up and
``ic_pkt_fault_hi`` is ``NONE``. When the first line hits and PMP or PMA deny
it, the second is looked up as usual.

PMP and PMA are checked in F2 on both physical lines. A hit carries the
result on its fault field in the same cycle. A miss allocates from the tag
miss and MSHR match alone, and the registered check reaches the MSHR in the
next cycle: a denied line frees its MSHR with no AR and sets a fault for that
line of the head block, and the block replays and delivers the fault. An
error response on a demand fill sets the same fault when the MSHR's last beat
is written, and the replay delivers it. The fault goes only to a head block
that is parked on that MSHR in the cycle of the last write, having allocated
or merged in an earlier cycle. Any other block, including one that merges in
that cycle, replays, misses and allocates again. A stale MSHR reports no
error. These faults live with the head block and are cleared when it leaves
the buffer.

PMA regions are compared by 4 KiB page (base <= page < limit). When regions
overlap, the lowest-numbered valid region that contains the page gives the
executable and cacheable bits, and a page in no valid region is neither.

Uncached fetch
--------------

A line that PMA marks executable and not cacheable is found out one cycle
after its MSHR was allocated. The MSHR then releases its way, issues its AR
with ARCACHE 0010, and writes its beats into one of two uncached line buffers
instead of the macros. F2 treats a matching buffer as a hit source. Both
buffers belong to the head block. They are emptied, and a burst still on its
way is dropped, when the head block leaves the fetch buffer (its packet,
whether or not it used them, or a flush or redirect that drops it), on
``ftq_flush_all`` and on ``fence.i``. Every fetch of an uncached line
therefore reads memory again.

MSHRs
-----

.. list-table:: MSHR fields
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, check (protection result due), AR, data, done (visible for two
       cycles after the last write)
   * - line
     - physical line address (bits 55:6), the only match key
   * - set, way
     - where the fill goes, fixed at allocation
   * - critical half
     - half of the window start, sent first
   * - demand
     - class; cleared when an abandoned block's MSHR joins the prefetch class
   * - stale
     - set by the registered ``fence.i``; a stale MSHR drains its beats, writes nothing and holds no way or buffer line
   * - generation
     - 2-bit count of re-arms, stored with every beat it accepts
   * - beat taken, both taken
     - the first and the second beat of its own burst accepted; such an MSHR is not reclaimed
   * - drain count (per ID)
     - beats owed by reclaimed requests on the ID, 0 to 7
   * - uncached, slot
     - uncached fetch and its line buffer
   * - error, first beat
     - refill progress
   * - marked
     - the victim's prefetched mark, read at allocation and cleared by a use
       of the victim line (variant F)

A prefetch takes the lowest-numbered free MSHR. It needs two unheld ways, a
free MSHR and a live prefetch count below ``PF_MSHR_CAP``. It updates the
PLRU on the second port, so it waits in any cycle with a demand lookup or a
hit on a block's second line, in the cycle after a ``fence.i``, in the cycle
that converts
abandoned MSHRs and in the cycle in which the registered flush drops a
lookup. A hit on the first line alone does not stop it. Matching and
victim choice compare all MSHRs in parallel. The lookup and hit terms are
taken from the block in F2 before its flushes, to keep the redirect port off
the acceptance, so a prefetch also waits when a flush drops that block.

Reclaim and drain
~~~~~~~~~~~~~~~~~

The live prefetch count covers every MSHR of the prefetch class, converted
demand misses of abandoned blocks included, and a conversion is never
refused, so the engine allocates only while its own prefetches and the
abandoned misses together hold fewer than ``PF_MSHR_CAP`` MSHRs. That alone
does not keep the reserve. Twelve prefetches in flight and two blocks
abandoned in a row fill all 16 MSHRs, and the next demand block used to wait
for a burst to return (``top_t4_prefetch_busy``, seed 1, 15 cycles from
redirect to ``ARVALID``). A demand lookup therefore takes MSHRs of the
prefetch class when too few are free.

A registered mask marks every MSHR that a lookup in the next cycle may
reclaim. It is computed at each edge from the next state:

- AR or data state, prefetch class (``demand`` clear), stale or not;
- no beat of its own burst accepted (``rbeat`` clear);
- its ID owes at most 5 beats (``DRAIN_W`` is 3, so a reclaim never
  overflows the count).

A prefetch allocation never shares a cycle with a demand lookup, and a
lookup never reclaims an MSHR that it re-arms. The next state therefore
forms the mask bit and the drain count ahead of the lookup. The lookup can
only clear a bit, by making its MSHR demand, and only chooses among three
drain counts formed from registers and the R channel (unchanged, after a
reclaim, after a re-arm). F2's lookup thus reaches both registers through
their last gate. The bound checker asserts the two facts.

In the lookup cycle two more kinds of MSHR are removed from the mask: the
one whose AR is on the channel (AXI does not let it be withdrawn) and any
whose line equals either line of the lookup, needed or not, because the
lookup may merge into it or wait for it. The AR select comes from registers,
and the lines of the lookup from F2's registers and the MSHR line registers,
so neither the R channel, nor F2's tag compare, nor ``s_redirect_valid``
selects the allocated index. A beat that arrives on a candidate's ID in the
lookup cycle is taken as an owed beat when the candidate is reclaimed after
its AR (below).

The two allocation candidates are the lowest and the highest free MSHR, or
when fewer than two are free, the free one and then the lowest reclaimable
one, or the lowest and the highest reclaimable one. The first line takes the
first candidate. The second line takes the second candidate when the first
line allocates, and the first one otherwise. Wherever the rule without
reclaim allocated, this one picks the same MSHR.

A reclaimed MSHR is allocated to the demand line at once, with a new victim
way chosen while the old request still holds its own. What happens to the
old request depends on its AR:

.. list-table::
   :header-rows: 1

   * - the reclaimed MSHR
     - outcome
   * - AR not yet accepted
     - the AR is never sent
   * - AR accepted, no beat yet
     - the ID's drain count rises by 2
   * - buffer line held (variant B)
     - the line is released without a write and keeps its old contents
   * - engine prefetch, no demand merged, not stale
     - one ``PF_UNUSED`` event in the reclaim cycle (``pf_reclaim_unused``)

AXI4 returns the bursts of one ID in order, so the owed beats arrive before
any beat of the new request on that ID. A beat accepted while its ID owes
beats, or on the ID of an MSHR reclaimed after its AR in that cycle, is
marked in the beat buffer, and the count drops by one. At the head
of the beat buffer a marked beat is popped without the write port and
without waiting for a redirect read. It writes no data, tag, valid bit,
prefetched mark or buffer line, and it reports no error, completion or
uncached data. A block waiting for any MSHR to free also wakes when an MSHR
becomes reclaimable.

The old request no longer holds its line. A later miss to that line
allocates again, so the line can have two ARs outstanding at once on
different IDs, one of them discarded. Its data then comes from the new burst.

A lookup is therefore left short only when 15 or 16 MSHRs (for two lines or
one) have finished writing, are receiving their burst, are presenting an AR,
owe more than 5 beats or hold a line of the lookup. An MSHR that a lookup
dropped by a backend redirect allocated is freed one cycle later with its
drain count unchanged, so a free MSHR's ID can still owe a discarded burst,
and its next AR follows that burst. The bound checker asserts that every demand lookup finds
enough free or reclaimable MSHRs for the lines it wants to allocate, that no
demand MSHR and no MSHR a needed line matches is ever reclaimed, that a
discarded beat writes and reports nothing, that an AR goes out only on an ID
whose outstanding beats all belong to reclaimed requests and equal its drain
count, and that an MSHR leaves its data state only when its own burst has
ended.

Two one-line faults were run by hand in copies of the tree against
``make test-icache_unit`` (seed 1). With the reclaim mask forced to zero the
lookup assertion failed at cycle 2,355, and with a discarded beat treated as
a beat of the MSHR's own request the drain assertion failed at cycle 2,393,
both in the redirect storm.

A way is held by every live MSHR of the set that is not stale (check, AR,
data or done state), except an uncached MSHR after its check cycle. A denied
MSHR holds its way only in its check cycle.

fence.i timing
~~~~~~~~~~~~~~

``fence.i`` accepted in cycle t clears the L1I's valid bits in cycle t, and
everything that decides about records takes it from a register
(``fencei_reg``) in cycle t+1, so the fence port stays off F2's lookup and the
MSHR next state.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t
     - every L1I valid bit clears, and a valid set of the cycle (a last beat
       or a move's second write) loses; the prefetched marks, the prefetch
       buffer's valid bits and the uncached line buffers clear; the fence's
       ``ftq_flush_all`` stops F0's read and empties the fetch buffer, F1 and
       F2; the prefetch engine empties its stages
   * - t
     - F2's lookup runs as in a backend redirect's cycle: it may allocate,
       merge, re-arm, reclaim, start a move and park, and its packet may be
       accepted; the miss unit accepts a prefetch
   * - t+1
     - ``flush_all_reg`` drops the lookup of cycle t as it drops one of a
       backend redirect (see "Fetch pipeline" above) and abandons a parked
       block; ``fencei_reg`` marks every live MSHR stale, frees the move
       record at the end of the cycle and holds back prefetch acceptance
   * - t+1
     - every record counts as stale for every L1I data, tag and valid write,
       every prefetch buffer write and every uncached line buffer write, so
       nothing is written between the valid clear and the stale bit
   * - t+2
     - the stale bits alone stop the writes

F2 and the prefetch engine's stages are empty in cycle t+1, so no lookup or
prefetch meets the MSHRs before their stale bits are set. A record that a
lookup or prefetch accepted in cycle t is stale from cycle t+2 like any other.
A prefetch accepted in cycle t presents its AR from cycle t+1 and drains its
burst. A demand allocation of cycle t is freed before its check and presents
no AR. A move started in cycle t writes nothing.

Re-arm after ``fence.i``
~~~~~~~~~~~~~~~~~~~~~~~~

A stale MSHR still owns its line and ID until its burst has been received,
so a line keeps at most one MSHR. A demand lookup or a prefetch for that line
re-arms it rather than waiting for the burst. The re-armed MSHR takes a
victim from the PLRU among the unheld ways (and a buffer line for a variant B
prefetch), touches the PLRU, clears its stale bit and takes the class,
critical half and protection slot of the new request, exactly as an
allocation of a free MSHR would. The block parks on it as on an allocation,
and a denied line frees it through the check state in the same way.

The stale request's AR decides the rest:

.. list-table::
   :header-rows: 1

   * - the stale MSHR
     - after the re-arm
   * - AR not accepted before the re-arm cycle
     - that AR is kept, with its critical half while it is presented, and the MSHR stays in the AR state, because the L2 accepts the AR after the fence
   * - AR accepted, burst not complete, or done
     - the MSHR goes to the check state (demand) or AR state (prefetch) and presents a new AR; the beats not yet received are added to the ID's drain count, and the generation count steps
   * - its ID owes more than 5 beats
     - not re-armed; a demand waits for it to free, and a prefetch drops its line

A beat that was received for the stale request but is still in the beat
buffer carries the old generation, and leaves the buffer without writing as a
drained beat does. Two bits are enough, because each re-arm is a lookup in a
cycle without a redirect read, as is the cycle before it, so the beat buffer
head moves in both. Four re-arms of one MSHR therefore pop at least seven
entries, more than the buffer holds.

A re-arm made by a lookup that the registered flush drops is undone in the
next cycle like the rest of that lookup. One that presents a new AR frees
with its way, as an allocation does, and its owed beats stay with the drain.
One that kept its stale AR cannot withdraw it, so it stays live and returns
to the prefetch class like a merge.

A demand re-arm with no unheld way in its set waits for the stale MSHR to
free, as before. A prefetch re-arm needs what a prefetch allocation needs
(the cap, two unheld ways in variant F or a buffer line in variant B) except
a free MSHR. The stale MSHR is already counted against the cap when it is of
the prefetch class, so the cap check is one conservative compare.

Replacement
-----------

Each set has a tree PLRU of three bits, reset to zero.

.. list-table:: PLRU bits
   :header-rows: 1

   * - bit
     - 0
     - 1
   * - 0
     - victim in ways 0 and 1
     - victim in ways 2 and 3
   * - 1
     - way 0
     - way 1
   * - 2
     - way 2
     - way 3

The victim follows the tree among the unheld ways. At the root the walk takes
the other pair when the chosen pair has no unheld way, and within a pair it
takes the other way when the chosen one is held. Invalid ways are not
preferred. A touch points the bits on the way's path away from it: touching
way 0 or 1 sets bit 0 and sets bit 1 to the other way, and touching way 2 or
3 clears bit 0 and sets bit 2 to the other way. A touch takes effect at the
end of its cycle.

The touches of a cycle are registered and written into the tree flops in the
next cycle, to keep the set decode over 256 trees off the allocation path.
Every read of the tree applies the registered touches of its set first, so a
second allocation to the same set in the next cycle picks its victim from the
updated tree, and the replacement is the same as with an immediate write.

.. list-table:: PLRU touches
   :header-rows: 1

   * - event
     - touch
   * - allocation in F2
     - the victim, in the allocation cycle, before any beat arrives
   * - packet handshake (``ic_pkt_valid`` and ``dl_pkt_ready``)
     - the hit way of each line taken from the L1I, also when PMP or PMA
       deny it
   * - line from an uncached buffer, line with an ITLB or error fault, the
       second line after such a fault in the first
     - none
   * - line whose hit way a first beat or move write retagged after the F0
       read, in a cycle before the handshake
     - none
   * - block held by ``dl_pkt_ready`` low, parked, replayed or flushed
     - none until its packet is accepted; a packet accepted in the cycle of a
       backend redirect or fence that drops it touches as any other

The two lines of a block lie in different sets, and F2 either delivers or
parks, so two demand touches never meet in one set. A prefetch allocation
(variant F) can meet a hit on a block's first line in the same set and cycle.
Its victim is chosen from the tree before the hit, and both touches apply,
the hit's first and the victim's on top of it, so the prefetched way ends as
the most recently used.

Refill timing
-------------

The AR is chosen combinationally from the MSHRs in the AR state, or in the
check state whose registered protection result passes, demand first and then
lowest index. An AR that waited for ARREADY is held until accepted. A demand
allocation in F2 in cycle t is therefore on the channel in cycle t+1, and the
second line of the same block in cycle t+2, unless ``flush_all_reg`` in cycle
t+1 frees the allocation before its check. An MSHR made stale by ``fence.i``
before its AR still issues the AR and drains both beats, unless its check
finds the line denied or a re-arm adopts the AR. A re-armed MSHR presents its
AR with the same timing as an allocation.

R beats enter a 4-entry beat buffer, and RREADY is low while it is full.
Beats are written in arrival order, one per cycle. A beat accepted in cycle r
is written in cycle r+1 at the earliest. A write to the macros waits in any
cycle with a redirect read (``s_redirect_valid`` with ``s_redirect_ready``, or ``ftq_f0_pdr``), while a stale or uncached beat never waits. The
first beat writes the tag (both copies), clears the victim's valid bit and
writes its half. The second writes the other half and sets the valid bit if
neither beat had an error, the MSHR is not stale and no ``fence.i`` arrives in
that cycle. A beat with an error response writes no data. In the cycle after
a ``fence.i`` every beat counts as stale (see "fence.i timing").

The redirect read holds back only the write enables. The tag written is
chosen by whether the head beat is an L1I write (the beat's tag) or not (the
move's tag), which comes from registers, so the tag macros' write data does
not wait on the redirect port. In a cycle with a tag write enable this is the
tag that the beat or move writes.

The valid bit clear and set of a beat are registered and written into the bit
array in the next cycle, because the beat's write enable comes late from the
redirect check. Every read of the valid bits (F0 and the probe) applies the
registered clear or set of its set first, so it sees the bits of an immediate
write. A ``fence.i`` clears every bit, a registered write included, at the end
of its own cycle.

An MSHR whose last beat is written in cycle w is in the done state in cycles
w+1 and w+2, where lookups still match it and its way stays held. It is free,
with its way and its AXI ID, from cycle w+3, so at the earliest four cycles
after the R handshake of its last beat. A reclaimed MSHR is reused in the
cycle after the reclaim, and its ID may still owe a burst then.

Prefetch buffer and moves (variant B)
-------------------------------------

In variant B every line that the prefetch engine asks for is refilled into a
prefetch buffer (``dmi_pf_buffer``) instead of the L1I. The buffer holds 16
lines and is fully associative, keyed by the physical line (bits 55:6). Each
line has a valid bit, a used bit and its address in flops, and its data as
two 32-byte halves in a flop array of 32 rows of 256 bits. A row is one half
of one line and is always written whole. The array has one write port, for
refill beats, and three read ports: the two lines of the block in F2 and the
move. Variant F has no buffer, and everything below is absent from it.

Lookup in F2
~~~~~~~~~~~~

F2 compares both physical lines of its block with all 16 buffer lines in
parallel, beside the tag compare and in the same cycle. The buffer is read in
F2 itself, so its valid bits, addresses and data all come from the start of
the F2 cycle, while the L1I tags, data and valid bits come from the F0 read.
Each line of the block takes its data from the first of these that holds it:

#. the L1I (hit way);
#. the prefetch buffer (a valid buffer line with the same physical line);
#. an uncached line buffer.

A line that none of them holds is a miss and goes through the MSHR lookup
described above. A line taken from the buffer is rotated into the window in
F2, so a block that hits in the buffer drives its packet in the same cycle
as an L1I hit, and a redirect to it reaches F2 in cycle 2. PMP and PMA are
checked on it as on an L1I hit. ITLB faults, error faults and a fault in the
first line skip the buffer exactly as they skip the L1I.

The packet must stay stable while ``dl_pkt_ready`` is low, but the buffer is
read live. Anything that would clear the valid bit of a buffer line therefore
waits while the block in F2 takes a line from it and its packet is not
accepted. These are the first beat of a prefetch refill into that line and
the release of a move out of it. A block that ``ftq_partial_flush`` drops in
F2 makes no lookup and holds nothing. A block in F2 in the cycle of a
backend redirect or a fence still looks up its lines and holds the line as
any other block does.

Use, moves and counters
~~~~~~~~~~~~~~~~~~~~~~~

A buffer line is used when a packet that took a line from it is accepted
(``ic_pkt_valid`` and ``dl_pkt_ready``). This applies to each line of the
block on its own, also when PMP or PMA deny it, and not to a line skipped
after a fault in the first line. The first use of a line since its refill
sets its used bit and counts one ``PF_USED``. A used line never counts again.
A line whose refill a demand merged into was counted as ``PF_LATE``, so it
arrives with its used bit set and counts neither ``PF_USED`` nor
``PF_UNUSED``.

In the cycle of a use the line also starts a move into the L1I when all of
these hold:

- the move record is free;
- the line's L1I set has a way that no MSHR or move holds;
- no record (MSHR or move, live, finished or stale) holds the line;
- the buffer line is not held by a prefetch MSHR.

When both lines of the block come from the buffer, the first line is tried
first, and the second only when the first cannot start. At most one move
starts per cycle. A line that cannot move is still delivered and stays in
the buffer for a later use.

The move record is like an MSHR and takes part in the same checks:

.. list-table:: Move record
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, write (half 0 next, then half 1), done (visible for two cycles
       after the last write)
   * - line
     - physical line, matched by F2 lookups and prefetch allocation
   * - set, way
     - L1I victim, the PLRU choice among the unheld ways, taken and touched
       in the start cycle like a demand allocation
   * - buffer line
     - the line it reads, held until the record frees

A move started in cycle t writes half 0 through the refill write path in
cycle t+1 at the earliest and half 1 one cycle after that at the earliest.
The macro write port takes, in order of priority: a redirect's F0 read, the
beat buffer head when it writes the L1I, the next move write, and lastly an
ordinary F0 read. A move write therefore waits in any cycle with a redirect
read or an L1I refill write, and an ordinary F0 read waits for a move write
as it does for a refill write. The first write writes the tag (both copies),
clears the victim's valid bit and writes half 0. The second writes half 1 and
sets the valid bit unless ``fence.i`` arrives in the same cycle. The record is
done in the two cycles after its second write and frees at the end of the
second, when it also clears the buffer line's valid bit, because the line now
lives in the L1I. Until then the line stays in the buffer, so that a block
whose F0 read sampled the L1I valid bits before the second write still takes
it from the buffer and keeps the timing of a hit (a redirect to it is
delivered in cycle 5). The release waits, and the record stays done, while a
packet waiting for predecode takes the line. The registered ``fence.i`` frees
the record at the end of the cycle after the fence without clearing
anything.

From its start until it frees, the move record holds its way in its set (no
demand, prefetch or move victim takes it), holds its buffer line (no prefetch
refill takes it), and matches its line. A missing line in F2 that matches the
move waits for the move to free and then replays, and the prefetch engine
drops a line that matches it.

Prefetch refills
~~~~~~~~~~~~~~~~

A prefetch MSHR in variant B needs a free MSHR, a live prefetch count below
``PF_MSHR_CAP`` and a buffer line that no record holds. It needs no L1I way.
Its victim is chosen at allocation and held by the MSHR until it frees:

#. the lowest-numbered buffer line that is invalid and not held;
#. otherwise the tree PLRU choice among the lines not held.

The PLRU has 15 bits over 16 lines, reset to zero, and is walked like the L1I
tree (a bit of 0 sends the victim to the lower half of its subtree), taking
the other subtree when the chosen one has no line that can be taken. A touch
points every bit on the line's path away from it. The allocation touches its
victim, and every use touches its line (two touches in one cycle when both
lines of a block come from the buffer). A prefetch allocation waits in any
cycle with a use, so the tree never takes more than two touches in a cycle.

The beats of a buffer refill do not need the macro port, so they wait only
for the stability rule above. The first beat writes the line address, clears
the valid and used bits and writes its half. A buffer line that was valid and
unused when the first beat cleared it counts one ``PF_UNUSED``. The second
beat writes the other half and sets the valid bit when neither beat had an
error, the MSHR is not stale and no ``fence.i`` arrives in that cycle. A beat
with an error response writes no data. A stale MSHR writes nothing to the
buffer.

A demand that finds a buffer refill in flight merges into it as in variant F.
The MSHR becomes demand but still fills the buffer. The parked block wakes at
the last write and replays, and the replay takes the line from the buffer
and may start a move. An error on such a refill delivers an access fault as
for any demand MSHR. A demand MSHR that an abandoned block converts to the
prefetch class keeps its L1I way.

``fence.i``
~~~~~~~~~~~

``fence.i`` clears every valid bit of the buffer in the cycle it is accepted,
and every valid line that was unused counts as ``PF_UNUSED`` (up to 16 in one
cycle). The valid clear wins over a valid set in that cycle. The registered
fence makes every live MSHR and the move record stale in the next cycle,
records started in the fence's own cycle included (see "fence.i timing"). A
stale MSHR writes nothing to the buffer and holds no buffer line. The move
record writes nothing in the cycle after the fence and is freed at its end,
together with its way and buffer line. A ``fence.i`` between the two writes
of a move therefore leaves the victim way invalid (the first write cleared it
and the second is never made). A later fetch of the line misses and fetches
the line again from the L2. No move starts in the cycle after a
``fence.i``.

Interface with the prefetch engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine allocates through the miss unit's prefetch port (``pf_valid``,
``pf_line``, ``pf_set``, ``pf_crit``, ``pf_accept`` and ``pf_match``) in both
variants. In variant B ``pf_set`` is ignored, and ``pf_match`` is high, with
``pf_accept`` low, for a line that is valid in the buffer or held by any
record (MSHR or move, live or finished) other than a stale MSHR that the
prefetch can re-arm, so that the engine drops the line instead of trying it
again. A stale MSHR whose ID owes more than 5 beats also raises
``pf_match``. The engine's own ``pf_buffer_hit`` input is
therefore tied low, and the buffer is compared with ``pf_line`` in the cycle
of the request.

The buffer's first uses (0 to 2 a cycle) are added to the ``PF_USED``
events of the prefetched marks, and its valid unused lines cleared by a first
beat or by ``fence.i`` (0 to 16 a cycle) to the ``PF_UNUSED`` events. Both
pass through the event backlogs of the L1I like the events of variant F, and
a line used in the cycle of a ``fence.i`` counts as used only. A first beat
never retags a line that a packet uses in its cycle, because the beat waits
for that use. In
variant B the marks are never set, so every ``PF_USED`` and ``PF_UNUSED``
event comes from the buffer.

Decisions left open by the interface
------------------------------------

- A redirect restarts the fetch buffer with the target as its only entry. The
  flush rules guarantee that every block in F0 to F2 is younger than the
  redirected one, and the checker asserts that a redirect comes with a flush.
- A packet is withdrawn in the cycle a partial flush drops it. In the cycle
  of ``ftq_flush_all`` (a backend redirect or a fence) it may still be
  accepted, and delivery drops it one cycle later.
- An uncached line is fetched once per packet, so a block read twice from an
  uncached page issues two ARs.
- ``ic_demand_miss`` is registered, one cycle after the F2 lookup that
  allocated or merged.
- A merge into a prefetch MSHR changes its class. It counts as late
  (``pf_late``) only when the engine allocated the MSHR and no demand has
  merged into it before, because a conversion after an abandon returns such
  an MSHR to the prefetch class.

Tests
-----

Two small unit tests check parts of the L1I on their own against models
written from the notes:

- ``make test-icache_plru`` drives both update ports and the three reads of
  ``dmi_ic_plru`` with random sets from a range of four, so that both touches
  often name one set in one cycle, and compares every read with trees that
  take each touch at the end of its cycle, port a's first. A short reset
  comes in about one cycle in a thousand.
- ``make test-icache_events`` drives ``dmi_ic_events`` in variant F with
  F2 uses, first beats, last beats of prefetches, late merges and fence.i,
  and compares the event pulses and the mark count with marks kept by the
  rules of the prefetch note. It marks every line before a fence.i, uses two
  marked lines a cycle for 128 cycles, and retags ways that a packet uses in
  the same cycle. Pulses must never pass the model's totals, must reach
  them within the counting bound of the interface, and must equal them after
  the run. The backlog checker is bound.

``make test-icache_unit`` builds ``dv/unit/icache/tb_icache.sv`` with the bound
checkers and runs it in variant F, and ``make test-icache_unit_b`` runs the
same testbench in variant B (``ICACHE_SEED``, default 1, and ``ICACHE_CYCLES`` of
random traffic, default 20,000). Its stand-ins do only what the neighbouring
units can do:

- The ITLB walks one page at a time, port 0 first and port 1 only when port
  0 hits. A faulting or unmapped page faults through the one-entry fault
  register after its walk, and an eviction acts as an ``sfence.vma`` that
  makes a walk in flight stale. Reset empties it.
- The FTQ presents an override as the registered flush of the next cycle. It
  names a block handed over two or more cycles before and no older than any
  block handed over three or more cycles before, and only the same block can
  be named again in the cycle after. A predecode correction names the block
  whose packet was taken three cycles before. The port's redirect valid is
  high only in the cycle of a backend redirect. After reset the first request
  is entry 0.

The testbench also has PMP and PMA modules with one denied and one
uncached page, and an AXI L2 model with 14 to 40 cycles of latency, random
ARREADY and RVALID stalls, interleaved bursts, and SLVERR or DECERR on a
random beat with inverted data. Every packet is checked against a memory
model with a generation per line, which a ``fence.i`` bumps for the rewritten
lines, and against the fault expected for each line from the address map. An
access fault on a mapped line is accepted only once per error burst the L2
sent for that line. Both builds also bind the L1I reference model (see the
reference model note), which checks every packet, allocation, AR and
prefetch event, and in variant B the buffer contents, its replacement and the
moves. A model mismatch stops the run.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - redirect_beats
     - a redirect to a hitting block in the same cycle as the first R beat, at
       eight window offsets on a line and on a page crossing, half of them
       predecode corrections of a hitting block timed so that the beat meets
       the correction's read; the packet must be in F2 in cycle 2 (design
       review row 1)
   * - buffer_hit
     - variant B only: two lines prefetched into the buffer, then three
       checked redirects to a block crossing them; each redirect is in F2 in
       cycle 2, each line counts one first use, one line moves per use, and
       no AR is sent
   * - buffer_replace
     - variant B only, after a reset: 16 prefetches fill every buffer line, 12
       more replace lines three at a time, and demand fetches of the 28 lines
       must find in the buffer exactly the lines the reference model holds
       there (16 first uses and 12 ARs); the model must have seen all 12
       replacing prefetches find every line valid
   * - one_set
     - two prefetches and four demand misses to one set, abandoned by
       redirects, with interleaved bursts; a demand waits for a free way
       (review row 2, protocol tests victim_held and wake_on_resources)
   * - fence_in_flight
     - a demand and a prefetch in flight to lines that a ``fence.i`` rewrites;
       both lines must come back new with exactly one more AR each (review row
       6, protocol tests stale_then_demand and wake_on_free)
   * - protection
     - a PMP-denied line that misses (no AR, access fault), page crossings
       into uncached, denied, faulting and unmapped pages, three fetches of
       one uncached block (review row 9)
   * - merge, probe_beside_demand
     - a demand merging into a prefetch, and a prefetch of the line F2
       allocates in the same cycle; one AR each
   * - abandoned_merge
     - a demand miss that a redirect abandons to the prefetch class, a
       prefetch started on another MSHR, then a demand that merges into the
       abandoned miss; the merge is not late, the line gets one AR, and
       exactly one prefetch completion (the testbench's own prefetch) is
       signalled
   * - idle_lookup
     - a block crossing a page, fetched cold and then warm; in the 20 cycles
       after the pipeline drains, neither ITLB port looks up a page
   * - demand_first
     - prefetch ARs queued behind a held ARREADY, then a demand miss
   * - victim_after_hits
     - hits turn the PLRU back to the way of an abandoned miss, then a fifth
       line misses in the set
   * - stalled_lookup
     - a lookup held in F1 by predecode backpressure while its line fills
   * - held_retag
     - after a reset, four lines fill one set so that the tree points at the
       way of line A, and a packet of A waits for predecode while that way is
       retagged: by a prefetch refill in variant F (with a hit on another
       way between the prefetch and the packet, then a miss in the set and a
       ``fence.i``), by the move of the block ahead in variant B. The
       ``PF_USED`` and ``PF_UNUSED`` events of the phase must equal the
       reference model's, and the run fails unless a packet was taken after a
       retag of its way
   * - uncached_after_fault
     - a block crossing two uncached lines whose first burst returns SLVERR,
       followed by a block in the second line; the second line is requested
       twice
   * - redirect_storm
     - the prefetch cap filled, then three redirects to blocks that miss on
       both lines, of which the third finds every MSHR taken by the
       prefetches and the two abandoned blocks, then 24 back-to-back
       redirects to missing lines, every third a predecode correction of a
       hitting block that drops the miss behind it, with random and with
       constant ARREADY (review row 10)
   * - reclaim
     - the prefetch cap filled and 10 redirects to missing lines 4 cycles
       apart, with a 150-cycle L2, first with ARREADY low until all are
       parked and then with ARREADY high; each line is fetched again and
       checked, and the test fails unless MSHRs were reclaimed both before
       and after their AR
   * - reset
     - reset with a burst on the R channel, and the request of entry 0 in the
       first cycle after reset
   * - random
     - redirects, predecode corrections of 4% of the packets, override flushes
       (aimed at cycles in which they drop a block in F1 or F2, and the run
       fails when none does), ``fence.i`` with rewritten
       lines, ITLB evictions, forced prefetches, errors on 3% of bursts and
       predecode backpressure; ARREADY held high in the last quarter. The
       run counts the F2 lookups that a backend redirect drops and the MSHRs
       they allocate, which the miss checker requires to free without an AR.
       In
       variant B half of the forced prefetches are lines that demand fetches,
       so lines are used and moved, and the test fails when no line moves

Target 4 is measured from the F2 allocation of a demand MSHR to ARVALID with
its address. Cycles in which another AR waits for ARREADY, or an older demand
AR is accepted first, are counted separately and subtracted, and the test
fails when the rest exceeds 2 cycles. A miss whose block a redirect abandons
before its AR leaves the demand class and is no longer timed. Its AR is still
timed when it goes out in the cycle before the conversion. Results of
``make test-icache_unit`` for seed 1 with the default length (seeds 2 to 8 at
20,000 cycles, run from the same build, also pass with a worst of 2):

.. list-table::
   :header-rows: 1

   * - measurement
     - result
   * - demand ARs, random ARREADY
     - 916 ARs, worst 2 cycles after subtracting the cycles behind a waiting
       AR (worst 7 before), and 9 misses abandoned before their AR
   * - demand ARs, ARREADY held high
     - 203 ARs, worst 2 cycles
   * - MSHRs reclaimed by demand lookups
     - 17, 6 before their AR and 11 after
   * - redirects checked for cycle 2, with an R beat in cycle 0
     - 16 of 16

The bound checkers (``dv/checkers/dmi_icache_checker.sv``,
``dv/checkers/dmi_miss_checker.sv``) assert the packet handshake, the redirect
reaching F2 in cycle 2, no fetch read beside a refill write, the fetch buffer
order, nothing in flight behind a parked block, one hit way per line, no
PLRU touch or mark clear by a packet on a way retagged since its read, one MSHR
per line, one fill per way, the prefetch cap, AR stability and the lock, an AR
only on an ID whose outstanding beats are all owed by reclaimed requests, an
MSHR kept until its last beat unless reclaimed, the reclaim rules above,
RREADY low with a full beat buffer, no valid bit set by a stale MSHR, and
for a lookup that the registered flush drops, no AR from the MSHRs it
allocated, each of them free one cycle later, and its merges back in the
prefetch class. The move record is included in the line and way checks. For
the stale-record rule they assert that a fence comes with ``ftq_flush_all``,
that F2 is empty and nothing is accepted in the cycle after a ``fence.i``,
that nothing writes the L1I or the buffer in that cycle, that every MSHR live
at its end is stale and the move record is free, that a stale MSHR writes no
data, tag or buffer line, that the held ways are exactly those of the live records that
are not stale, that a lookup which can re-arm a stale MSHR of its line does,
and that a re-armed MSHR presents or owns its AR in the next cycle. For
variant B they also assert one record per buffer line and no move and
prefetch allocation in one cycle. ``dv/checkers/dmi_pf_buffer_checker.sv``
asserts that no line is valid twice in the buffer, that a lookup hits at most
one line, that a prefetch refill gets an unheld line and writes only a held
one, that a use reads a valid line, and that no line is valid in the two
cycles after ``fence.i``.

Proofs
------

``make formal-mshr`` proves ``dmi_miss`` at 2 MSHRs and a prefetch cap of 1,
unbounded by k-induction with the invariants that the formal note lists. The harness
(``dv/formal/mshr/mshr_formal.sv``) drives every input freely, with an L2 that
answers only outstanding ARs, returns the bursts of one ID in order, and draws
lines from four values in two sets. Lookups may reclaim, so reclaimed bursts
and drain counts are part of the proof. It proves:

- at most one MSHR per line;
- an AR only on an ID whose outstanding beats equal its drain count, no drain
  count above the beats outstanding, and an MSHR out of its data state only
  when its own burst has ended;
- no write, error or completion from a discarded beat;
- no valid bit set by an MSHR that a ``fence.i`` saw while it was live.

``make formal-mshr_b`` runs the same harness in variant B, with two buffer
lines, free move requests and a free buffer victim that is never held. The
move record counts in the one-record-per-line property, and it also proves
that no L1I valid bit is set by a move that a ``fence.i`` saw and that no
buffer line is made valid by an MSHR that a ``fence.i`` saw (unbounded as
well).

Each is also a concurrent assertion in the bound checker. Two one-line
mutants (allocation ignoring the line match, beats of stale MSHRs written)
were run by hand and each fails its property.

``make formal-fencei`` and ``make formal-fencei_b`` prove, on the whole L1I
with reduced arrays, that no packet delivers data of a line that was held
anywhere in the L1I at a ``fence.i``: every byte of the line delivered from
the cycle after the fence on comes from a burst whose AR was accepted after
it. A packet of the fence's own cycle was read before the fence and is
dropped by delivery. They also prove that the cycle after a fence has no
packet, no F2 lookup and no data, tag or valid write. Both are bounded (see
the formal note for the sizes and depths). The bound checker
``dmi_fencei_checker`` asserts the same in the unit tests for every line,
against the data of the bursts requested since the last ``fence.i`` or
reset.

Prefetch side
-------------

The prefetch engine (see the prefetch note) uses these parts of the L1I:

- The tag copy is read on its own port (``pf_probe_en``, ``pf_probe_set``),
  both even and odd macros at row set[7:1]. Every refill tag write goes to
  both copies. ``ic_probe_done`` is low in every cycle in which a tag write
  is due (a first beat at the head of the beat buffer or a move's first
  write), also when a redirect read holds the write back, so that the probe
  does not wait on the redirect port.
- ``dmi_ic_valid`` has a third read port, so the probe samples the valid
  bits of its set in the cycle of its tag read.
- Requests enter the miss unit on ``pf_valid``, ``pf_line``, ``pf_set`` and
  ``pf_crit``. ``pf_accept`` allocates or re-arms an MSHR in that cycle.
  ``pf_match`` says that some record already holds the line and cannot be
  re-armed by it, and the engine then drops it. Acceptance takes the free
  MSHRs from the state registers, so MSHRs that a dropped lookup allocated
  still count as taken in the cycle they are freed, and no prefetch is
  accepted in that cycle.
- The miss unit keeps two bits per MSHR. Origin is set when the engine
  allocated it. Untouched is set with origin and cleared by the first demand
  merge, and a later conversion back to the prefetch class leaves it clear.
  A merge of a lookup that the registered flush drops is undone in the next
  cycle, untouched included.
  ``pf_done`` is the last beat of an MSHR with origin set leaving the beat
  buffer, and ``fill_prefetch`` says that the beat being written belongs to
  an untouched MSHR, including a merge in that cycle.
- ``dmi_ic_mark`` holds the prefetched mark of every line and the number of
  marked lines. The events built from it are listed in the prefetch note.
  Like the valid bits, its mark and clears are written into the array one
  cycle late, and every read applies the registered writes of its line. The
  count register also takes the registered mark and clears, and the count is
  read as the register plus them. The marks and the count therefore read the
  same as with an immediate write, and the late eviction clear ends on a
  flop.
- The victim's mark is read when its MSHR is allocated (the F2 sets for a
  demand miss, ``pf_set`` for a prefetch) and kept in the MSHR. A use of the
  line clears the kept mark as it clears the line's own, and ``fence.i``
  clears every kept mark. No fill can mark the victim while the MSHR holds its
  way, so at the first beat the kept mark equals the line's mark. The
  eviction takes its ``PF_UNUSED`` event and the count's clear from the kept
  mark, so neither waits on the refill write decision. A use in the cycle of
  the eviction clears the kept mark first, and the line counts as used only.
