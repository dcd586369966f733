L1 instruction cache and miss unit
==================================

The L1I (``dmi_icache``) holds 64 KiB in 4 ways of 256 sets with 64-byte
lines. It is indexed by virtual address bits 13:6 and tagged with the
physical page number. Each way keeps its line as two 32-byte halves in two
data macros (``dmi_ic_data``), so a window that crosses a line reads the
upper half of set s and the lower half of set s+1 in one cycle. Tags sit in
even and odd macros (``dmi_ic_tags``) so that both sets of a crossing window
are read together, and a second tag copy, written by every fill, serves the
prefetch engine's probes. Valid bits (``dmi_ic_valid``) and the tree PLRU
bits (``dmi_ic_plru``) are flops. The miss unit (``dmi_miss``) holds the
MSHRs, picks victims, drives the AXI4 read port and writes refills through a
beat buffer (``dmi_ic_beat_buf``). ``dmi_icache`` keeps the redirect read,
the registered drop and the wiring between these modules:

============================  ==============================================
module                        contents
============================  ==============================================
``dmi_ic_fetch_buf``          fetch buffer, flush search, read pointer
``dmi_ic_pipe``               F0 read, F1 translation, walk cancel, F1 and F2
                              registers
``dmi_ic_arrays``             valid bits, tag and data macros with their
                              fetch, probe and fill ports
``dmi_ic_f2``                 F2 lookup, translation and faults per line, F2
                              outcome, packet, prefetch buffer uses,
                              prefetch yield
``dmi_ic_park``               park, wake and abandon of the head block,
                              sticky faults, registered protection result
                              (in ``dmi_ic_f2``)
``dmi_ic_window``             F2 window select from the ways, the prefetch
                              buffer and the uncached line buffers
``dmi_ic_refill``             miss unit, variant B prefetch buffer, prefetch
                              events
``dmi_ic_events``             prefetched marks and the used, late, unused,
                              issued and done pulses
``dmi_miss_mshr``             MSHR fields, state decode and next state
``dmi_miss_convert``          abandon register, conversion of abandoned
                              demand MSHRs (in ``dmi_miss_mshr``)
``dmi_miss_ar``               AR select and the lock that holds an AR until
                              accepted (in ``dmi_miss_mshr``)
``dmi_miss_alloc``            line match, free and reclaimable MSHRs, demand
                              and prefetch allocation, buffer lines held by
                              records, record of a dropped lookup, victims'
                              prefetched marks
``dmi_miss_victim``           held ways, victim choice, PLRU ports (in
                              ``dmi_miss_alloc``)
``dmi_miss_origin``           origin and untouched bits (in
                              ``dmi_miss_alloc``)
``dmi_miss_beat``             beat buffer, drain of owed beats, refill writes
                              to the L1I and the prefetch buffer
``dmi_miss_uncached``         the two uncached line buffers (in
                              ``dmi_miss_beat``)
``dmi_miss_move``             move record of variant B
============================  ==============================================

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
     - macro outputs, ITLB lookup of the first page and of the second when the
       block ends on it, rotation of each way's 64-byte view by the window
       offset
   * - F2
     - tag compare on the physical pages, way and line select, PMP and PMA
       checks, packet to predecode, or park and MSHR allocation on a miss

A redirect transferred in cycle 0 reads the macros in cycle 0 and drives its
packet from F2 in cycle 2. The read is launched from the port. Whenever
``s_redirect_valid`` is high, the read address is ``s_redirect_target``, and
when the FTQ's ready (``ftq_redirect_ready``) is high too, F0 reads there,
loads F1 and every refill and move write waits in the beat buffer. A
redirect held with the ready low is not read. F0 then reads nothing else,
because the FTQ offers no block and no predecode correction while a redirect
waits. Otherwise a predecode correction (``ftq_f0_pdr``) is read at
``ftq_f0_read_start``. The macro address never waits on the ready, and the
read enable and the write decision wait only on the ready's compare of the
index with a register, not on the FTQ's arbitration. The read of
the head block in the cycle after its park ends (``replay_read``) also holds
every refill and move write back for that cycle. Any other read waits for
every refill and move write.

What a backend redirect or fence does in its own cycle and the next is given
in Backend redirect timing in the interface specification. In the L1I, only
the macro read, the write yield, the fetch buffer restart and the F1 and F2
valid bits see ``ftq_flush_all`` in its cycle. F2's lookup and packet do not,
and the registered ``flush_all_reg`` drops F2's block one cycle later:

- The miss unit keeps the allocated and merged MSHR masks of each lookup for
  one cycle. With ``flush_all_reg`` high it frees the allocated MSHRs
  instead of checking them and returns the merged ones to the prefetch class
  and to untouched. No prefetch is accepted in that cycle.
- A park made by the lookup, or one already active, is abandoned. Its
  ``DEMAND_MISS`` pulse and that cycle's ``MISS_STALL`` are not counted.
- A walk request set up by the block in F1 is withdrawn in its first cycle.

F2 flops hold the four rotated way windows (1,024 bits) and the eight tags
rather than the raw macro outputs (2,048 bits), so the F2 line select only
picks, per halfword, the hit way of the first or the second line.

Block end
~~~~~~~~~

Every block reaches the L1I with its exit offset ``e``, and it ends at
``start + 2 * (e + 1)`` (a full window for ``e`` = 15). The macros always read
the 32-byte window, but only a block that ends past its first line needs its
second line, and only one that ends on the next page needs the second page.
A block that ends in its first line hits when that line hits. Its second
line is not looked up for allocation, is not fetched uncached, makes no PLRU
touch or buffer use and reports no fault. A 32-bit instruction that starts in
the last halfword of the first line and belongs to the block has its last
halfword, and so the block's end, in the second line.

A block that starts in its first line's last halfword with its exit there
(``e`` = 0) needs the second line only when the instruction there is 32 bits
long. F2 takes the length bits of that halfword from each way's window, the
prefetch buffer line and the uncached line buffers beside the hit compare, so
the choice costs no level after it. While the first line misses the length
is not known, and both lines are looked up. F1 cannot see the bytes, so it
looks up the second page of such a block at a page end whatever its
instruction, and keeps its walk.

.. list-table:: Where the exit offset comes from
   :header-rows: 1

   * - block
     - F0 and F1
     - F2 and replays
   * - read from the FTQ
     - ``ftq_f0_offset``, the entry's offset or P1's on the bypass
     - the same
   * - redirect target or predecode correction
     - 15, because P1 predicts the block only in cycle 1
     - P1's exit (``ftq_target_offset`` with ``ftq_target_exit_valid`` in
       cycle 1), or 15 when P1 did not write the entry in cycle 1
   * - any block, after a P2 or P3 override of its entry
     - the override's exit (``ftq_ovr_offset``) from the cycle after the
       override
     - the same

The fetch buffer keeps the offset with each block. The head entry takes P1's
exit in the cycle after a redirect, and every entry, F1 and F2 take the exit
of an override that names their block, in the cycle after the override
(``ftq_ovr_valid``, ``ftq_ovr_ptr`` and ``ftq_ovr_offset`` are FTQ
registers). F2 uses the new exit in that cycle. A read from the buffer in that
cycle takes it too. So a replay after a park uses the latest exit.

When the first page hits, ``ic_tlb_cancel`` withdraws in cycle t + 1 the walk
that the second page of the block looked up in F1 in cycle t started, the way
a flushed block's walk is withdrawn, when P1's exit or an override of cycle t
+ 1 ends the block on its first page. The walk of a redirect target's second
page is always withdrawn, because P2 can end the block on its first page only
in cycle 2 and its override reaches the L1I in cycle 3. A target that starts
in its line's last halfword keeps it. The terms come from registers.

An override that moves the exit past the first line sends a block that was
not handed over whole back to fetch (see Refetch in the FTQ note). F2 reports
from registers in the next cycle whether the packet it handed over was whole
(``ic_whole_valid`` and ``ic_whole_ptr``): a window in one line, a faulting
first line, a needed second line, or a second line that hit in the ITLB,
passed PMP and PMA and was found in the L1I, the prefetch buffer or an
uncached line buffer. The second line's data goes into the packet whenever
that line is available, needed or not.

A lookup in cycle t that looks up a block's second line is undone for that
line in cycle t + 1 when an override of the block's entry, seen in cycle t +
1, ends the block in its first line (``lk_drop_hi``). The miss unit frees an
MSHR that the line allocated before its protection check and AR, as for a
lookup that the registered flush drops, and undoes a merge or re-arm of it.
No prefetch is accepted in that cycle. A park on that line then ends with
the MSHR's free, and the block's replay uses the new exit.

Short target packet
~~~~~~~~~~~~~~~~~~~

A redirect target reaches F2 in cycle 2 with P1's exit, while P2 can move
that exit into the first line in the same cycle and its override reaches the
L1I in cycle 3. So that such a block does not wait on a line or page its
final exit may not need, F2 hands a redirect target over without its second
line when the first line is present and not faulting, the second line has no
ITLB fault, and the second line misses or its page was not translated. The
packet leaves with ``ic_pkt_whole`` low. When the exit still lies past the
first line, delivery ends the block at that line's end (see Short packets in
the delivery note), and the next block, fetched from the line end, finds the
second line or makes the walk. This applies only to the block's first F2
lookup after its redirect read, and not to a block that starts in its line's
last halfword with a 32-bit instruction there. A replay after a park and a
block read from the FTQ wait for the second line.

A translated second line that misses is looked up in that same F2 cycle
(cycle 2), with the packet, so that its AR follows by cycle 4 as the
interface requires. The lookup allocates, merges or re-arms as a parked
block's would, pulses ``ic_demand_miss`` and takes the prefetch yield, but no
park waits on it and it sets no sticky fault, because its block has left F2.
When P2's override in cycle 2 ends the block in its first line, the lookup
is undone in cycle 3, before the AR. The block fetched from the line end
merges into the MSHR or finds the line filled. An uncached second line binds
an uncached line buffer in cycle 3. The packet of the block fetched from the
line end takes it, and any earlier packet or a flush of the head block
empties the buffer, in which case the line is fetched again.

Fetch buffer and replay
-----------------------

Blocks accepted from the FTQ wait in a 4-entry fetch buffer until F2 hands
them to predecode. ``ic_f0_ready`` is high while the buffer has room and
depends on nothing in F1 or F2. F0 reads the entry at the read pointer, or
the request on the port when no entry is waiting. A block other than a
redirect is read in the first cycle with no redirect read, ``ftq_flush_all``
or ``fence.i``, no active park, room in F1 (F1 empty, F2 empty or
``dl_pkt_ready`` high) and no refill write to the macros, except that the
read in the cycle after a park ends makes the writes wait. A read also goes
ahead in the cycle of ``ftq_partial_flush`` (raised one cycle late with the
override's new request) unless the entry it would read is flushed.

A block in F1 that ``ftq_partial_flush`` names raises no ``ic_tlb_valid``.
For the block that was in F1 one cycle earlier, whose ITLB miss may already
have set up a walk, the icache keeps the F1 pointer for one cycle and raises
``ic_tlb_cancel`` when the partial flush names it, when ``flush_all_reg``
or the registered ``fence.i`` is high, or when its exit, a redirect target
or an override leaves its second page unneeded (see Block end). The ITLB withdraws the request before
``m_tlb_req_valid`` rises. These terms come from registers. A block in F2 is
never younger than an override of its cycle, so no MSHR, PLRU update or mark
write is made for a block that an override drops.

F2 decides hit or miss on the tags, valid bits and data read at F0, so a
packet may carry a copy that a refill has since replaced (see the register
port in the interface specification for how it counts). F1 and F2 keep a
mask of the ways of both sets that a first beat or a move's first write
retagged from the cycle after the read (``f1_retag_reg``, ``f2_retag_reg``),
and a line that hit such a way makes no PLRU touch and clears no mark. A
retag in the handshake cycle is not in the mask.

When the block in F2 cannot be delivered, it parks: the read pointer returns
to it, the block in F1 and the read launched in that cycle are dropped, and
all are read again from the buffer once the park ends. Only the head block
can allocate MSHRs, and no request to the FTQ is repeated. Each missing line
is decided on its own in the same F2 cycle, and the block parks until every
condition is met.

.. list-table:: Lookup of one line in F2
   :header-rows: 1

   * - the line finds
     - outcome, and what the block waits for
   * - an ITLB miss
     - no line of the block allocates; ``tlb_walk_done`` (or one seen while
       the block was in F1 or F2)
   * - a miss, and a live MSHR that is receiving data and not stale
     - merge (the MSHR becomes demand); its last write
   * - a miss, and a stale MSHR, an unheld way in its set, at most 5
       beats owed on its ID and no waiting beat that a re-arm would make
       current (see fence.i timing)
     - re-arm it; its last write
   * - a miss, and a stale MSHR that cannot be re-armed, or an MSHR that has
       finished writing
     - no allocation; that MSHR to free
   * - a miss, no MSHR, a free or reclaimable MSHR and an unheld way
     - allocate, reclaiming when no MSHR is free; its last write
   * - a miss, no MSHR, and no free or reclaimable MSHR or no unheld way
     - any MSHR to free or become reclaimable
   * - a miss of a line that a refill or move made valid in its set after
       the block's F0 read (replay mark)
     - that line neither allocates nor merges; the block's other line is
       decided as usual, and with nothing else to wait for the block replays
       at once

The replay mark of the last row is kept per line. It exists because F2
decides on the valid bits read at F0. A line made valid after the read is
missing in F2, and once its MSHR or move record has freed (three cycles
after the last write) nothing else stops a lookup from allocating a second
MSHR and a second copy of the line in another way. A line is marked only for
a write of that line:

- A valid bit set in a way that still has the tag read at F0 is kept in a
  mask (``f2_fresh_reg``), and F2 compares that tag with the line's
  physical page, beside the hit compare.
- A valid bit set in a way retagged after the read keeps the written tag
  (``fill_tag``) for that way in F1. The first F1 cycle writes none,
  because the retag and the set are two writes, so in that cycle the
  registers still hold the block that has just entered F2, and F2 compares
  the kept tags with the line's physical page in its first cycle
  (``f2_retag_mark``), kept in ``f2_dirty_reg`` while the block waits. The
  compare uses the page that F2 looks up, so this holds also for a block
  held in F1 while its page is walked.
- A retag after the valid bit was set clears the way from the mask and
  drops its kept tag, because the line has left the way.

The mark covers the cycles from the one after the F0 read to the one before
the F2 lookup. A valid bit set in the F2 cycle is covered by the MSHR, which
is still receiving data then, and a block held in F2 is ready and is not
looked up again. A ``fence.i`` or stale record sets no valid bit. A marked
line does not count as a miss. A block with a line to allocate or merge
beside a marked line pulses ``ic_demand_miss`` and parks on that MSHR as
usual. A block whose only missing lines are marked does not pulse
``ic_demand_miss``, parks for one cycle and is read again, and that read
holds back the refill and move writes of its cycle, so prefetch refills
never delay a replay.

A miss is detected in the first F2 lookup of its block (cycle 2 for the
target of a backend redirect transferred in cycle 0). Every missing line
that is not marked is decided by this table in that lookup, so a line that
allocates presents its AR by the rules of Refill timing. A marked line hits
on its replay. For a block that was not held in F1, such as a redirect
target, the write came in the cycle after the read and the replay reads in
the third cycle after the write. The line's record held its way until then,
so no other line has been written to it, and no write takes the port in the
replay's cycle.

The miss unit registers each MSHR that frees (after its done state or on a
denial), the move record's release and each MSHR that becomes reclaimable,
and the park wakes from these registers one cycle after the free. No free is
missed, because the lookup that parks in cycle t reads MSHR states, the
reclaimable mask, held ways and the move record from registers that show
every free up to cycle t-1, and the park reads the frees of cycle t on.

The first line takes the lowest-numbered free MSHR. The second takes the
highest-numbered free MSHR when the first allocates in the same cycle, and
the lowest otherwise. A replay is a fresh lookup, with a fresh mark. A flush
that drops the parked block abandons it, and its MSHRs become prefetch MSHRs
even past the cap.

A flush drops the head block when one compare finds the head entry younger
than ``ftq_partial_flush_ptr``, and one cycle after ``ftq_flush_all``. The
search over the whole buffer only feeds the tail and read pointers. The miss
unit registers the abandon with the parked block's MSHR mask and converts its
busy demand MSHRs in the next cycle, so a backend redirect in cycle t
converts them in cycle t+2. In the cycle between, an abandoned MSHR still
competes as a demand miss for the AR channel.

Faults
------

A line is faulting when the ITLB reports a fault, when PMP or PMA deny
execution, or when its demand fill returned SLVERR or DECERR, and a faulting
line is never fetched. ``ic_pkt_fault_hi`` and the bytes of the second line
are undefined whenever ``ic_pkt_fault_lo`` is not ``NONE``, and
``ic_pkt_fault_hi`` is ``NONE`` and the bytes of the second line are
undefined when the block does not need its second line (see Block end) and
that line was not present, which ``ic_pkt_whole`` low tells delivery. After an ITLB or
error fault on the first line the second is not looked up and
``ic_pkt_fault_hi`` is ``NONE``. After a PMP or PMA denial of a first line
that hits, the second is looked up as usual.

PMP and PMA are checked in F2 on both physical lines. A hit carries the
result in the same cycle. A miss allocates on the tag miss and MSHR match
alone, and the registered check reaches the MSHR in the next cycle: a denied
line frees its MSHR with no AR and sets a fault for that line of the head
block, which replays and delivers it. An error response sets the same fault
at the MSHR's last write, but only for a head block parked on that MSHR in
that cycle that allocated or merged earlier. Any other block replays, misses
and allocates again. A stale MSHR reports no error. The faults are cleared
when the head block leaves the buffer.

PMA regions are compared by 4 KiB page (base <= page < limit). The
lowest-numbered valid region that contains the page gives the executable and
cacheable bits, and a page in no valid region is neither.

Uncached fetch
--------------

A line that PMA marks executable and not cacheable is found one cycle after
its MSHR was allocated. The MSHR then releases its way, issues its AR as an
uncached fetch and writes its beats into one of two uncached line buffers,
which F2 treats as a hit source. Both belong to the head block. They are
emptied, and a burst on its way is dropped, when the head block leaves the
fetch buffer, on ``ftq_flush_all`` and on ``fence.i``, so every fetch of an
uncached line reads memory again and a block read twice issues two ARs.

An uncached MSHR is matched by lookups until its done cycles end, like any
other. A later head block that misses the line while a burst dropped in this
way is still in flight therefore merges into that MSHR, wakes at its last
write, waits for it to free and then allocates its own MSHR and AR.

MSHRs
-----

.. list-table:: MSHR fields
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, check (protection result due), AR, data, done (two cycles after
       the last write)
   * - line
     - physical line address (bits 55:6), the only match key
   * - set, way
     - where the fill goes, fixed at allocation
   * - critical half
     - half of the window start, sent first
   * - demand
     - class, cleared when an abandoned block's MSHR joins the prefetch class
   * - stale
     - set by the registered ``fence.i``, or in variant B by a use of its
       buffer line before it is done; drains its beats, writes nothing,
       holds no way or buffer line
   * - generation
     - 2-bit count of re-arms, stored with every beat it accepts
   * - beat taken (``rbeat``), both taken
     - beats of its own burst accepted; such an MSHR is not reclaimed
   * - drain count (per ID)
     - beats owed by reclaimed requests on the ID, 0 to 7
   * - uncached, slot
     - uncached fetch and its line buffer
   * - error, first beat
     - refill progress
   * - marked
     - the victim's prefetched mark (variant F)

A way is held by every live MSHR of the set that is not stale (check, AR,
data or done), except an uncached MSHR after its check cycle. A denied MSHR
holds its way only in its check cycle.

Nothing reads the line, set and way of a free MSHR, so every free MSHR loads
them in every cycle, from F2's lookup while F2 holds prefetches back and from
the prefetch request otherwise. The lookup line that each MSHR would take is
formed from the candidates and matches while F2 still compares. F2's lookup
fire then gates only the state and class bits and the load of a reclaimed or
re-armed MSHR, one gate ahead of the line and set multiplexers.

A prefetch takes the lowest-numbered free MSHR. It needs two unheld ways, a
free MSHR and a live prefetch count below ``PF_MSHR_CAP``. It updates the
PLRU on the second port, so it waits in any cycle with a demand lookup or a
hit on a block's second line, in the cycle after a ``fence.i``, in the cycle
that converts abandoned MSHRs and in the cycle in which the registered flush
drops a lookup. The lookup and hit terms are taken from F2 before its
flushes, so a prefetch also waits when a flush drops that block.

Reclaim and drain
~~~~~~~~~~~~~~~~~

The live prefetch count includes converted demand misses and a conversion is
never refused, so twelve prefetches and two abandoned blocks can fill all 16
MSHRs (the case of ``top_t4_prefetch_busy``). A demand lookup then reclaims MSHRs of the prefetch class by the rule
of the AXI4 read port in the interface specification. A registered mask,
computed at each edge from the next state, marks the MSHRs in the AR or data
state of the prefetch class (stale or not) with no beat of their own burst
taken and at most 5 beats owed on their ID (``DRAIN_W`` is 3, so a reclaim
never overflows the count). A prefetch allocation never shares a cycle with
a demand lookup, and a lookup never reclaims an MSHR that it re-arms, so the
lookup only clears mask bits (the MSHR whose AR is on the channel, and any
whose line equals either line of the lookup) and picks among three drain
counts (unchanged, after a reclaim, after a re-arm). Neither the R channel,
F2's tag compare nor ``s_redirect_valid`` selects the allocated index.

The two candidates are the lowest and highest free MSHR, or with fewer than
two free, the free one and then the lowest reclaimable one, or the lowest
and highest reclaimable ones. A reclaimed MSHR is allocated to the demand
line at once with a new victim way:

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

A beat accepted while its ID owes beats, or on the ID of an MSHR reclaimed
after its AR in that cycle, is marked in the beat buffer and the count drops
by one. At the buffer head a marked beat is popped without the write port and
without waiting for a redirect read. A lookup is left short only when 15 or
16 MSHRs (for two lines or one) cannot be reclaimed. An MSHR freed after a
dropped lookup keeps its drain count, so its next AR follows the owed burst.

fence.i timing
~~~~~~~~~~~~~~

The cycles of a ``fence.i`` and the re-arm of stale MSHRs are given in the
fence port of the interface specification. In cycle t the fence clears the
L1I valid bits, the prefetched marks, the prefetch buffer's valid bits and
the uncached line buffers, and its ``ftq_flush_all`` empties the fetch
buffer, F1, F2 and the prefetch engine's stages. Everything that decides
about records takes the fence from ``fencei_reg`` in cycle t+1, so the fence
port stays off F2's lookup and the MSHR next state. In cycle t+1
``fencei_reg`` marks every live MSHR stale, frees the move record at the end
of the cycle, holds back prefetch acceptance and makes every record count as
stale for every write. From cycle t+2 the stale bits alone stop the writes.

The same re-arm applies in variant B to a prefetch refill that a use of its
buffer line made stale (see Use, moves and counters). A re-armed MSHR takes
a victim, touches the PLRU, clears its stale bit and takes the class,
critical half and protection slot of the new request, as an allocation
would. When the stale AR was accepted, the MSHR goes to the check state
(demand) or AR state (prefetch), the beats not yet received are added to the
drain count and the 2-bit generation steps. A beat of the stale request
still in the beat buffer carries the old generation and leaves without
writing. A beat waiting behind a write that a redirect read or a waiting
packet holds back can be overtaken by several re-arms, because a use makes
a refill stale without a ``fence.i``. Such a re-arm therefore waits while a
beat of the MSHR's ID that is not marked to drop carries the generation the
step would give, that is a beat three re-arms old. The miss unit compares
every beat buffer entry's ID and generation with the MSHR's from registers,
beside the drain count, so the check adds nothing to the lookup path. A
re-arm by a dropped lookup is undone like an allocation when it presented a
new AR, and like a merge when it kept the stale AR. A prefetch re-arm needs
the cap and two unheld ways (variant F) or a buffer line (variant B), but no
free MSHR.

Replacement
-----------

Each set has a tree PLRU of three bits, reset to zero.

===  ======================  ======================
bit  0                       1
===  ======================  ======================
0    victim in ways 0 and 1  victim in ways 2 and 3
1    way 0                   way 1
2    way 2                   way 3
===  ======================  ======================

The victim follows the tree among the unheld ways, taking the other pair or
way when the chosen one has none unheld. Invalid ways are not preferred. A
touch points the bits on the way's path away from it (way 0 or 1 sets bit 0
and sets bit 1 to the other way, way 2 or 3 clears bit 0 and sets bit 2 to
the other way) and takes effect at the end of its cycle. Touches are
registered and written one cycle late, and every read applies the registered
touches of its set, so the replacement equals that of an immediate write.

.. list-table:: PLRU touches
   :header-rows: 1

   * - event
     - touch
   * - allocation in F2
     - the victim, in the allocation cycle
   * - packet handshake (``ic_pkt_valid`` and ``dl_pkt_ready``)
     - the hit way of each line taken from the L1I, also when PMP or PMA
       deny it, also in the cycle of a redirect or fence that drops it
   * - line from an uncached buffer, line with an ITLB or error fault, the
       second line after such a fault in the first
     - none
   * - line whose hit way was retagged after the F0 read, before the
       handshake
     - none
   * - block held, parked, replayed or flushed
     - none until its packet is accepted

Two demand touches never meet in one set. A variant F prefetch allocation
can meet a hit on a block's first line in the same set. Its victim is chosen
before the hit, and the victim's touch applies after the hit's, so the
prefetched way ends as most recently used.

Refill timing
-------------

The AR is chosen combinationally from the MSHRs in the AR state, or in the
check state whose registered protection result passes, demand first and then
lowest index, and is held until accepted. A demand allocation in cycle t is
on the channel in cycle t+1 and the block's second line in cycle t+2, unless
``flush_all_reg`` frees it. A stale MSHR still issues its AR and drains both
beats unless its check denies the line or a re-arm adopts the AR.

R beats enter a 4-entry beat buffer, and RREADY is low while it is full.
Beats are written in arrival order, one per cycle, at the earliest in the
cycle after acceptance. A write to the macros waits in any cycle with a
redirect read or a read after a park, while a stale or uncached beat never
waits. The first beat writes the tag (both copies), clears the victim's valid
bit and writes its half. The second writes the other half and sets the valid
bit unless either beat had an error, the MSHR is stale or a ``fence.i``
arrives in that cycle. A beat with an error writes no data. The tag write
data is chosen from registers, so only the write enables wait on the redirect
port. Valid clears and sets are registered and every read applies them, as
for the PLRU.

An MSHR whose last beat is written in cycle w is done in cycles w+1 and w+2,
where lookups still match it and its way stays held, and is free from w+3,
four cycles after the R handshake of its last beat at the earliest. A
reclaimed MSHR is reused in the cycle after the reclaim, while its ID may
still owe a burst.

Prefetch buffer and moves (variant B)
-------------------------------------

In variant B every prefetch is refilled into ``dmi_pf_buffer`` instead of
the L1I. The buffer holds 16 lines, fully associative on the physical line
(bits 55:6). Each line has a valid bit, a used bit, a pending bit, the L1I
set of its latest use and its address in flops, and its data in a flop array of 32 rows of 256 bits (one half per row,
written whole), with one write port for refill beats and three read ports
(the two lines in F2 and the move). Variant F has none of this.

Lookup in F2
~~~~~~~~~~~~

F2 compares both physical lines with all 16 buffer lines beside the tag
compare. The buffer is read live in F2, while the L1I state comes from the
F0 read. Each line takes its data from the first source that holds it: the
L1I hit way, the buffer, then an uncached line buffer. A buffer hit is
rotated in F2, so a redirect to it also reaches F2 in cycle 2. Protection
and faults apply as for an L1I hit.

Because the packet must stay stable while ``dl_pkt_ready`` is low, a refill's
first beat into a buffer line and a move's release of it wait while the
block in F2 takes that line and its packet is not accepted (see Where
requests meet in the interface specification).

Use, moves and counters
~~~~~~~~~~~~~~~~~~~~~~~

A buffer line is used when a packet that took it is accepted, for each line
on its own, also when PMP or PMA deny it, and not for a line skipped after a
first-line fault. The first use since its refill sets the used bit and counts
one ``PF_USED``. A line whose refill a demand merged into arrives used and
counts neither ``PF_USED`` nor ``PF_UNUSED``.

Every use also sets the line's pending bit and records the set of the
lookup. A pending line stays in the buffer until its move releases it or
``fence.i`` clears the buffer, so a used line always ends in the L1I:

- A pending line is never a buffer victim.
- A prefetch MSHR that already holds the line as its victim and has not
  reached the done state is made stale in the use cycle, and its first beat
  waits in that cycle (the beat gate takes the lines of the accepted packet
  beside those of a waiting one). From the next cycle it writes nothing and
  holds no buffer line. A later demand or prefetch for its line re-arms it
  as after a ``fence.i`` (see fence.i timing), so a demand miss of that line
  presents its AR by the rules of Refill timing while the stale burst is
  still owed.

A use starts a move at once when the move record is free, the L1I set has a
way no MSHR or move holds, no record (live, finished or stale) holds the line
and no prefetch MSHR holds the buffer line. The first line is tried first.
Otherwise the line is still delivered and moves from its pending bit.

The buffer registers the lowest pending line each cycle, and the move record
starts from it in the next cycle when the line is still pending, the record
is free, no ``fence.i`` was registered, the line's set has an unheld way and
no record holds the buffer line, and the cycle has no buffer use, demand
lookup, second-line hit or prefetch allocation (``pf_yield`` and the
prefetch take). The set is looked up on the third PLRU read port and held-way
compare, which the prefetch side of variant B does not use, and the victim is
touched on the second update port, after a hit's touch in the same set and
cycle, so the moved way ends as most recently used. At most one move starts per cycle, so a
block whose two lines come from the buffer moves its first line on the use
and its second line from the pending bit once the first has been released.
A refill beat never waits for a move beyond the use cycle, and a pending
move waits only on records and cycles that end without it, so the two cannot
deadlock.

.. list-table:: Move record
   :header-rows: 1

   * - field
     - meaning
   * - state
     - free, write (half 0, then half 1), done (two cycles after the last
       write)
   * - line
     - physical line, matched by F2 lookups and prefetch allocation
   * - set, way
     - L1I victim, chosen and touched in the start cycle like a demand
       allocation
   * - buffer line
     - the line it reads, held until the record frees

A move started in cycle t, from a use or a pending line, writes half 0 in cycle t+1 and half 1 one cycle
later at the earliest. The macro port takes, in priority order, a redirect's
F0 read or the read after a park, the beat buffer head when it writes the
L1I, the next move write and any other F0 read. The first write writes the
tag (both copies), clears the victim's valid bit and writes half 0. The
second writes half 1 and sets the valid bit unless ``fence.i`` arrives in
that cycle. The record frees at the end of its second done cycle and then
clears the buffer line, so a block whose F0 read missed the new valid bit
still hits in the buffer (a redirect to it is delivered in cycle 5). The
release waits while a packet waiting for predecode takes the line. Until it
frees, the record holds its way and buffer line and matches its line: a
missing line in F2 waits for it and then replays, and the engine drops the
line.

Prefetch refills
~~~~~~~~~~~~~~~~

A variant B prefetch needs a free MSHR, a live count below ``PF_MSHR_CAP``
and a buffer line that no record holds and that is not pending, but no L1I
way. Its victim is the lowest-numbered invalid unheld line, otherwise the
PLRU choice among the lines that are neither held nor pending. The PLRU has 15 bits over 16 lines, reset to zero, walked like the
L1I tree (0 sends the victim to the lower half). The allocation touches its
victim and every use its line, and a prefetch allocation waits in any cycle
with a use, so the tree takes at most two touches a cycle.

Buffer beats do not use the macro port. The first beat writes the address,
clears the valid and used bits and writes its half, and counts one
``PF_UNUSED`` if the line was valid and unused. The second writes the other
half and sets the valid bit under the same conditions as an L1I refill. A
demand that merges into a buffer refill makes the MSHR demand, and the
replay takes the line from the buffer and may move it. An error delivers an
access fault as for any demand MSHR. A demand MSHR converted to the prefetch
class keeps its L1I way.

``fence.i`` clears every buffer valid and pending bit in its cycle, and each
valid unused line counts ``PF_UNUSED`` (up to 16 in one cycle). A fenced
line is therefore never moved. A ``fence.i`` between the
two writes of a move leaves the victim way invalid, so a later fetch reads
the line from the L2. No move starts in the cycle after a ``fence.i``.

Prefetch side
-------------

The prefetch engine (see the prefetch note) uses these parts of the L1I:

- The tag copy is read on its own port (``pf_probe_en``, ``pf_probe_set``),
  both macros at row set[7:1]. ``ic_probe_done`` is low in every cycle in
  which a tag write is due (a first beat at the head of the beat buffer or a
  move's first write), also when a redirect read holds the write back.
- ``dmi_ic_valid`` has a third read port for the probe's set.
- Requests enter on ``pf_valid``, ``pf_line``, ``pf_set`` and ``pf_crit``.
  ``pf_accept`` allocates or re-arms an MSHR in that cycle, and ``pf_match``
  says a record holds the line and cannot be re-armed, so the engine drops
  it. Acceptance uses the registered free state, so MSHRs freed after a
  dropped lookup still count as taken in that cycle.
- In variant B ``pf_set`` is ignored, and ``pf_match`` is high with
  ``pf_accept`` low for a line that is valid in the buffer (compared with
  ``pf_line`` in the cycle of the request) or held by any record other than
  a re-armable stale MSHR, or by a stale MSHR that cannot be re-armed (its
  ID owes more than 5 beats, or a beat three re-arms old waits). The
  engine's ``pf_buffer_hit`` input is tied low.
- Each MSHR has an origin bit, set when the engine allocated it, and an
  untouched bit, set with origin and cleared by the first demand merge (a
  later conversion leaves it clear, a dropped merge restores it).
  ``pf_done`` is the last beat of an MSHR with origin set leaving the beat
  buffer, and ``fill_prefetch`` marks a beat of an untouched MSHR.
- ``dmi_ic_mark`` holds the prefetched mark of every line and the count of
  marked lines, written one cycle late and read with the registered writes
  applied, like the valid bits.
- The victim's mark is read at allocation and kept in the MSHR. A use clears
  it with the line's own, and ``fence.i`` clears it. The eviction takes its
  ``PF_UNUSED`` event and the count's clear from the kept mark, and a use in
  the eviction cycle clears it first, so the line counts as used only.
- In variant B the buffer's first uses (0 to 2 a cycle) and valid unused
  lines cleared by a first beat or ``fence.i`` (0 to 16 a cycle) feed the
  ``PF_USED`` and ``PF_UNUSED`` backlogs. Variant B never sets marks, so
  these are its only source of the two events.

Decisions left open by the interface
------------------------------------

- A redirect restarts the fetch buffer with the target as its only entry,
  and the checker asserts that a redirect comes with a flush.
- A packet is withdrawn in the cycle a partial flush drops it. In the cycle
  of ``ftq_flush_all`` it may still be accepted, and delivery drops it.
- ``ic_demand_miss`` is registered, one cycle after the F2 lookup that
  allocated or merged.
- A merge into a prefetch MSHR counts as late (``pf_late``) only when the
  engine allocated it and no demand has merged into it before.

Tests
-----

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make test-icache_plru``
     - both update ports and three reads of ``dmi_ic_plru`` with random sets
       from a range of four, against trees that take each touch at the end
       of its cycle, port a's first; a short reset about once in 1,000 cycles
   * - ``make test-icache_events``
     - ``dmi_ic_events`` in variant F against marks kept by the rules of the
       prefetch note: every line marked before a fence.i, two marked lines
       used a cycle for 128 cycles, ways retagged in the cycle of a use;
       pulses must never pass the model's totals, must reach them within the
       interface's counting bound and equal them after the run
   * - ``make test-icache_unit``, ``make test-icache_unit_b``
     - ``dv/unit/icache/tb_icache.sv`` with the bound checkers in variant F
       and B (``ICACHE_SEED``, default 1, and ``ICACHE_CYCLES``, default
       20,000)

The unit testbench's stand-ins do only what the neighbouring units can do:

- The ITLB walks one page at a time, port 0 first and port 1 only when port
  0 hits. A faulting or unmapped page faults through the one-entry fault
  register after its walk, and an eviction acts as an ``sfence.vma``.
- The FTQ presents an override as the registered flush of the next cycle,
  naming a block handed over two or more cycles before and no older than any
  block handed over three or more cycles before. Only the same block can be
  named again in the next cycle. A predecode correction names the block
  whose packet was taken three cycles before. Redirect valid is high only in
  a backend redirect's cycle. After reset the first request is entry 0.
- PMP and PMA have one denied and one uncached page. The AXI L2 model has 14
  to 40 cycles of latency, random ARREADY and RVALID stalls, interleaved
  bursts, and SLVERR or DECERR on a random beat with inverted data.

Every packet is checked against a memory model with a generation per line,
bumped by ``fence.i`` for rewritten lines, and against the fault expected
from the address map. An access fault on a mapped line is accepted only once
per error burst sent for that line. Both builds bind the L1I reference model
(see the reference model note), which checks every packet, allocation, AR
and prefetch event, and in variant B the buffer, its replacement and the
moves. A mismatch stops the run. For a redirect target handed over without
its second line, the model checks that the second page was translated and
that F2 could not have had the line. It must not be in a way valid since
before the block's F0 read (or evicted after it), in a buffer line valid
since then or in an uncached line buffer filled before it. A line made valid
after the read is left out, as for the replay mark.

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - redirect_beats
     - a redirect to a hitting block in the cycle of the first R beat, at
       eight window offsets on a line and on a page crossing, half of them
       predecode corrections timed so that the beat meets the read; the
       packet must be in F2 in cycle 2 (design review row 1)
   * - buffer_hit
     - variant B: two lines prefetched, then three redirects to a block
       crossing them; each in F2 in cycle 2, one first use per line, both
       lines moved on the first use, no AR
   * - buffer_replace
     - variant B, after a reset: 16 prefetches fill the buffer, 12 more
       replace lines three at a time, and demand fetches of the 28 lines find
       exactly the lines the reference model holds (16 first uses, 12 ARs);
       the model must see all 12 replacing prefetches find every line valid
   * - victim_use
     - variant B, after a reset: a demand block uses the buffer line that a
       held prefetch refill took as its victim, before the refill's first
       beat; the line moves and hits later with no AR, and a block whose two
       lines come from the buffer moves both on its one use
   * - use_stale_rearm
     - variant B, after a reset: two held prefetch refills take valid unused
       buffer lines as victims, and demand blocks use both lines before the
       refills' first beats, which makes both refills stale; with the stale
       bursts still held, a redirect to the first refill's line re-arms it
       and presents its AR within 2 cycles of detection, and a prefetch of
       the second refill's line re-arms that one within 2 cycles
   * - one_set
     - two prefetches and four demand misses to one set, abandoned by
       redirects, interleaved bursts; a demand waits for a free way (review
       row 2, protocol tests victim_held and wake_on_resources)
   * - fence_in_flight
     - a demand and a prefetch in flight to lines a ``fence.i`` rewrites;
       both come back new with exactly one more AR each (review row 6,
       protocol tests stale_then_demand and wake_on_free)
   * - protection
     - a PMP-denied line that misses (no AR, access fault), page crossings
       into uncached, denied, faulting and unmapped pages, three fetches of
       one uncached block (review row 9)
   * - merge, probe_beside_demand
     - a demand merging into a prefetch, and a prefetch of the line F2
       allocates in the same cycle; one AR each
   * - abandoned_merge
     - a demand miss abandoned to the prefetch class, a prefetch on another
       MSHR, then a demand merging into the abandoned miss; not late, one
       AR, exactly one prefetch completion
   * - idle_lookup
     - a page-crossing block fetched cold and warm; no ITLB lookup in the 20
       cycles after the pipeline drains
   * - last_halfword_start
     - a block in the last halfword of a page's last line with its exit at
       offset 0, whose first line is present and whose second line and page
       are not, read from the queue and as a redirect target, with a 32-bit
       and with a 16-bit instruction there; each time one packet, and one AR
       for the second line and a walk of the second page for the 32-bit
       instruction only
   * - demand_first
     - prefetch ARs queued behind a held ARREADY, then a demand miss
   * - victim_after_hits
     - hits turn the PLRU back to the way of an abandoned miss, then a fifth
       line misses in the set
   * - stalled_lookup
     - a lookup held in F1 by predecode backpressure while its line fills
   * - other_line_fill, own_line_fill
     - a backend redirect in the cycle after the first write of line A's
       refill, so that A's last write sets its valid bit in cycle 1; the
       target is another line of A's set, or starts in A and crosses into
       the next line; the missing target line must allocate in cycle 2 and
       show ``ARVALID`` by cycle 4, and A must get no second AR
   * - other_line_walk_fill, own_line_walk_fill
     - after a reset, a hitting block waits in F2 for decode while the block
       behind it waits in F1 for the walk of its page; a refill, whose block
       a redirect abandoned, retags a way of the second block's set and makes
       it valid during the walk. With another line, the second block's
       missing line must allocate in its first F2 lookup and show
       ``ARVALID`` by that cycle + 2; with its own line, the line must be
       marked, replay and hit, with no second AR
   * - replay_beside_prefetch
     - a redirect target whose only line gets its last write in cycle 1,
       followed by six prefetch bursts whose refill writes are due in every
       cycle; the replay must read in cycle 4 and be in F2 in cycle 6, with
       no second AR
   * - short_target, short_target_buffer, last_halfword_short
     - after a reset, a redirect target whose P1 exit lies past its resident
       first line and whose second line is absent, in variant B one whose
       first line is in the prefetch buffer, and one with a 16-bit
       instruction in its line's last halfword. The packet must be in F2 in
       cycle 2 with ``ic_pkt_whole`` low, the block must not park, and the
       second line must allocate in that lookup with ``ARVALID`` by cycle 4
   * - ftq_block_waits, last_halfword_waits
     - a block like short_target read from the FTQ, and a redirect target
       with a 32-bit instruction in its line's last halfword. Each must
       park, allocate its second line in its first F2 lookup and show
       ``ARVALID`` for it by that cycle + 2, and its packet must be whole
   * - exit_in_first_line
     - a redirect target whose P1 exit lies in its resident first line, with
       the second line absent. The packet must be in F2 in cycle 2 with
       ``ic_pkt_whole`` low, with no park and no AR
   * - second_page_short, ftq_block_walks
     - a redirect target whose exit lies past its resident first line, the
       last line of its page, with the next page out of the ITLB, and then
       the same block read from the FTQ. The target's packet must be in F2
       in cycle 2 with ``ic_pkt_whole`` low, with its walk withdrawn, no
       allocation and no AR; the block from the FTQ must walk the page, park
       and fetch its second line once, and its packet must be whole
   * - short_whole_wait
     - variant B only: a redirect target whose exit lies in its first line,
       which is in the prefetch buffer, while a prefetch of its second line
       is in flight with a 30-cycle L2. Predecode holds the packet for 60
       cycles. The packet must wait with ``ic_pkt_whole`` low, take the
       second line when its refill completes, and be taken once, whole
   * - held_retag
     - after a reset, four lines fill one set so the tree points at line A's
       way, and a packet of A waits while that way is retagged (by a
       prefetch in variant F, with a hit on another way, a miss in the set
       and a ``fence.i``; by a move in variant B); ``PF_USED`` and
       ``PF_UNUSED`` must equal the model's, and a packet must be taken
       after a retag of its way
   * - uncached_after_fault
     - a block crossing two uncached lines whose first burst returns SLVERR,
       then a block in the second line; the second line is requested twice
   * - owner_reused_error, owner_reused_error_lo
     - after a reset, a block crossing two lines parks with one line
       allocated to a 700-cycle burst and the other merged into a prefetch
       in flight on MSHR P with a 60-cycle burst and no error, the second
       line in the first case and the first line in the other; P frees
       while the block is parked, a forced prefetch of another line takes
       P and its burst returns SLVERR before the slow burst ends. The test
       fails unless the merge, the park, P's reallocation and the error all
       happen in that order, and the packet must carry both lines' bytes
       with no fault on either line
   * - redirect_storm
     - the prefetch cap filled, three redirects to blocks missing on both
       lines (the third finds every MSHR taken), then 24 back-to-back
       redirects to missing lines, every third a predecode correction that
       drops the miss behind it, with random and constant ARREADY (review
       row 10)
   * - reclaim
     - the cap filled and 10 redirects to missing lines 4 cycles apart with
       a 150-cycle L2, ARREADY low until all park and then high; each line
       fetched again, and MSHRs must be reclaimed both before and after their
       AR
   * - reset
     - reset with a burst on the R channel, and the request of entry 0 in the
       first cycle after reset
   * - random
     - redirects, predecode corrections of 4% of packets, override flushes
       aimed to drop a block in F1 or F2 (fails when none does), ``fence.i``
       with rewritten lines, ITLB evictions, forced prefetches, errors on 3%
       of bursts, predecode backpressure, ARREADY high in the last quarter;
       the F2 lookups a backend redirect drops and their MSHRs are counted,
       and those MSHRs must free without an AR; in variant B half the forced
       prefetches are demanded lines, and the test fails when no line moves

Target 4 is measured from the F2 allocation of a demand MSHR to ARVALID.
Cycles in which another AR waits for ARREADY, or an older demand AR is
accepted first, are subtracted, and the test fails above 2 cycles. A miss
abandoned before its AR is no longer timed, except an AR sent in the cycle
before the conversion. Results of ``make test-icache_unit``, seed 1, default
length (seeds 2 to 8 at 20,000 cycles also pass with a worst of 2):

.. list-table::
   :header-rows: 1

   * - measurement
     - result
   * - demand ARs, random ARREADY
     - 760 ARs, worst 2 cycles after subtraction (7 before), 11 misses
       abandoned before their AR
   * - demand ARs, ARREADY held high
     - 158 ARs, worst 2 cycles
   * - MSHRs reclaimed by demand lookups
     - 19, 6 before their AR and 13 after
   * - redirects checked for cycle 2, with an R beat in cycle 0
     - 17 of 17 on time, 16 of them with an R beat in cycle 0
   * - other_line_fill and own_line_fill
     - target line allocated in cycle 2, ``ARVALID`` in cycle 3
   * - replay_beside_prefetch
     - replayed target in F2 in cycle 6
   * - other_line_walk_fill
     - missing line allocated in the first F2 lookup, ``ARVALID`` one cycle
       later
   * - own_line_walk_fill
     - line marked in the first F2 lookup, replayed, one AR
   * - short_target and exit_in_first_line
     - short packet in F2 in cycle 2, no park, no AR for the second line
   * - ftq_block_waits and last_halfword_waits
     - second line allocated in the first F2 lookup, ``ARVALID`` one cycle
       later
   * - second_page_walk
     - one walk, second line allocated in cycle 17, ``ARVALID`` in cycle 18
   * - short_whole_wait
     - 31 cycles waiting without the second line, then taken whole
   * - lines replayed for a write of the line after their read
     - 4

The bound checkers (``dv/checkers/dmi_icache_checker.sv``,
``dv/checkers/dmi_miss_checker.sv``) assert the rules of this note: the
packet handshake, the redirect in F2 in cycle 2, no fetch read beside a
refill write, fetch buffer order, nothing in flight behind a parked block,
one hit way per line, the retag rule, the replay mark (a line marked only for
a write of that line after the read), one MSHR per line (move record included), one fill per way, the
prefetch cap, AR stability and the lock, RREADY low with a full beat buffer,
the reclaim and drain rules, the undoing of a dropped lookup, the cycle after
a ``fence.i``, stale records, held ways, re-arms and, in variant B, one
record per buffer line and no move beside a prefetch allocation.
``dv/checkers/dmi_pf_buffer_checker.sv`` asserts that no line is valid twice
in the buffer, a lookup hits at most one line, a prefetch refill gets an
unheld line and writes only a held one, a use reads a valid line, and no line
is valid in the two cycles after ``fence.i``.

Two one-line faults were run by hand against ``make test-icache_unit`` (seed
1): with the reclaim mask forced to zero the lookup assertion failed at cycle
2,355, and with a discarded beat treated as the MSHR's own the drain
assertion failed at cycle 2,393, both in the redirect storm.

Proofs
------

The formal note gives the harnesses, properties, depths and mutants of the
miss unit and ``fence.i`` proofs:

- ``make formal-mshr`` and ``make formal-mshr_b`` prove ``dmi_miss`` alone at
  2 MSHRs and a prefetch cap of 1, unbounded, in variant F and variant B.
  Each property is also a concurrent assertion in the bound checker.
- ``make formal-fencei`` and ``make formal-fencei_b`` prove on the whole L1I
  with reduced arrays that no packet delivers data of a line held at a
  ``fence.i``, bounded. ``dmi_fencei_checker`` asserts the same in the unit
  tests.
