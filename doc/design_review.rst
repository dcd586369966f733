Design review
=============

The plan was reviewed before design by reviewers who had only the
requirements and the plan, and a second set of cases was later found by
reading the plan against the requirements. Each row below is a case that
broke the plan, the fix we made, and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A redirect to a hitting block meets an R beat in cycle 0, refill writes take the macros first, and delivery slips to cycle 6 or later.
     - high
     - A redirect's F0 read wins over every macro write. Beats wait in a beat buffer with RREADY backpressure, and the MSHR stays visible until its buffered beats are written.
     - ``icache_unit`` (redirect with R beats in cycle 0, packet in F2 in cycle 2), ``top_redirect_latency_traffic`` (beats forced into cycles 0 and 1 of each redirect) and ``formal-latency_icache``. In variant B the same tests run as ``top_b_redirect_latency_traffic`` and ``top_b_redirect_flushed_prefetch`` with the prefetch buffer and its moves in the traffic. The moves fall where the traffic puts them and are not forced into cycles 0 and 1.
   * - Two MSHRs for different lines of one set both take way w from an unchanged PLRU, and interleaved beats leave a line tagged E holding half of line A.
     - high
     - The victim is chosen at allocation among ways no live MSHR of the set holds, stored in the MSHR, and the PLRU updates at allocation. A prefetch never takes the last unheld way.
     - ``icache_unit`` (two prefetches and four demand misses in one set with interleaved bursts, victim after hits) and ``make model`` (both Murphi models).
   * - After a redirect, F0 fetches the target from the port and again from P1, and with a full FTQ fetches a stalled P1 block whose index aliases the oldest entry.
     - high
     - Fetch keeps the index of its next block, and P1 is bypassed to F0 only in the cycle P1 writes the entry with that index. F0 idles when the FTQ is full and fully fetched.
     - ``formal-ftq`` (nothing lost or duplicated, every F0 handoff once per path), ``ftq_full64``, ``ftq_full8`` and ``top_ftq_full`` (commit stalled until the FTQ fills).
   * - A redirect into the last halfword of a line holding a 32-bit instruction reaches decode in cycle 7, because blocks ended at the line end.
     - high
     - A block covers 32 bytes from its start and may cross one line and one page. Tags are split into even and odd sets, data halves are separate macros, and the ITLB has two fetch lookups.
     - ``top_redirect_latency`` (every halfword offset of a line and the last halfword of a page, worst 5 cycles) and ``deliver_latency``.
   * - A call in P2 pushes its return address in the same cycle that the next block in P1 writes its checkpoint, and a mispredict in that block restores a stack without the return address.
     - medium
     - The recovery checkpoint is written at P2, with the RAS fields taken from the state entering the block's own push or pop.
     - ``bpu_ras`` (mispredicts in the first block after calls and returns) and ``tlm_bpu_ras`` (return stack against the reference model).
   * - A prefetch MSHR fetching old code is made stale by fence.i, a demand for the new code merges into it, and the parked block waits for ever.
     - high
     - A stale MSHR writes no beat and matches no lookup. A lookup that finds one waits until it frees and then allocates, and a parked block replays when its MSHRs complete. (The stale-record change below replaces the wait with a re-arm of the stale MSHR.)
     - ``icache_unit`` (fence.i with misses in flight to the fenced lines), ``formal-mshr`` (no line made valid by an MSHR that saw fence.i), ``top_fence_i_inflight`` and ``make model``.
   * - The IFU alone is reset during a walk, and the old walk's response is installed as the translation of a new request. The same holds for AXI IDs.
     - medium
     - The IFU's reset is also the reset of its AXI and L2 TLB ports. The L2 TLB response echoes VPN and ASID, and a mismatch is dropped.
     - ``itlb_tlb`` (reset in mid-walk, mismatched and unexpected responses, a lookup in the first cycle after reset), ``icache_unit`` (reset in mid-burst), ``top_reset_traffic`` and ``top_reset_traffic_vm``.
   * - A prefetch AR waits for ARREADY during an L2 stall when a demand miss is detected, and AXI forbids withdrawing it.
     - medium
     - Target 4 is measured from detection to ARVALID with the demand address, cycles lost to an earlier AR waiting on ARREADY are reported apart, and the target is also measured with ARREADY held high.
     - ``icache_unit`` (target 4 with random ARREADY, cycles behind a waiting AR counted apart, and with ARREADY held high) and ``top_arready_high``.
   * - In F2 the path from the physical address through 16 PMP compares to the allocate decision and the MSHR write enables takes about 2.85 ns against 2.604 ns.
     - medium
     - MSHRs are allocated from the tag miss and MSHR match alone. The PMP and PMA result is registered and gates ARVALID in the next cycle, and a faulting block frees its MSHR without an AR.
     - ``icache_unit`` (a PMP-denied line that misses frees its MSHR without an AR). ``make synth`` and ``make synth SYNTH_VARIANT=1`` time the F2 path, and after the backend redirect timing change no path fails at either corner before placement (synthesis note).
   * - With 2 MSHRs a prefetch cap of 12 lets prefetches hold every MSHR, and redirects that abandon demand misses can use up the demand reserve.
     - medium
     - The cap is a parameter equal to the MSHR count less a demand reserve (1 of 2 in the proof build). An abandoned demand block hands its MSHRs to the prefetch class when the cap allows. Tests later showed that this leaves the reserve to two abandoned blocks, and demand lookups now reclaim prefetch-class MSHRs (see the faults found by tests).
     - ``icache_unit`` (back-to-back redirects during misses with every prefetch MSHR busy, through test-driven prefetch requests) and ``formal-mshr`` at 2 MSHRs with a cap of 1.
   * - Blocks predicted during the init sweep commit after it ends and train tables from metadata that no lookup produced.
     - medium
     - FTQ entries predicted during the sweep are flagged and train nothing.
     - ``tlm_bpu_random`` and ``bpu_random`` (redirects during the sweep and reset in mid-traffic, against the reference model).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The backend holds all 64 FTQ blocks and redirects on the youngest. The next entry is the oldest uncommitted one, so the target either has no entry or overwrites a live one.
     - high
     - ``s_redirect_ready`` (and the predecode correction's ready) is low while the FTQ is full and the redirect names the youngest entry, until a commit frees the oldest. The backend keeps committing while a redirect waits.
     - ``ftq_full64``, ``ftq_full8``, ``formal-ftq`` (the waiting redirect is a proved property and a reached cover) and ``top_ftq_full``.
   * - A block starting at page offset 0xFF0 holds four 32-bit instructions and its window crosses into an unmapped page. The fault was reported at the block start on a legal instruction.
     - high
     - Faults are kept per line. Instructions wholly before the faulting line are delivered, the fault goes to the first instruction that needs a byte of that line, and no fault is delivered when the block exits earlier.
     - ``deliver_flow`` (faults on the second line, including a block that exits before it) and ``top_pagecross`` (a block whose later bytes lie in an unmapped page after a return).
   * - In variant B, a line moving from the prefetch buffer into the L1I takes two writes, fence.i arrives between them, and the second write sets the valid bit of the old line.
     - high
     - Each move is done by an MSHR-like record (line, victim way, stale bit) that takes part in the fence.i, duplicate-line and victim checks until its last write is visible.
     - ``make model`` (both Murphi models pass with the move record and fail without it), ``formal-mshr_b`` (the miss unit of variant B with the move record) and ``icache_unit_b`` (fence.i accepted after the first and after the second write of a move, after which the line is fetched again with the new code).
   * - A 32-bit taken branch straddles two blocks, and neither the IFU nor the backend had a rule for which FTQ entry owns it.
     - medium
     - An instruction belongs to the block that holds its last halfword and uses that halfword's offset for decode lanes, redirects, commit, training and history.
     - ``deliver_flow`` (straddles across blocks, lines and pages) and ``top_rvc`` (32-bit instructions straddling 32-byte and 64-byte boundaries against the QEMU trace).

Review of the release changes
-----------------------------

The changes of this release were reviewed from the requirements and the
specification alone: the registered advance and stop of the prefetch engine,
the emptying of the hint queue, the registered copy of the protection inputs,
the registered PLRU, valid and mark writes of the L1I, the reset that no
longer gates internal handshakes, and the return stack wrong-path test. The
faults below were worked through the notes cycle by cycle. The first was also
seen in ``make test-prefetch_unit`` (seed 1), with a check added to a copy of
its testbench that reports an advance moving the prefetch pointer past a block
whose last line never went to the ITLB's prefetch port. That check is not part
of the test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The backend redirects entry ``k`` in cycle t, in which W decides an advance from a block of the old path. The FTQ puts the prefetch pointer at ``k + 2`` with predict at ``k + 1``. In cycle t + 1 the registered ``pf_advance`` arrives, no push happened in cycle t, and the advance row moves the pointer to ``k + 3``. P1 writes ``k + 1`` in that cycle, so predict becomes ``k + 2`` and prefetch is past predict while fetch is not, which the pointer order of the FTQ note forbids, and block ``k + 2`` is never walked. After a P2 override of ``k`` with fetch at f older than ``k``, the same advance moves the pointer from f to f + 1, and the engine, flushed, never walks block f. In ``prefetch_unit`` (seed 1) 20 such advances arrived in the cycle after a redirect, the first in cycle 6134, and each moved the pointer past a block that was never looked up.
     - medium
     - The note now states the timing of ``ftq_pf_flush``: it is high in the cycle in which the FTQ decides the move, the engine decides no advance or stop in that cycle and clears the one it registered before, and the flush row overrides an advance or stop arriving in that cycle. A read of ``dmi_prefetch.v`` and ``dmi_ftq.v`` found the RTL built that way, so the case cannot occur in the IFU. The 20 advances came from the unit test's FTQ stand-in, which raises ``ftq_pf_flush`` one cycle after its own pointer move.
     - no test yet that checks the pointer passes only walked blocks; the FTQ stand-in of ``prefetch_unit`` still raises the flush a cycle late (listed as a weakness)
   * - A register read is accepted in cycle c with ``rst`` low, and ``rst`` rises in cycle c + 1. The register port table promises ``s_reg_resp_valid`` one cycle after every accepted access, but the top level holds it low in every reset cycle, so the response is never given. A backend that is not reset with the IFU waits for it. The L2 and the L2 TLB are told to drop their outstanding responses at a reset, but the register port has no such rule.
     - low
     - The interface note now states that an access accepted in the cycle before ``rst`` rises gets no response and that the register master drops it at the reset, as the L2 and the L2 TLB do.
     - no test needed for the rule (the response assertion of the top-level checker is disabled while ``rst`` is high)

For the other changes we found no fault:

- Hint queue emptying. We worked fence.i, sfence.vma, a ``satp`` change and a
  privilege change against hints in W, T, Q0, Q1, in the queue and waiting at
  the port with ``m_hint_ready`` low, and a hint presented in the cycle of the
  event. Every stage is emptied by the same events, so no hint translated
  before one of them reaches the port after it.
- Registered protection copy. We worked a PMP or PMA change in cycle t
  against candidates in every stage, a Q1 candidate held for an MSHR over
  many cycles, a hint entering the queue in cycle t and t + 1, and changes in
  two cycles in a row. Every request or hint after cycle t + 1 was checked
  against the new values, and a request in cycle t was checked against the
  values of t - 1 as the note states. We did not review an accepted prefetch
  whose AR leaves after the change, which the note leaves ordered before it.
- Registered L1I writes. We worked a second allocation to one set in the
  next cycle, a probe and an F0 read in the cycle after a first or last beat,
  fence.i in the cycle after a registered valid set and in the cycle of a
  last beat, and two packets in a row on one marked line. The only
  difference from an immediate write is the lost hit touch that the L1I note
  states, which is already listed as a known weakness.
- Reset of internal handshakes. Apart from the register response above, we
  worked a P2 override, a commit taken by training, a predecode record write
  and a prefetch request in the first reset cycle, and a ``satp`` change
  during reset. Each touches only state that the same edge resets, or rows
  that the init sweep or a later write overwrites before any read. We did not
  work a reset of one cycle against the registered L1I writes of the cycle
  before it, because the notes do not say whether reset or the write wins at
  that edge.
- Prefetch advance after a push. We worked a one-line and a two-line block
  that fetch takes in the cycle W reads it. The added check in the unit test
  reported no advance past an unwalked block outside the cycle after a flush.
  The engine's stop, whose "between fetch and the pointer" condition rejects
  a stop of a dropped block, was also worked against a flush in the cycle
  before it arrives, and is safe.
- Return stack test. A repair that empties the stack still predicts its
  returns taken, to address zero, so the test catches it. Returns whose block
  misses both BTBs are outside the test, which is already listed as a known
  weakness.

Review of the override timing change
------------------------------------

After the first synthesis runs showed every failing path running from the P2
and P3 overrides through the FTQ into the L1I, the prefetch engine and
delivery, the plan was changed so that an override reaches the other units a
cycle later from registers, and the layout was split unit by unit. The change
was reviewed from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - F0 takes P1's next start in cycle 1 after a redirect, so fetch runs a cycle ahead of P1. A P3 override in cycle 3 squashes a block that is already in F2, reaches D1 before the registered flush, and is delivered as correct path under an entry that the override's target reuses.
     - high
     - F0 takes a block from P1 at the earliest in the cycle P1 writes it, never from P1's next start. The registered flush is applied to D1 as well. The bound checkers assert that no block younger than an override's block reaches D2 and that no block in F2 is younger than an override of the same cycle.
     - ``top_override_first`` and ``top_b_override_first``: the first block after backend and predecode redirects is overridden at P3 and at P2, with the block behind it taken by F0 from P1 in the cycle P1 writes it, and after ``fence.i`` and ``sfence.vma`` with the first block missing in the L1I and the ITLB. Each case must occur 20 times, and the backend checks every delivered instruction. ``top_ittage_override`` runs the interpreter with the same assertions.
   * - In the unit-by-unit layout every unit port gets 40% maximum and 5% minimum delays. The override path spans the prediction unit and the FTQ in one cycle, so a correct 2,250 ps path fails the prediction unit's run, while two 1,500 ps halves of a 3,000 ps path pass both runs. The minimum delays credit hold with 260 ps that a flop-to-flop path does not have.
     - high
     - A same-cycle path between units gets a split budget in the one SDC, with the producer's output delay and the consumer's input delay adding up to the period less a wire allowance taken from the full-block synthesis paths. Each split is a timing exception with its reason. Minimum delays are no larger than the shortest real path on the far side.
     - ``make pnr`` on every unit with the split budgets, and ``make synth`` of the full block for the same paths before placement. So far ``make pnr`` has finished on the fence and monitor unit only (the synthesis note lists the other units).

Review of the stale-record change
---------------------------------

After a ``fence.i`` test showed a fetch waiting for a stale move past target
4, the rule for records that a ``fence.i`` makes stale was changed: a stale
record holds no way, a stale move frees at once, and a lookup re-arms a stale
MSHR of its line. The first draft of the change was reviewed from the
requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Variant B. F2 misses line X in the L1I, hits it in the prefetch buffer in the cycle a ``fence.i`` is accepted, and starts a move. The move was neither made stale by the fence nor overtaken by a later one, so it wrote old code, set the valid bit, and the fetch after the fence delivered it.
     - high
     - Records started in the fence's own cycle are stale too, and the fence's valid clear wins over a valid set in the same cycle. The records take the fence from a register one cycle later, every record counts as stale in that cycle, and the move record frees at its end.
     - The miss checker (every MSHR live after a fence is stale, the move is free, no valid set beside a fence) in every simulation with the L1I; ``icache_unit`` and ``icache_unit_b`` (``fence.i`` raised in the cycle F2 allocates an MSHR for the line, in the cycle the miss unit accepts a prefetch of it and, in variant B, in the cycle a move starts; the registered fence drops or stales each of these starts, and the line comes back with the new code); ``top_fence_i_own_cycle`` and ``top_b_fence_i_own_cycle`` (each code rewrite's ``fence.i`` held for a refill or move start); ``top_fence_i_window`` and ``top_b_fence_i_window`` (a last beat, a move start and a buffer refill in the fence's cycle and in the cycle after, each with a demand miss in F2, then the refetch to those lines); ``formal-fencei`` and ``formal-fencei_b``; ``make model`` (``miss_pipe`` fails on "valid line is whole and current" when records of the fence's cycle stay live).
   * - A demand MSHR for X is stale after a ``fence.i``, and a new demand for X allocates a second MSHR at once, so X has two MSHRs, which the requirements' proof forbids. The draft weakened the proof to records that are not stale.
     - high
     - A demand or prefetch for a line that a stale MSHR holds re-arms that MSHR. It takes a victim, presents its AR at once on its own ID (or keeps a stale AR not yet accepted) and drops the beats owed to the stale request through the drain, which relies on AXI4 returning the bursts of one ID in order. The MSHR proof keeps "at most one MSHR per line".
     - ``formal-mshr`` and ``formal-mshr_b`` unchanged in that form; ``formal-fencei`` and ``formal-fencei_b`` (the L2 answers a reused ID after the drained burst); the miss checker (a lookup re-arms a stale MSHR it can re-arm, the re-armed MSHR presents or owns its AR in the next cycle); ``icache_unit`` and ``icache_unit_b`` (demand ARs after a ``fence.i`` within 2 cycles of detection); ``top_b_fence_i_inflight`` and the target 4 measurement of ``top_fence_i_own_cycle`` and ``top_fence_i_stale_set`` in both variants; ``make model`` (both models fail on "one record per line" with a second MSHR beside a stale one).
   * - Three prefetches and a parked demand hold all four ways of a set, a ``fence.i`` makes them stale, and the demand after the redirect finds no victim way, so its AR waits for a stale burst.
     - high
     - A stale record holds no victim way or buffer line, because it never writes again.
     - The miss checker (held ways are exactly those of live records that are not stale) in every simulation with the L1I; ``icache_unit`` and ``icache_unit_b`` (four stale records in one set, then demands to a fifth line and to the parked line, each AR within 2 cycles of detection); ``top_fence_i_stale_set`` and ``top_b_fence_i_stale_set`` (a ring of eight lines in one set with code rewrites while they are in flight); ``make model`` (``miss_msg`` at four ways, and a demand waiting for a way that a stale record holds fails).

Review of the backend redirect timing change
--------------------------------------------

After the override change, synthesis showed every failing path starting at
the backend redirect port and running through the FTQ's live check into F2's
lookup, the MSHR allocation and, in variant B, the prefetch acceptance. The
plan was changed so that a redirect is a plain transfer that must name a live
entry, and so that only the target read, F0 and the F1 and F2 valid bits see
it in its own cycle. The change was reviewed from the requirements and the
plan alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - F2 allocates for a block that a redirect of the same cycle drops. The abandoned MSHRs sent wrong-path ARs, joined the prefetch class past the cap and counted as late and used prefetches that the engine never made, and two redirects in a row left a correct-path demand without an MSHR.
     - medium
     - An MSHR presents its AR at the earliest in the cycle after its allocation, so the drop, registered in that cycle, keeps the dropped block's new MSHRs off the AR channel and frees them with their victim ways. The block's merges and counter events are undone or never made, from registers. The interface specification states which effects of the dropped lookup stand (hits keep their PLRU touch and mark clear, a reclaim stays).
     - ``top_redirect_f2_miss`` and ``top_b_redirect_f2_miss``: backend redirects held until F2's demand lookup misses for a block that they drop, with one line missing, both lines missing, a line in a prefetch MSHR, every prefetch MSHR busy, and a second redirect in the next cycle on an older live instruction. Each case must occur 20 times. The testbench checks that the new MSHRs present no AR, never join the prefetch class and are free two cycles after the redirect, and that a prefetch MSHR merged into keeps its class. The backend checks every delivered instruction and targets 1 and 4 of each redirect's own target, and the L1I model checks the counters. Both pass at seeds 1 and 2. At seed 1 in variant F, 2,907 redirects met a miss (1,313 with one line missing, 232 with both, 1,362 with a line in a prefetch MSHR, 143 with every prefetch MSHR busy, 1,137 followed in the next cycle by a redirect on an older instruction) and 1,806 new MSHRs freed without an AR. Before the change every such lookup was withdrawn by the redirect and no case was reached.
   * - The port table said that the redirect ready is low only during reset. It is also low while the FTQ is full and the redirect names its youngest entry, which neither a backend nor a latency count from the valid would expect.
     - low
     - The port table states both cases, and target 1 is counted from the transfer.
     - The backend redirect port section of the interface specification (both cases, the ready depends only on the index and the FTQ's state, target 1 counted from the transfer). ``top_ftq_full``, ``top_ftq_full_refill`` and their variant B runs hold redirects on the youngest entry of a full FTQ, check the ready rule in every cycle and count target 1 from the transfer.

Review of the paths between layout partitions
---------------------------------------------

The stage budgets read from the full-block netlist showed delivery chains
that cross two or more unit or stage edges in one cycle, and fence.i still
reached F2's lookup and the miss unit in its own cycle. We changed the plan so
that no same-cycle path crosses more than two partition edges, and so that
each unit's ports are timed against its own clock tree at each corner. One
reviewer with only the requirements and the plan looked for faults in the
change.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - MSHR M for line X has its AR out before a fence.i. Its last beat is written in the cycle after the fence, after the valid clear and before the registered fence marks M stale, so X is set valid with old code and the fetch after the fence delivers it. A move or a prefetch buffer refill in that cycle does the same.
     - high
     - In the cycle after the fence a record counts as stale when its stale bit or the fence register is set, for every data, tag, valid and prefetch buffer write enable.
     - ``icache_unit`` and ``icache_unit_b`` (``fence_stale_window``: a demand last beat and a prefetch last beat written in the cycle after the fence; removing the window fails the bound fence.i checker), ``top_fence_i_window`` and ``top_b_fence_i_window`` (a last beat, a move start and a buffer refill in the fence's cycle and in the cycle after, each with a demand miss in F2, then the refetch to those lines, every case at least 10 times, no stale byte, no AR from the fence cycle's lookup, target 4 for the refetch), ``formal-fencei`` and ``formal-fencei_b`` (no array write in the cycle after a fence), and ``make model``, where the ``no_stale_window`` configuration of each Murphi model fails on a last beat written over old code.
   * - A block of 16 RVC instructions with a cold ``c.j`` at instruction 10 is corrected in its first D2 cycle, but the exit record register read in D1 still holds the old exit, so the second D2 cycle delivers past the ``c.j`` or corrects a second time and pushes the target to cycle 6.
     - high
     - D2's correction writes its new exit into D2's exit register in the cycle it writes the FTQ entry, so the second cycle uses the corrected exit.
     - ``deliver_skid`` (directed redirects to 16 RVC instructions with a cold ``c.j`` at the tenth; a second correction of the block is an error, and the cover ``c_correct_first_of_two`` must be hit), ``top_correct_long`` and ``top_b_correct_long`` (at least 400 corrections with target 1 measured from the correction, 240 of them in blocks of more than eight lanes) and ``top_rvc_correct_long`` and ``top_b_rvc_correct_long`` on the rvc program.
   * - With the D1 skid entry full of packet C, a backend redirect clears D1, D2 and the buffer, but C stays in the skid entry and is delivered on the wrong path under a freed FTQ index, and the redirect's target waits a cycle.
     - high
     - Every flush that clears D1 clears the skid entry in the same cycle.
     - The assertion ``a_skid_clear`` of ``dmi_deliver_checker`` in every simulation with delivery; ``deliver_skid`` (the skid entry full at a correction, at the registered redirect and fence flushes and at the override flush, read from the ports and from the covers ``c_skid_full_at_correction``, ``c_skid_full_at_flush_all`` and ``c_skid_full_at_override_flush``); ``top_redirect_latency_backpressure`` and ``top_b_redirect_latency_backpressure`` (target 1 with decode stalled between redirects).
   * - With the exit record register in the FTQ, a predecode correction would run from the FTQ through D2's check and back through the FTQ into the L1I in one cycle, three partition edges.
     - medium
     - The compared fields are registered on D2's side (final before the D1 read, because P3 changes only indirect targets). Only the buffer's target is registered in the FTQ, with the P3 write bypassed, and D2 presents the correction from registers.
     - ``make pnr-synth-timing-dmi_d2_exit`` (D2's exit half before placement on its split times) and ``make synth`` of the full block in both variants, whose worst slow-corner arrival is checked against the 2,350 ps budget.
   * - A minimum and maximum latency pair on the virtual unit clock is applied by launch and capture role, not by corner, so every unit output is charged the difference between the slow and fast trees at slow-corner setup. Read as SDC values, the split sentence also gave each path two wire allowances too few.
     - medium
     - Each corner is signed off with its own virtual clock latency. The split rule states the two shares, so the two SDC delays of a crossing add up to the period plus the allowance.
     - ``syn/constraint.sdc`` and ``syn/unit_clock.tcl``, which time unit ports against the clock tree's own arrival at each corner, and the unit layouts of ``make pnr`` listed in the synthesis note.

Faults found by tests
---------------------

These faults were found by a test after the design was built. Each row keeps
the review's columns.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - Every prefetch MSHR is busy (12 at the cap) when a redirect abandons a block parked on two missing lines. Its MSHRs cannot join the prefetch class at the cap, so they stay demand, and the engine refills the cap as prefetches finish. A second abandoned block takes the rest of the reserve, and the next redirect's block finds all 16 MSHRs in flight. In ``top_b_t4_prefetch_busy`` (seed 1) its demand AR came 8 cycles after the redirect, in 1 of 214 redirects to missing lines.
     - medium
     - An abandoned block's MSHRs join the prefetch class even past the cap and count against it. That still let two blocks abandoned in a row beside 12 prefetches fill all 16 MSHRs (``top_t4_prefetch_busy``, seed 1, 15 cycles). A demand lookup short of free MSHRs now reclaims prefetch-class MSHRs chosen from a registered mask. A reclaimed MSHR whose AR is out leaves a drain count on its ID, and the owed burst, which AXI4 returns ahead of the new request's, is accepted and discarded.
     - ``top_t4_prefetch_busy`` and ``top_b_t4_prefetch_busy`` (target 4 from the redirect with the cap full for about 40% of the run, worst 3 cycles at seeds 1, 2 and 4 in both variants), ``icache_unit`` and ``icache_unit_b`` (reclaim before and after the AR, and row 10's redirect storm), the miss unit's bound checker (a lookup always finds a free or reclaimable MSHR, owed beats write nothing) in every simulation with the miss unit, ``formal-mshr``, ``formal-mshr_b`` and ``make model``.
   * - A backend redirect on the youngest entry of a full FTQ waits with ``s_redirect_ready`` low for a commit. The L1I read the redirect target and held every refill write for the port's valid alone, so a target line whose last beat arrived during the wait was still in the beat buffer when the accepted redirect read it. In ``top_ftq_full_refill`` (seed 1) the first instruction reached decode 10 cycles after acceptance.
     - medium
     - The L1I reads the redirect target and holds refill writes only for a redirect with ``s_redirect_ready`` high. The ready is one compare of the index with registers, and the read address takes the port's valid alone.
     - ``top_ftq_full_refill`` and ``top_b_ftq_full_refill`` (50 redirects held while their target lines refill, target 1 worst 5 cycles at seeds 1, 4 and 5 in variant F and 1 and 5 in variant B), ``top_ftq_full``, ``top_redirect_latency_traffic``.
   * - A redirect to a ``c.j`` in a line's last halfword, with that line resident and the next line missing and uncacheable, reached decode in cycle 69 (82 in variant B), because every block that starts in a line's last halfword waited for its next line and page.
     - medium
     - Such a block with its exit there needs the next line only for a 32-bit instruction. F2 takes the length bits of that halfword from each source of the first line beside the hit compare, and reads both lines only while the first line misses.
     - ``top_p2_last_halfword`` and ``top_b_p2_last_halfword`` (target 1 over 390 qualified redirects, worst 5 cycles), ``icache_unit`` and ``icache_unit_b`` (last_halfword_start, last_halfword_waits, last_halfword_short), ``a_last_halfword_whole``.
   * - A redirect to a ``jal`` whose exit P2 moves into its resident first line in cycle 2, at a page end with the next page out of the ITLB, made a walk of that page in cycle 2 and reached decode in cycle 27 (35 to 50 in variant B).
     - medium
     - The walk of a redirect target's second page is withdrawn in cycle 2, and F2 hands the target over without that page when its first line is present. The block fetched from the line end walks the page when the exit stays past it.
     - ``top_p2_first_page`` and ``top_b_p2_first_page`` (no L2 TLB request for the page, target 1 worst 5 cycles), ``icache_unit`` and ``icache_unit_b`` (second_page_short, ftq_block_walks).
   * - A block that P2 ended in its first line after F0 had taken it with P1's 32 bytes sent an uncached AR for the next line and waited for its beats, on 95 of 99 passes through it.
     - medium
     - The FTQ registers each override's entry and new exit (``ftq_ovr_*``). The fetch buffer, F1 and F2 take the new exit in the next cycle, the walk of an unneeded second page is withdrawn then, and a second line looked up in the cycle before is undone before its AR (``lk_drop_hi``).
     - ``top_p2_after_f0`` and ``top_b_p2_after_f0`` (no AR for the next line on 99 checked passes), the first-line monitor in every top-level test, ``ftq_random64`` and ``ftq_random8`` (the registered override exit).
   * - A redirect target handed over without its missing second line allocated nothing for it, so the line's AR came in cycle 5 from the block fetched from the line end, against the rule that a miss is detected in its block's first F2 lookup (115 of 120 redirects).
     - medium
     - The short packet's first F2 cycle also looks up the missing second line, and the lookup is undone in cycle 3 when P2's override ends the block in its first line. No park waits on it and it sets no sticky fault.
     - ``top_short_target_ar`` and ``top_short_target_fill`` in both variants (ARVALID for the second line by cycle 3 on every qualified redirect), ``icache_unit`` and ``icache_unit_b`` (short_target, short_target_buffer, last_halfword_short).
   * - A block held in F1 while its page walk finished was marked for replay by a refill of another line into a retagged way of its set, so its missing line allocated only after a replay.
     - low
     - F1 keeps the tag written into each retagged way made valid after the read, and F2 compares it with its own page in its first cycle, so only a write of the block's line marks it.
     - ``icache_unit`` and ``icache_unit_b`` (other_line_walk_fill, own_line_walk_fill), the replay-mark assertion of the L1I checker.
   * - A block parked on two missing lines had its second line merged into an in-flight MSHR that finished, freed and was allocated to another line whose burst returned SLVERR while the block still waited for its first line. The park took that error as its second line's and delivered an access fault on valid code (``top_l2_errors``, seed 4, found by ``make top-seeds``).
     - high
     - The park takes an owner's error only while that owner is still busy for the block (``park_own_reg``).
     - ``top_l2_errors`` at seeds 1 to 6, and ``icache_unit`` and ``icache_unit_b`` (owner_reused_error, owner_reused_error_lo, which fail before the fix).
   * - The backend redirect's ready was a compare of the index with the youngest pointer, a decrement of the predict pointer, and fanned out to every select of the redirect's data, among them the L1I's read address and F1's sampled valid bits. ``make synth SYNTH_VARIANT=1`` missed setup by 34.6 ps on ``s_redirect_idx`` to ``s_redirect_ready`` and arrived 34.1 ps past the 2,350 ps budget.
     - high
     - The ready compares the index with two FTQ registers, a full flag and the youngest index, loaded from the pointers' own update terms. The selects of the redirect's data take the port's valid alone, and while a redirect waits F0 takes no block and a predecode correction waits, so only enables wait on the ready. The L1I takes the FTQ's ready on its own input for its redirect read, write yield and F1 load.
     - ``make synth`` and ``make synth SYNTH_VARIANT=1`` (no failing endpoint, worst WC arrival 2,270.8 ps and 2,310.7 ps), ``formal-ftq`` (the two registers against the pointers), the FTQ checker's ``a_wait_quiet``, ``icache_unit`` and ``icache_unit_b`` (redirect wait phase), ``top_ftq_full``, ``top_ftq_full_refill`` and their ``top_b_`` runs.
