Fetch target queue
==================

The FTQ (``dmi_ftq``) holds the predicted fetch blocks from P1 until the
backend commits them. It hands the blocks to F0 in order, answers delivery's
exit record read, arbitrates the four sources that rewrite an entry, and passes committed
entries to training. Its ports are listed in the interface note and the
microarchitecture note, and this note covers what those leave to the unit.

Storage
-------

Every field that fetch, delivery or recovery reads in the same cycle sits in
flops. The predecode records are read only at commit, so they go into a
``dmi_ram_1r1w`` regfile.

.. list-table::
   :header-rows: 1

   * - field
     - width
     - storage
     - written by
   * - start
     - 64
     - flops
     - P1
   * - exit (taken, offset, cfi, target)
     - 72
     - flops
     - P1, P2, P3, predecode correction, backend redirect
   * - redirected flag and kind
     - 5
     - flops
     - cleared by P1, set by a backend redirect
   * - sweep flag
     - 1
     - flops
     - P1
   * - recorded flag
     - 1
     - flops
     - cleared by P1, set by ``dl_pd_valid``
   * - predecode records
     - 145
     - regfile, ``FTQ_ENTRIES`` rows
     - ``dl_pd_valid``

The per-entry flags are reset. The payload is not, because an entry is always
written by P1 before anything reads it.

Exit record read
----------------

Delivery reads a block's exit one stage early, at the pointer of the block
in D1 (``dl_d1_ptr``), so that D2 works from registers alone. The FTQ
answers in the same cycle with the entry's start, taken bit, offset and
target (``ftq_d1_*``). Delivery registers the taken bit, offset and target on
its own side when the block enters D2 and runs its exit check on them.

The target that the instruction buffer takes for a predicted-taken lane is
registered inside the FTQ instead (``ftq_d2_target``). The register loads at
the end of every cycle in which ``dl_d2_load`` (D2's ready) is high, which
includes every cycle in which a block enters D2.

.. list-table::
   :header-rows: 1

   * - register
     - loads
     - value
   * - ``d2_target_reg``
     - ``dl_d2_load``
     - ``bp_p3_target`` when a P3 request for a live entry names ``dl_d1_ptr`` in the cycle, otherwise the entry's target

The fields are final when D1 reads them, except for one case. The first
block after a backend redirect or predecode correction is in D1 in cycle 3,
the cycle of its own P3, and an ITTAGE override rewrites only the target of
an indirect exit. The taken bit and offset that D2 compares are unchanged,
and D2 never compares the target of an indirect exit, so only the buffer's
target needs the bypass. Every other block reaches D1 at least one cycle
after its P3.

The bypass takes the P3 request without the arbitration, so that the
backend redirect port stays off the register. A P3 request that loses names
a block that is dropped before it fires in D2: a backend redirect flushes
delivery in the next cycle, before D2's first cycle can fire, a predecode
correction keeps D1's block out of D2 in the same cycle, and a P2 override
of an older block reaches D2 through the registered partial flush in the
next cycle. The top-level checker asserts that in every first D2 cycle that
is not flushed, the D2 registers equal the entry's taken bit and offset and
``ftq_d2_target`` equals its target.

Pointers
--------

Four pointers with wrap bits are kept: commit, fetch, prefetch and predict.
Live entries run from commit up to predict, and the queue is full when it
holds ``FTQ_ENTRIES`` of them. The prefetch pointer belongs to the prefetch
engine, and its update rules are given in the prefetch note. It never holds
back prediction or fetch, so none of the rules below depend on it.

A backend redirect or predecode correction of entry ``k`` sends the target to
F0 as entry ``k + 1`` in the same cycle, but the BPU writes that entry only in
the next cycle. We keep the predict pointer at ``k + 1`` so that the ordinary
P1 write fills it, set the fetch pointer to ``k + 2``, and mark the slot with a
target-pending flag. While the flag is set the fetch pointer is exactly one
past the predict pointer and the slot is never offered to F0 again. The first
P1 write clears the flag. The invariant is therefore commit <= fetch <=
prefetch <= predict, or fetch = prefetch = predict + 1 with the flag set.

The engine reads entries through a port of its own (``pf_rd_ptr``, giving
start, taken and exit offset in the same cycle). It reads only entries older
than predict, so the port needs no bypass of the P1 write. A P2 or P3
rewrite of the entry it reads in that cycle is seen one cycle late, which
costs at most one wrong-path prefetch.

The wrap bits of ``s_redirect_idx`` and ``s_commit_idx`` are rebuilt from the
commit pointer, which is correct because no live entry is more than
``FTQ_ENTRIES - 1`` past it.

Two masks of ``FTQ_ENTRIES`` bits are decoded from the commit and predict
pointer registers at the start of every cycle: the live mask (index at or past
the commit index and below the predict index, taken around the end when the
wrap bits differ) and the wrap mask (the wrap bit that a live pointer at each
index carries). A request is then checked with a select instead of an age
compare. A backend index takes its wrap bit from the wrap mask and is never
checked, because the interface requires a redirect to name a live entry and
the backend checker asserts it. A full pointer from predecode, P2, P3 or the
record port is live when its index is live and its wrap bit matches the mask.

Rewrites and arbitration
------------------------

In one cycle at most one entry is rewritten and every younger entry dropped:

* A backend redirect always wins, as the interface note requires. It fires
  on ``s_redirect_valid`` and ``s_redirect_ready`` alone. While it waits
  with the ready low, a predecode correction waits too and F0 is offered
  nothing, so every select of the redirect's data (restart pointer and
  target, F0's pointer, start and offset, and the recovery fields) takes the
  port's valid alone, and only the enables wait on the ready.
* Otherwise a predecode correction wins. The block in D2 has passed P3, so it
  is always older than the blocks in P2 and P3, and the correction is
  arbitrated without looking at them. The top-level checker asserts the age
  order.
* Otherwise the older of P3 and P2 wins, and a tie goes to P3.
* A predecode or override request naming an entry outside the live range is
  ignored. The bound checker reports it as a broken contract.

The winner's effect:

.. list-table::
   :header-rows: 1

   * - source
     - predict pointer
     - fetch pointer
     - outputs
   * - backend redirect of ``k``
     - ``k + 1``
     - ``k + 2``, target pending
     - ``ftq_rec_*``, ``ftq_flush_all``, target on F0
   * - predecode correction of ``k``
     - ``k + 1``
     - ``k + 2``, target pending
     - ``ftq_rec_*``, ``ftq_partial_flush``, target on F0
   * - P3 or P2 override of ``k``
     - ``k + 1``
     - ``k + 1`` if it was past ``k``, and ``k`` again in the next cycle
       for a refetch
     - ``ftq_partial_flush`` in the next cycle, from registers

A backend redirect writes the exit from the kind: taken for ``BRANCH_T``
through ``RETCALL``, not taken for ``BRANCH_NT``, ``EXCEPT`` and ``REFETCH``.
The cfi follows the kind (``BRANCH`` for both branch kinds, ``NONE`` for
``EXCEPT`` and ``REFETCH``), and the target is always ``s_redirect_target``,
so an ``EXCEPT`` entry keeps the trap target. Only a backend redirect sets the
redirected flag. ``ftq_cm_kind`` reads ``BRANCH_NT`` on an entry that was never
redirected.

A P1 block presented in the cycle of a rewrite is younger than the rewritten
entry. Its write still lands in the slot at the old predict pointer, which is
past the new one, so it is lost with the drop. This keeps the late arbitration
result off the write enables, and ``ftq_alloc_ready`` depends only on the
pointers. The BPU relies on it and holds ``bp_p1_valid`` high in every cycle,
override cycles included.

Override flush
--------------

An override changes, in its own cycle, only the entry fields and the predict,
fetch and prefetch pointers. No output toward fetch, the L1I, the ITLB, the
prefetch engine or delivery depends on ``bp_p2_*`` or ``bp_p3_*`` in that
cycle. An override that wins in cycle t is presented in cycle t+1 from
registers:

* ``ftq_partial_flush`` with ``ftq_partial_flush_ptr`` set to the override's
  entry, or to the entry before it for a refetch, so every younger block (and
  the refetched block itself) is flushed in F1, F2, the fetch buffer, D1 and
  D2, and the icache withdraws a walk request of such a block;
* ``ftq_pf_flush`` when the override cut the prefetch pointer. The engine's
  advance and stop of cycle t+1 were decided before it saw the cut, so the
  FTQ drops both in that cycle.

Refetch
~~~~~~~

The L1I waits for a block's second line only when the exit it was given ends
the block past its first line, or when a 32-bit instruction starts in that
line's last halfword. An override of entry ``k`` in cycle t extends the
block when ``k``'s old exit ends it in its first line and the new exit ends
it past that line (``start[5:1] + offset`` carries out of 5 bits). The FTQ
does not know the instruction's length, so a block with a 32-bit instruction
in the last halfword and its exit there counts as ending in its first line.
Its packet is whole, so the L1I's whole report keeps it from being fetched
again. The old exit and start are read at
``bp_p2_ptr`` and ``bp_p3_ptr``, which leave registers, so only the compare
with the new offset follows the override decision, and the result is
registered with the flush. P3 keeps the offset of the P2 exit, so in practice
only P2 extends a block.

An extended block is by then in F2 at the latest, because F0 never runs ahead
of P1. In cycle t+1 it is refetched when the fetch pointer is ``k + 1`` (the
block was handed to the L1I) and the L1I does not report through
``ic_whole_valid`` and ``ic_whole_ptr`` that the block's packet left F2 in
cycle t with its whole window. The refetch sets the flush pointer to
``k - 1``, so that ``k`` leaves F1, F2, the fetch buffer and D1 with the
younger blocks. It also holds ``ftq_f0_valid`` low for the cycle and puts the
fetch pointer back on ``k``, which is read again with its new exit from cycle
t+2. A block
not yet handed over is read with the new exit anyway. Pointer ``k - 1`` may
already be committed, which the age compare of the flush does not mind.

A redirect target is in F2 in its P2 cycle. Its packet is whole whenever its
second line was available there, so a refetch delays it only when that line
missed, missed in the ITLB or was denied, and the extended block then does not
hit in the sense of target 1 either. ``ic_whole_valid`` and ``ic_whole_ptr``
leave L1I registers and reach only the flush pointer, the F0 valid and the
fetch pointer register.

A predecode correction in cycle t+1 takes the partial flush instead. Its
entry is never younger than the override's entry of cycle t, so its flush
covers the override. The partial flush never carries a backend redirect: in
the cycle of a backend redirect it still presents the correction or the
override, and ``ftq_flush_all`` drops everything beside it.

Backend redirects and predecode corrections restart F0 and clear the F1 and
F2 valid bits in their own cycle, as the redirect chain of the interface note
needs. A predecode correction comes from D2's registers, and its partial
flush reaches F2's lookup in the same cycle. ``ftq_flush_all`` (a backend
redirect or a fence) reaches only F0's request and the F1 and F2 valid bits
in its cycle. The icache and delivery register it and apply it one cycle
later, and the FTQ raises ``ftq_pf_flush`` from a register in the next cycle
and drops the engine's advance and stop of that cycle as after an override.

Fetch requests
--------------

F0 is offered, in priority order, the redirect target, the entry at the fetch
pointer when it has been written, or the P1 block when P1 writes the entry at
the fetch pointer in the same cycle. F0 therefore takes a block from P1 at the
earliest in the cycle P1 writes it, and never from P1's next start, so a
block in F2 in cycle t was in P1 no later than cycle t-2 and has passed P3.
The bound checker asserts that F0 never names an entry past the predict
pointer, and names the entry at it only with a P1 write.

A normal request is not withdrawn by an override of the same cycle. F0 may
therefore launch a block that the override drops, and the registered flush
removes it from F1 in the next cycle, before it can start a walk or reach F2.

Each request carries the block's exit offset for the L1I, which fetches only
the lines and pages up to the block's end:

.. list-table::
   :header-rows: 1

   * - signal
     - value
   * - ``ftq_f0_offset``
     - the entry's offset, P1's on the bypass, or 15 for a redirect target,
       whose exit is not known yet
   * - ``ftq_target_exit_valid``
     - the target-pending flag and a P1 write, so P1 writes the redirect
       target's entry in this cycle (cycle 1 after a restart)
   * - ``ftq_target_offset``
     - ``bp_p1_offset``
   * - ``ftq_ovr_valid``, ``ftq_ovr_ptr``, ``ftq_ovr_offset``
     - registers: an override of the previous cycle, its entry and its new
       exit offset, so the L1I ends its copies of that block at the new exit

``fn_flush`` stops fetch until the next backend redirect. In the cycle of
``fn_flush`` and while stopped, a predecode correction is still accepted and
reported on ``ftq_rec_*``, but its target is not sent to F0. A backend
redirect in the same cycle as ``fn_flush`` restarts fetch.

Commit
------

Commit is a one-entry stage. An accepted commit copies the entry's flop fields
into the stage registers and launches the regfile read, and the records
appear with the stage one cycle later. ``s_commit_ready`` is high when the
stage is empty or ``bp_cm_ready`` is high, so commits stream at one per cycle.
A records write to the row being read is bypassed, because the regfile
returns unknown data then.

The entry is freed when the backend commit is accepted, not when training
takes it. While ``bp_cm_ready`` is low the queue can therefore fill behind the
stage and give the stage's slot to a new block. The stage keeps its own copy
of every field, and the BPU reads its metadata row when the commit is first
offered, so neither sees the new block.

A backend redirect can truncate a block after predecode wrote its records.
Records whose offset lies past the final exit are therefore masked at commit,
and ``ftq_cm_br_more`` is kept only when both records are. An entry that was
never predecoded (for example a fault block) commits with no records.

Timing
------

The redirect ready, F0 request and ``ftq_rec_*`` outputs are combinational
from the redirect and predecode ports, as the redirect chain requires. The
ready is one compare of ``s_redirect_idx`` with two registers that follow
the pointers, a full flag and the youngest index, each loaded from the
pointers' own update terms without arithmetic. The deepest path runs from
``s_redirect_idx`` through that compare and the arbitration to the pointer
registers, ``ftq_flush_all`` and ``ftq_f0_valid``. The data outputs of a
restart and F0's start, pointer and offset take the port's valid instead,
so the ready stays off them. The backend fire has no live select,
and ``ftq_partial_flush`` does not depend on the redirect port. The override
inputs reach only the entry fields, the pointer registers and the flush
registers. ``bp_p1_offset`` reaches ``ftq_f0_offset`` on the bypass, as
``bp_p1_start`` reaches the F0 start, and ``ftq_target_offset``, and the L1I
only registers both. The ``ftq_rec_start`` and D1
reads are 64-to-1 multiplexers on the entry flops. The D1 read ends in
delivery's D2 registers and in ``d2_target_reg``, so no exit field reaches
D2's check, D1 or the L1I in the cycle of the read.

Verification
------------

The testbench (``dv/unit/ftq``) drives random stand-ins that do only what
the neighbouring units can do:

* the BPU offers a P1 block in every cycle, P2 overrides only the block that
  P1 wrote in the cycle before, and P3 overrides only the block that left P2
  in the cycle before, when its exit is a taken ``IJUMP`` or ``ICALL``,
  changing the target alone;
* the icache holds handed-over blocks in a 4-entry fetch buffer, raises
  ``ic_f0_ready`` while it has room (never in reset), and parks a block now
  and then for a miss;
* delivery reads D1's entry one cycle after F2 with a random
  ``dl_d2_load``, takes the block into D2 in the next cycle, writes the
  records in the cycle after, and raises a correction there (a direct jump
  at any offset, or a fall-through at offset 15) that it holds until
  ``ftq_pdr_ready``;
* the prefetch engine walks written blocks within its lead of fetch, sends
  advances and stops of walked blocks from flops one cycle later, and decides
  nothing in a flush cycle;
* the backend redirects delivered entries, often the youngest, follows fences
  with a ``REFETCH``, stalls commit until the queue fills, and commits in
  order.

Resets are asserted in mid-traffic. A queue model written from the interface
notes predicts every output every cycle. On top of it, each committed entry
must have been fetched exactly once on its final path, the committed blocks
must chain through their final exits from the boot address, and no block
handed to F0 two or more cycles before an override may be younger than the
override's entry. A refetched block's first fetch is not on its final path.
The L1I's whole-packet report is random and names the last override's entry
half of the time, and the random runs fail unless some override refetches.
The model also checks the D1 read of every live block in D1 and, after every cycle with ``dl_d2_load`` high on a live pointer,
``ftq_d2_target`` against the entry's target or the P3 target of that cycle.

.. list-table::
   :header-rows: 1

   * - check
     - build
     - what it covers
   * - ``ftq_random64``, ``ftq_random8``
     - 64 and 8 entries, seeds 1 to 3, 100,000 cycles
     - random traffic as above
   * - ``ftq_full64``, ``ftq_full8``
     - 64 and 8 entries, seeds 1 to 3
     - commit stalled until the queue is full and fetched, F0 idle, a redirect on the youngest entry held for 8 cycles, then accepted after one commit with its target sent as the next entry
   * - ``formal-ftq``
     - 8 entries, SymbiYosys, smtbmc with yices
     - complete proof by k-induction at depth 12, and 9 covers reached

The proof and the bound checker share a shadow of the queue (``dmi_ftq_shadow``)
that is rebuilt from port events alone. It proves, with every input free
except the backend and delivery contracts below and reset allowed in any
cycle:

* occupancy at most 8, and commit <= fetch <= predict (or the target-pending
  case above);
* a P1 write never lands on a live entry and a truncated entry is live, and
  the live range of the FTQ equals that of the shadow in every cycle, so every
  allocated entry leaves exactly once, by commit or by a drop;
* every normal F0 request names a live entry not yet handed over on its path,
  or the P1 block written in that cycle, and a redirect request names the
  entry after the redirected one;
* F0 never names an entry past the predict pointer, and an override is
  followed in the next cycle by a partial flush that covers its entry;
* every live entry older than the fetch pointer has been handed over and no
  younger one has;
* commits reach training in pointer order;
* the redirect and predecode ready rules, the full flag and youngest index
  registers against the pointers, and no fetch after a fence until a
  backend redirect.

The contracts assumed in the proof, and asserted in the checker, are that the
backend commits the oldest entry, and that backend redirects and predecode
corrections name live entries that have been handed to F0. The checker also
asserts that the commit output is low from the second reset cycle, the
commit-stage hold, and that an F0 request is held until taken unless a flush
or fence withdraws it. ``rst`` gates none of the FTQ's readies or valids,
because every register behind them is reset in the same cycle. The top level
holds ``s_redirect_ready`` and ``s_commit_ready`` low during reset.

Not covered: the top-level run with the real BPU, icache and delivery, and
random runs longer than the CI length (set ``FTQ_CYCLES`` and ``FTQ_SEEDS``).
