Top-level verification
======================

The top-level testbench drives ``dmi_ifu`` at its default sizes through its
ports only, in variant F and, in a build of its own, in variant B. We wrote
its models and checks from the interface note and from the redirect chain and
fetch-block rules of the microarchitecture note. Expected instructions come
from commit traces of the test programs (see the programs note) or from
directed code images that the testbench writes into memory itself.

Testbench
---------

=================  ================================  ===============================================
model              file                              role
=================  ================================  ===============================================
top                ``dv/tb/tb_top.sv``               clock, reset sequence, port rules during and
                                                     after reset, register port, watchdog, summary
shared package     ``dv/tb/tb_pkg.sv``               sparse memory, PMP and PMA configuration,
                                                     scoreboards, page walk, RVC expansion
backend            ``dv/tb/tb_backend.sv``           trace replay, lane checks, redirects, commits,
                                                     fences, CSR state, decode backpressure, targets
                                                     1, 2 and 4
L2                 ``dv/tb/tb_l2_axi.sv``            AXI4 read slave with AR checks, random latency
                                                     and stalls, interleaved bursts, errors
L2 TLB             ``dv/tb/tb_l2_tlb.sv``            Sv39 and Sv48 walker with random latency and
                                                     request checks
hint receiver      ``dv/tb/tb_l2_hint.sv``           random ``m_hint_ready`` or long low stretches,
                                                     hint checks, record of hints
MSHR class probe   ``dv/tb/tb_miss_probe.sv``        bound into the miss unit, tells the models
                                                     which AXI ID serves a prefetch
F2 redirect tap    ``dv/tb/tb_f2_redirect.sv``       bound into the miss unit, raises a held
                                                     redirect in a cycle in which F2's demand lookup
                                                     misses
override monitor   ``dv/tb/tb_override_monitor.sv``  bound into the FTQ and the L1I, records the
                                                     first block after every redirect
correction tap     ``dv/tb/tb_pdr_monitor.sv``       bound into delivery, reports every predecode
                                                     correction the FTQ takes
first-line monitor ``dv/tb/tb_first_line.sv``        counts requests for the next line or page of
                                                     blocks that end in their first line
directed programs  ``dv/tb/tb_synth.sv``             code images for the latency, loop,
                                                     self-modifying code and remap tests
behavioural IFU    ``dv/tb/tb_ifu_model.sv``         fall-through stand-in for the RTL that checks
                                                     the testbench (``TOP_SELF=1``)
prediction model   ``dv/tlm/dmi_bpu_model.sv``       bound to ``dmi_bpu`` (see the reference model
                                                     note)
L1I model          ``dv/tlm/dmi_icache_model.sv``    bound to ``dmi_icache`` (see the reference
                                                     model note)
=================  ================================  ===============================================

Every random choice comes from a generator of its own seeded by ``+seed``,
so a run is repeated exactly by its seed. The simulator is built with
``--x-initial unique``, and every run starts from random register contents
(``+verilator+rand+reset+2``) with assertions on. The seed also sets the
length of the first reset (1 to 8 cycles).

Backend model
~~~~~~~~~~~~~

The backend keeps the position of the next instruction to retire in the
trace. A delivered lane on the correct path must carry exactly that
instruction. After retiring it, the backend compares the lane's predicted
next address with the next trace record. When they differ, or when the
instruction traps, returns from a trap, is a fence or writes ``satp`` or PMP,
every later lane is dropped as wrong path and a redirect follows after 10 to
30 cycles:

* a misprediction gets the kind of the instruction and the trace's next pc;
* an exception or a fetch-fault lane gets ``EXCEPT`` with the handler, and
  ``mret`` or ``sret`` gets ``EXCEPT`` with the next pc;
* ``fence.i`` and ``sfence.vma`` send a fence, then ``REFETCH`` in the same
  cycle or up to four cycles later;
* a ``satp`` write or the last PMP write gets ``REFETCH``, and the new CSR
  values are driven in the cycle the redirect is presented.

The redirect names the FTQ index and offset of the lane that diverged. CSR
state starts in M mode with ``satp`` zero. The PMA regions of the program's
configuration are driven from reset and its PMP values from its last PMP
write. Commits follow the order of correct-path entries, with random
backpressure, and go on while a redirect waits for ``s_redirect_ready``. An
entry is complete once a lane of a younger correct-path entry was taken or a
redirect naming it was accepted. ``m_dec_ready`` is random, with occasional
stalls of 10 to 60 cycles.

Directed programs use the same backend. Their reference is a small
interpreter over the memory image that knows straight-line code, ``jal`` and
always-taken branches, and reads the instruction bits through the current
translation when they retire, so code and mappings can change during a run.

L2, L2 TLB and hint models
~~~~~~~~~~~~~~~~~~~~~~~~~~

The L2 answers every AR with one 2-beat burst, critical half first, 14 to 40
cycles after acceptance. Data is read at acceptance, so a miss in flight at a
``fence.i`` returns the old code. Beats of ready bursts are picked at random,
which interleaves IDs, and ``RVALID`` and ``ARREADY`` are random. An injected
error sets ``SLVERR`` or ``DECERR`` on one beat. Two options serve the
prefetch tests: ``+axi_align_prefetch`` hands over a beat of a prefetch MSHR
first when beats are released at a redirect, and ``+axi_prefetch_extra`` adds
cycles to every burst whose MSHR is of the prefetch class. In the latency
tests the L2 holds ready beats while a redirect is pending and releases them
in the cycle the redirect is presented, so beats arrive in cycles 0 and 1.

The L2 TLB walks the tables at acceptance with the request's ``satp``, by the
walk of the RISC-V privileged specification without A and D updates, and
answers 1 to 30 cycles later. It gives a page fault for an invalid or
reserved PTE, a misaligned superpage or a walk without a leaf, and an access
fault for a PTE outside every PMA region. Leaf permissions are left to the
IFU. Both models drop every outstanding response on reset.

The hint receiver drives ``m_hint_ready`` high with probability
``+hint_ready_pct`` (100 by default) and can hold it low for stretches of
``+hint_low_min`` to ``+hint_low_max`` cycles, each started with
``+hint_low_permille`` per cycle.

Checks
------

Every test runs every check below. The first error stops the run
(``+max_errors`` raises the limit) and prints the last 24 decode lanes.

.. list-table::
   :header-rows: 1

   * - port
     - check
   * - reset
     - while ``rst`` is high every valid and ready output is low; in the first cycle after reset every ready output is high, a register read is accepted and ``CTRL`` reads 1
   * - decode
     - lanes contiguous; bundle held until ``m_dec_ready`` unless a redirect or fence is accepted; each lane follows the predicted path of the one before; the FTQ index stays or steps by one, and steps after a predicted-taken exit; offsets grow within an entry; the first lane after a redirect is the target in entry ``idx + 1``; no lanes between a fence and its redirect
   * - decode, correct path
     - pc, instruction bits (raw and expanded), control-flow type, fetch fault kind and upper flag against the trace; entries in order, none skipped, at most ``FTQ_ENTRIES`` uncommitted
   * - redirect
     - ``s_redirect_ready`` low exactly when the named entry is the youngest of a full FTQ; every transferred redirect names a live instruction (asserted in the bound top-level checker)
   * - fence, register
     - ``s_fence_ready`` and ``s_reg_req_ready`` high outside reset; one response per access, one cycle later; an unmapped address gives an error; ``STATUS`` shows the variant; ``CTRL`` bit 0 reads as written; ``PF_USED`` plus ``PF_UNUSED`` at most ``PF_ISSUED``
   * - AXI
     - AR held until ARREADY; ARID not outstanding; one outstanding AR per line, not counting bursts that the IFU discards (on an ID that a later AR reuses, or whose drain count in the miss unit rose at a reclaim or re-arm); ARLEN 1, ARSIZE 5, ARBURST WRAP, 32-byte aligned ARADDR, ARPROT 100; ARCACHE 1111 or 0010 as the PMA region is cacheable; no AR outside an executable PMA region
   * - L2 TLB
     - request held until ready with stable fields; one request outstanding; ASID equal to the ``satp`` ASID; mode Sv39 or Sv48
   * - hint
     - ``m_hint_valid`` low in variant F; valid held until ``m_hint_ready`` with a stable address; the address 64-byte aligned in an executable, cacheable PMA region
   * - progress
     - no decode transfer and no commit for ``+watchdog`` cycles (5,000) fails as a hang; ``+max_cycles`` fails the run
   * - prediction unit
     - the bound model agrees with every prediction, override, return stack drop and commit ready; a run in which it compared no block fails
   * - L1I
     - the bound model agrees with every delivered byte, demand allocation and victim, AR, R beat, prefetch request and prefetch event; a run in which it compared no packet fails
   * - L1I, variant B
     - no cacheable line is requested again after a packet took it from the L1I or the prefetch buffer, unless an AR or a packet of another line of its set or a ``fence.i`` came in between (``+tlm_icache_refetch``, kept apart from the model's contents); every such AR is counted and fails the run

An access fault on a correct-path lane is accepted only when an injected L2
error hit a line of that instruction. The backend then redirects with
``EXCEPT`` to the same instruction, as a retrying handler would.

Measurements
------------

Target 1. For every accepted backend redirect the testbench counts the cycles
from the transfer (cycle 0) to the first cycle with ``m_dec_valid``. The
block at the target uses the lines and pages from the target up to its
predicted exit, which ends it at ``start + 2 * (e + 1)``, and a block that
starts in a line's last halfword uses both lines. The exit is read from the
block's decode lanes: a lane predicted taken, or the last lane before the next
entry. When the next entry begins with a 32-bit instruction at offset 0 that
starts right after that lane, the instruction's first halfword is the block's
exit. While the exit is unknown (a redirect, a fence or a fault lane
comes first, or predecode corrects the block, whether or not the FTQ takes the
correction) the block is taken to use both lines of the 32 bytes from the
target, because the lanes then show the corrected exit and not the predicted
one.
A redirect qualifies when every line that the block uses was filled by an OKAY
burst since the last ``fence.i`` and is not in flight, every such page was
walked since the last ``sfence.vma`` of it or ``satp`` change (or fetch is
untranslated), no AR or L2 TLB request for them appears before delivery, and
``m_dec_ready`` stays high. In variant B a burst of the prefetch class fills
the prefetch buffer, and a line valid there counts as a hit like an L1I line.
A qualified redirect over 5 cycles is an error. The summary gives the count,
the worst case, a histogram and why each other redirect did not qualify.

Target 1 is also measured from every predecode correction that the FTQ takes
(cycle 0) to the first cycle in which the decode port shows its target in the
next entry. A correction qualifies by the same line, page, exit and
``m_dec_ready`` rules, when it is on the correct path and when the instruction buffer and
decode port ran empty in some cycle from 1 to 4, because older instructions
still waiting for decode go first. A backend redirect or fence before the
target ends the measurement unqualified. A qualified correction over 5 cycles
is an error, and so is a second correction of the same entry within 32
cycles with no backend redirect between them. The summary also counts the
corrected blocks that delivered more than 8 lanes, which took two D2 cycles
with the correction in the first. ``+pdr_latency_min`` and ``+pdr_long_min``
set the counts that a test must reach.

Targets whose exit P2 moves into their first line are counted apart. The
override monitor notes, for every F0 redirect, whether P1's exit in cycle 1
(offset 15 when P1 did not write the block) ends the first block past its
first line and a P2 override of that block in cycle 2 ends it inside. A
redirect or correction counts when the 32 bytes from its target cross into the
next line, the bound L1I model holds neither that line nor a prefetch buffer
copy of it at the end of cycle 1, and the lanes end the block in its first
line. The ports do not show an eviction, so the model's contents stand in for
them here. The summary gives the count from each source, how many of them
qualified, their worst case and a histogram, and ``+first_line_override_min``
sets the number of qualified ones that a test must reach.

Target 2. The ring programs run with decode and commit always ready. After a
warm-up, the span of the retire cycles of the next 2,000 taken branches is
divided by their number. The limit is 1.0 cycle per taken branch on a ring of
16 blocks (micro BTB) and 2.0 on a ring of 192 blocks (main BTB), with 2
cycles of slack for the window edges. A backend redirect inside the window is
an error.

Target 4. The ports do not show F2 detection, so we count from a backend
redirect, whose target block is in F2 in cycle 2. A demand miss on it must
show ARVALID with its line by cycle 4. A redirect is measured when its target
line is neither filled nor in flight and its page needs no walk. A line whose
bursts were all requested before the last ``fence.i`` counts as not in
flight, because the demand re-arms its stale MSHR. Cycles in which an earlier
AR waits for ARREADY are counted apart and subtracted. ``top_arready_high``
measures the same with ARREADY always high, and ``top_t4_prefetch_busy``
keeps the cases in which the class probe shows ``PF_MSHR_CAP`` live prefetch
MSHRs before the demand's ARVALID. ``top_t4_fill_set`` keeps the redirects
with an L1I valid-bit write (a refill's second write or a move's second
write, seen at the array's fill port) in either set of the target's 32 bytes
in cycles 0 to 2, and among them those with an MSHR free in cycle 2, which
must meet the bound.

Target 3. ``callgraph512_long`` runs twice with a fixed 24-cycle L2
(``ARREADY`` and ``RVALID`` always high) and decode always ready, first with
``CTRL`` written to 0 after reset and then with 1. ``MISS_STALL`` is read at
the end, and the prefetch counters after 2,048 quiet cycles, because they can
lag their events. The run with prefetch off must show ``PF_ISSUED``,
``PF_USED`` and ``PF_UNUSED`` at zero, and ``PF_LATE`` is printed only. The
second run fails unless ``MISS_STALL`` is at most half that of the first and
(``PF_USED`` + ``PF_LATE``) / (``PF_USED`` + ``PF_LATE`` + ``PF_UNUSED``) is at
least 70%. In CI both runs stop after ``TARGET3_INSTR`` instructions
(100,000, the cold pass and one hot pass), which still refetches every hot
line from the L2. ``make target3`` runs the whole trace in both variants.

Blocks that end in their first line. The first-line monitor follows every
block from its F0 request, through P2 overrides, the F1 lookup of its second
page and its F2 demand lookups, to its lanes on the decode port. A block
counts when its 32 bytes cross into the next line and its lanes end it in the
first line: at a predicted-taken exit, at a not-taken exit below offset 14
(plus the first halfword of a 32-bit instruction that the next block starts
there), or else at its 32 bytes. A block cut by a backend redirect, fence or
predecode correction before or after its fetch is left out, as are a block
whose first line missed in F2 and a block that starts in a line's last
halfword inside an instruction of the block before. Each case left out is
counted. For a counted block the monitor counts F2 lookups that missed its
second line, ARs for that line, ITLB misses of its second page and L2 TLB
requests for that page within 8 cycles of the miss. An AR is tied by its ID to
an MSHR, and so to the demand lookup that last allocated, re-armed or merged
into that MSHR before its first ARVALID, so a later block that misses the line
in its own lookup owns that AR. An AR whose MSHR is a prefetch in the next
cycle (an undone merge) belongs to no block. Every test prints the counts, and
``+first_line_check`` makes an AR or walk an error.

Passes through one block. ``+pass_block``, ``+pass_exit`` and ``+pass_forbid``
name a block, its exit and a line. Each delivery of the block with that exit
predicted taken is a pass. From the second pass on, ARVALID for the line since
the pass before is an error, and so is a first lane that comes more than
``+pass_gap_max`` cycles after the lane before it. The summary counts the
checked passes whose block a P2 override ended, and ``+pass_min`` sets how
many a test must reach.

Second line of a redirect target. With ``+second_ar_min`` set, every backend
redirect whose 32 bytes cross into a second line is followed. It qualifies
when the translation is off, the first line is filled, settled and held by the
L1I model, the second line is neither held by the model nor in flight, no AR
waits for ``ARREADY``, decode is ready throughout, the first lane is the
target, and the block's predicted exit after the P2 and P3 overrides (from
the prediction unit's entry writes) lies past the first line. Delivery may cut
such a block at the line end, so its lanes do not give the exit. A qualified
redirect must show ARVALID for the second line by cycle 4 and its first lane
by cycle 5.

First block overrides. The override monitor opens a record at every F0
redirect request, names its source (a backend redirect or a predecode
correction) and notes a P2 or P3 override of the first block within 12
cycles, whether F0 took the next entry straight from P1, and a demand miss or
an ITLB miss with a completed walk before the first packet. Every test prints
the counts of ten cases: each source with a P3 and with a P2 override, an L1I
miss and an ITLB miss each with both overrides, a P3 override whose squashed
block was taken from P1, and a P2 override whose next block was taken from P1
after it. ``+first_override_min`` sets the count that each case must reach,
and with it a P2 override in any cycle but 2 after the redirect, or a P3
override in any cycle but 3, is an error.

Far indirect targets. The prediction model counts committed indirect exits
whose target lies outside the block's 2 MiB region and its two neighbours,
and those among them whose P3 target came from ITTAGE and was right.
``+itt_far_min`` sets the count that a test must reach.

Misprediction rates are printed per control-flow type as information, with no
limit. Every test also prints a signature, a hash of every decode transfer and
every accepted AR with their cycles, which ``top_hint_ready_low`` compares
between two runs.

Tests
-----

Every test also runs in variant B as ``top_b_<name>``, with the same
arguments, except that ``top_b_hint_ready_low`` also requires hints and
``top_b_t4_fill_set`` has its own L2 latency and ARREADY (``TOP_B_ARGS_<name>``).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - covers, and what it requires
   * - ``top_<program>``
     - each program of ``TOP_PROGRAMS`` replayed from its trace
     - every check; a 32-bit instruction across a faulting page (``pagecross``); a PMP-denied line that misses (``pmpfault``); RAS overflow (``recursion``)
   * - ``top_redirect_latency``
     - 16-bit instructions at every halfword offset, 32-bit ones at even and odd offsets, across lines and the end of a page; a redirect after every instruction; R beats forced into cycles 0 and 1
     - target 1, also into the last halfword of a line; 300 qualified redirects, every halfword offset and the last halfword of a page
   * - ``top_redirect_latency_sv39``
     - the same in S mode with Sv39 4 KiB pages
     - target 1 with ITLB hits
   * - ``top_redirect_latency_backpressure``
     - the latency lines with ``m_dec_ready`` high 30% of the time and long stalls, except for 8 cycles after each redirect (``+dec_ready_after_redirect``)
     - target 1 with the instruction buffer, D1 and its skid entry full at the redirect; 300 qualified redirects
   * - ``top_redirect_latency_traffic``
     - callgraph with extra refetch redirects and R beats forced into cycles 0 and 1
     - target 1 under miss traffic, a redirect in the cycle of a refill
   * - ``top_redirect_flushed_prefetch``
     - callgraph with extra refetch redirects; at a redirect the L2 hands over a beat of a prefetch MSHR first
     - a redirect in the cycle of a refill for a flushed prefetch; 20 such beats in cycle 0 or 1 and 20 qualified redirects
   * - ``top_reset_traffic``, ``top_reset_traffic_vm``
     - four resets of random length with bursts (and a walk) in flight; a register read in the first cycle after each
     - reset rules, no response across a reset
   * - ``top_reset_one_cycle``
     - a first reset of one cycle from random contents, then three resets in mid-traffic
     - the shortest reset the interface allows
   * - ``top_fence_i_inflight``
     - 128 KiB loop; 30 times the lines with misses in flight and four others are rewritten, then ``fence.i``
     - no stale line after ``fence.i`` with misses in flight
   * - ``top_fence_i_own_cycle``
     - the same loop; 40 rewrites with the ``fence.i`` held until F2 allocates an MSHR or, in variant B, a move starts
     - records started in the fence's cycle are stale; 10 fences on a refill start and, in variant B, 5 on a move start
   * - ``top_fence_i_window``
     - fence_window; each ``fence.i`` held until F2 misses (a lookup that allocates or merges, or a parked block) in the cycle of a last R beat of an L1I refill or, in variant B, of a buffer refill, or with such a beat in the next cycle; in variant B also on a move start in the fence's cycle or in the cycle before it (valid write in the next cycle). A fence goes out on the ready case raised least so far, and a quarter of them wait for a lookup that allocates. The L2 holds last beats up to 30 cycles and, while a fence waits, offers them when F1 holds a block with a line not filled or F2 is parked. Backend actions come 0 to 2 cycles after their instruction. The image takes the trace's new code when the ``fence.i`` goes out, so bursts requested before it carry old code
     - no stale byte; no AR in the two cycles after the fence from an MSHR that the fence's lookup allocated; target 4 for the refetch's miss (10 redirects, 4 cycles from the redirect); each case at least 10 times
   * - ``top_fence_i_stale_set``
     - a ring of eight blocks in L1I set 0; 40 rewrites, each ``fence.i`` held until four lines of one set are in flight; prefetch bursts 200 cycles slower
     - re-arm of a stale MSHR, stale records hold no way; 5 fences with four lines of a set in flight, target 4 for a line with only a stale burst
   * - ``top_sfence_inflight``
     - the loop in Sv39; 30 times a page is remapped to another copy of its code, then ``sfence.vma`` of a random form
     - ``sfence.vma`` with misses in flight
   * - ``top_ftq_full``
     - commit held until 64 entries are delivered, then a redirect on the youngest; five times
     - redirect ready rule, no block fetched twice
   * - ``top_ftq_full_refill``
     - the same in callgraph512, fifty times, with bursts of the target's line returning while the redirect waits
     - target 1 for a redirect held with ``s_redirect_ready`` low
   * - ``top_dec_ready_low``
     - rvc with ``m_dec_ready`` high 15% of the time and long stalls
     - decode hold rules, buffer backpressure
   * - ``top_l2_errors``
     - callgraph with 3% of bursts failing and spurious L2 TLB responses
     - access fault on a failed demand fill and a later good fetch; dropped prefetch errors
   * - ``top_ubtb_loop``, ``top_mbtb_loop``
     - rings of 16 and 192 jump blocks
     - target 2
   * - ``top_cut_loop``
     - a ring of blocks cut after their second branch
     - two cycles per taken jump (two blocks, no bubble)
   * - ``top_arready_high``
     - the 128 KiB loop with ARREADY and decode always ready, three times ``TOP_INSTR``
     - target 4 without ARREADY stalls; 100 cases
   * - ``top_t4_prefetch_busy``
     - callgraph512 with the lead held at 32, ARREADY high and prefetch bursts 200 cycles slower, so the cap is full about 40% of the time
     - target 4 with every prefetch MSHR busy; 20 cases
   * - ``top_t4_fill_set``
     - 512 KiB of straight-line code with prefetch on. Each backend redirect is held until the L1I's fill port sets a valid bit (or, a quarter of the time, writes a line's first half) and goes out at once to a line of that set that is neither filled nor in flight, so its read holds the write into cycle 1 (or 2). Variant F has a 150 to 250 cycle L2 with prefetch refills back to back, variant B a 60-cycle L2 with ARREADY high, where the writes are moves
     - target 4 with a fill of another line in the target's set; 200 such redirects with an MSHR free in cycle 2
   * - ``top_redirect_exit_first_line``
     - M mode, PMA region 0 at 0x80000000 to 0x80000fff (executable, cacheable) and region 1 at 0x80001000 to 0x80001fff (executable, not cacheable); a loop at 0x80000800 reaches 0x80000fe0 and jumps back from 0x80000ff0; exceptions from the loop to 0x80000ff0
     - target 1 for a block that exits in its first line; no AR for 0x80001000 once the jump at 0x80000ff0 is predicted taken both in a redirect's block and in the loop's block at 0x80000fe0 (the test fails if it never is); 100 such redirects and 100 qualified ones
   * - ``top_redirect_exit_first_page``
     - the same in S mode under Sv39, each exception preceded by ``sfence.vma`` of 0x80001000
     - the same, and no L2 TLB request for the page that the block does not use
   * - ``top_redirect_last_halfword``
     - the regions of ``top_redirect_exit_first_line`` and region 3 at 0x80030000 to 0x80031fff; a loop at 0x80000800 reaches 0x80000fde, whose block falls through to 0x80000ffe, where a ``jal`` from 0x80000ffc ends (offset 0 of the block at 0x80000ffe); exceptions from the loop to 0x80000ffe, where the ``jal``'s upper half starts a 32-bit instruction that ends in the uncacheable line 0x80001000
     - every redirect's packet waits for 0x80001000 and its first lane is in the target's own entry, checked by the L1I checker, the L1I model and the decode port checks; 50 redirects to 0x80000ffe that P1 gives an exit at offset 0
   * - ``top_redirect_f2_miss``
     - callgraph512 as above with each redirect raised in the cycle F2 misses for a block it drops, and in half of them a redirect on an older live instruction in the next cycle
     - the dropped lookup's MSHRs send no AR and free two cycles later; targets 1 and 4; five cases 20 times each
   * - ``top_ittage_override``
     - interp
     - every P3 override costs exactly two bubbles; 50 overrides
   * - ``top_ittage_itlb``
     - ittage_itlb, whose every ITTAGE target is on a page that misses in the ITLB
     - 50 overrides followed by an L2 TLB request for the target page
   * - ``top_ras_wrongpath``
     - ras_wrongpath, whose wrong path calls past the 32 return stack nodes
     - dropped pushes, and every return predicted taken goes to the right address
   * - ``top_override_first``
     - override_first (``TOP_OVERRIDE_FIRST_INSTR``)
     - the first block after a redirect overridden; each of the ten cases 20 times; no AR or walk counted by the first-line monitor
   * - ``top_far_dispatch``
     - far_dispatch
     - 1,800 far targets taken from ITTAGE and committed
   * - ``top_correct_long``
     - correct_long with decode always ready
     - target 1 from a correction in the first of two D2 cycles; 400 qualified corrections, 240 of them of blocks of more than 8 lanes
   * - ``top_rvc_correct_long``
     - rvc with decode always ready
     - the same in RVC-dense code; 200 qualified corrections, 10 of them of blocks of more than 8 lanes
   * - ``top_p2_first_line``
     - p2_first_line with decode always ready
     - target 1 for a redirect whose exit P2 moves into its first line in cycle 2 while its second line is missing; 150 such redirects qualified; no AR or walk counted by the first-line monitor
   * - ``top_p2_last_halfword``
     - p2_last_halfword with decode always ready; errors do not stop the run
     - the same for a ``c.j`` in the last halfword of its line; 150 such redirects qualified; no AR or walk counted by the first-line monitor
   * - ``top_p2_uncached_line``
     - the loop of ``top_redirect_exit_first_line`` with a chain of 100 jumps before the block at 0x80000fe0, so that the micro BTB never holds the jump at 0x80000ff0
     - target 1 for a redirect whose exit P2 moves into its first line in cycle 2 while the next line is not cacheable; no AR for 0x80001000 once the jump is predicted taken; 50 such redirects qualified
   * - ``top_p2_first_page``
     - the same in S mode under Sv39, each exception preceded by ``sfence.vma`` of 0x80001000; errors do not stop the run
     - the same with the next page out of the ITLB, and no L2 TLB request for it; no AR or walk counted by the first-line monitor
   * - ``top_short_fault_lane``
     - short_fault_lane: 100 trap returns to 0x80001ff6 in M mode, with a 32-bit instruction at 0x80001ffe that reaches into a page the PMA makes not executable; a locked PMP entry stands in for that region in QEMU
     - each target after the first is handed over short, and decode gets its four compressed instructions and an access fault lane for 0x80001ffe; 90 short packets with a faulting second line
   * - ``top_p2_after_f0``
     - the regions of ``top_redirect_exit_first_line``; a ring of 192 ``jal`` blocks of 16 bytes from 0x80000100, one of them at 0x80000ff0 with its ``jal`` at 0x80000ffc, run about 100 times with decode always ready; errors do not stop the run
     - a block that P2 ends in its first line after F0 took it: no pass through 0x80000ff0 presents ARVALID for 0x80001000 or comes more than 10 cycles after the lane before it, and 90 checked passes with the exit from P2; no AR or walk counted by the first-line monitor
   * - ``top_short_target_ar``
     - the same regions, ARREADY and decode always ready; a loop at 0x80000800 and code with no branch from 0x80000fc0 (16-bit) to 0x80001020 (32-bit from 0x80001000), then a ``jal`` back; exceptions from the loop to the 14 halfwords from 0x80000fe2; errors do not stop the run
     - target 4 for the uncached second line of a short redirect target: ARVALID for 0x80001000 by cycle 4 and the first lane by cycle 5, over 100 qualified redirects; no AR or walk counted by the first-line monitor
   * - ``top_short_target_fill``
     - ARREADY and decode always ready; 32 pairs of lines 128 bytes apart from 0x80010000, each the code of ``top_short_target_ar`` with a ``jal`` back at offset 0x20 of its second line, and a chain from the loop through the first line of every pair and five lines of its second line's set; exceptions from the loop go in turn to the pairs, each to one of the 14 halfwords from offset 0x22; errors do not stop the run
     - the same for cacheable second lines that the chain has evicted, over 100 qualified redirects
   * - ``top_move_chain``
     - move_chain, eight passes over 256 lines with the reset ``LEAD``, the line check on in both variants
     - a line used once from the prefetch buffer is moved into the L1I, so no line that a packet took is requested again
   * - ``top_lead_pair``
     - callgraph; in cycle 2,000 ``LEAD`` is written with 0x20_040a and in the next cycle with 0x20_0414, and ``STATUS`` is read five cycles after the second write
     - two ``LEAD`` writes in a row reload the lead twice, and ``STATUS`` shows lead 20
   * - ``top_hint_ready_low``
     - callgraph with ``CTRL`` 3, once with ``m_hint_ready`` high and once low for 500 to 3,000 cycles at a time
     - nothing waits on hints (the same signature); in variant B 50 hints and one held for 500 cycles
   * - ``top_target3``
     - callgraph512_long with prefetch off, then on
     - target 3

Running
-------

``make test-top_<name>`` builds ``build/top/obj/Vtb_top`` once for every test
and writes ``build/top/top_<name>.log``. ``make test-top_b_<name>`` uses
``build/top_b/``. Make variables:

* ``TOP_INSTR``, instructions a program test retires (20,000 in CI, 0 for the
  whole trace);
* ``TOP_SEED``, seed of the testbench and of the initial state;
* ``TOP_ARGS``, plusargs such as ``+verbose``, ``+watchdog=20000``,
  ``+ctrl=<hex>`` or ``+lead=<hex>``;
* ``TOP_SELF=1``, the tests on the behavioural IFU (``make top-selftest``).

Five tests run shorter in CI (``override_first``, ``ittage_itlb``,
``redirect_latency_traffic``, ``redirect_flushed_prefetch`` and
``hint_ready_low``), and ``make top-full`` runs them at full length.
``make top-seeds`` runs every top-level test of both variants at seeds 1 to 4
(``TOP_SEEDS``), three at a time, outside CI. A run is named after its test
and seed (``top_b_l2_errors.s3``), and one named in the known issues is
reported as known.

Unit tests
----------

Most units have a testbench of their own, described in their notes. Two unit
tests belong to the test plan of this note because they check rules of the
interface note that the top level reaches rarely.

The prefetch engine test (``make test-prefetch_unit``, and the variant B
builds ``prefetch_unit_b``, ``prefetch_unit_b_toggle`` and
``prefetch_unit_b_events``) connects ``dmi_prefetch`` to ``dmi_icache`` with
the bound L1I checkers and the L1I model, and plays the FTQ with the pointer
rules and flush timing of the prefetch note. Its address map holds ordinary
pages and one page for each rule the engine must not cross. In every cycle it
checks that a request is for a line of a live block on an allowed page and
not among the last 8 accepted lines, that a stop names a block with a bad
page, that at most ``PF_MSHR_CAP`` engine MSHRs are live, that every demand
AR follows its allocation within 2 cycles, and that every packet carries the
current code.

.. list-table::
   :header-rows: 1

   * - case
     - stimulus and expected outcome
   * - page rules
     - for each bad page, requests before the stop, none after it, and the walk goes on once fetch has passed it
   * - merges
     - cached lines and a line with a demand miss in flight are not requested again; a line evicted while in the filter is not requested
   * - cap
     - paths of 60 blocks with a lead of 32 and a slow L2 reach the cap while the demand AR bound holds
   * - redirect mid-walk, overrides
     - 20 redirects, then 48 P2 and P3 overrides to new paths; every line inside the lead is looked up, and overrides both cut and keep the prefetch pointer
   * - fence.i, sfence.vma
     - prefetches in flight at a rewrite or remap never deliver old code
   * - lead, lead reload
     - twelve epochs of driven completion, late and unused counts against the lead rule; a ``LEAD`` change or disable restarts the epoch
   * - disabled, reset
     - no AR while disabled; the right lines are requested after a reset in mid-traffic
   * - hints (variant B)
     - order, backpressure, truncation at a redirect, random paths, priority of the prefetch walk, enables, and clearing at fences, privilege, ``satp`` and protection changes
   * - hint toggle (variant B)
     - ``m_hint_valid`` never rises in the cycle after either ``CTRL`` bit was clear

The L1I unit test (``make test-icache_unit`` and ``test-icache_unit_b``)
checks the stale-record rule after ``fence.i`` in two phases. In
fence_same_cycle the fence is raised in the cycle in which F2
allocates an MSHR, the miss unit accepts a prefetch or, in variant B, a move
starts. The line is then fetched again, its demand AR must follow detection
within 2 cycles, and every packet must carry the new code. In
fence_stale_window the fence is raised in the cycle in which the last R
beat of a demand miss or of a prefetch is accepted, so that the beat is
written in the cycle after the fence, and the test fails unless that write
happened and the line comes back with the new code. In
four_stale_one_set four records hold the four ways of one set
when the fence makes them stale, and demands to a fifth line and to the
parked line must each reach AR within 2 cycles. The test fails unless each
kind of start met a fence and 3 demand ARs after a fence (4 in variant B)
were measured.

Cover points
------------

The cover points of the test plan are cover properties in the top-level
checker and in cover modules bound into the L1I and the ITLB, so that the
unit tests count toward them too. ``make coverage`` counts them over every
test.

* ``c_redirect_with_beat``: a redirect accepted while an R beat is offered.
* ``c_redirect_waits``: a redirect held with ``s_redirect_ready`` low (full FTQ, youngest entry).
* ``c_commit_with_redirect``: a commit and a redirect accepted in one cycle.
* ``c_fence_i_with_miss``: ``fence.i`` accepted while a demand miss is parked.
* ``c_sfence_with_walk``: ``sfence.vma`` accepted while a walk is in flight.
* ``c_satp_change_with_walk``: a ``satp`` change while a walk is in flight.
* ``c_full_bundle``: a decode bundle of eight lanes.
* ``c_rvc_lane``: a compressed instruction delivered.
* ``c_fault_lane``: a fault lane delivered.
* ``c_fault_upper``: a fault on the upper half of a straddling instruction.
* ``c_decode_stall``: a bundle held by ``m_dec_ready`` low.
* ``c_axi_error``: an R beat with SLVERR or DECERR taken.
* ``c_rready_low``: an R beat held by ``RREADY`` low.
* ``c_redirect_beat_held``: a redirect read while an R beat is held.
* ``c_uncached_ar``: an uncached line fetch on the AR channel.
* ``c_tlb_fault``: an L2 TLB response with a fault.
* ``c_p2_override``: a P2 override.
* ``c_predecode_correction``: a predecode correction accepted.
* ``c_ras_drop``: a speculative push dropped with every return stack node live.

Results
-------

Every figure is from seed 1 at the CI length on the RTL of commit 4404bda unless the row says otherwise.

.. list-table::
   :header-rows: 1

   * - figure
     - result
     - target
     - make target
   * - target 1, hitting redirect
     - worst 5 cycles over 598 redirects, every halfword offset and the last halfword of a page
     - 5 cycles
     - ``test-top_redirect_latency``, ``test-top_b_redirect_latency``
   * - target 1 under refill traffic and flushed prefetches
     - worst 5 cycles in both variants
     - 5 cycles
     - ``test-top_redirect_latency_traffic``, ``test-top_redirect_flushed_prefetch`` and their ``top_b`` forms
   * - target 2, micro BTB loop
     - 1.000 cycles per taken branch
     - 1
     - ``test-top_ubtb_loop``
   * - target 2, main BTB taken hit
     - 2.000 cycles per taken branch
     - one bubble
     - ``test-top_mbtb_loop``
   * - ITTAGE override
     - exactly two bubbles (1,281 overrides in F, 1,264 in B)
     - two bubbles
     - ``test-top_ittage_override``, ``test-top_b_ittage_override``
   * - target 3, variant F
     - ``MISS_STALL`` 659,205 off and 230,945 on, a cut of 65.0%; 81.3% used
     - half, 70%
     - ``target3``
   * - target 3, variant B
     - ``MISS_STALL`` 659,205 off and 225,793 on, a cut of 65.7%; 81.0% used
     - half, 70%
     - ``target3``
   * - target 3 at the CI length
     - cut 65.8% (F) and 66.3% (B), 81.7% (F) and 81.0% (B) used
     - half, 70%
     - ``test-top_target3``, ``test-top_b_target3``
   * - target 4 with every prefetch MSHR busy
     - worst 3 cycles from the redirect (2 from detection), over 217 (F) and 213 (B) redirects to missing lines, 35 and 31 with every prefetch MSHR busy
     - 2 cycles from detection
     - ``test-top_t4_prefetch_busy``, ``test-top_b_t4_prefetch_busy``
   * - far indirect targets
     - 13 of 4,000 indirect calls mispredicted, 1,994 of 1,998 far targets from ITTAGE, in each variant
     - information
     - ``test-top_far_dispatch``, ``test-top_b_far_dispatch``
   * - tests
     - 120 of 120 pass on a clean clone of 4404bda
     - all pass
     - ``test``
   * - coverage
     - 98.7% of lines (524/531), 98.6% of branches (1,262/1,280), 19 of 19 cover points
     - 90%
     - ``coverage``
   * - mutants
     - 55 rows: 49 killed, 5 proved equivalent, 1 waived
     - none surviving, at most two waived
     - ``mutants``

``make top-seeds`` has not been run on the current RTL. Its last run, before
the L1I stopped holding a prefetch buffer line for a block dropped in F2,
failed only ``top_b_target3`` at seed 2, which now passes at seeds 1 and 2.

We checked every entry of the known issues for data corruption (wrong bytes
or pc delivered, a line with another line's data, a lost or duplicated
instruction) and for a hang that the watchdog would stop, and none is either.
Four entries rest on an argument or a bounded proof rather than a full proof,
and a fault there would corrupt data: the 2-bit generation that drops beats
of a request replaced by a re-arm, the bounded ``fence.i`` proofs, the L1I top
split that is not proved equivalent, and the drain-count bits of the reclaim
and drain next state. The S-mode fetch fault that repeats until software
issues ``sfence.vma`` delivers a fault lane every time, as the privileged
specification allows, so it is no hang.

Not covered:

* a model of the hint stream (hints are checked for handshake, address and
  PMA region only);
* ``sfence.vma`` operands from the programs, because the trace carries no
  register values, so every ``sfence.vma`` flushes all addresses and ASIDs;
* register writes and counter values against a model at the top level;
* uncached fetch beyond the ``pmpfault`` program.

Checks in CI
------------

``.ci/run`` installs its packages, checks that every tool is on the path and
runs ``make lint``, ``make elab``, ``make formal``, ``make test``,
``make coverage`` and ``make mutants`` in that order. Every target runs even
after an earlier one fails, and the run fails at the end if any did. A test is
stopped and failed after half an hour and a proof after 15 minutes
(``FORMAL_TIMEOUT``). Every proof runs in under ten minutes alone on a loaded
machine (the formal note gives each one's time), so a proof that slows down
fails instead of stretching the run.

``make test`` builds every prerequisite with one make, ``TEST_JOBS`` at a
time, then runs the tests side by side on the coverage builds and records
each verdict and its data, so ``make coverage`` checks that data without
running the tests again (see the coverage note). ``TESTS_FIRST`` and
``FORMAL_FIRST`` start the longest checks first. A test whose prerequisites
fail to build fails without running.

The last ``.ci/run``, on a clean clone of commit a95f0ca with an empty
``HOME``, pinned to two cores (``taskset -c 0,1``) while a layout used the
other cores, passed in 2,027 s, a little past the half hour that CI aims at:

.. list-table::
   :header-rows: 1

   * - make target
     - wall time
     - result
   * - ``lint``
     - 13 s
     - pass
   * - ``elab``
     - 13 s
     - pass
   * - ``formal``
     - 404 s
     - 12 of 12 proofs pass
   * - ``test``
     - 892 s
     - 120 passed, 29.4 CPU minutes
   * - ``coverage``
     - 2 s
     - pass, figures above
   * - ``mutants``
     - 703 s
     - 49 killed, 5 equivalent, 1 waived

We keep the rest down in these ways:

* every Verilator build compiles through ccache (``build/ccache``), so a
  mutant copy recompiles only the files that its fault changes, and
  ``make mutants`` starts one mutant of each test first;
* unit testbenches and mutant copies compile their C++ without
  optimization, and the long-running builds (top level, FTQ, prediction
  pipeline and its model, PMP and PMA) use ``-O1`` (``SIM_OPT``) with
  generated functions split at 3,000 statements;
* line coverage is turned off for every file under ``dv/``;
* five top-level tests and both target 3 runs are shorter in CI, with
  ``make top-full`` and ``make target3`` for the full runs;
* ``formal-latency_deliver`` proves on bitwuzla and covers on yices.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one row per planted fault:
id, unit, file, line, whether the line is control logic, old text, new text
and the test that should catch it. ``dv/mutants/draw.py`` draws the lines
once with ``shuf`` from a fixed random source, half from control logic, and
takes each fault from a fixed list of operators. The table is committed
before any run. A row leaves it only if its mutant does not build or its line
is gone, and later draws only add rows.

``make mutants`` copies the tree to ``build/mutants/<id>/`` for each row,
applies the row and runs ``make test-<test>`` in the copy. A failing test,
including its watchdog, kills the mutant. A build error or a time-out (900 s)
is no kill. A survivor is equivalent only when its proof in
``dv/mutants/proofs/`` passes within 120 s. Any other survivor fails the run
unless it is waived in ``dv/mutants/waivers.tsv`` (at most two rows, each with
its reason) or listed in the known issues as ``mutant-<id>``.

* ``make mutants MUTANTS="M20 M25"`` runs the named rows only.
* ``make mutant-proofs`` runs the proofs alone on fresh copies.
* ``MUTANT_JOBS`` sets how many mutants run at once.

A proof shows with SymbiYosys, on the mutated copy at a reduced size, that the
value the mutated line writes is never read. A checker bound into the unit
marks the register while it holds that value and asserts that no reader named
in the checker sees it. Each proof was also run once against a fault that
changes the behaviour and failed there.

.. list-table::
   :header-rows: 1

   * - mutant
     - proof
     - size and assumptions
     - engine
   * - M09, reset value of ``req_stale_reg``
     - the reset value is gone before a walk response is taken or a request waits
     - ITLB with 4 entries
     - k-induction, depth 3
   * - M25, reset value of the FTQ sweep flags
     - no commit reads a flag not written since reset
     - FTQ with 8 entries, the backend commits the oldest live entry and names live entries only
     - PDR
   * - M28, parked MSHR mask cleared on abandon
     - no block is parked while the mask holds the cleared value
     - L1I with 4 MSHRs and 8 FTQ entries
     - k-induction, depth 3
   * - M45, move record's set against the prefetch set
     - in variant B the prefetch victim only sets the way of a buffer MSHR, which makes no L1I write and holds no mark
     - L1I with 4 MSHRs, 8 FTQ entries and 4 buffer lines, both variants
     - k-induction, depth 3
   * - M49, ``mshr_prefetch`` status inverted
     - the refill unit cut at its registers and submodules is unchanged, because no logic reads the status (``M49.eqy``)
     - 4 MSHRs
     - eqy, SAT at depth 1
   * - M50, reset value of ``reclaim_reg``
     - in the two cycles after reset that the value reaches, no lookup fires and no block is parked
     - L1I with 4 MSHRs and 8 FTQ entries
     - k-induction, depth 3

M44 is waived because its loop reads bits past the end of 16-bit vectors,
which Verilog leaves undefined, so neither a simulation nor an equivalence
proof can decide it.

Rows M45 to M61 were drawn over files that held no row, one draw per group
with ``--new-files``: six over the miss unit, and two each over the L1I
pipeline and F2, D1 and D2, the micro BTB and main BTB files, the return
stack, and P2 and P3. The last two draws gave only micro BTB and P2 lines, so
``dmi_bpu_table.v``, ``dmi_bpu_tables.v`` and ``dmi_bpu_p3.v`` hold no row.
M45 runs ``icache_unit_b``, because the move record that its line reads
exists only in variant B. M53 left the table when the D1 skid entry replaced
its line, and M61 was drawn over D1 and D2 in its place.

.. list-table::
   :header-rows: 1

   * - mutant
     - line and fault
     - test
     - result
   * - M45
     - ``dmi_miss_victim.v``, move record's set against the prefetch set, ``==`` to ``!=``
     - ``icache_unit_b``
     - equivalent, ``M45.sby``: no move in variant F, and in variant B the prefetch victim only sets the way of a buffer MSHR, which holds no prefetched mark and makes no L1I write (L1I with 4 MSHRs, 8 FTQ entries and 4 buffer lines, k-induction at depth 3 in both variants)
   * - M46
     - ``dmi_miss_origin.v``, origin set on prefetch acceptance, ``==`` to ``!=``
     - ``icache_unit``
     - killed by the new case abandoned_merge (3 prefetch completions, expected 1)
   * - M47
     - ``dmi_miss_mshr.v``, generation step of a re-arm, ``&&`` to ``||``
     - ``icache_unit``
     - killed (no progress)
   * - M48
     - ``dmi_miss_mshr.v``, owed-beat drain, ``&&`` to ``||``
     - ``icache_unit``
     - killed (miss unit checker, drain of more beats than are owed)
   * - M49
     - ``dmi_miss.v``, ``mshr_prefetch`` status, ``~demand_reg`` to ``demand_reg``
     - ``icache_unit``
     - equivalent, ``M49.eqy``: the refill unit, cut at its registers and submodules, is unchanged, because no logic reads that status (4 MSHRs, SAT at depth 1)
   * - M50
     - ``dmi_miss_mshr.v``, reset value of ``reclaim_reg``, zeros to ones
     - ``icache_unit``
     - equivalent, ``M50.sby``: in the two cycles after reset that the value reaches, no lookup fires and no block is parked (L1I with 4 MSHRs and 8 FTQ entries, k-induction at depth 3)
   * - M51
     - ``dmi_ic_f2.v``, upper line tag compare, ``==`` to ``!=``
     - ``icache_unit``
     - killed (reference model, demand miss of a hitting line)
   * - M52
     - ``dmi_ic_pipe.v``, second ITLB lookup valid, ``&&`` to ``||``
     - ``icache_unit``
     - killed by the new case idle_lookup (ITLB lookups with no block to fetch)
   * - M54
     - ``dmi_d2_lanes.v``, RVC flag of a lane, ``&&`` to ``||``
     - ``deliver_flow``
     - killed (instruction mismatch)
   * - M55
     - ``dmi_ubtb.v``, default CFI type of a hit, zeros to ones
     - ``tlm_bpu_random``
     - killed (P1 exit mismatch)
   * - M56
     - ``dmi_ubtb.v``, default update hit, ``1'b0`` to ``1'b1``
     - ``tlm_bpu_random``
     - killed (P1 exit mismatch)
   * - M57
     - ``dmi_ras.v``, dropped push, first ``&&`` to ``||``
     - ``tlm_bpu_ras``
     - killed (return stack drop mismatch)
   * - M58
     - ``dmi_ras.v``, low bit of a return address taken from the committed stack, ``1'b0`` to ``1'b1``
     - ``tlm_bpu_ras``
     - killed (P2 exit mismatch)
   * - M59
     - ``dmi_bpu_p2.v``, way target select, ``&`` to ``|``
     - ``tlm_bpu_random``
     - killed (P3 block mismatch)
   * - M60
     - ``dmi_bpu_p2.v``, slot loop, ``<`` to ``>=``
     - ``tlm_bpu_random``
     - killed (history pointer mismatch)
   * - M61
     - ``dmi_d1.v``, skid entry cleared by a flush, ``1'b0`` to ``1'b1``
     - ``deliver_flow``
     - killed

M46 and M52 are killed by two directed cases of the L1I unit testbench
(``abandoned_merge`` and ``idle_lookup``) that were written for them.

Drawing a new unit's share
~~~~~~~~~~~~~~~~~~~~~~~~~~

A new unit joins the mutants in the landing where its own tests first pass.
One command draws its share and appends the rows, for example::

   python3 dv/mutants/draw.py --seed prefetch --count 4 \
     --unit 'prefetch=prefetch/*.v:prefetch_unit'

A unit's files may be given as several globs separated by commas, and
``--new-files`` draws only from files that hold no row yet. The glob is
taken under ``rtl/`` and the name before ``=`` fills the unit column. Half of the lines, rounded up, come from control logic unless
``--control`` says otherwise. The script first runs the test on the unmutated
tree and draws nothing if it fails, never draws a line already in the table,
numbers new rows after the highest one and appends its command to
``dv/mutants/draws.txt``.
