Top-level verification
======================

The top-level testbench drives ``dmi_ifu`` (default sizes) through its ports
only, in variant F and, in a build of its own, in variant B. Its models and checks are written from the interface note and
from the redirect chain and fetch-block rules of the microarchitecture note.
Expected instructions come from commit traces of the test programs, made by a
reference simulator, or from directed code images that the testbench writes
into memory itself.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - model
     - file
     - role
   * - top
     - ``dv/tb/tb_top.sv``
     - clock, reset sequence, DUT, port rules during and after reset, register port, watchdog, summary
   * - shared package
     - ``dv/tb/tb_pkg.sv``
     - sparse memory, PMP and PMA configuration, scoreboards, page walk, RVC expansion, control-flow types
   * - backend
     - ``dv/tb/tb_backend.sv``
     - trace replay, lane checks, redirects, commits, fences, CSR state, decode backpressure, target 1, 2 and 4 measurement
   * - L2
     - ``dv/tb/tb_l2_axi.sv``
     - AXI4 read slave with AR checks, random latency and stalls, interleaved bursts, error injection
   * - L2 TLB
     - ``dv/tb/tb_l2_tlb.sv``
     - Sv39 and Sv48 walker with random latency and request checks
   * - L2 hint receiver
     - ``dv/tb/tb_l2_hint.sv``
     - ``m_hint_ready`` with random values or long low stretches, hint handshake checks, record of hints
   * - MSHR class probe
     - ``dv/tb/tb_miss_probe.sv``
     - bound into the miss unit, reads its ``mshr_live`` and ``mshr_prefetch`` status ports so that the models know which AXI ID serves a prefetch
   * - F2 redirect tap
     - ``dv/tb/tb_f2_redirect.sv``
     - bound into the miss unit, raises a redirect that the backend holds at the falling edge of a cycle in which F2's demand lookup misses, and checks what the miss unit does with the dropped lookup (``top_redirect_f2_miss``)
   * - override monitor
     - ``dv/tb/tb_override_monitor.sv``
     - bound into the FTQ and the L1I, records what happens to the first block after every redirect (see Measurements)
   * - directed programs
     - ``dv/tb/tb_synth.sv``
     - code images for the latency, loop, self-modifying code and remap tests
   * - behavioural IFU
     - ``dv/tb/tb_ifu_model.sv``
     - stand-in for the RTL that predicts fall-through, used only to check the testbench
   * - prediction model
     - ``dv/tlm/dmi_bpu_model.sv``
     - reference model of the predictor tables, bound to ``dmi_bpu`` (see the reference model note)
   * - L1I model
     - ``dv/tlm/dmi_icache_model.sv``
     - reference model of the L1I contents, bound to ``dmi_icache`` (see the reference model note)

The models run on the clock edge and drive their outputs with nonblocking
assignments. Every random choice comes from a generator of its own seeded by
``+seed``, so a run is repeated exactly by its seed. The simulator is built
with ``--x-initial unique`` and every run starts from random register contents
(``+verilator+rand+reset+2``) with assertions on.

Backend model
~~~~~~~~~~~~~

The backend keeps the position of the next instruction to retire in the
trace. A delivered lane on the correct path must carry exactly that
instruction. After retiring it, the backend compares the lane's predicted next
address (``m_dec_pred_target`` when ``m_dec_pred_taken`` is set, the next
sequential address otherwise) with the next trace record. When they differ, or
the instruction traps, returns from a trap, is a fence or writes ``satp`` or
PMP, the backend drops every later lane as wrong path and redirects after a
random delay of 10 to 30 cycles:

* a misprediction gets the kind of the instruction (from its own decode of the
  trace bits) and the trace's next pc as target;
* an exception or a fetch-fault lane gets ``EXCEPT`` with the handler as
  target, and ``mret`` or ``sret`` gets ``EXCEPT`` with the next pc;
* ``fence.i`` and ``sfence.vma`` send a fence and then ``REFETCH``, either in
  the same cycle or one to four cycles later;
* a ``satp`` write or the last PMP write gets ``REFETCH``, and the new CSR
  values are driven in the cycle the redirect is presented.

The redirect names the FTQ index and offset of the lane that diverged. CSR
state starts at M mode with ``satp`` zero and PMP off, and the PMA regions of
the program's configuration are driven from reset. The PMP values of the
configuration are driven at the program's last PMP write.

Commits follow the order of correct-path entries. An entry is complete when a
lane of a younger correct-path entry has been taken or a redirect naming it
has been accepted. A complete entry is committed with random backpressure.
While a redirect waits for ``s_redirect_ready`` the backend keeps committing.
``m_dec_ready`` is random, with occasional stalls of 10 to 60 cycles.

Directed programs use the same backend. Their reference is a small
interpreter over the memory image that knows straight-line code, ``jal`` and
always-taken branches, and that reads instruction bits through the current
translation when they retire, so code and mappings can be changed during the
run.

L2 and L2 TLB models
~~~~~~~~~~~~~~~~~~~~

The L2 answers every AR with one 2-beat burst, critical half first, 14 to 40
cycles after acceptance. Data is read when the AR is accepted, so a miss that
is in flight at a ``fence.i`` returns the old code. Beats of ready bursts are
picked at random, which interleaves IDs, and ``RVALID`` and ``ARREADY`` are
random. An injected error sets ``SLVERR`` or ``DECERR`` on one beat. Two
options serve the prefetch tests: ``+axi_align_prefetch`` hands over a beat
of a prefetch MSHR first when beats are released at a redirect, and
``+axi_prefetch_extra`` adds cycles to the latency of every burst whose MSHR
is of the prefetch class when its AR is accepted. In the
latency tests the L2 holds ready beats while a redirect is pending and
releases them in the cycle the redirect is presented, so beats arrive in
cycles 0 and 1 of the redirect.

The L2 TLB walks the tables at acceptance with the request's ``satp``, using
the walk of the RISC-V privileged specification without A and D updates. It
returns a page fault for an invalid or reserved PTE, a misaligned superpage or
a walk without a leaf, and an access fault for a PTE outside every PMA region.
The leaf permission checks are left to the IFU. The response comes 1 to 30
cycles later. Both models drop every outstanding response on reset.

Hint receiver
~~~~~~~~~~~~~

The hint receiver drives ``m_hint_ready`` high with a set probability
(``+hint_ready_pct``, 100 by default) and can hold it low for stretches of
``+hint_low_min`` to ``+hint_low_max`` cycles, starting each with
``+hint_low_permille`` per cycle. It keeps the cycle of the latest hint of
every line and reports how many hinted lines an AR asked for later. The MSHR
class probe is sampled at the falling clock edge, so every model sees the
class of each MSHR in the cycle it runs in.

Checks
------

Every test runs every check below. The first error stops the run
(``+max_errors`` raises the limit) and prints the last 24 decode lanes.

.. list-table::
   :header-rows: 1

   * - port
     - check
   * - reset
     - while ``rst`` is high every valid and ready output is low; in the first cycle after reset every ready output is high and a register read is accepted, and ``CTRL`` reads 1
   * - decode
     - lanes contiguous; bundle and lanes held until ``m_dec_ready`` unless a redirect or fence is accepted; each lane follows the predicted path of the previous one; FTQ index stays or steps by one, and steps after a predicted-taken exit; offsets grow within an entry and give the same entry start; the first lane after a redirect is the target in entry ``idx + 1``; RVC expansion and control-flow type; no lanes between a fence and its redirect
   * - decode, correct path
     - pc, instruction bits (raw and expanded for RVC), control-flow type, fetch fault kind and upper flag against the trace; entries are delivered in order with no entry skipped and no more than ``FTQ_ENTRIES`` uncommitted
   * - redirect
     - ``s_redirect_ready`` is low exactly when the named entry is the youngest of a full FTQ, and high otherwise; the bound top-level checker numbers the delivered instructions in order and asserts that every transferred redirect names one that is still live: delivered in a cycle without a redirect, in an entry not committed since, and not younger than the instruction named by a later redirect
   * - fence, register
     - ``s_fence_ready`` and ``s_reg_req_ready`` high outside reset; one register response per access, one cycle later; unmapped address gives an error; a register write answered without error; ``STATUS`` shows the variant of the build; ``CTRL`` bit 0 reads as written; ``PF_USED`` plus ``PF_UNUSED`` at most ``PF_ISSUED``
   * - AXI
     - ARVALID and AR fields held until ARREADY; ARID not outstanding; one outstanding AR per line; ARLEN 1, ARSIZE 5, ARBURST WRAP, 32-byte aligned ARADDR, ARPROT 100; ARCACHE 1111 or 0010 as the PMA region is cacheable; no AR outside an executable PMA region
   * - L2 TLB
     - request held until ready with stable fields; one request outstanding; ASID equals the ``satp`` ASID; ``satp`` mode Sv39 or Sv48
   * - hint
     - ``m_hint_valid`` low in variant F; valid held until ``m_hint_ready`` with ``m_hint_addr`` stable; the address 64-byte aligned and in an executable, cacheable PMA region
   * - progress
     - a cycle with no decode transfer and no commit for ``+watchdog`` cycles (5,000) fails as a hang; the cycle limit (``+max_cycles``) fails the run
   * - prediction unit
     - the bound reference model agrees with every prediction, override, return stack drop and commit ready of ``dmi_bpu``; a mismatch stops the run, and a run in which the model compared no block fails
   * - L1I
     - the bound reference model agrees with every delivered byte, demand allocation and victim, AR, R beat, prefetch request and prefetch event of ``dmi_icache``; a mismatch stops the run, and a run in which the model compared no packet fails

An access fault on a correct-path lane is accepted only when an injected L2
error hit a line of that instruction. The backend then redirects with
``EXCEPT`` to the same instruction, as a handler that retries would.

Measurements
------------

Target 1. For every accepted backend redirect the testbench counts the cycles
from acceptance (cycle 0) to the first cycle with ``m_dec_valid`` high. The
redirect qualifies when both lines of the 32 bytes from the target were filled
with an OKAY burst since the last ``fence.i`` or reset and are not in flight,
both pages were walked since the last ``sfence.vma``, ``satp`` change or reset
(or fetch is untranslated), no AR or L2 TLB request for them appears before
the delivery, and ``m_dec_ready`` stays high. A qualified redirect over 5
cycles is an error. The summary gives the count, the worst case, a histogram
and the reasons for every redirect that did not qualify.

Target 1 from predecode corrections. A monitor bound into delivery
(``dv/tb/tb_pdr_monitor.sv``) reports every correction that the FTQ takes,
and the backend measures from that cycle (cycle 0) to the first cycle in which
the decode port shows the correction's target in the next entry. A correction
qualifies by the same line, page and ``m_dec_ready`` rules as a backend
redirect, and also only when it is on the correct path and the instruction
buffer and decode port were empty in some cycle from 1 to 4, because older
instructions still waiting for decode go first. A backend redirect or fence
before the target ends the measurement unqualified. A qualified correction
over 5 cycles is an error, and so is a second correction of the same entry
within 32 cycles without a backend redirect between them. The summary also
counts corrected blocks that delivered more than 8 lanes, which took two D2
cycles with the correction in the first. ``+pdr_latency_min`` and
``+pdr_long_min`` set the counts that a test must reach.

Target 2. The directed ring programs are run with decode and commit always
ready. After a warm-up of taken branches, the testbench takes the retire
cycles of the next 2,000 taken branches and divides the span by their number.
The limit is 1.0 cycle per taken branch for a ring of 16 blocks (micro BTB)
and 2.0 for a ring of 192 blocks (main BTB), with 2 cycles of slack for the
window edges. A backend redirect inside the window is an error.

Misprediction rates. After retiring an instruction that is not a trap, trap
return, fence or CSR write, the backend counts it by its control-flow type and
counts a misprediction when its predicted next address differs from the
trace. The summary gives the rate for conditional branches, for indirect jumps
and calls (returns excluded) and for returns. The prediction is the one seen
at decode, after every override and predecode correction. The rates are
information for the README, with no limit.

Target 4. The ports do not show F2 detection, so we measure it from a backend
redirect. By the redirect chain, the target block is in F2 in cycle 2, so a
demand miss on it must show ARVALID with its line by cycle 4. A redirect is
measured when its target line is neither filled nor in flight and its page
needs no walk. A line whose outstanding bursts were all requested before the
last ``fence.i`` counts as not in flight, because its stale MSHR is re-armed
by the demand and must present a new AR in the same time. These redirects
are also counted apart. Cycles in which an earlier AR waits for ARREADY are counted
separately and subtracted. A case over 4 cycles is an error.
``top_arready_high`` measures the same with ARREADY always high.

Target 4 with every prefetch MSHR busy. The same measurement is also kept
for the redirects after which the MSHR class probe shows ``PF_MSHR_CAP`` live
prefetch MSHRs in some cycle before the demand's ``ARVALID``. ``top_t4_prefetch_busy`` fails unless 20 such redirects are
measured, and the 4-cycle bound applies to them as to every other.

Target 3. ``top_target3`` and ``top_b_target3`` each run ``callgraph512_long``
twice with a fixed 24-cycle L2 (``ARREADY`` and ``RVALID`` always high) and
decode always ready, first with ``CTRL`` written to 0 after reset through the
register port and then with it written to 1. ``callgraph512_long`` is
callgraph512 with 2,048 calls instead of 1,024. Its call table holds each of
the 512 functions once and is walked in order, so every function runs four
times, once cold and three more times with 529 KiB of code cycling through a
64 KiB L1I. Every line of the hot code is therefore fetched from the L2 at
least three times over. ``make target3`` runs both tests to the end of the
trace (about 200,000 instructions per run). In CI both runs stop after
``TARGET3_INSTR`` instructions (100,000), which is the cold pass and one hot
pass. That still refetches every hot line from the L2 with and without
prefetch, so the measurement keeps its purpose at half the run time. At the
end of the run ``MISS_STALL`` is read, and after 2,048 quiet cycles the
prefetch counters are read again, because they can lag their events. The run with
prefetch off must show ``PF_ISSUED``, ``PF_USED`` and ``PF_UNUSED`` at zero.
``PF_LATE`` is not checked there, because demand misses that merge into an
abandoned demand miss of the prefetch class count as late even with the
engine off. The second run prints
both figures and fails unless ``MISS_STALL`` is at most half that of the
first run, and (``PF_USED`` + ``PF_LATE``) / (``PF_USED`` + ``PF_LATE`` +
``PF_UNUSED``) is at least 70%, which is the share of the prefetch note. It
also prints ``PF_USED`` / (``PF_USED`` + ``PF_UNUSED``), which leaves late
lines out of both sides.

First block overrides. A monitor bound into the FTQ and the L1I
(``dv/tb/tb_override_monitor.sv``) opens a record at every F0 redirect
request and names its source from the FTQ's ports in that cycle (an accepted
backend redirect, else an accepted predecode correction). The first block is
the entry that the request names. The record notes a P2 or P3 override of
that entry (``bp_p2_valid`` or ``bp_p3_valid`` with its pointer) within 12
cycles, and whether F0 took the next entry from P1 in the cycle P1 wrote it
(``bp_p1_valid``, ``ftq_alloc_ready``, and F0 accepting the entry at
``ftq_alloc_ptr``), before the override for a P3 override and after it for a
P2 override. On the L1I side it notes a demand miss, or a fetch lookup of the
first block's page that misses in the ITLB followed by a completed walk,
before the first block's packet. Every test prints the counts of ten cases:
backend and predecode redirects each with a P3 and a P2 override, an L1I miss
and an ITLB miss each with both overrides, a P3 override whose squashed next
block was taken from P1 (at or before the override's cycle), and a P2
override whose next block was taken from P1 after it.
``+first_override_min`` sets the count that each of the ten must reach. An
eleventh count, a P2 override whose squashed next block was taken from P1 in
the override's cycle, is printed only, because P1 offers its block in that
cycle only since overrides reach fetch from registers. The summary also
gives how many first blocks of each source were overridden and in which
cycle after the redirect. Where ``+first_override_min`` is given, a P2
override of the first block in any cycle but 2 after the redirect, or a P3
override in any cycle but 3, is an error.

With seed 1 on the design with the registered override flush,
``make test-top_override_first TOP_OVERRIDE_FIRST_INSTR=0`` (the whole
trace, as ``make top-full`` runs it) overrode the first block after 1,866 of
2,422 backend redirects and 2,059 of 5,943 predecode corrections, always at
P2 in cycle 2 or at P3 in cycle 3 after the redirect. Its rarest case, an
ITLB miss with a P3 override, occurred 111 times, and in 792 P3 overrides
the squashed block had been taken from P1. The test passed with similar
counts in both variants before that change.

Far indirect targets. The prediction model counts committed indirect exits
whose target lies outside the block's 2 MiB region and its two neighbours,
and among them those for which P3 took the ITTAGE target and that target
equals the committed one. ``+itt_far_min`` sets the count of the second that
a test must reach. Every test prints both. With seed 1,
``make test-top_far_dispatch`` committed 1,998 far targets, 1,994 of them
taken from ITTAGE at P3, and mispredicted 13 (0.33%) of its 4,000 indirect
calls. ``make test-top_b_far_dispatch`` gave the same three counts.

Before the far_dispatch handlers' taken branches skipped a nop, both tests
mispredicted about 75% of the calls, and ITTAGE took 975 far targets in
variant F and 8 in variant B. A branch to the next instruction was resolved
as not taken by the backend model, so every handler left two zero bits and
the history before every call was the same. A trace of the prediction
model's ITTAGE reads at seed 1 showed that all four targets then shared one
entry in each ITTAGE table. Table 5 provided, and because consecutive
calls go to different targets its counter was 0 in three calls of four,
when the alternate in table 4 gave the target. The alternate is not trained
while it is not the provider, so each of the last 2,000 calls was predicted
to the target that this entry held after the warm-up, far_3 in variant F
and near_0 in variant B.

Signature. Every test prints a hash of the cycle and lanes of every decode
transfer and of the cycle, ID and address of every accepted AR.
``top_hint_ready_low`` compares it between two runs.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - covers
   * - ``top_<program>``
     - each program of the programs note replayed from its trace (first ``TOP_INSTR`` instructions)
     - every check; corner case of a 32-bit instruction across a faulting page (``pagecross``); review row 9 (``pmpfault``); RAS overflow on recursion (``recursion``)
   * - ``top_redirect_latency``
     - directed lines with 16-bit instructions at every halfword offset, 32-bit ones at even and odd offsets, across lines and across the end of a page; a redirect after every instruction; R beats forced into cycles 0 and 1
     - target 1, review rows 1 and 4; fails unless 300 redirects qualify and every halfword offset and the last halfword of a page are covered
   * - ``top_redirect_latency_sv39``
     - the same in S mode with Sv39 4 KiB pages
     - target 1 with ITLB hits, review row 4
   * - ``top_redirect_latency_traffic``
     - the first 5,000 instructions of callgraph (``TOP_TRAFFIC_INSTR``) with extra refetch redirects and R beats forced into cycles 0 and 1
     - target 1 under miss traffic, corner case of a redirect in the same cycle as a refill, review row 1
   * - ``top_reset_traffic``, ``top_reset_traffic_vm``
     - four resets of random length, each while bursts (and, with translation, a walk) are in flight; a register read in the first cycle after each
     - reset rules, review row 7
   * - ``top_reset_one_cycle``
     - a first reset of one cycle from random register contents, then three resets in mid-traffic
     - the shortest reset the interface allows
   * - ``top_fence_i_inflight``
     - 128 KiB loop; 30 times the testbench rewrites the lines whose misses are in flight and four others, then issues ``fence.i``
     - no stale line after ``fence.i``, review row 6
   * - ``top_fence_i_own_cycle``
     - the same loop; 40 times the testbench rewrites the code and holds the ``fence.i`` until a cycle in which F2 allocates an MSHR, and in variant B every other time until a cycle in which a move starts, and raises it in that cycle
     - review row 14; fails unless 10 fences are raised on a refill start and, in variant B, 5 on a move start; the L1I drops such a start, and the starts that stood in the fence's cycle are reported
   * - ``top_fence_i_stale_set``
     - a ring of eight blocks 16 KiB apart, all in L1I set 0; from the 2,000th instruction on, 40 code rewrites, each after the first instruction retired after the previous refetch, with the ``fence.i`` held until four lines of one set are in flight (at most 200 cycles) and the code rewritten as it is raised; 200 cycles added to the L2 latency of prefetch bursts
     - review rows 15 and 16; fails unless 5 fences find four or more lines of one set in flight and target 4 is measured for a redirect to a line with only a stale burst outstanding
   * - ``top_sfence_inflight``
     - the same loop in Sv39; 30 times a page (the one being walked when possible) is mapped to another physical copy of its code, then ``sfence.vma`` of a random form
     - corner case of ``sfence.vma`` with misses in flight
   * - ``top_ftq_full``
     - commit held until 64 entries are delivered, then a redirect on the youngest entry; five times
     - redirect ready rule, review row 3
   * - ``top_ftq_full_refill``
     - the same in the 512 KiB call graph, fifty times, so that bursts of the target's line return while the redirect waits for a commit
     - target 1, counted from the transfer, for a redirect that waits with ``s_redirect_ready`` low while refill writes go ahead
   * - ``top_dec_ready_low``
     - rvc with ``m_dec_ready`` high 15% of the time and frequent long stalls
     - decode hold rules, buffer backpressure
   * - ``top_l2_errors``
     - callgraph with 3% of bursts failing and spurious L2 TLB responses
     - failed demand fill gives an access fault and a later fetch succeeds; dropped prefetch errors
   * - ``top_ubtb_loop``, ``top_mbtb_loop``
     - rings of 16 and 192 jump blocks
     - target 2
   * - ``top_arready_high``
     - the 128 KiB loop with ARREADY always high and decode always ready, so that mispredicted branches lead to lines that are neither cached nor prefetched
     - target 4 without ARREADY stalls, review row 8; fails unless 100 cases are measured
   * - ``top_redirect_flushed_prefetch``
     - the first 5,000 instructions of callgraph with extra refetch redirects; the L2 holds ready beats until a redirect and then hands over a beat of a prefetch MSHR first
     - corner case of a redirect in the same cycle as a refill for a flushed prefetch, target 1; fails unless 20 beats of prefetch MSHRs meet cycle 0 or 1 of a redirect and 20 redirects qualify
   * - ``top_t4_prefetch_busy``
     - the first 40,000 instructions of callgraph512 with the lead held at 32 blocks through ``LEAD``, ``ARREADY`` high, and 200 cycles added to the L2 latency of every burst of a prefetch MSHR (``+axi_prefetch_extra``), so that the prefetch cap is full for about 40% of the run
     - target 4 with every prefetch MSHR busy, review rows 8 and 10
   * - ``top_redirect_f2_miss``
     - the first 20,000 instructions of callgraph512 with the settings of ``top_t4_prefetch_busy`` and extra refetch redirects. Each redirect is held until F2's demand lookup misses for a block that it drops, and a tap in the miss unit raises ``s_redirect_valid`` at the falling edge of that cycle. In half of the cycles in which such a redirect transfers, the backend presents in the next cycle a redirect on a random older live instruction (its resolved kind, the trace's next pc as target), drops everything after that instruction and replays the trace from there. For half of the pending redirects the backend holds the commit of the entry before the redirected one, so that the older instruction can lie in an older entry
     - a redirect in the cycle of F2's demand miss of the block it drops (review of the backend redirect timing change): the lookup's new MSHRs present no AR, never join the prefetch class and are free two cycles later, and a prefetch MSHR merged into keeps its class; targets 1 and 4 for each redirect's own target and the L1I model's counter checks; fails unless each of five cases (one line missing, both lines missing, a line in a prefetch MSHR, every prefetch MSHR busy, an older redirect transferred in the next cycle) occurs 20 times
   * - ``top_hint_ready_low``
     - the first 10,000 instructions of callgraph (``TOP_HINT_INSTR``) with ``CTRL`` 3, run once with ``m_hint_ready`` always high and once with it low for stretches of 500 to 3,000 cycles
     - nothing in prediction or fetch waits on hints: both runs must give the same signature; in variant B the second run must see 50 hints and one held for 500 cycles
   * - ``top_target3``
     - the first 100,000 instructions of callgraph512_long (the whole trace under ``make target3``) with prefetch off, then on
     - target 3
   * - ``top_override_first``
     - the first 10,000 of the 16,142 instructions of override_first (``TOP_OVERRIDE_FIRST_INSTR``)
     - the first block after a redirect overridden (review of the override timing change); fails unless each of the ten first block cases occurs 20 times
   * - ``top_correct_long``
     - correct_long to its end with decode always ready
     - target 1 from a predecode correction in the first of two D2 cycles (review row 20); fails unless 400 corrections qualify, 240 of them of blocks of more than 8 lanes
   * - ``top_rvc_correct_long``
     - rvc with decode always ready
     - the same in RVC-dense code; fails unless 200 corrections qualify, 10 of them of blocks of more than 8 lanes
   * - ``top_far_dispatch``
     - far_dispatch to its end
     - indirect calls to targets out of the main BTB's reach, predicted by ITTAGE; fails unless the prediction model counts at least 1,800 far targets (90% of the 2,000 far calls) that P3 took from ITTAGE and the block committed with. The indirect misprediction rate is printed as information

Running
-------

``make test`` runs every top-level test with the others. One test runs with
``make test-top_<name>``, which builds ``build/top/obj/Vtb_top`` once for all
of them and writes ``build/top/top_<name>.log``. Every test also runs in
variant B as ``make test-top_b_<name>``, with its build in
``build/top_b/obj/Vtb_top`` and its log in ``build/top_b/top_b_<name>.log``.
The tests and their arguments are the same in both variants, except that
``top_b_hint_ready_low`` also requires hints. ``top_arready_high`` runs three
times ``TOP_INSTR``, because prefetching leaves fewer than the 100 demand
misses that target 4 is measured on in a run of the usual length.
``top_hint_ready_low`` and ``top_target3`` write one log per run (``_high``
and ``_off`` for the first), and ``make target3`` runs target 3 in both
variants. Make variables:

* ``TOP_INSTR`` is the number of instructions a program test retires (20,000
  in CI, 0 for the whole trace);
* ``TOP_SEED`` sets the seed of the testbench and of the random initial state
  (the first reset lasts 1 to 8 cycles, chosen by the seed, or
  ``+reset_cycles``);
* ``TOP_ARGS`` passes plusargs, for example ``+verbose`` to print every lane
  and redirect, ``+max_errors=20`` or ``+watchdog=20000``; ``+ctrl=<hex>``
  and ``+lead=<hex>`` write ``CTRL`` and ``LEAD`` after every reset;
* ``TOP_SELF=1`` runs the tests on the behavioural IFU instead of the RTL
  (``make top-selftest`` builds it).

A long run of one program is ``make test-top_callgraph512 TOP_INSTR=0``.

Prefetch engine unit test
-------------------------

``make test-prefetch_unit`` runs ``dv/unit/prefetch/tb_prefetch.sv``, which
connects ``dmi_prefetch`` to ``dmi_icache`` as the top level does, with the
bound L1I checkers, ``dmi_prefetch_checker`` and the L1I reference model
(built with ``DMI_TLM_PREFETCH``). The testbench plays the FTQ: it predicts a planned path
of blocks, fetches them in order only as far as each test allows, and moves
the prefetch pointer by the rules of the prefetch note (stop, advance, push by
fetch, redirect and override). Its flushes follow the FTQ's timing:

* A backend redirect puts the target on F0 with ``ftq_flush_all`` and raises
  ``ftq_pf_flush`` in the next cycle. The pointers take their new values at
  the end of the redirect's cycle, and the engine's advance or stop of that
  cycle is ignored.
* A P2 override of the block written in the cycle before, or a P3 override
  of the block written two cycles before, moves the predict, fetch and
  prefetch pointers at the end of its own cycle. The overriding entry keeps
  its start and takes a taken exit, and the P1 write of that cycle is lost.
  In the next cycle ``ftq_partial_flush`` with the overriding entry goes to the
  L1I from a register, and ``ftq_pf_flush`` rises from a register when the
  pointer, after that cycle's advance or stop, was younger than the
  overriding entry. An F0 request of a dropped block that the L1I has not
  taken is withdrawn.
* An advance or stop presented in a cycle with ``ftq_pf_flush`` high is
  ignored. Its ITLB answers the
prefetch port from the pages that demand walks have installed and never walks
for it. The address map holds ordinary pages and one page for each rule the
engine must not cross: not cacheable, denied by PMP, page fault, access fault
from the ITLB, not executable in PMA, and a page that is not in the ITLB.

Checks in every cycle:

* no engine output is active during reset, and no request comes in the first
  three cycles after it;
* every request is for a line of a live block under the current mapping, on
  an allowed page, with the block's set, and never for a line of the last 8
  accepted requests since the last ``fence.i``, enable low or reset; a
  candidate of a dropped block is allowed only in the cycle of the flush,
  and a line of an overriding entry as it was before the override while the
  entry is live;
* no request with the engine disabled, and no accept in a cycle with a demand
  allocation or together with ``pf_match``;
* a stop names a block that has a bad page (or whose page has just missed on
  the prefetch port), except in a flush cycle or at an overriding entry;
* at most ``PF_MSHR_CAP`` live prefetch MSHRs that the engine allocated and
  no demand merged into, and every demand AR within 2 cycles of its
  allocation, after the cycles behind a waiting AR;
* every packet of an ordinary page carries the current code, and every line
  has one AR outstanding at most.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and expected outcome
   * - page rules
     - for each of the six bad pages, fetch holds while the engine walks five
       good blocks, two blocks on the bad page and six good blocks; the engine
       must request lines before the stop, stop at the first bad block and
       request nothing after it, and go on past it once fetch has passed it
   * - merges
     - a walk over four cached lines requests none of them again; a demand
       miss in flight takes a request with ``pf_match`` and one AR; a
       prefetched line evicted by four fills of its set is not requested again
       while it is in the filter
   * - cap
     - six paths of 60 blocks with a lead of 32 and an L2 of 60 to 100
       cycles, fetch released after 150 cycles; the prefetch MSHRs must reach
       the cap while the demand AR bound holds
   * - redirect mid-walk
     - 20 redirects 3 to 11 cycles apart, with fetch holding 0 to 2 blocks
   * - overrides
     - run last; 48 paths of 40 blocks, each met 3 to 9 or 24 to 28 cycles
       after its redirect by a P2 or P3 override to a new path of 20 blocks
       on other pages, whose first block has a line of its own. Fetch holds
       after the target, holds after two blocks, or keeps pace with
       prediction and holds after the overriding entry, so that the new path
       starts at the fetch pointer; every eighth override is followed by a
       redirect in the next cycle. Within 150 cycles every line of the new
       path's blocks inside the lead must have been looked up on the
       prefetch port, and the overrides must both cut and keep the prefetch
       pointer. A copy of the stand-in that applied the engine's advance in
       the cycle of the registered flush failed this test (6 overrides with seed 1)
   * - fence.i, sfence.vma
     - 16 and 40 blocks walked with an L2 of 40 to 60 cycles; ``fence.i``
       rewrites the lines while their prefetches are in flight, and
       ``sfence.vma`` moves the page to another physical page and empties the
       ITLB; both require a prefetch in flight at the fence
   * - lead
     - the completion, late and unused inputs are driven by the testbench
       over twelve epochs of 256 completions (late 32 and 33, unused 64 and
       65, both, saturation at 511, the minimum and maximum) and the lead is
       compared with the prefetch note's rule; disabling the engine and a
       ``LEAD`` change reload the initial lead
   * - lead reload
     - a ``LEAD`` change or the engine disabled in mid-epoch, after late or
       unused counts saturated at 511 or after 200 completions; the epoch
       must start again, so an epoch with no late or unused events leaves the
       initial lead, late events from before the reload do not count, and the
       lead moves at the 256th completion after the reload and not before
   * - disabled
     - the engine disabled with fetch holding sends no AR
   * - reset
     - reset while bursts are in flight; in the first cycle after it the FTQ
       holds four blocks and fetch offers the first; the engine must request
       the lines of the other three

``make test-prefetch_unit_b`` builds the same testbench with ``VARIANT`` = 1
and both ``CTRL`` bits set, without the L1I reference model (it has no
prefetch buffer), and runs the hint tests. The lead is held at 4, so with
fetch holding after the target the engine prefetches blocks 1 to 4 of a path
and hints from block 5. The expected hints of a path are the physical lines
of its blocks from block 5 on, in order, leaving out lines whose page is not
in the ITLB, faults or is not executable and cacheable, and merging a line
equal to the one before. Every cycle the testbench also checks that a
presented hint stays with the same address until ``m_hint_ready``, is line
aligned, lies on an ordinary page in the ITLB, and never appears in variant F
(``prefetch_unit`` drives the hint enable high too).

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and expected outcome
   * - hint order
     - a path of 26 blocks with lines crossing and merging, a block on each
       bad page after the lead, and a line hinted again after others; the
       hints must equal the expected list, no bad page may stop the engine,
       no hinted line may get an AR, and the lines within the lead must be
       prefetched
   * - hint backpressure
     - the same kind of path with ``m_hint_ready`` low for 400 cycles; the
       first expected line must be held at the port, the lines within the
       lead prefetched meanwhile, and after ready rises exactly the first 4
       expected lines are hinted
   * - hint truncate
     - a redirect 22 cycles into the walk of a 50-block path with ready high,
       and 40 cycles in with the queue full; after the redirect at most 5
       hints of the old path may follow, then exactly the new path's list
   * - hint random
     - 16 redirects to paths of 26 to 45 blocks, 20 to 79 cycles apart, fetch
       holding 0 to 60 blocks, ready high in 10% to 94% of cycles; all hints
       must form an ordered subsequence of the paths' lists, and at most 5
       hints of older paths may follow each redirect
   * - hint priority
     - a path of one line per block with the L2 answering after 150 cycles,
       and fetch moving by one block four times while the hint walk runs;
       the block entering the lead must reach T as many cycles after each
       move as in the same run with ``CTRL`` bit 1 clear
   * - hint enable
     - a path with ``CTRL`` bit 1 clear, then with bit 0 clear; nothing is
       hinted
   * - hint disable
     - ``CTRL`` bit 1, then bit 0, cleared with four hints queued and ready
       low; the presented hint must stay valid with its address until ready
       rises, then it alone is hinted and ``m_hint_valid`` stays low
   * - hint reset
     - reset with hints queued and ready low; a redirect and ready high in
       the first cycle after reset, where no hint may be presented; then
       exactly the new path's list

``make test-prefetch_unit_b_toggle`` runs the same build with ``+hint_toggle``.
It makes 12 redirects 60 cycles apart with ``CTRL`` bit 1 toggled at random
and ready high in 30% of cycles, then the same with bit 0 toggled as well. On
top of the checks above, ``m_hint_valid`` must not rise in a cycle after one
in which either bit was clear.

``make test-prefetch_unit_b_events`` runs the same build with ``+events``
for the clearing rules of the prefetch note. Every cycle it checks that no
hint is presented in the two cycles after ``fence.i``, sfence.vma, a ``satp``
change or a privilege change, that no request and no hint is presented in
the cycle after a PMP or PMA input changes, and that a page made uncacheable
or denied by the change gets no request or hint from that cycle on. A hint
waiting for ``m_hint_ready`` may be withdrawn only at these events.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus and expected outcome
   * - hint fences
     - the hint queue full with ready low, then each of ``fence.i``,
       sfence.vma, a ``satp`` change and two privilege changes; after
       sfence.vma and ``satp`` the ITLB is emptied with fetch held, so
       nothing more may be hinted, and after the others every hint must be a
       line of the path
   * - protection change
     - four paths of one line per block on one page with a lead of 16 and an
       L2 of 150 cycles, so that a request waits at Q1 for a prefetch MSHR;
       the page is then made uncacheable in PMA or denied by PMP, with
       candidates and the waiting request in the stages; two more paths with
       hints of the page waiting and ready low

The variant B build of the L1I unit test (``make test-icache_unit_b``) adds
the case of the second design review: a line is prefetched into the buffer, a
demand use starts its move, and ``fence.i`` is raised in the cycle of the
first move write, in the cycle after it (with the second write) and two
cycles after it. Each time the fenced line must be fetched again from the L2
exactly once and deliver the new code. After a reset it also fills all 16
buffer lines, replaces twelve of them with none free, and fetches the 28
lines, and the bound L1I reference model checks which of them hit in the
buffer.

Both builds of the L1I unit test check the stale-record rule after
``fence.i`` in two phases:

- fence_same_cycle (review row 14). ``fence.i`` is raised in the cycle in
  which F2 allocates an MSHR for a line, in the cycle in which the miss unit
  accepts a prefetch of a line, and in variant B in the cycle in which a
  buffer hit starts a move. The line is then fetched again, its demand AR
  must follow F2's detection within 2 cycles with ARREADY held high, and
  every packet must carry the rewritten code. The test counts, for each
  kind, the fences raised and the starts that stood in the fence's cycle.
- four_stale_one_set (review row 16). Four records hold the four ways of one
  set when ``fence.i`` makes them stale: three prefetches and a parked demand
  in variant F, three abandoned demand misses and a parked one in variant B
  (where prefetches fill the buffer). Demands to a fifth line of the set and
  to the parked line must each reach the AR channel within 2 cycles of
  detection, and all five lines are then fetched with the new code.

The unit test fails unless a ``fence.i`` was raised on a demand refill
start and on a prefetch start, and in variant B on a move start, and unless
3 demand ARs after a ``fence.i`` (4 in variant B) were measured.

Status
------

The testbench was first checked against the behavioural IFU, on which every
test passes except the two target 2 tests (that model predicts nothing, so
every taken branch is a backend redirect) and target 4, whose limit was
relaxed for it. Against the RTL, with seed 1 and ``TOP_INSTR=20000``,
``make test`` passes 21 of the 23 top-level tests, and the other two are in
the failure list below. With seed 3 the tests that pass with seed 1 pass as
well. With seed 2 every test fails, because that seed gives a first reset of
one cycle (see ``top_reset_one_cycle``). Measured so far:

* target 1: worst 5 cycles over 598 qualified redirects of
  ``top_redirect_latency`` (every halfword offset and the last halfword of a
  page covered), 1,987 of ``top_redirect_latency_traffic`` and 436 of
  ``top_callgraph512``;
* target 1 in variant B: worst 5 cycles over 598 qualified redirects of
  ``top_b_redirect_latency`` and 2,164 of ``top_b_redirect_latency_traffic``,
  where prefetches fill the buffer and lines move into the L1I;
* target 2: 1.000 cycles per taken branch on the 16-block ring and 2.000 on
  the 192-block ring;
* target 4: worst 3 cycles from redirect to ARVALID over 241 cases with
  ARREADY held high, and over 153 cases of ``top_callgraph512`` with random
  ARREADY.

The prediction unit's reference model is bound in every top-level run. With
TAGE, the history and ITTAGE in the unit, we ran ``top_interp``,
``top_callgraph``, ``top_recursion`` and ``top_rvc`` with seed 1 and
``TOP_INSTR=20000``. Each passed with the model in agreement in every block
(91,518 blocks in ``top_callgraph``), and ``top_interp`` took 1,649 ITTAGE
overrides. ``top_reset_traffic``, ``top_reset_one_cycle`` and
``top_ftq_full`` also passed with the model in agreement. The misprediction rates of these runs are
in the README.

The L1I reference model is bound in every top-level run as well. With seed 1
at the CI lengths it agreed in all sixteen variant F tests that exercise the
L1I (the nine programs and the seven directed tests listed in the reference
model note). In variant B, ``top_b_callgraph512``,
``top_b_redirect_latency_traffic``, ``top_b_sfence_inflight`` and
``top_b_t4_prefetch_busy``, which passed without the model, stop on a
prefetch buffer line that the L1I counts both as used and as unused (see the
known issues).

The prefetch tests were run in variant F with seed 1, with the same results
before and after the prefetch engine was merged with the variant B prefetch
buffer:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top_target3``
     - passes: ``MISS_STALL`` 658,277 with prefetch off and 186,114 with it on, a cut of 71.7%; ``PF_ISSUED`` 42,810, ``PF_USED`` 31,793, ``PF_LATE`` 4,894 and ``PF_UNUSED`` 9,810, so 78.9% used before eviction (76.4% leaving late lines out); 200,431 instructions per run, about 35 seconds each
   * - ``top_redirect_flushed_prefetch``
     - passes: 515 R beats of prefetch MSHRs in cycle 0 or 1 of a redirect, target 1 worst 5 cycles over 2,227 qualified redirects
   * - ``top_hint_ready_low``
     - passes: the same signature in both runs (variant F presents no hints)
   * - ``top_t4_prefetch_busy``
     - passed with worst 3 cycles from redirect to ``ARVALID`` over 214 redirects to missing lines, 37 of them with every prefetch MSHR busy (worst 3); with the plain L2 of 36 to 40 cycles the cap was full in only 3 of 148 cases, which is why the test delays prefetch bursts. Since abandoned demand misses count against the cap it failed at seed 1 (15 cycles in 1 of 212). With demand lookups reclaiming prefetch-class MSHRs it passes at seeds 1, 2 and 4 with worst 3 cycles (210, 214 and 212 redirects to missing lines, 31, 48 and 35 of them with every prefetch MSHR busy), and ``top_b_t4_prefetch_busy`` passes the same seeds with worst 3 (218, 215 and 214 redirects, 30, 29 and 33 with every prefetch MSHR busy)
   * - ``prefetch_unit``
     - passes with seeds 1 to 12 with the earlier FTQ stand-in; with the
       stand-in of the override timing and the override test, seed 1 passes
       (46 overrides, 11 of them cutting the prefetch pointer, 192 lines of
       new paths looked up with seed 1), and so do seeds 2 and 3
   * - ``prefetch_unit_b``
     - passes with seeds 1 to 12, 366 hints with seed 1, with the earlier
       FTQ stand-in; seed 1 passes with the stand-in of the override timing,
       whose hint tests drive no override
   * - ``prefetch_unit_b_events``
     - fails against an engine without the clearing rules (see the known
       issues); with them it passes with seeds 1 to 6, and with seed 1 on
       the stand-in of the override timing

In the same build ``top_callgraph``, ``top_redirect_latency``,
``top_reset_traffic``, ``top_fence_i_inflight`` and ``top_arready_high`` pass.

With the prefetch engine and the prefetch buffer in one variant B build,
``top_b_hint_ready_low`` passes with the same signature in both runs, 998
hints in the first and 225 in the second, where one hint waited 4,245 cycles
for ready. ``top_b_redirect_flushed_prefetch``, ``top_b_callgraph``,
``top_b_redirect_latency_traffic`` and ``top_b_fence_i_inflight`` pass.
These runs, and ``top_b_arready_high``, found a redirect that qualified for
target 1 delivered in 9 cycles, because a moved line left the prefetch buffer
with the last move write while the redirect's F0 read had sampled the L1I
valid bits before it, and a late prefetch counted as used as well. With the
moved line kept in the buffer until its move record frees, and a line that a
demand merged into filled as used, ``top_b_t4_prefetch_busy`` passes (worst
5 cycles over 857 qualified redirects, target 4 worst 3 cycles over 212
redirects to missing lines), ``top_b_arready_high`` passes, and
``top_b_target3`` passes with ``MISS_STALL`` 658,277 with prefetch off and
237,981 with it on, a cut of 63.8%, and 81.1% used before eviction (79.5%
leaving late lines out), from ``PF_ISSUED`` 34,881, ``PF_USED`` 27,729,
``PF_LATE`` 3,019 and ``PF_UNUSED`` 7,143. With the engine on,
``top_arready_high`` in variant F sees only 53 of its 100 redirects to
missing lines in 20,000 instructions, because prefetching removes most of
them, so the test runs three times as long in both variants.
``make test-icache_unit_b`` passes with seed 1, with ``fence.i`` raised after
1, 2 and 2 move writes in its three move cases.

With the backend redirect timing change and the older redirect in the next
cycle, ``top_redirect_f2_miss`` and ``top_b_redirect_f2_miss`` pass at seeds 1
and 2 (``make test-top_redirect_f2_miss test-top_b_redirect_f2_miss`` with
``TOP_SEED`` set). Seeds 3 and 4 were run only with the earlier form of the test, in which
the second redirect named the first instruction of the new path. Seed 4 passed
then, and seed 3 stops in its first cycle on the prediction unit's reset
assertion, as ``top_callgraph`` does at seed 3 on the design before the change.
Each case count is far above the 20 required, and every older redirect was
accepted in the cycle after the F2 redirect. The last column gives the older
redirects that named an entry older than the F2 redirect's, and the rest named
an earlier instruction of the same entry:

.. list-table::
   :header-rows: 1

   * - run
     - redirects that met a miss
     - one line, both lines, prefetch MSHR, cap full, older in the next cycle
     - new MSHRs freed without an AR
     - target 4 worst (redirects to missing lines)
     - older redirects in an older entry
   * - variant F, seed 1
     - 2,907
     - 1,313, 232, 1,362, 143, 1,137
     - 1,806
     - 3 cycles (129)
     - 185
   * - variant B, seed 1
     - 2,933
     - 1,217, 179, 1,537, 101, 1,135
     - 1,594
     - 3 cycles (130)
     - 170
   * - variant F, seed 2
     - 2,958
     - 1,419, 214, 1,325, 117, 1,153
     - 1,870
     - 3 cycles (133)
     - 204
   * - variant B, seed 2
     - 3,009
     - 1,374, 152, 1,483, 130, 1,196
     - 1,712
     - 3 cycles (130)
     - 190

Target 1 was 5 cycles at worst in all four runs, and the prediction and L1I
models agreed in each. A run simulates in one to two minutes. On the design
before the change the test raised 1,910 redirects in 10,000 instructions, the
redirect withdrew every lookup, and the run failed with no case reached.

``top_fence_i_stale_set`` and ``top_b_fence_i_stale_set`` first spread their
40 code rewrites at random, one after 2% of the instructions retired while a
burst was in flight. With seed 1 only 2 fences in variant F and 3 in variant
B found four lines of set 0 in flight, and with 120 rewrites variant B still
found 3. All 40 rewrites fell in the first 15,000 cycles, many of them before
prediction had learnt the ring, when the prefetch engine followed the
fall-through path into other sets. Once it follows the ring, its filter of the last 8 prefetched
lines holds every line of the ring, and between fences a demand miss is
usually the only line of set 0 in flight. Only just after a ``fence.i``, which
empties the filter, are the ring's lines prefetched again. In variant F a
prefetch also needs two unheld ways, so four lines of the set are in flight
mostly while records made stale by an earlier ``fence.i`` still wait for
their beats.

The test therefore waits 2,000 instructions before its first rewrite
(``+smc_after``), rewrites after the first instruction that retires after
each refetch (``+smc_pct=100``) and holds each ``fence.i`` until four lines of
one set have bursts outstanding (``+fence_set_lines``). Prefetch bursts take
200 more cycles (``+axi_prefetch_extra``), so the lines prefetched after one
``fence.i`` are still in flight at the next. The code is rewritten only when
the held ``fence.i`` is raised, so every line requested while it waits still
carries old code. Every check of the test is unchanged. ``make
test-top_fence_i_stale_set`` and ``make test-top_b_fence_i_stale_set`` with
``TOP_SEED`` set gave, at ``TOP_INSTR=20000``:

.. list-table::
   :header-rows: 1

   * - run
     - fences with four or more lines of one set in flight (most)
     - held fences not raised within 200 cycles
     - target 4 worst (redirects to missing lines)
     - redirects to lines with only a stale burst (worst)
   * - variant F, seed 1
     - 39 (4)
     - 1
     - 4 cycles (40)
     - 5 (3 cycles)
   * - variant F, seed 2
     - 39 (4)
     - 1
     - 4 cycles (40)
     - 3 (3 cycles)
   * - variant F, seed 3
     - 39 (5)
     - 1
     - 4 cycles (40)
     - 3 (3 cycles)
   * - variant F, seed 4
     - 39 (5)
     - 1
     - 4 cycles (40)
     - 5 (3 cycles)
   * - variant B, seed 1
     - 38 (7)
     - 2
     - 4 cycles (40)
     - 7 (4 cycles)
   * - variant B, seed 2
     - 39 (4)
     - 1
     - 4 cycles (40)
     - 6 (3 cycles)
   * - variant B, seed 3
     - 39 (7)
     - 1
     - 4 cycles (40)
     - 5 (3 cycles)
   * - variant B, seed 4
     - 38 (7)
     - 2
     - 4 cycles (40)
     - 5 (3 cycles)

Each run passed with the prediction and L1I models in agreement. A run takes
about 30 seconds alone and 42 seconds with two at a time on the shared
machine. Target 4 now
reaches its bound of 4 cycles in 1 to 4 redirects per run, where the earlier
stimulus gave 3 cycles at worst. With the slower prefetch bursts the prefetch
cap was full before 32 to 37 of the 40 demand ARs of each run, and the
redirects of 4 cycles were not traced further.

Not covered yet:

* a model of the hint stream (hints are checked for their handshake, address and PMA region only);
* ``sfence.vma`` operands from the programs, because the trace carries no
  register values, so the backend sends a fence of every address and ASID;
* register writes and the counter values against a model;
* uncached fetch beyond the ``pmpfault`` program;
* long runs (``TOP_INSTR=0``) and other seeds.

Cover points
------------

The cover points of the test plan are cover properties in the top-level
checker and in small cover modules bound into the L1I and the ITLB, so that
the unit tests count toward them too. The coverage run counts them over every
test.

* ``c_redirect_with_beat``: a redirect accepted while an R beat is offered (design review row 1).
* ``c_redirect_waits``: a redirect held with ``s_redirect_ready`` low (full FTQ, youngest entry).
* ``c_commit_with_redirect``: a commit and a redirect accepted in one cycle.
* ``c_fence_i_with_miss``: ``fence.i`` accepted while a demand miss is parked (design review row 6).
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

Failure list
------------

Each case gives the stimulus, the expected outcome and what was seen, with
seed 1.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
     - seen
   * - ``top_fence_i_inflight``
     - the loop code is rewritten, then ``fence.i`` and its ``REFETCH`` redirect (target ``0x800107d0``) are accepted in the same cycle; line ``0x800107c0`` was filled 13 cycles before
     - the redirect's fetch misses and delivers the new code (``c.addi`` ``0x1539``)
     - the old code (``0x1515``) is delivered 5 cycles after the redirect, before any refill; the same test passes when the redirect follows the fence by 1 to 4 cycles (``+fence_same_cycle_pct=0``)
   * - ``top_reset_one_cycle`` (and every test with ``TOP_SEED=2``)
     - random register contents, ``rst`` high for one cycle, ``csr_boot_addr`` ``0x8000_0000``
     - the first lane after reset is at ``0x8000_0000``
     - the first lane, 6 cycles after reset, is an access-fault lane at a random pc (``0x7a690d4c55342144``) in entry 0; a reset of 2 cycles or more works

Seed sweep
----------

CI runs every top-level test at seed 1. ``make top-seeds`` runs each of them
in both variants at its CI length with seeds 1 to 4 (``TOP_SEEDS``), three
runs at once (``TOP_SEED_JOBS``), and is not part of CI. A run is named after
its test and seed (``top_b_l2_errors.s3``), its log is kept under
``build/top_seeds/s<seed>/``, and a run named in the known issues is reported
as known. The seed also sets the random initial state and the length of the
first reset, so every seed starts the design from other register contents.

The first sweep ran on commit f708447 and passed 265 of its 272 runs (44.8
CPU minutes). Three of its failures (``top_pmpfault`` at seed 4,
``top_b_pmpfault`` at seeds 3 and 4) came from the L1I reference model, which
checked PMP for a demand allocation with the protection inputs of the cycle
that reported the miss instead of those of the lookup cycle. When the
redirect of a fetch fault raised the privilege to M in between, the model
took a line of the faulting region as allowed and kept an MSHR busy that the
design had freed, and it then expected another MSHR index at the next
allocation. The model now checks with the inputs of the lookup cycle, and
all three runs pass.

The sweep was then run again on commit 945ce80, which has that fix. Its 272
runs took 55.3 CPU minutes, and 268 passed:

.. list-table::
   :header-rows: 1

   * - test
     - F, 1
     - F, 2
     - F, 3
     - F, 4
     - B, 1
     - B, 2
     - B, 3
     - B, 4
   * - ``callgraph``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``callgraph512``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``interp``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``recursion``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``rvc``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``vm_sv39``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``vm_sv48``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``pagecross``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``pmpfault``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``redirect_latency``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``redirect_latency_sv39``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``redirect_latency_traffic``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``reset_traffic``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``reset_traffic_vm``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``reset_one_cycle``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``fence_i_inflight``
     - pass
     - pass
     - pass
     - pass
     - fail
     - fail
     - pass
     - pass
   * - ``sfence_inflight``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - fail
   * - ``ftq_full``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``ftq_full_refill``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``dec_ready_low``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``l2_errors``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``ubtb_loop``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``mbtb_loop``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``cut_loop``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``arready_high``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``redirect_flushed_prefetch``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``t4_prefetch_busy``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``ittage_override``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``ittage_itlb``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``ras_wrongpath``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``override_first``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``far_dispatch``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``hint_ready_low``
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
     - pass
   * - ``target3``
     - pass
     - pass
     - fail
     - pass
     - pass
     - pass
     - pass
     - pass

The four failures remain in the sweep and are in the known issues under the
names of their runs. Each case gives the stimulus, the expected outcome and
what was seen.

.. list-table::
   :header-rows: 1

   * - run
     - stimulus
     - expected
     - seen
   * - ``top_b_fence_i_inflight.s1``, ``top_b_fence_i_inflight.s2``
     - seed 2: a buffer-to-L1I move of line ``0x80011d00`` starts one cycle before a ``fence.i``, and the redirect that follows targets ``0x80011d14``
     - the demand AR of the target line by cycle 4 after the redirect (target 4)
     - the fetch waits for the stale move to free, and the AR comes in cycle 10, as in the listed failure at seed 1; the cause is the ``fence.i`` rule of the L1I note, not the testbench
   * - ``top_target3.s3``
     - the run with prefetch on, a redirect accepted in cycle 104,991 to ``0x8003e2fc``, with seven prefetch ARs accepted in the eleven cycles up to it
     - the demand AR of line ``0x8003e2c0`` by cycle 4 after the redirect (target 4)
     - by the L1I model's trace the block was first read in F0 four cycles after the redirect, and its AR went out in cycle 7 on ID 1, whose previous burst had ended one cycle before the redirect; why F0 did not read the target in cycle 0 was not traced
   * - ``top_b_sfence_inflight.s4``
     - line ``0x8101ca80`` is used from prefetch buffer line 8, and 18 cycles later the block at ``0x8001ca7e`` misses on it (cycles 33,589 and 33,607 of the L1I model)
     - the second line of the block takes the MSHR that the allocation rules of the L1I note give (MSHR 1 by the model)
     - the AR of the line carries ID 2, and the L1I model stops the run; whether the model or the design departs from the rules was not settled

Since the sweep, both the L1I and its model changed (the stale-record rule,
the held packet's use of a retagged way, the model's class change and drain
order). ``top_b_sfence_inflight.s4`` now passes with no L1I model mismatch,
with the model before and after it took the reclaim rule of the AXI4 read
port, and the run reclaims no MSHR. Which change made it pass was not traced.

The sweep ran a third time on commit 9ef531e, which has the L1I and miss unit
splits, the stale-set stimulus and the L1I model's reclaim rule. It has 296
runs (37 tests, both variants, seeds 1 to 4), which took 84.6 CPU minutes, and
295 passed. ``top_target3.s3`` and ``top_b_sfence_inflight.s4`` pass and have
left the known issues. ``top_b_target3.s2`` failed in its run with prefetch
on, where the L1I model stopped at cycle 2,899 on the ``PF_LATE`` count (13
seen where the model allows 12). It is in the known issues. The L1I departs.
In cycle 2,895 a predecode correction drops F2's block, whose first line is in
buffer line 5, and the L1I holds the first beat of a prefetch into that line
for the dropped block by one cycle. The later demand lookup of the prefetched
line then merges into the refill instead of hitting the buffer. The L1I note
left such a block open, and the interface specification now states that
nothing waits for a block that a partial flush or ``fence.i`` drops in F2
(Where requests meet). The L1I model already follows that rule.

Checks in CI
------------

``.ci/run`` installs the packages it needs, checks that every tool is on the
path and then runs ``make lint``, ``make elab``, ``make formal``, ``make
test``, ``make coverage`` and ``make mutants`` in that order. Every target
runs even after an earlier one fails, the time of each is printed, and the
run fails at the end if any target failed.

Each test and proof is stopped and failed after its time limit, half an hour
for a test and an hour for a proof (``FORMAL_TIMEOUT``). PDR on
``formal-mshr_b`` took more than half an hour on a loaded machine after the
miss unit split, which changes the order of its netlist.

Each test runs once per CI run. ``make test`` runs it on the coverage build
and records its verdict and its data, and ``make coverage`` merges and checks
that data without running the tests again (see the coverage note). A test
added to ``TESTS`` in its ``mk/`` fragment is therefore run once, judged and
counted in the coverage with no other change.

``make test`` first builds the prerequisites that make knows for each test
(the simulators and the test programs) with one make, ``TEST_JOBS`` targets
at once, so that a simulator shared by several tests is built once. It then
runs the tests side by side, ``TEST_JOBS`` at once (``nproc`` by default). A
test whose prerequisites fail to build fails without running, and the other
tests still run. A test that builds its
simulator in its own recipe must build it in a folder of its own, because
such builds run side by side. The mutants run side by side too, as many at
once as ``MUTANT_JOBS`` (``nproc`` by default), each with one build job, and
every equivalence proof is bounded.

Run time
~~~~~~~~

CI has to finish in about half an hour on a two-core machine. Most of its time
goes into compiling Verilator models, a few long proofs and the target 3 runs,
so the run machinery keeps these down:

* Every Verilator build compiles its C++ through ccache, which ``.ci/run``
  installs. The cache is ``build/ccache`` and starts empty in a clean clone.
  The runtime library is then compiled once per set of flags, and a mutant
  copy recompiles only the files that its fault changes. ``make mutants``
  starts one mutant of each test first, so that the build of that test is in
  the cache before its other mutants start.
* The unit testbenches run for seconds, so their C++ is compiled without
  optimization (``SIM_VERILATOR`` in the Makefile), in ``make test`` and in
  the mutant copies. The top-level builds, the FTQ testbench, the prediction
  pipeline testbench and its reference model, and the PMP and PMA testbench
  are compiled with ``-O1`` (``SIM_OPT``), because their tests run long
  enough that slower code would cost more than the build saves. The top
  level ran its tests in about 55% of the time with ``-O1`` that it took
  with ``-Os``, and compiled faster. The generated functions of these builds
  are split at 3,000 statements, which nearly halved the top-level compile.
* ``make mutants`` compiles its copies without optimization, except the PMP
  and PMA testbench, whose test makes all its checks even after a failure.
  Every generated file of a copy is compiled on its own, so that the cache
  serves the files that a mutant leaves unchanged.
* ``top_override_first``, ``top_ittage_itlb``,
  ``top_redirect_latency_traffic``, ``top_redirect_flushed_prefetch`` and
  ``top_hint_ready_low`` run shorter in CI in both variants, and
  ``make top-full`` runs them at full length (the whole trace for the first,
  ``TOP_INSTR`` for the others).
* The CI runs of target 3 stop after 100,000 instructions (see Target 3).
  Both variants give the same cut and nearly the same used share there as
  over the whole trace, which ``make target3`` still runs.
* ``formal-latency_deliver`` proves on bitwuzla and covers on yices. The
  depths and results are unchanged (k-induction at depth 6, three covers
  reached at step 6).
* ``TESTS_FIRST`` and ``FORMAL_FIRST`` name the longest tests and proofs,
  which start ahead of the others so that none of them is left running alone
  at the end.

``make test``, ``make formal`` and ``make mutants`` print the CPU time (user
plus system) of every check and the total of the run. The table gives CPU
minutes before and after these changes, measured with those figures while
other builds kept the load of the shared eight-core machine between 25 and
50, so every figure is higher than on a quiet machine. The runs used three
jobs (two for the mutants) under ``nice``.

.. list-table::
   :header-rows: 1

   * - part
     - before
     - after
     - how it was measured
   * - ``make formal``
     - 30.2
     - 19.5
     - ``make formal``; after, with ``formal-latency_deliver`` (11.9 before) run alone on the new solvers (1.2)
   * - simulator builds of ``make test``
     - 54.7
     - 40.4
     - ``make test``; after, ``make test`` of the unit tests alone on an empty build folder (17.3 for their builds), with the two top-level builds (22.5) and the test programs (0.5) taken from before
   * - unit test runs and ``programs``
     - 8.9
     - 10.0
     - as above, with the builds that unit tests make in their own recipes; after is before ``-Os`` was given back to the PMP and PMA testbench, which is not measured
   * - top-level tests without target 3
     - 22.0
     - 22.0
     - ``make test``, both variants
   * - target 3, both variants
     - 28.3
     - 14.2
     - ``make test`` at 100,000 instructions (after), doubled for the whole trace (before)
   * - ``make mutants``
     - 61.3
     - 52.8
     - ``make mutants`` with ccache and the new order, before the mutant builds dropped C++ optimization; before is estimated by costing every mutant as the first mutant of its test, whose build found nothing in the cache
   * - total
     - 205.4
     - 158.9
     -

In these runs ``make formal`` passed 12 of 12 proofs, ``make test`` 94 of 94
tests and ``make mutants`` killed 35 mutants, proved 3 equivalent and waived
1. ``make coverage`` was not run on them.

An earlier clean run of ``.ci/run`` on eight cores, before these changes, was
reported at 39 minutes and about 163 CPU minutes, so the CPU times above are
about 1.26 times those of a quiet machine. Scaled by that factor, CI needs
about 126 CPU minutes after these changes against 163 before. On two cores
the wall time is close to half of that, because no single check holds one
core for long at the end (the longest are the two top-level builds and the
two target 3 tests, about five quiet minutes each, and they start first). The
estimate is therefore about 82 minutes before and about 63 minutes after,
which is still about twice the half hour that CI aims at. Most of the rest is
the two top-level builds, the top-level tests, the mutant builds and the
``fence.i`` and MSHR proofs. A run pinned to two cores was not made, and
``make lint`` and ``make elab`` (under a minute together) were not measured
again.

A second round of cuts split the generated functions of the optimized
simulator builds, compiled the long-running simulators at ``-O1``, built the
mutant copies without C++ optimization so that ccache serves the files a
mutant leaves unchanged, shortened the hang watchdogs of the L1I and
prefetch unit tests, ran five top-level tests shorter in CI (with ``make
top-full`` for their whole runs) and ran ``make lint`` and ``make elab`` for
both variants side by side. A whole ``.ci/run`` after it took 969 s
on eight cores with little else running (lint 20 s, elab 18 s, formal 272 s,
test 418 s, mutants 237 s). By the run's own counts it used about 124 CPU
minutes: formal 20.1, simulator builds 26.0, test runs 51.4 on the coverage
builds and mutants 25.3. On two cores that is about 62 minutes, still about
twice the half hour that CI aims at.

A third round left every file under ``dv/`` out of the line coverage of the
coverage builds (``dv/coverage/coverage.vlt``, see the coverage note) and
stopped ``deliver_flow`` after 100 errors, so that mutant M05 no longer runs
it to the end. On the top-level build of variant F the first cut took 10%
off the compile and 13% off the run of ``top_callgraph``, with the same RTL
points and cover points in the data. A whole ``.ci/run`` was then measured
on a clean clone of commit e9bb2ee, pinned to two cores with
``taskset -c 0,1``, while the other six cores of the machine were busy with
other builds, tests and layout runs (load average about 23). It passed in
2,631 s (43.8 minutes) and used 80.4 CPU minutes.

.. list-table::
   :header-rows: 1

   * - target
     - wall time
     - CPU minutes by the run's own counts
   * - ``make lint``
     - 18 s
     - not counted
   * - ``make elab``
     - 22 s
     - not counted
   * - ``make formal``
     - 591 s
     - 18.2
   * - ``make test``
     - 1,186 s
     - 37.6 (simulator builds 20.4, test runs 17.2)
   * - ``make coverage``
     - 5 s
     - not counted
   * - ``make mutants``
     - 808 s
     - 22.6

The two cores alone needed far less CPU time than the eight-core runs
reported for the same checks (17.2 CPU minutes of test runs against 51.4),
so the CPU figures of runs that share the machine overstate what a run on
its own cores needs. Most of that gap is not from the cuts above.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds one row per planted fault:
the file and line, whether the line is control logic, the old and new text
and the test that should catch it. ``dv/mutants/draw.py`` draws the lines once
with ``shuf`` from a fixed random source, half of them from control logic,
and takes the fault from its fixed list of operators. The table is committed
before any run. A row leaves it only if its mutant does not build or its line
is gone, and later draws only add rows.

``make mutants`` copies the tree to ``build/mutants/<id>/`` for each row,
applies the row there and runs ``make test-<test>`` in the copy. The mutant
is killed when the test fails, including by its cycle watchdog. A build error
or a wall-clock time-out (900 s) is no kill. A mutant that survives its test
is equivalent only when its proof in ``dv/mutants/proofs/`` passes within
120 s. A proof that runs out of time, or is undecided, fails. A survivor
without a passing proof fails the run unless it is waived in
``dv/mutants/waivers.tsv`` (at most two rows, each with its reason) or listed
in the known issues, where it is reported as known.

* ``make mutants MUTANTS="M20 M25"`` runs only the named rows.
* ``make mutant-proofs`` runs the proofs alone on fresh copies, without the
  tests, for example after a unit has been rewritten. ``MUTANTS`` selects
  rows here too.
* ``MUTANT_JOBS`` sets how many mutants run at once.

The proofs are of two kinds. An eqy proof compares the original unit with the
mutated copy after both have been cut at their registers and submodule
instances (``expose -evert-dff -evert``), keeping only the outputs in the
fan-out of the mutated net, so that only the combinational cone behind the
mutated line is compared. A SymbiYosys proof shows, on the mutated copy at a
reduced size, that the value the mutated line writes is never read. A
checker bound into the unit marks the register while it holds that value and
asserts that no reader sees it. The rest of the copy is the original text, so
a value that is never read makes the mutant equivalent. The readers are
those of the RTL, named in each checker.

.. list-table::
   :header-rows: 1

   * - mutant
     - proof
     - size and assumptions
     - engine
   * - M09, reset value of ``req_stale_reg``
     - ``M09.sby``: the reset value is gone before a walk response is taken or a request waits
     - ITLB with 4 entries, no assumption
     - k-induction, depth 3
   * - M18, target of a return slot in training
     - ``M18.eqy``: the training unit's registers, FIFO and RAM ports in the fan-out of ``slot_target``
     - full size, RAM as a black box
     - SAT, depth 1
   * - M20, default P2 target of a way
     - ``M20.eqy``: ``bp_p2_target``, P3 and P1 start registers in the fan-out of the way targets
     - full size, BTB, BIM, micro BTB, return stack, training unit and RAMs as black boxes
     - SAT, depth 1
   * - M25, reset value of the FTQ sweep flags
     - ``M25.sby``: no commit reads a flag that has not been written since reset
     - FTQ with 8 entries, the backend commits the oldest live entry (interface note, commit port)
     - PDR
   * - M28, parked MSHR mask cleared on abandon
     - ``M28.sby``: no block is parked while the mask holds the value of the clear
     - L1I with 4 MSHRs and 8 FTQ entries, no assumption
     - k-induction, depth 3

Each proof was also run once on a fault that changes the behaviour (for
example an inverted taken-slot target for M20, or the checker without the
commit assumption for M25), and failed there.

The last ``make mutants`` run on the 30 rows gave 24 killed, 5 proved
equivalent (M09, M18, M20, M25 and M28, each proof between 3 and 36 s with
two mutants running at once) and one survivor, M19, which is in the known
issues. No row is waived. M19 is the target code that training keeps for a
return slot, which prediction never reads because returns take the return
stack. That field is dead state, and removing it from the training unit
removes the row's line.

M36, which trains the wrong ITTAGE table as the provider, survived
``tlm_bpu_random`` and now names ``tlm_bpu_indirect``, which kills it with a
P3 target mismatch (``make mutants MUTANTS=M36``). Since the harness drives
both commit records of a block, ``tlm_bpu_random`` also stops on it.

Drawing a new unit's share
~~~~~~~~~~~~~~~~~~~~~~~~~~

A new unit joins the mutants in the landing where its own tests first pass.
One command draws its share and appends the rows, for example four lines of
the prefetch engine caught by ``prefetch_unit``::

   python3 dv/mutants/draw.py --seed prefetch --count 4 \
     --unit 'prefetch=prefetch/*.v:prefetch_unit'

The glob is taken under ``rtl/``, and the name before ``=`` goes into the
unit column (the folder name when it is left out), so files of a unit that
shares a folder are drawn with a narrower glob, for example
``icache_pfbuf=icache/dmi_pf_buf*.v:<test>``. Half of the lines, rounded up,
come from control logic unless ``--control`` says otherwise. The script first
runs ``make test-<test>`` on the unmutated tree and draws nothing if it
fails. It never draws a line that is already in the table, numbers the new
rows after the highest number in the table and appends its own command to
``dv/mutants/draws.txt``. The new rows are committed before
``make mutants MUTANTS="..."`` runs them.
