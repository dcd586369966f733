Reference model
===============

The reference model is a pair of SystemVerilog modules that are bound to the
prediction unit (``dmi_bpu``) and to the L1I (``dmi_icache``). They read only
the ports of those units, keep their own copy of the predictor and cache state
from the specification, and compare every result that the unit drives. Every
disagreement is an ``$error`` that names the transaction, the expected value
and the value seen. The models were written from the interface,
microarchitecture and prediction pipeline notes without reading the RTL.

A testbench adds ``dv/tlm/tlm.f`` to its Verilator build to get both models,
or ``dv/tlm/bpu.f`` for the prediction model alone. The bind statements attach
them by module name, so the unit testbenches and the top-level testbench use
the same files and there is one prediction model. ``tb_bpu``, ``tb_tlm_bpu``
and ``tb_top`` all bind it, and each fails a run in which it compared no
block. ``tb_top`` binds the L1I model as well and fails a run in which it
compared no packet. Every mismatch stops the simulation. At the end of a run each model
prints its comparison counts, and a model that compared nothing prints a
``FAIL`` line. ``+tlm_bpu_trace=N`` prints the prediction unit's ports and the
model's P2 lookups for ``+tlm_bpu_trace_len`` cycles (40) from cycle ``N``.

Prediction unit model
---------------------

``dmi_bpu_model`` follows the blocks by FTQ pointer and keeps the state of the
prediction pipeline note:

* the PC register, and the start, sweep flag and exit of every live entry;
* the micro BTB (64 entries, tag, counter, offset, type and target) with its
  round-robin allocation pointer;
* the main BTB as 1,024 sets of 4 ways of 128-bit entries in the note's bit
  layout (tag, cut bit, two slots with offset, type, target code and low
  target bits), and the shared victim pointer;
* the bimodal table as 4,096 rows of two counters;
* the BTB and bimodal queues of 4 updates each, holding set, way and entry or
  row and value;
* one metadata row per FTQ entry (hit, hit way, entry, valid bit of each way,
  counters and the return stack write pointer) and one checkpoint per entry;
* the return stack: 32 nodes with link and link-live bits, top, top-live bit,
  write pointer, bottom pointer and stack position, and the 32-entry
  committed stack with its own position;
* the global history as the 1,024-bit buffer and its pointer, the pointer each
  block saw in P1, and per checkpoint the pointer and the two slot fields;
* the six tagged tables of 2,048 entries (valid, tag, counter, useful), their
  queues and the last update written from each, and the use-alternate counter;
* the five ITTAGE tables of 512 entries, their queues, the epoch and the
  allocation failure counter;
* the BTB write count and the log of the last 8 BTB writes.

The model never steps a folded history. It forms every fold from the buffer
and the pointer by its definition (the XOR of history bits ``i`` below the
length, bit ``i`` on fold bit ``i mod W``), so it checks the stepped folds of
the unit and their repair from the checkpoint independently. This is exact as
long as no wrong path runs more than 384 bits ahead of the oldest checkpoint,
which the FTQ depth guarantees. The history that P1 sees is the buffer as it
stands at the start of the cycle, after a restore in the cycle after a
redirect. A P2 or P3 override rewrites the buffer from its block's entering
pointer with its P2 bits after the lookup of that cycle has been hashed.

Table reads are modelled at launch. In every cycle from the end of the sweep
in which ``ftq_alloc_ready`` is high, the model copies the four ways of the PC
register's set and its bimodal row before any queue write of that cycle, and
P2 of the next cycle uses the copy. The tagged and ITTAGE entries of the
lookup are copied with the indices and tags hashed from the PC register and
the history that P1 sees. A queue head is written in the same cycle unless the
launch uses its bank (the bank pair ``h_t[1:0]`` for a tagged table, index
bit 0 for ITTAGE). The table state is cleared at reset,
because the sweep zeroes every row before the first lookup, and a head
written while its table is being swept is dropped.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - reset, then the first cycle out of reset
     - clear every table and queue, expect the first block at ``csr_boot_addr``
   * - every cycle with ``bp_p1_valid``
     - compare start, sweep flag and exit with the PC register and the micro BTB
   * - P1 write (``bp_p1_valid`` and ``ftq_alloc_ready``, no recovery or override)
     - record the entry and move the PC register to its next start
   * - P2 of the block written in the previous cycle
     - form the P2 exit from the copied ways, counters and the return stack, predict ``bp_p2_valid`` and compare its pointer and exit
   * - live P2 block
     - write the checkpoint and metadata, push or pop, and on an override move the PC register
   * - the cycle after a block was in P2
     - compare ``bp_p3_ptr`` and the P3 exit with that block's P2 exit
   * - ``ftq_rec_valid``
     - restore the checkpoint in the next cycle and apply the instruction's own effect, on the return stack and on the history
   * - every cycle outside reset
     - compare ``hist_p1_pointer``, ``hist_tage_folds`` and ``hist_ittage_folds`` with the history that P1 sees
   * - P2 of a block not predicted in the sweep
     - compare ``tage_p2_valid``, the provider and the direction of both slots
   * - P3 of the block live in P2 in the previous cycle
     - predict ``bp_p3_valid`` and the P3 target from the ITTAGE provider, and on an override squash P2 and P1 and rewrite the history
   * - every cycle
     - compare ``tage_wr_fire`` of every tagged table with the model's head, and its index, slot enables and written entries
   * - every cycle
     - compare ``itt_wr_fire`` of every ITTAGE table with the model's head, and its index and written entry
   * - first offer of a commit
     - check that the entry is live and copy its metadata, because the FTQ may reuse the entry while the commit waits
   * - commit (``ftq_cm_valid`` and ``bp_cm_ready``)
     - check the order, then in the next cycle move the bottom pointer, update the committed stack, train the micro BTB and queue the BTB, bimodal, tagged and ITTAGE updates
   * - every cycle
     - compare ``bp_cm_ready`` and ``bp_ras_drop``

Every P2 exit is compared, whether or not it overrides, because the P3
registers show the exit of each block that was in P2. ``bp_p2_valid`` is
predicted in every cycle outside reset, including redirect cycles, and
``bp_p1_valid`` must be its inverse. The model also checks that blocks written
in the first 512 cycles after reset carry the sweep flag and a fall-through
exit, that every non-sweep block in P2 had a lookup launched with its write,
that P3 never overrides before ITTAGE exists, and that the P1 valid and the
commit ready are low from the second cycle of a reset.

We read four points of the prediction pipeline note one way and would like
the note to confirm them:

* A dropped push still increments the stack position.
* The bottom pointer and the committed stack change in the cycle after the
  commit is accepted, when the metadata row has been read.
* A push in the recovery's own effect is dropped and pulses ``bp_ras_drop``
  like any other.
* The update being formed, which ``bp_cm_ready`` counts against each queue,
  is every commit accepted in the previous cycle. This includes sweep and
  ``EXCEPT`` commits and updates that turn out not to be queued.

The victim pointer moves only when a queued BTB update takes it. The P3
outputs are compared only after a block has been in P2 since the last reset,
because the note does not say whether the P3 registers load in the first
reset cycle. The P1 and P2 exit fields are not compared while their valid is
low.

L1I model
---------

``dmi_icache_model`` holds the tags, valid bits, data and tree PLRU of the 256
sets of 4 ways, a record for every miss from its allocation to the end of its
burst, a copy of the fetch buffer, the translations seen on the ITLB lookup
port, and the data of the latest good fill of every line since the last
``fence.i``. In variant B it also holds the prefetch buffer and the move
record (see below). It follows the replacement rules of the L1I note:

* The PLRU of a set has three bits. Bit 0 chooses the pair (0 for ways 0 and
  1), bit 1 the way of the low pair and bit 2 the way of the high pair, and a
  value of 0 points at the lower way. Every bit resets to 0. A touch points
  the bits on the way's path away from it.
* The victim follows the tree among the ways that no record holds. The walk
  takes the other side at a node whose chosen side has no unheld way, and the
  other way of a pair when the chosen one is held. An invalid way is not
  preferred.
* The PLRU is touched by the victim at allocation and by the hit way of every
  line of a packet at its handshake. A block that is flushed or stalled
  touches nothing until it is delivered. A line whose way a first beat or a
  move's first write retagged after the block's F0 read, in a cycle before
  the handshake, touches nothing and clears no mark. A prefetch allocation in the set and
  cycle of a packet's first-line hit picks its victim from the tree before
  the hit, and the tree takes the hit's touch and then the victim's.
* The set of a fill is bits 13:6 of the virtual address of the block that
  allocated it.

Allocations are seen through ``ic_demand_miss``. The model keeps its own copy
of the fetch buffer from the F0 requests, flushes and packets, so in the cycle
after a pulse it knows the block that was at the head in F2. Each line of that
block that misses in the model, has no record, is not in an uncached buffer
and finds a free or reclaimable MSHR and an unheld way is allocated there. Lines that missed
at the block's F0 read are allocated first, because a line read before its
way was retagged hit on the old copy. A line that has a record counts as a
merge. A pulse that neither allocates nor merges is a
mismatch, and so is an AR whose line was not allocated.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``ic_demand_miss``
     - allocate the missing lines of the head block, choose and touch the victims, and re-arm a stale record of a missing line
   * - AR
     - check the fields, a free ID, one AR per line, ``ARCACHE`` against the PMA and that the line misses, then bind the ID to the record
   * - first R beat of a cacheable fill
     - clear the victim's valid bit and keep the old line for blocks read before the write
   * - last R beat
     - install the line unless the record went stale or a beat had an error
   * - packet handshake
     - compare every byte of each line that has no fault, skip the second line after a fault in the first, touch the hit ways (a PMP or PMA deny included) and empty the uncached buffers
   * - last beat written
     - free the record two cycles later, and give an error fault to the head block only when it is parked and allocated or merged the record in an earlier cycle
   * - ``fence.i``
     - clear every valid bit, make every record stale and free the move record
   * - ``ftq_flush_all``, a redirect, or a flush that drops the head block
     - discard uncached data still on its way

Beats are written in arrival order, one per cycle from the cycle after
arrival. A cacheable beat of a live record waits in a redirect cycle, and a
stale or uncached beat never waits. A record whose last beat is written in
cycle w matches lookups and holds its way through w+2. A line evicted by a
first beat written after the block's F0 read is delivered from the old copy.

The model takes the F0 read cycle of each block from the ITLB lookup that F1
makes in the next cycle (``ic_tlb_valid[0]`` with the block start) rather than
predicting it from the read rule of the L1I note, so the read rule itself is
not checked. A line evicted after that read that no other line explains is
still allocated and counted as uncertain. The model gives every record the
MSHR index that the allocation rules of the L1I note pick, from its own free
cycles (two cycles after the last write, one after a denied check), and an AR
whose ID differs from that index is a mismatch. A lookup short of free MSHRs
reclaims by the same candidate order, from the rule of the AXI4 read port:
a record of the prefetch class that is not presenting its AR, had no beat of
its own burst before the lookup cycle, whose ID owes at most 5 beats and whose
line is neither line of the lookup (the second one needed or not, when the
model has seen its page translated). The reclaimed record leaves, an ID whose
AR was out owes the two beats of its burst, and an engine prefetch that no
demand merged into counts as unused. A first beat that arrived in the lookup
cycle is owed too. The model applies a lookup before the writes of the next
cycle, so that beat is still in the beat buffer, and its eviction and mark
clear are put back. A re-arm made by a lookup that a backend redirect or
fence dropped frees its MSHR like an allocation when it would send a new AR,
and stays live in the prefetch class when it kept its stale AR.

A stale record holds no way or buffer line. A lookup or an accepted prefetch
of its line re-arms it when its ID owes at most 5 beats and the set has an
unheld way (a free buffer line for a variant B prefetch). The stale record
leaves, and a new record on the same MSHR index takes the line. An ID whose
stale AR was accepted owes the beats of that burst not yet received, and an
AR not yet accepted matches the new record. An accepted prefetch that meets
a stale record it cannot re-arm is a mismatch. A demand allocation of the
fence's own cycle is stale from the start, and no move starts in the cycle of
a ``fence.i``.

Prefetch buffer and moves (variant B)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bind passes ``VARIANT``, and in variant B the model keeps the 16 buffer
lines (valid, used, line and data) and their 15-bit tree PLRU. F2 reads the
buffer live, so the model keeps a copy of it from the start of each cycle and
of the cycle before, and a packet or a lookup is compared with the copy of
its F2 cycle.

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``pf_valid`` and ``pf_accept``
     - take the lowest invalid line that no record holds, else the PLRU choice among the lines not held, touch it and open an engine record on it; an allocation with every line held is a mismatch
   * - ``pf_valid``
     - a line valid in the buffer must be matched like a line with a record; the set is not checked
   * - first beat of a buffer refill written
     - wait, with the beats behind it, while a packet held by predecode backpressure or a lookup of this cycle that drives no packet takes the line; then count one unused if the line was valid and unused, clear it and take the new address
   * - last beat of a buffer refill written
     - make the line valid unless a beat had an error, the record went stale or ``fence.i`` arrives, and used when a demand merged into the record
   * - packet handshake, line not in the L1I but in the buffer
     - compare the bytes with the buffer line, touch it, count one used on its first use and start a move when the move record is free, the set has an unheld way, no record holds the line and no prefetch record holds the buffer line (first line first, one move a cycle)
   * - move write
     - in a cycle after the start or the first write without a redirect read or an L1I refill write; the first clears the victim and keeps the old line, the second installs the line unless ``fence.i`` arrives
   * - two cycles after the second move write
     - free the record and clear the buffer line, or stay done while a packet held by predecode backpressure or a lookup of this cycle that drives no packet takes the line from the buffer
   * - ``ic_demand_miss``
     - a line valid in the buffer in the lookup cycle is not a miss
   * - ``fence.i``
     - count one unused for every valid unused line, clear the buffer and free the move record

A line is taken from the L1I first. A way that a move made valid after the
block's F0 read was not seen by that read, so the line then comes from the
buffer. A move write in the cycle of a ``fence.i`` still takes place, and the
fence's clear wins over its valid set.

A first beat does not wait for a packet that is accepted in its own cycle, so
a packet can take a buffer line in the cycle in which the beat clears it. The
L1I note does not say which event that line counts. We count it as used and
take back the unused count of the beat, because the prefetch note ends every
prefetched line in exactly one event and the packet did deliver the line, and
would like the note to say so.

Prefetch marks and events
~~~~~~~~~~~~~~~~~~~~~~~~~

Built with ``DMI_TLM_PREFETCH``, the model also reads the miss unit's prefetch
port (``pf_valid``, ``pf_line``, ``pf_set``, ``pf_accept``, ``pf_match``) and
the event outputs (``ic_pf_issued``, ``ic_pf_used``, ``ic_pf_late``,
``ic_pf_unused``), and keeps a prefetched mark per way as the prefetch note
defines it:

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - ``pf_valid``
     - a line with a record must be matched (``pf_match``) and not accepted, unless the record is stale and can be re-armed; ``pf_match`` without a record is a mismatch
   * - ``pf_valid`` and ``pf_accept``
     - the line must not be valid in its set; allocate a record marked as the engine's, choose and touch its victim, count one issued
   * - demand merge into an engine record that no demand merged before
     - count one late and mark the record merged; a merge needs a record that is not stale and is still receiving data in the lookup cycle, and a line that finds a move or a finished record waits; a line that F2 found valid in another L1I way hit and does not merge
   * - last R beat of an engine record that no demand merged into
     - set the mark of the way it fills
   * - packet handshake, line taken from a marked way (a PMP or PMA deny included)
     - count one used and clear the mark
   * - first R beat of a live cacheable fill into a marked way
     - count one unused and clear the mark
   * - ``fence.i``
     - count one unused for every mark and clear them all

Because the counters take their events through backlogs, the model compares
running totals. ``PF_ISSUED`` events must stay within two of the model's
count, and ``PF_USED``, ``PF_LATE`` and ``PF_UNUSED`` events may lag the
model's counts but never exceed them. A backlog passes one event a cycle, so
the model also keeps the events it has counted and not yet seen, and 8 cycles
in a row with events owed and none seen are a mismatch. In variant F this
holds for ``PF_LATE`` only, because the model installs a fill and its mark at
the last R beat and can count a use or an unused mark that the unit does not. A demand miss that a
redirect hands to the prefetch class never counts late, because the late
rule of the prefetch note needs a record that the engine allocated and that
no demand merged into before. The define is needed because only the L1I with
the prefetch port has these ports. ``tb_prefetch`` and ``tb_icache`` build the
model with it, and the ``tlm_icache`` tests, which drive no prefetch, build it
without. ``tb_icache`` forces prefetches of lines that the L1I may hold, so
its runs pass ``+tlm_icache_forced_prefetch=1``, which stops the model from
requiring that an accepted prefetch misses the L1I. In variant B such a
prefetch fills a buffer line while the L1I still holds the line, and a demand
lookup of that line hits the L1I copy, so the model checks for that copy
before it merges the line into the record.

Replacement can be left out at run time with ``+tlm_icache_replacement=0``.
Bytes are then compared with the latest fill of the line, whichever way holds
it, and allocations and misses are not checked.

The tagged and ITTAGE table writes are compared where the unit shows them,
through the observation signals of the prediction pipeline note. A head that
leaves its ITTAGE queue in a sweep cycle is compared like any other, although
the model does not write it into its table. The model's ``ITTAGE`` parameter
(1 in the bind) can turn off its ITTAGE lookups, updates and write compares
for a unit built without ITTAGE.

A far indirect slot (type ``IJUMP`` or ``ICALL`` with target code 3) is a
taken P2 exit whose next start is P1's next start of the block, as the note
states, and P3 then applies the ordinary ITTAGE rule to it. The model keeps,
in each block's metadata, the target that P3 took from ITTAGE for a taken
indirect exit. At commit it counts the indirect exits whose target lies
outside the block's 2 MiB region and its two neighbours, and those among them
whose P3 target equals the committed target.

With seed 1 on the prediction unit that follows the far indirect rule, the
model agreed with every block and every ITTAGE write in
``make test-top_far_dispatch`` (30 ITTAGE writes, 1,998 far targets
committed, 1,994 of them taken from ITTAGE at P3), ``make test-top_b_far_dispatch``
(19 ITTAGE writes, 1,994 of 1,998 taken from ITTAGE), ``make test-top_ittage_override``,
``make test-tlm_bpu_tables`` and ``make test-bpu_far`` (2,812 far targets
committed, 1,237 taken from ITTAGE, the count of right far predictions that
the unit testbench gives).

The P3 registers load from every block held in P2, also one squashed by a P3
override, and only a block that was live in P2 is in P3. We read "does not
enter P3" in the ITTAGE section of the note that way, because the P3 register
rule already covers a block dropped by a redirect, and would like the note to
say so.

What the models leave out
-------------------------

* No test reaches the graceful useful-bit reset of the tagged tables or an
  ITTAGE epoch change, so those rules are modelled but not compared.
* The contents of the table macros during the sweep and any read launched
  before it. The model does not compare the way-valid bits and counters
  recorded for a sweep block, which trains nothing.
* A queue head lost to the sweep is modelled but never reached, because the
  testbench FTQ resets with the unit and every block committed in the sweep
  is a sweep block.
* The prefetch engine itself (the unit test checks it) and PMP. PMA is read
  only to tell a cacheable line from an uncached or denied one, and the first
  matching region wins. ``tb_icache`` therefore gives its PMA registers,
  which its protection stubs ignore, a map that marks the PMP-denied page as
  not executable.
* The old copy of a line in the L1I when a packet held by predecode
  backpressure decides whether a buffer refill's first beat or a move's
  release must wait. The model takes the packet's line as coming from the
  buffer when no way holds it or a move made it valid after the F0 read.
* The install of a fill and its prefetched mark happen at the last R beat
  rather than at its write, so a ``fence.i`` between the two counts one
  unused line more in the model than in the unit, which the comparison
  allows.
* The replay mark of a block whose set took a fill while it was held in F1 or
  F2. The model allocates as if no block were marked.

Self-test
---------

``tb_tlm_bpu`` runs ``dmi_bpu`` alone with an FTQ and backend that execute a
random program of one-halfword instructions. Blocks resolve 3 to 12 cycles
after they are written, the first wrong instruction is redirected, extra
``REFETCH`` and ``EXCEPT`` redirects are added, commits stall at random or in
bursts, and the run is reset in mid-traffic. The program can be split over up
to four regions: one across a 2 MiB boundary, so that targets need codes 1
and 2, one across address zero, where the upper bits wrap, and one that
aliases the first in the BTB set and tag (its address differs in bits 25 and
41, which cancel in the tag, and in bit 50, which is not hashed). Short backward
branches make loops whose lookups keep hitting the bank of their own
updates. A refetch redirect right after an indirect jump leaves the jump as a
record that is not the exit, which is how the rule that keeps an indirect
target in the BTB is reached. The redirect source is drawn at random from
the four sources, and ``+back_to_back`` repeats a redirect in the next cycle,
where it meets the restore of the first. When a block starts where the block
before it does not fall through (a micro BTB alias), the harness redirects
the block before it, and it commits a block only after the next one has been
checked. A run passes only when it compared blocks and P2 exits and reached
BTB hits, overrides, predicted returns, bimodal direction changes, bank
conflicts, commits stalled by a full queue, tagged providers, allocations and
writes, history restores, ITTAGE predictions and allocations, a block
written in the first cycle after every reset, redirects during the sweep and
redirects from every source. ``+override_cover`` also requires a P3
override, and ``+bank_cover`` a held update on every bank of every table (the
bank pairs of the tagged tables).

The harness has three ways to make the history matter. ``+counted`` turns loop
branches into loops of a fixed trip count (3 to 500 iterations) with an empty
body, so their exits can only be predicted by tables whose history is longer
than the trip count. ``+indirect`` adds indirect jumps and calls whose target
is chosen by an earlier branch outcome of the correct path, 0 to 300 branches
back. ``+kernel_trip`` places a context kernel at the start of the first
region:

#. two pattern branches, each repeated after a spacer loop of
   ``+kernel_space`` history bits, the first one not taken once in
   ``+kernel_pattern`` runs and the second once in 3 runs
#. a counted loop of ``+kernel_trip`` iterations
#. an indirect jump that starts its own block and whose target follows the
   first pattern branch, one target through a call and a return
#. an outer loop of ``+kernel_rounds`` iterations back to the start

When the spacing is a multiple of the index fold width of a table, every
pattern context has the same row in that table and a different tag, and the
tables shorter than the counted loop see one history for all of them. A
quarter of the program's jumps and the jump at the region's end lead back to
the kernel. ``+extra_redirects`` sets the rate of the added ``REFETCH`` and
``EXCEPT`` redirects (15 per mille), and ``+ijump_repeat`` redirects that
share of correctly predicted indirect exits to the same target, which ITTAGE
takes as a misprediction. ``+useful_cover`` requires a graceful useful-bit
reset of the tagged tables and ``+epoch_cover`` an ITTAGE epoch change, both
counted by the model.

The harness gathers a block's two commit records before it drives them. An
earlier version wrote them with nonblocking writes to a part-select inside a
loop with a variable bound. Verilator 5.052 keeps only the last such write of
a statement when it does not unroll the loop, so a block with two
control-flow instructions was committed with its second record alone.

``tb_bpu`` (``dv/unit/bpu``) runs the same unit with its own FTQ and a
backend that executes a program of 16- and 32-bit instructions. It keeps
its target 2 measurements and relies on the bound model for every expected
value.

``tb_tlm_icache`` runs ``dmi_icache`` alone
with a fixed translation that flips page bit 12, a cacheable and an uncached
PMA region, an AXI model with 4 to 23 cycles of latency, interleaved bursts,
``ARREADY`` and ``RREADY``-side stalls and SLVERR responses, random packet
backpressure, backend redirects, predecode corrections, overrides, ``fence.i``
and resets. It also checks every packet against its own memory image. A run
passes only when it compared more than 100 packets and at least one AR, and,
with replacement checked, at least one hit and one allocation matched to its
AR. Built with ``VARIANT`` 1, it can also force prefetches of cacheable lines
(``+prefetch_permille``), half of them one to four lines ahead of the next
block, and a run with prefetches must then have delivered a line from the
buffer and started a move.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
   * - ``tlm_bpu_random``
     - 30,000 cycles, few calls, some loops, commits stopped for 100 cycles at a time, two resets, 15% of redirects repeated
   * - ``tlm_bpu_ras``
     - 30,000 cycles, calls and returns dense enough to fill the 32 nodes while commits stop for 200 cycles at a time, and at least one P3 override
   * - ``tlm_bpu_tables``
     - 30,000 cycles over four regions with more loops, refetch redirects after indirect jumps, commits stopped for 50 cycles at a time, one reset
   * - ``tlm_bpu_banks``
     - 60,000 cycles, one region with many loops (half of them counted), history-picked indirect jumps, a kernel with a 300-iteration loop and 20 rounds, commits stopped for 30 cycles at a time, every bank held at least once
   * - ``tlm_bpu_indirect``
     - 60,000 cycles, counted loops, 6% history-picked indirect jumps, a kernel with a 130-iteration loop and 8 rounds, 10% of correct indirect exits redirected, at least one P3 override
   * - ``tlm_bpu_useful``
     - 60,000 cycles in a kernel with a 300-iteration loop and a spacing of 10, no added redirects, at least one graceful useful-bit reset
   * - ``tlm_bpu_epoch``
     - 150,000 cycles in a kernel with a 115-iteration loop and a spacing of 18, no added redirects, every indirect exit redirected, no reset, at least one ITTAGE epoch change
   * - ``tlm_icache_data``
     - 20,000 cycles over six regions whose lines share sets, replacement not checked
   * - ``tlm_icache_replace``
     - the same traffic on seed 3 with replacement checked
   * - ``tlm_icache_buffer``
     - variant B, 20,000 cycles over 96 KiB of code with a prefetch offered in 4% of cycles, replacement checked
   * - ``tlm_icache_reclaim``
     - variant B, 40,000 cycles over 96 KiB of code with a prefetch offered in half the cycles, prefetch bursts 100 cycles later than demand bursts (14 to 40 cycles), a backend redirect in 6% of cycles, replacement checked, and at least one reclaim that takes a first beat of the lookup cycle as owed

We last ran the prediction tests with seed 1 against the unit with TAGE, the
history and ITTAGE (``make test-tlm_bpu_random test-tlm_bpu_ras
test-tlm_bpu_tables test-tlm_bpu_banks test-tlm_bpu_indirect
test-tlm_bpu_useful test-tlm_bpu_epoch``). All seven passed with no mismatch.
``tlm_bpu_useful`` reached 36 graceful useful-bit resets and
``tlm_bpu_epoch`` one epoch change, after the failure count had reached 63.
Under ``make test``, whose coverage build runs the same stimulus in a
different order of random draws, ``tlm_bpu_useful`` passed with 45 resets
and ``tlm_bpu_epoch`` failed: table 5 provided 520 of the 549 ITTAGE
predictions and no allocation failed, so the epoch never moved. The RAM
models' read scramble calls ``$random`` in every cycle, and in Verilator this
appears to share its stream with the harness's ``$urandom``, so the stimulus
of every ``tb_tlm_bpu`` test depends on the build. We also ran the coverage
build's simulator directly with the arguments of ``tlm_bpu_indirect``, which
passed, and of ``tlm_bpu_banks``, which failed on coverage only (four banks
of TAGE table 5 and ITTAGE tables 2 and 5 never held). The other three tests
were not run under the coverage build. Seeds other than 1 were not
run on this unit.

.. list-table:: ``tlm_bpu_random``, seed 1
   :header-rows: 1

   * - count
     - value
   * - blocks compared
     - 23,833
   * - P2 exits (BTB hits, overrides)
     - 23,829 (6,285, 3,286)
   * - redirects (repeated)
     - 3,073 (447)
   * - history restores
     - 3,073
   * - tagged providers, writes, allocations
     - 2,802, 2,026, 1,677
   * - tagged writes held by a lookup
     - 2,231
   * - ITTAGE predictions, writes, P3 overrides
     - 308, 222, 19
   * - stale BTB snapshots not installed
     - 67
   * - mismatches
     - 0

The cache tests last passed with these counts:

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - packets
     - lines
     - hits
     - ARs
     - allocations matched
     - merges
     - uncertain lines
     - mismatches
   * - ``tlm_icache_data``
     - 1
     - 1,887
     - 2,456
     - 2,424
     - 1,052
     - 1,052
     - not checked
     - not checked
     - 0
   * - ``tlm_icache_replace``
     - 3
     - 1,903
     - 2,448
     - 2,405
     - 1,035
     - 1,035
     - 30
     - 0
     - 0
   * - ``tlm_icache_buffer``
     - 1
     - 874
     - 1,116
     - 1,057
     - 1,949
     - 1,949
     - 7
     - 0
     - 0

In ``tlm_icache_buffer`` the model also allocated 735 buffer lines (for 2 of
them the victim would differ if records held their lines two cycles longer),
delivered 31 lines from the buffer and started 21 moves, and its events
(issued 735, used 21, late 4, unused 669) all matched the outputs. Seeds 2
and 3 also pass.

``tlm_icache_reclaim`` (seed 1) compared 346 packets with no mismatch. Demand
lookups reclaimed 310 MSHRs, all after their AR, and 6 of them took a first
beat of the lookup cycle as owed, so the L1I follows the reclaim rule of the
AXI4 read port in that case. Seeds 1 to 12 pass with 1 to 6 such reclaims
each. Seeds 5 and 10 used to stop on a ``PF_LATE`` count, one late merge more
in the model than in the L1I. In both, one line of a block that crossed a
line was valid in the L1I while a forced prefetch of it was filling a buffer
line. The L1I hit the copy, as the lookup rules of the L1I note give for a
line that is not missing, and the model merged the line into the prefetch and
counted it late. The model now finds exactly one such line at each of the two
seeds and none at the other ten. The earlier model, which left out a candidate
with an R beat in the lookup cycle, kept a dropped lookup's re-arm and held a
buffer line only for a packet, stopped on an MSHR index or AXI ID check at
each of seeds 1 to 8.

Bound in ``make test-icache_unit`` and ``make test-icache_unit_b`` (seed 1,
20,000 cycles of random traffic), the model compared 1,084 and 1,119 packets
with no mismatch. In variant B it allocated 157 buffer lines, delivered 26
lines from the buffer, started 24 moves (the testbench counted 24 in the
unit) and matched used, late and unused events of 23, 1 and 119. In its
full-buffer test 12 prefetches found every buffer line valid, and the 28
lines fetched afterwards hit or missed in the buffer as the model expected.
Seeds 2 and 3 of the variant B run also pass.

Top-level tests
~~~~~~~~~~~~~~~

The top-level build adds ``dv/tlm/tlm.f`` with ``DMI_TLM_PREFETCH``, so every
top-level test of both variants runs the L1I model beside the prediction
model, with replacement checked. ``tb_top`` prints the model's packet and
mismatch counts in its summary. There the model checks, by the rules above:

* every byte of every delivered packet, against the lines it built from the
  R beats and placed by the replacement rules;
* the lines that each ``ic_demand_miss`` allocates or merges, and their
  victims;
* the fields of every AR, a free ID, one AR per line, ``ARCACHE`` against
  the PMA, and that the line misses;
* the ID and ``RLAST`` of every R beat;
* every request of the prefetch engine against the records (accept and
  match), and in variant F that an accepted line is not in the L1I;
* in variant B the prefetch buffer, its allocations and the moves into the
  L1I;
* the prefetch events against its own counts.

It does not check the following at the top level:

* When a block reads the macros. The model takes the F0 read cycle of each
  block from the ITLB lookup that F1 makes in the next cycle, so it observes
  the read rule of the L1I note (a redirect's read ahead of every refill
  write, an ordinary read a cycle behind one) instead of predicting it. A
  read that slips is seen only through target 1, which the backend model
  measures.
* Translation and protection. Pages come from the lookup port as the ITLB
  answered, and PMP and PMA only tell a cacheable line from an uncached or
  denied one.
* Which lines the prefetch engine should request, its lead and its stops.
  The model checks the requests that are made, not the ones that are
  missing. The prefetch unit test checks the engine.
* The tag copy that the engine probes.

The model adds little to a run. The simulator reported 26.6 s of CPU time
for ``top_callgraph`` (seed 1, ``TOP_INSTR=20000``, variant F) without the
model and 26.8 s with it, and 10.9 s for ``top_interp`` in both. The build
grows more. The generated C++ of the variant F build grows from 37.3 MB to
39.5 MB (6%). The build took 344 s without the model and 633 s with it, but
the two ran with ccache at load averages of 9 to 26 and 21 to 31 on a shared
machine, so most of that difference is load. A clean build comparison was
started and stopped unfinished for lack of time.

.. list-table:: L1I model in the top-level tests, seed 1, CI run lengths
   :header-rows: 1

   * - test
     - variant F packets compared
     - variant B packets compared
     - result
   * - ``top_callgraph``
     - 16,133
     - 16,164
     - agree
   * - ``top_callgraph512``
     - 16,630
     - stopped at cycle 68,245
     - F agrees; B stops on the double count below
   * - ``top_interp``
     - 11,950
     - 11,925
     - agree
   * - ``top_recursion``
     - 6,940
     - 6,939
     - agree
   * - ``top_rvc``
     - 8,454
     - 9,081
     - agree
   * - ``top_vm_sv39``
     - 1,603
     - 1,612
     - agree
   * - ``top_vm_sv48``
     - 1,542
     - 1,548
     - agree
   * - ``top_pagecross``
     - 967
     - 954
     - agree
   * - ``top_pmpfault``
     - 627
     - 638
     - agree
   * - ``top_redirect_latency_traffic``
     - 22,033
     - stopped at cycle 67,092
     - F agrees; B stops on the double count below
   * - ``top_redirect_flushed_prefetch``
     - 21,844
     - 21,980
     - agree
   * - ``top_fence_i_inflight``
     - 14,642
     - 13,729
     - agree
   * - ``top_sfence_inflight``
     - 14,659
     - stopped at cycle 7,209
     - F agrees; B stops on the double count below
   * - ``top_l2_errors``
     - 16,106
     - 15,933
     - agree
   * - ``top_reset_traffic``
     - 16,002
     - 15,915
     - agree
   * - ``top_t4_prefetch_busy``
     - 28,869
     - stopped at cycle 86,705
     - F agrees; B stops on the double count below

The variant F runs used the model before the change described below, which
touches only the prefetch buffer. Before that change the variant B runs of
``top_b_callgraph512``, ``top_b_sfence_inflight`` and
``top_b_t4_prefetch_busy`` stopped on one ``PF_USED`` event more in the unit
than in the model, and the other variant B runs in the table agreed. After
it, those three and ``top_b_redirect_latency_traffic`` stop in the cycle
given in the table on one ``PF_UNUSED`` more, and
``top_b_redirect_flushed_prefetch`` and ``top_b_fence_i_inflight`` agree.
The runs that agreed before the change were not repeated. In ``top_b_sfence_inflight`` a packet took a
line from buffer line 0 in the same cycle (7,208) as the first beat of the
prefetch that had taken buffer line 0 as its victim. The model counted the
line as unused at the beat and not as used, while the unit counted it as
used. The model now counts such a line as used (see above), and
``tlm_icache_buffer`` (seed 1) still passes with the counts given below.
Run again, ``top_b_sfence_inflight`` stops in the same cycle on one
``PF_UNUSED`` more in the unit than in the model, so the unit counted that
line both as used and as unused. The prefetch note ends every prefetched line
in exactly one event, so we take this as a failure of the L1I, listed in the
known issues.

Before the model was bound in the build, it was bound by hand into a variant
B top-level build and agreed with ``top_b_redirect_latency`` and
``top_b_fence_i_inflight``. That run first stopped on one ``PF_UNUSED``
event too many, until the model kept a buffer line valid while a packet held
by predecode backpressure took it.

Beside the prefetch engine in ``make test-prefetch_unit`` (seed 1), with the
FTQ stand-in that raised ``ftq_pf_flush`` in the cycle of a redirect and one
cycle after an override (see the verification note), the model compared 667
packets with no mismatch, checked 799 allocations, and counted issued, used,
late and unused events of 707, 209, 31 and 71 against 707, 207, 31 and 71
seen at the outputs. The totals are not compared at the end, because the
test resets the unit in mid-traffic, which drops events still in its
backlogs. Seeds 2 and 3 also agree. Seeds 4 to 12 were not run with this stand-in. With the
earlier stand-in, seeds 2 to 12 stopped at the ``fence.i`` after the cap test
on one ``PF_UNUSED`` more in the unit than in the model.

With replacement checked, seeds 1 to 30 at 20,000 cycles agree with the
unit. So does seed 5 at 200,000 cycles with ``fence.i`` at 4, 8, 12, 16 and 20
per mille, errors at 10, 20, 30, 40 and 50 per mille and 0 or 6 conflict
regions (50 runs).
