Reference model
===============

The reference model is a pair of SystemVerilog modules bound to the
prediction unit (``dmi_bpu``) and to the L1I (``dmi_icache``). They read only
the ports of those units, keep their own copy of the predictor and cache
state, and compare every result the unit drives. Every disagreement is an
``$error`` that names the transaction, the expected value and the value seen,
and it stops the simulation. The models were written from the interface,
microarchitecture and prediction pipeline notes without reading the RTL.

A testbench adds ``dv/tlm/tlm.f`` to its Verilator build for both models, or
``dv/tlm/bpu.f`` for the prediction model alone. The bind statements attach
them by module name, so the unit testbenches and the top-level testbench
share one model of each unit. At the end of a run each model prints its
comparison counts, and a model that compared nothing prints a ``FAIL`` line.
``+tlm_bpu_trace=N`` prints the prediction unit's ports and the model's P2
lookups for ``+tlm_bpu_trace_len`` cycles (40) from cycle ``N``.

Prediction unit model
---------------------

``dmi_bpu_model`` follows the blocks by FTQ pointer and keeps the state of the
prediction pipeline note:

* the PC register, and the start, sweep flag and exit of every live entry;
* the micro BTB with its round-robin pointer;
* the main BTB as 1,024 sets of 4 ways of 128-bit entries in the note's bit
  layout, and the shared victim pointer;
* the bimodal table as 4,096 rows of two counters;
* the six tagged tables of 2,048 entries, the use-alternate counter, and the
  last update written from each queue;
* the five ITTAGE tables of 512 entries, the epoch and the failure counter;
* every update queue, the BTB write count and the log of the last 8 BTB
  writes;
* one metadata row and one checkpoint per FTQ entry;
* the return stack nodes with links, top, write and bottom pointers and
  position, and the committed stack;
* the 1,024-bit history buffer and its pointer, with the pointer each block
  saw in P1.

The model never steps a folded history. It forms every fold from the buffer
and the pointer by its definition, so it checks the unit's stepped folds and
their repair independently. This is exact while no wrong path runs more than
384 bits ahead of the oldest checkpoint, which the FTQ depth guarantees. The
history that P1 sees is the buffer at the start of the cycle, after a restore
in the cycle after a redirect. An override rewrites the buffer from its
block's entering pointer after the lookup of that cycle has been hashed.

Table reads are modelled at launch. In every cycle after the sweep with
``ftq_alloc_ready`` high, the model copies the four ways of the PC register's
set, its bimodal row and the tagged and ITTAGE entries of the block's indices
before any queue write of that cycle, and P2 of the next cycle uses the copy.
A queue head is written in the same cycle unless the launch uses its bank.
The tables are cleared at reset, because the sweep zeroes every row before
the first lookup, and a head written while its table is swept is dropped.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - reset, then the first cycle out of reset
     - clear every table and queue; expect the first block at ``csr_boot_addr``
   * - every cycle outside reset
     - ``bp_p1_valid`` must be 1; compare the P1 start, sweep flag and exit with the PC register and the micro BTB
   * - P1 write (``ftq_alloc_ready``, no recovery and no override)
     - record the entry and move the PC register to its next start
   * - P2 of the block written in the cycle before
     - form the P2 exit from the copied ways, counters and return stack, predict ``bp_p2_valid`` and compare its pointer and exit
   * - live P2 block
     - write the checkpoint and metadata, push or pop, and on an override move the PC register
   * - the cycle after a block was in P2
     - compare ``bp_p3_ptr`` and the P3 exit with that block's P2 exit
   * - P3 of the block live in P2 in the cycle before
     - predict ``bp_p3_valid`` and the P3 target, and on an override squash P2 and P1 and rewrite the history
   * - ``ftq_rec_valid``
     - restore the checkpoint in the next cycle and apply the instruction's own effect to the return stack and the history
   * - every cycle
     - compare ``hist_p1_pointer``, ``hist_tage_folds``, ``hist_ittage_folds``, ``tage_p2_*``, ``tage_wr_*`` and ``itt_wr_*`` with the model, and ``bp_cm_ready`` and ``bp_ras_drop``
   * - first offer of a commit
     - check that the entry is live and copy its metadata, because the FTQ may reuse the entry while the commit waits
   * - commit accepted
     - check the order, then in the next cycle move the bottom pointer, update the committed stack, train the micro BTB and queue every table update

Every P2 exit is compared, whether or not it overrides. During reset only
``bp_p2_valid``, ``bp_p3_valid`` and ``bp_ras_drop`` are checked, low from the
second reset cycle, because ``bp_p1_valid`` and ``bp_cm_ready`` may stay high
while the FTQ clears at the same edge. The model also checks that blocks
written in the first 512 cycles after reset carry the sweep flag and a
fall-through exit, and that every other block in P2 had a lookup launched
with its write. The P3 outputs are compared only once a block has been in P2
since reset, and exit fields are not compared while their valid is low. A
head that leaves its ITTAGE queue in a sweep cycle is compared like any other,
although the model does not write it. The ``ITTAGE`` parameter (1 in the
bind) turns ITTAGE off for a unit built without it.

For every taken indirect exit the model keeps the target that P3 took from
ITTAGE. At commit it counts the exits whose target lies outside the block's
2 MiB region and its two neighbours, and those whose P3 target was right.

L1I model
---------

``dmi_icache_model`` holds the tags, valid bits, data and tree PLRU of the 256
sets of 4 ways, a record for every miss from its allocation to the end of its
burst, a copy of the fetch buffer, the translations seen on the ITLB lookup
port, and the data of the latest good fill of every line since the last
``fence.i``. It follows the replacement rules of the L1I note (the victim from
the tree among the ways that no record holds, touches by the victim at
allocation and by the hit ways of a packet at its handshake, no touch for a
way retagged after the block's F0 read) and takes the set of a fill from bits
13:6 of the virtual address of the block that allocated it.

Allocations are seen through ``ic_demand_miss``. From its copy of the fetch
buffer the model knows the block at the head of F2 in the cycle after a
pulse. Each line of that block that misses, has no record, is not in an
uncached buffer and finds a free or reclaimable MSHR and an unheld way is
allocated there, the lines that missed at the F0 read first. A line that has
a record counts as a merge. A pulse that neither allocates nor merges is a
mismatch, and so is an AR for a line that was not allocated.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``ic_demand_miss``
     - allocate the missing lines of the head block (the second only when the block ends past its first line, at ``start + 2 * (offset + 1)`` with the offset from ``ftq_f0_offset``, or from ``ftq_target_offset`` in the cycle after a redirect target, or starts in that line's last halfword), choose and touch the victims, re-arm a stale record of a missing line
   * - AR
     - check the fields, a free ID, one AR per line, ``ARCACHE`` against the PMA and that the line misses, then bind the ID to the record
   * - first R beat of a cacheable fill
     - clear the victim's valid bit and keep the old line for blocks read before the write
   * - last R beat
     - install the line unless the record went stale or a beat had an error
   * - packet handshake
     - compare every byte of each line without a fault, skip the second line after a fault in the first or when the block ends in its first line and does not start in its last halfword (then its fault must be ``NONE``), touch the hit ways and empty the uncached buffers
   * - last beat written
     - free the record two cycles later; give an error fault to the head block only when it is parked and allocated or merged the record earlier
   * - ``fence.i``
     - clear every valid bit, make every record stale and free the move record
   * - ``ftq_flush_all``, a redirect, or a flush that drops the head block
     - discard uncached data on its way

Beats are written in arrival order, one per cycle from the cycle after
arrival. A cacheable beat of a live record waits in a redirect cycle and in
the cycle after ``ic_miss_parked`` falls without the registered flush of
everything, and a stale or uncached beat never
waits. A record whose last beat is written in
cycle w matches lookups and holds its way through w+2.

The model gives every record the MSHR index that the allocation rules of the
L1I note pick, from its own free cycles, and an AR whose ID differs is a
mismatch. A lookup short of MSHRs reclaims by the rule of the AXI4 read port
in the interface note, and the re-arm of a stale record follows the L1I note
(an accepted prefetch that meets a stale record it cannot re-arm is a
mismatch).
The model applies a lookup before the writes of the next cycle, so a first
beat that arrived in the lookup cycle is still in the beat buffer, is owed,
and has its eviction and mark clear put back. A re-arm made by a lookup that
a redirect or fence dropped frees its MSHR when it would send a new AR, and
stays live in the prefetch class when it kept its stale AR. An AR from an
MSHR of a dropped lookup is a mismatch.

F2's lookup takes ``fence.i`` from a register, so a lookup in the fence's
cycle t runs against the lines and records from before the fence. The model
applies it in cycle t, ahead of the valid clear and the stale marks, as a
lookup that the registered flush drops: its new MSHRs free at t+2 without an
AR, its merges are undone, and ``ic_demand_miss`` must stay low in t+1. A
packet of that cycle is checked and touches its ways, a move may start and
is freed by the fence before its first write, and a prefetch accepted in t
goes stale with every other record. An F2 lookup or a prefetch acceptance in
t+1 is a mismatch, because the fence empties F2 and the prefetch engine. A
parked block that the fence drops joins the prefetch class three edges
later, as for a backend redirect. Every record is stale from the fence's
cycle on in the model, so a last beat, move write or buffer refill written
in t+1 leaves its line invalid, and a packet that hits it is a mismatch.

Prefetch buffer and moves (variant B)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bind passes ``VARIANT``, and in variant B the model keeps the 16 buffer
lines (valid, used, line and data) and their 15-bit tree PLRU. F2 reads the
buffer live, so a packet or lookup is compared with a copy of the buffer
taken at the start of its F2 cycle.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``pf_valid`` and ``pf_accept``
     - take the lowest invalid line that no record holds, else the PLRU choice among unheld lines, touch it and open an engine record; an allocation with every line held is a mismatch
   * - ``pf_valid``
     - a line valid in the buffer must be matched like a line with a record
   * - first beat of a buffer refill written
     - wait, with the beats behind it, while a held packet or a lookup of this cycle that drives no packet takes the line; then count one unused if the line was valid and unused, and take the new address
   * - last beat of a buffer refill written
     - make the line valid unless a beat failed, the record went stale or ``fence.i`` arrives, and used when a demand merged into the record
   * - packet handshake, line only in the buffer
     - compare the bytes, touch the line, count one used on its first use, and start a move when the move record is free, the set has an unheld way and no record holds the line (first line first, one move a cycle)
   * - move write
     - in a cycle after the start or the first write without a redirect read, a read after a park or a refill write; the first clears the victim, the second installs the line unless ``fence.i`` arrives
   * - two cycles after the second move write
     - free the record and clear the buffer line, unless a held packet or a lookup that drives no packet takes the line
   * - ``fence.i``
     - count one unused for every valid unused line, clear the buffer and free the move record

A line is taken from the L1I first, and from the buffer when no way holds it
or a move made it valid after the block's F0 read. A move write in a
``fence.i`` cycle still takes place, and the fence's clear wins over its valid
set. A block that a partial flush drops in F2 holds no buffer line, and a
block in F2 in the cycle of a backend redirect or fence holds its line as
any other. A first beat does not wait for a packet accepted in its own cycle, so a
packet can take a buffer line in the cycle the beat clears it. The L1I note
does not say which event that line counts. The model counts it as used and
takes back the beat's unused count, because every prefetched line ends in
exactly one event.

Prefetch marks and events
~~~~~~~~~~~~~~~~~~~~~~~~~

Built with ``DMI_TLM_PREFETCH``, the model also reads the miss unit's
prefetch port and the event outputs, and keeps a prefetched mark per way as
the prefetch note defines it. Only the L1I with the prefetch port has these
ports, so the ``tlm_icache`` tests build the model without the define.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``pf_valid``
     - a line with a record must be matched and not accepted, unless the record is stale and can be re-armed; ``pf_match`` without a record is a mismatch
   * - ``pf_valid`` and ``pf_accept``
     - the line must not be valid in its set; allocate an engine record, choose and touch its victim, count one issued
   * - first demand merge into an engine record
     - count one late; a merge needs a live record still receiving data, and a line valid in another way hits instead
   * - last R beat of an engine record that no demand merged into
     - set the mark of the way it fills
   * - packet handshake on a marked way
     - count one used and clear the mark
   * - first R beat of a live cacheable fill into a marked way
     - move the mark to the evicted copy, which F2 may still read until the beat is written
   * - packet handshake on an evicted copy with its mark, read before the beat's write and taken before it or in its cycle
     - count one used and clear the copy's mark
   * - write of that first beat
     - count one unused when the copy's mark is still set after the packet of that cycle, and clear it
   * - ``fence.i``
     - count one unused for every mark, of the lines and of the evicted copies, and clear them all

The counters take their events through backlogs, so the model compares
running totals. ``PF_ISSUED`` must stay within two of the model's count, and
``PF_USED``, ``PF_LATE`` and ``PF_UNUSED`` may lag the model but never pass
it. Eight cycles in a row with events owed and none seen are a mismatch, and
in variant F this holds for ``PF_LATE`` only, because the model installs a
fill and its mark at the last R beat. A demand miss that a redirect hands to
the prefetch class never counts late.

Two options serve the L1I unit tests. ``+tlm_icache_forced_prefetch=1`` stops
the model from requiring that an accepted prefetch misses the L1I, for
testbenches that force prefetches of lines the L1I may hold.
``+tlm_icache_replacement=0`` leaves replacement out, so bytes are compared
with the latest fill of the line whichever way holds it, and allocations are
not checked.

Apart from its contents, the model also checks that a cacheable line that a
packet took from the L1I or the prefetch buffer is not requested again while
nothing can have displaced it. It keeps, per line and set, whether a packet
took the line since its last AR. An AR for such a line is a mismatch unless
an AR or a packet of another line of the same set, or a ``fence.i``, came in
between. The check is on in variant B unless prefetches are forced or
replacement is left out, and ``+tlm_icache_refetch=0`` or ``1`` sets it in
either variant.

What the models leave out
-------------------------

* The contents of the table macros during the sweep, and the way-valid bits
  and counters recorded for a sweep block, which trains nothing.
* A queue head lost to the sweep, which no test reaches, because the
  testbench FTQ resets with the unit.
* When a block reads the L1I macros. The model takes the F0 read cycle from
  the F1 ITLB lookup of the next cycle, so the read rule (a redirect's read
  ahead of every refill write) is checked only through target 1.
* The prefetch engine's choice of lines, its lead and stops, and the tag copy
  it probes. The model checks the requests made, not the ones missing, and
  the prefetch unit test checks the engine.
* Translation and PMP. Pages come from the lookup port, and PMA only tells a
  cacheable line from an uncached or denied one, first matching region
  winning.
* The old copy of a line in the L1I when a held packet decides whether a
  buffer refill's first beat or a move's release must wait.
* The replay mark of a line that a refill or move made valid after its
  block's read. The bound L1I checker asserts that a line is marked only for
  a write of that line.

Harnesses
---------

``tb_tlm_bpu`` runs ``dmi_bpu`` alone with an FTQ and a backend that execute a
random program of one-halfword instructions. Blocks resolve 3 to 12 cycles
after they are written, the first wrong instruction is redirected, extra
``REFETCH`` and ``EXCEPT`` redirects are added (``+extra_redirects``, 15 per
mille), commits stall at random or in bursts, and the run is reset in
mid-traffic. The program can span up to four regions: one across a 2 MiB
boundary (target codes 1 and 2), one across address zero, and one that
aliases the first in BTB set and tag. ``+back_to_back`` repeats a redirect in
the next cycle, where it meets the restore of the first. A run passes only
when it compared blocks and reached BTB hits, overrides, predicted returns,
bimodal changes, bank conflicts, full queues, tagged providers and
allocations, history restores, ITTAGE predictions and allocations, redirects
during the sweep and redirects from every source.

Three options make the history matter. ``+counted`` turns loop branches into
loops of a fixed trip count (3 to 500). ``+indirect`` adds indirect jumps
whose target follows a branch outcome 0 to 300 branches back.
``+kernel_trip`` places a context kernel at the start of the first region:
two pattern branches separated by spacer loops of ``+kernel_space`` history
bits, a counted loop of ``+kernel_trip`` iterations, an indirect jump whose
target follows the first pattern branch, and an outer loop of
``+kernel_rounds``. ``+ijump_repeat`` redirects a share of correctly predicted
indirect exits to the same target. ``+override_cover``, ``+bank_cover``,
``+useful_cover`` and ``+epoch_cover`` require a P3 override, a held update
on every bank, a graceful useful-bit reset and an ITTAGE epoch change.

The harness gathers a block's two commit records before it drives them,
because Verilator 5.052 keeps only the last nonblocking write of a statement
to a part-select inside a loop it does not unroll.

``tb_tlm_icache`` runs ``dmi_icache`` alone with a fixed translation that
flips page bit 12, a cacheable and an uncached PMA region, an AXI model of 4
to 23 cycles with interleaved bursts, stalls and SLVERR responses, random
packet backpressure, backend redirects, predecode corrections, overrides,
``fence.i`` and resets. It also checks every packet against its own memory
image. A run passes only with more than 100 packets and one AR compared, and
with replacement checked one hit and one allocation matched to its AR. In
variant B it can force prefetches (``+prefetch_permille``), and a run with
prefetches must deliver a line from the buffer and start a move.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
   * - ``tlm_bpu_random``
     - 30,000 cycles, few calls, some loops, commits stopped for 100 cycles at a time, two resets, 15% of redirects repeated
   * - ``tlm_bpu_ras``
     - 30,000 cycles, calls and returns that fill the 32 nodes while commits stop for 200 cycles, a P3 override
   * - ``tlm_bpu_tables``
     - 30,000 cycles over four regions, refetch redirects after indirect jumps, one reset
   * - ``tlm_bpu_banks``
     - 60,000 cycles of loops, history-picked indirect jumps and a kernel, every bank held at least once
   * - ``tlm_bpu_indirect``
     - 60,000 cycles, counted loops, 6% history-picked indirect jumps, 10% of correct indirect exits redirected, a P3 override
   * - ``tlm_bpu_useful``
     - 60,000 cycles in a kernel, no added redirects, a graceful useful-bit reset
   * - ``tlm_bpu_epoch``
     - 150,000 cycles in a kernel, every indirect exit redirected, an ITTAGE epoch change
   * - ``tlm_icache_data``
     - 20,000 cycles over six regions whose lines share sets, replacement not checked
   * - ``tlm_icache_replace``
     - the same traffic at seed 3 with replacement checked
   * - ``tlm_icache_buffer``
     - variant B, 96 KiB of code, a prefetch offered in 4% of cycles
   * - ``tlm_icache_reclaim``
     - variant B, 40,000 cycles, prefetches in half the cycles, prefetch bursts 100 cycles slower, redirects in 6% of cycles, a reclaim that takes a first beat of the lookup cycle as owed

Every test in the table passes under ``make test`` (120 of 120 on a clean
clone of 4404bda, seed 1). The models are also bound in ``bpu_*``,
``icache_unit``, ``icache_unit_b``, ``prefetch_unit`` and every top-level
test of both variants, where they agree in every run of that ``make test``.
