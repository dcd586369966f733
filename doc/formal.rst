Formal proofs
=============

We prove with SymbiYosys at the small sizes of the statement of work: an
8-entry FTQ and 2 MSHRs with a prefetch cap of 1. Each proof is a harness
under ``dv/formal/`` around one unit, with free inputs, reset allowed in any
cycle after the first, and the port contracts of the unit written as
``assume``. Properties are immediate assertions or single-expression clocked
assertions, which is what Yosys takes through ``read_slang``. The same
properties are written as concurrent SVA in bound checkers for Verilator.

``make formal`` runs every proof listed in ``FORMAL``, and ``make formal-<name>``
runs one. A target prints ``PASS`` or ``FAIL`` and exits non-zero on failure.
An undecided or timed-out run fails.

Proofs
------

.. list-table::
   :header-rows: 1

   * - target
     - unit and size
     - proves
     - engine
     - result kind
   * - ``formal-ftq``
     - ``dmi_ftq``, 8 entries
     - commit <= fetch <= prefetch <= predict and occupancy at most 8; every entry leaves once, by commit or by a drop, across redirects, overrides and corrections; every F0 request names a live entry not yet handed over, or the entry after a redirected one; ready rules and fence halt
     - smtbmc, yices
     - k-induction at depth 12, covers to depth 24
   * - ``formal-prefetch``
     - ``dmi_prefetch``, 8 entries, filter of 2, the real ``dmi_pmp_check`` and ``dmi_pma_check`` at 2 PMP entries and 2 PMA regions, protection registers and privilege free in every cycle
     - no request to the miss unit for a page that the prefetch port has not returned with a hit and no fault since the last ``sfence.vma``, ``satp`` or privilege change; every request is allowed by PMP and executable and cacheable in PMA under the registers and privilege of the cycle before; no request while disabled
     - smtbmc, bitwuzla (covers with yices)
     - k-induction at depth 8, covers to depth 12
   * - ``formal-mshr``
     - ``dmi_miss``, 2 MSHRs, prefetch cap 1
     - at most one MSHR per line; an AR only on an ID whose outstanding beats are all owed by reclaimed requests, and no MSHR freed while its own burst is outstanding unless reclaimed; no write from an owed beat; no valid bit set by an MSHR that a ``fence.i`` saw since it was allocated or re-armed
     - smtbmc, yices
     - k-induction at depth 10, covers to depth 12
   * - ``formal-mshr_b``
     - ``dmi_miss`` in variant B, 2 MSHRs, prefetch cap 1, 2 buffer lines, the move record, a pending buffer line as a free input that no other record holds
     - the properties of ``formal-mshr`` with the move record counted as a record; no L1I valid bit set by a move that a ``fence.i`` saw; no buffer line made valid by an MSHR that a ``fence.i`` saw
     - smtbmc, yices
     - k-induction at depth 10, covers to depth 12
   * - ``formal-fencei``
     - ``dmi_icache`` with its miss unit, 8-entry FTQ, 2 MSHRs, prefetch cap 1, four pages in two sets, reduced arrays
     - no packet byte of a line, from the cycle after a ``fence.i`` on, comes from anything but a refill whose AR was accepted after that ``fence.i``; in the cycle after every ``fence.i`` no packet, no F2 lookup and no data, tag or valid write
     - smtbmc, yices
     - bounded at depth 12, covers to depth 13
   * - ``formal-fencei_b``
     - the same in variant B, with the 16-line prefetch buffer and the move record
     - the property of ``formal-fencei``, with buffer hits and moves included
     - smtbmc, yices
     - bounded at depth 10, covers to depth 12
   * - ``formal-itlb_walk``
     - ``dmi_itlb``, 4 entries
     - no request during reset; the L2 TLB request held and stable until ready; one request outstanding; ``tlb_walk_done`` one cycle after each matching response
     - abc pdr
     - unbounded
   * - ``formal-bpu_queue``
     - ``dmi_bpu_train``, 8-entry FTQ
     - each update queue holds at most 4 updates with the one being formed, ``bp_cm_ready`` is low with a full BTB queue, and the queue pointers agree with the counts
     - smtbmc, yices
     - k-induction at depth 6
   * - ``formal-deliver_ibuf``
     - ``dmi_ibuf``, 48 entries
     - lanes leave in order with nothing lost or duplicated, valid lanes form a prefix, the pointers agree with the count, and ``empty`` is exact
     - abc bmc3 (covers smtbmc, yices)
     - bounded at depth 9, cover of a full buffer to depth 16
   * - ``formal-latency_ftq``
     - ``dmi_ftq``, 8 entries
     - step 1 of the redirect chain below
     - abc pdr
     - unbounded, covers to depth 24
   * - ``formal-latency_icache``
     - ``dmi_icache``, 8-entry FTQ, 2 MSHRs, prefetch cap 1, arrays abstracted
     - step 2 of the redirect chain below
     - smtbmc, yices
     - k-induction at depth 6, covers to depth 20
   * - ``formal-latency_deliver``
     - ``dmi_deliver``, 8-entry FTQ
     - step 3 of the redirect chain below
     - smtbmc, bitwuzla (covers with yices)
     - k-induction at depth 6, covers to depth 8

A k-induction pass is a complete proof. The depth is the length of the
base case and of the induction step.

Run times
~~~~~~~~~

Each proof was run alone with ``time make formal-<name>``, one after the
other, on a machine shared with a full-block synthesis and other jobs (load
average 9 to 16 on 8 cores), on the RTL with fence.i taken from a register. A target's time includes its covers where it
has them. ``make formal`` stops a proof after ``FORMAL_TIMEOUT`` (900 s).

.. list-table::
   :header-rows: 1

   * - target
     - engine
     - wall time
     - process time
   * - ``formal-fencei``
     - smtbmc, yices
     - 224 s
     - 221 s
   * - ``formal-fencei_b``
     - smtbmc, yices
     - 199 s
     - 171 s
   * - ``formal-mshr``
     - smtbmc, yices
     - 72 s
     - 87 s
   * - ``formal-mshr_b``
     - smtbmc, yices
     - 84 s
     - 105 s
   * - ``formal-latency_ftq``
     - abc pdr (covers smtbmc, yices)
     - 101 s
     - 98 s
   * - ``formal-latency_deliver``
     - smtbmc, bitwuzla (covers yices)
     - 41 s
     - 36 s
   * - ``formal-deliver_ibuf``
     - abc bmc3 (covers smtbmc, yices)
     - 27 s
     - 26 s
   * - ``formal-latency_icache``
     - smtbmc, yices
     - 24 s
     - 27 s
   * - ``formal-ftq``
     - smtbmc, yices
     - 17 s
     - 19 s
   * - ``formal-prefetch``
     - smtbmc, bitwuzla (covers yices)
     - 7 s
     - 7 s
   * - ``formal-bpu_queue``
     - smtbmc, yices
     - 3 s
     - 3 s
   * - ``formal-itlb_walk``
     - abc pdr
     - 2 s
     - 1 s

One MSHR per line and one response per request
----------------------------------------------

``formal-mshr`` and ``formal-mshr_b`` prove the miss unit (``dmi_miss``) alone
in variant F and variant B, from the harness ``dv/formal/mshr/mshr_formal.sv``.
Every input is free: lookups with one or two lines, drops of the previous
lookup, protection results, prefetch requests, abandons, ``fence.i``, write
blocks, ``ARREADY`` and R beats of any outstanding ID in any interleaving.
The L2 model counts the bursts outstanding on each ID, those of reclaimed and
re-armed requests included, and answers them in order with ``RLAST`` on the
second beat. Lines take four values in two sets, which is enough for every
collision at two MSHRs. Beat data plays no part in the properties and is held
at zero, and in variant B the buffer victim is a line that no record holds.

The properties alone are not inductive, so the harness proves them together
with invariants that tie the state of each MSHR to the L2 model and the beat
buffer:

* the beats still owed on an ID equal its drain count plus the beats of the
  MSHR's own burst that have not arrived (two, one or none in the data state,
  none in any other state);
* the own beats waiting in the beat buffer (not marked to drop, of the MSHR's
  current generation) are the beats accepted less the beats written, and an
  MSHR out of its data state has none (a re-arm that steps the generation
  waits while a waiting beat of its ID carries the next generation, so the
  step never makes an old beat current and no bound on a beat's age is
  needed);
* the beat buffer pointers agree with its count, a locked AR belongs to an
  MSHR in the AR state, and a reclaim candidate is a prefetch in the AR or
  data state with no own beat and at most 5 beats to drain;
* an MSHR that a ``fence.i`` saw is stale, and a move that one saw is gone,
  except in the cycle after the fence, when the fence register stands in for
  both.

With them the induction closes at depth 10, the first depth at which each of
three faults planted by hand ends in a base-case trace instead of a failed
step: allocation ignoring the line match (step 4), beats of stale MSHRs
written to the L1I (step 6), and a re-arm that does not advance the
generation (step 5). At depth 4 the proof passes as well, but the same faults
fail only the induction step. Covers to depth 12 reach a re-arm and a reclaim
of an MSHR whose AR is out, an AR on an ID that still owes drained beats, a
discarded beat, an overtaken beat at the head of the beat buffer and a line
made valid, and in variant B a move and a buffer refill that set their valid
bits.

The same properties are concurrent assertions in ``dmi_miss_checker``, bound
into the miss unit in every simulation that contains it, and so are the
invariants that hold at every size: the owed beats equal to the drain count
plus the rest of the own burst (read from the MSHR's receive flags), the
reclaim candidates, no beat written before an AR, a finished MSHR with its
first write done, and the locked AR. The checker also counts re-arms without
wrapping and asserts that every beat written as an MSHR's own was received
for its current request, and that a stale MSHR (a refill made stale by a
buffer use included) with drain room and no beat of its ID waiting can be
re-armed.

No prefetch to a faulting or non-cacheable page
-----------------------------------------------

``formal-prefetch`` proves the page rules on the engine alone
(``dv/formal/prefetch/prefetch_formal.sv``). The engine is the same in both
variants (variant B only sends its accepted lines to the prefetch buffer), so
the proof stands for variant B as well.

The harness uses the real ``dmi_pmp_check`` and ``dmi_pma_check``, with the
``PMP_ENTRIES`` and ``PMA_REGIONS`` parameters of ``dmi_prefetch`` set to 2.
Every protection register, the privilege and every page number are free in
every cycle. One watched page, free in the first cycle and then held, stands
for every page. The harness checks each request against its own copy of the
registers and privilege of the cycle before, through its own instances of the
two checks.

The proof is unbounded. Four invariants, asserted in the harness, make the
step inductive:

* the engine's copy of the protection registers and privilege equals the
  harness copy;
* a candidate in Q0 that is not a hint and whose translation hit without a
  fault on the watched page implies that the page counts as translated;
* a candidate in Q1 that is not a hint and lies in the watched page implies
  the same;
* a candidate in Q1 that is not a hint, passed the checks in Q0 and has seen
  no protection change passes the checks under the current registers.

With them the induction closes at depth 1. We run it at depth 8 so that a
fault in the engine ends in a base-case trace instead of a failed step. Three
faults planted by hand in copies of the engine (requests not held back in the
cycle after a protection change, Q1 requests without the protection result,
Q0 tag reads without a translation hit) each fail the base case at step 5.

The engine passes the checks' results along and treats the register copy as
one word, so nothing in it depends on the counts except that word's width.
We take the proof at 2 entries and 2 regions to stand for the shipped 16 and
8 on that argument. The checks themselves are compared with a model at full
size in ``test-itlb_pmp_pma``.

``make formal-prefetch`` takes 7 s (see the run times above). Bitwuzla
decides the induction step in seconds, where yices and boolector leave it
undecided for many minutes. The step has to show that the same check,
applied to equal inputs in two cycles, gives the same result.

``dmi_prefetch_checker`` holds the three properties and the four invariants as
concurrent assertions (``a_request_translated``, ``a_request_allowed``,
``a_disabled_idle``, ``a_prot_copy``, ``a_q0_translated``,
``a_q1_translated``, ``a_q1_allowed``), with the real checks at full size. It
is bound into the engine in the prefetch unit tests and the top-level tests.

No stale line after ``fence.i``
-------------------------------

``formal-fencei`` and ``formal-fencei_b`` prove the property on the whole L1I
(``dmi_icache``) in variant F and variant B: the fetch pipeline, the miss unit
with its beat buffer and uncached line buffers, the valid bits and, in
variant B, the prefetch buffer and the move record. The harness is
``dv/formal/fencei/fencei_formal.sv``.

The harness tracks one physical line, taken from a free input in the first
cycle, and one ``fence.i``, picked by another free input. Its L2 model
answers a burst of the tracked line with all ones when the burst's AR was
accepted after the cycle of the tracked fence, and with all zeros otherwise.
A burst of any other line carries a free bit, repeated over the beat. The
proof asserts that every halfword a packet takes from the tracked line, from
the cycle after the fence on, is all ones, unless the packet reports a fault
for that line. A packet of the fence's own cycle was read before the fence,
and delivery drops it with the fence's flush. The proof also asserts that the
cycle after every ``fence.i`` has no packet, no F2 lookup and no data, tag or
valid write, which is the stale window of the L1I note. A stale copy, whether held in the data macros, F1 or F2, the beat
buffer, an MSHR, an uncached line buffer, the prefetch buffer or a move, can
only hold zeros or a free bit, so it cannot pass. The data path moves bits
without looking at them, so one repeated bit per line stands for any content.

The problem is kept small as follows:

* Four virtual pages map one to one onto physical pages. An ITLB answer with
  a hit gives that mapping, and misses, faults and walk completions are free.
* Fetches, fills and probes use sets 0 and 1 only, and a window that starts
  in set 1 does not cross into set 2. Each set can therefore hold four
  different lines, one for each way.
* ``dv/formal/fencei/fencei_arrays.sv`` replaces the RAM wrapper with a model
  that holds rows 0 and 1, returns a free value for a read of any other row
  and drops a write to one (only the miss unit writes there, during reset).
  Data rows keep one bit, and the harness asserts that every data write after
  reset is a repeated bit.
* PMP and PMA results are free in every cycle, which covers every
  configuration and any change of it. The prefetched marks feed only the
  event counters and are free as well.

Every other input is free: redirects, flushes, overrides, ``fence.i``,
predecode backpressure, prefetch requests and probes, ``ARREADY``, and R
beats of outstanding bursts in any interleaving with any response. The one
constraint is the FTQ's: a fence comes with ``ftq_flush_all``, which drops
F2's lookup of the fence's cycle one cycle later.

The L2 model keeps up to four bursts per ID in the order of their ARs and
answers only the oldest of each ID, as AXI4 requires. A request on a reused
ID, after a reclaim or the re-arm of a stale MSHR, is therefore answered
after the drained burst ahead of it. The harness asserts that no AR finds
its ID's queue full. Its covers reach a burst answered behind another of the
same ID, and one of the tracked line carrying the new code.

Both proofs are bounded. The depth counts cycles from the first reset cycle:
12 in variant F and 10 in variant B. Within it a line can be refilled and
delivered before a fence and refilled and delivered again after it, and in
variant B a prefetched line can be in the buffer at the fence. The depths are
set by run time. One more cycle roughly doubles the time of the last one,
and the run times table gives each target's time. ``abc bmc3`` is not used,
because the Yosys conversion of this netlist to AIGER takes about ten
minutes. Aliases of one physical line in two sets are not reached, because
the pages used put zeros in bits 13:12 of the virtual address.

The proofs stay bounded because their induction step starts from states
that reset cannot reach (for example a packet register holding an address
outside the four pages of the harness, with the tracked fence already seen).
Closing it needs invariants that tie every holder of line data to the
tracked fence: the valid bits with the tags and data rows, F1 and F2, the
beat buffer, the MSHRs with their stale marks, the uncached line buffers
and, in variant B, the prefetch buffer and the move record. They are not
written. PDR does not finish either: on this netlist (7,173 latches and
162,071 AND gates after conversion) it stays in its first frames for more
than half an hour.

The covers reach a beat of an old burst arriving after the fence (cycle 4),
a packet of the tracked line with its old content before the fence (cycle 9
in variant F, 7 in variant B), a burst answered behind another of the same
ID (cycle 7 for one of the tracked line with the new content, cycle 8
otherwise), a packet with the new content in its first line (cycle 9) and
one with it in its second line (cycle 10).

``dv/checkers/dmi_fencei_checker.sv`` holds the same property as concurrent
assertions and is bound into ``dmi_icache`` in the unit tests, where the L2
returns real data and changes a line only at a ``fence.i``. The checker keeps
the data of every burst whose AR was accepted after the last ``fence.i`` or
reset and which returned no error, by line, and asserts that every packet
byte of a line without a fault equals the data kept for that line. It
therefore checks every line, not one tracked line.

Three one-line mutants were run by hand on copies of the RTL. Uncached line
buffers that ``fence.i`` does not empty fail ``formal-fencei`` in cycle 11,
and a prefetch buffer that ``fence.i`` does not empty fails
``formal-fencei_b`` in cycle 9. Valid bits that ``fence.i`` does not clear
fail the checker in ``test-icache_unit`` (seed 1), earlier in the run than
the testbench's own memory check reports a wrong halfword.

Redirect-to-delivery bound
--------------------------

Target 1 asks that a redirect to a block that hits in the L1I and the ITLB
delivers its first instruction to decode within 5 cycles. The whole IFU with
64 KiB of arrays is out of reach of a model checker, so we prove the chain of
the microarchitecture note (section "Redirect chain") one unit at a time. Each
proof assumes at its input ports what the previous proof asserts at its output
ports, and the ports are wired one to one in ``dmi_ifu``.

.. list-table::
   :header-rows: 1

   * - step
     - unit
     - assumes
     - asserts
   * - 1
     - FTQ
     - a backend redirect accepted in cycle t, naming an entry k that is live and was handed to fetch (the backend contract of the interface note)
     - in cycle t: ``ftq_f0_valid`` and ``ftq_f0_redirect``, ``ftq_f0_start`` equal to the target, ``ftq_f0_ptr`` equal to the full pointer of k plus one, and ``ftq_flush_all``; in every redirect cycle ``ftq_f0_offset`` equal to 15
   * - 2
     - L1I
     - a redirect request in cycle t with ``ftq_f0_offset`` equal to 15 whose window hits: each line of the window has a valid way in cycle t, and that way's tag equals the page the ITLB returns with a hit and no fault in t+1; no ``fence.i`` in t; no reset, ``fence.i``, ``ftq_flush_all``, new redirect or partial flush that drops the block in t+1 and t+2
     - no packet in t+1; in t+2 ``ic_pkt_valid`` with the request's pointer and start; no refill write to the data or tag macros in any redirect cycle
   * - 3
     - delivery
     - ``ftq_flush_all`` in t, no packet in t+1, a packet in t+2, no reset, ``ftq_flush_all`` or partial flush that drops the block in t+1 to t+4; a packet with a 32-bit instruction in a line's last halfword is whole or faults in its first line; any exit from the FTQ read port, any other data and faults, ``m_dec_ready`` free
     - ``dl_pkt_ready`` in t+2; ``m_dec_valid`` low in t+1 to t+4; in t+5 ``m_dec_valid`` with lane 0 valid, its PC equal to the packet start and its FTQ index equal to the packet's

Chained, the three proofs give a bundle in cycle t+5 whose lane 0 is the
redirect target in entry k+1, with nothing on the decode port in between. The
L1I step holds whether or not ``dl_pkt_ready`` is high, and the delivery step
shows the packet is taken. After a redirect the decode register is empty, so
the first bundle does not wait for ``m_dec_ready``. Because a redirect clears
the pending half, the first lane is always the target itself and never a
straddling instruction.

The L1I step takes its hit condition from the valid bits read in cycle t and
assumes no ``fence.i`` in that cycle. A ``fence.i`` with the redirect clears
every line, and the L1I then treats the redirect's lookup as a miss, so the
target cannot hit and the bound does not apply.

The remaining assumptions are not proved by a harness:

* No later redirect, fence or reset before delivery. Each of these either
  starts a chain of its own or ends the old one, and the target 1 measurement
  of the testbench excludes them in the same way.
* No partial flush that drops the target's block in t+1 to t+4. Partial flushes
  come from P2 and P3 overrides and predecode corrections. ``ftq_rec_valid`` in
  cycle t empties P2 and P3 in ``dmi_bpu``, so the first override is for block
  k+1 itself (P2 in t+2) and truncates only younger entries. ``ftq_flush_all``
  empties D1 and D2, so no correction can name an older block.
* A target packet with a 32-bit instruction in a line's last halfword is
  whole or faults in its first line. The L1I keeps this, because F2 reads
  the instruction's length bits and such a block waits for its second line
  whatever its exit, and ``a_last_halfword_whole`` in the L1I checker
  asserts it in simulation. The L1I step does not prove it.

The L1I harness does not carry the arrays. ``dmi_ic_valid``, ``dmi_ic_tags``
and ``dmi_ic_data`` are replaced by free-value models
(``latency_ic_arrays.sv``) whose read data is a new free value in every cycle
and whose writes are ignored. Only the read launched by the tracked redirect
is constrained, so the models cover every content the real arrays can hold.
The abstraction hides one hazard of the real macros, which skip a read in a
cycle that writes them, so the proof asserts that no refill write reaches the
data or tag macros in a redirect cycle. The valid flops are read before their
update, so a valid-bit write in that cycle cannot change the read. The miss
unit, beat buffer, PLRU and the PMP and PMA checks are the real RTL, and the
AXI inputs are free, so the bound holds whatever the miss unit is doing. The
covers show a hit delivered while both MSHRs are busy and a beat for one of
them is accepted and written around the redirect.

The L1I reads the backend target from the port (``s_redirect_valid`` and
``s_redirect_target``), so its harness drives the port from the FTQ side as
step 1 leaves it: a request with ``ftq_flush_all`` is a backend redirect whose
port target equals ``ftq_f0_start``, and any other redirect request is a
predecode correction on ``ftq_f0_pdr``. The harness raises the port's valid
only with a backend redirect and ties ``ftq_redirect_ready`` high, so every
such redirect transfers. A redirect that waits reaches no F0 request, which
the FTQ's bound checker asserts (``a_wait_quiet``).

Each harness tracks one redirect chosen by a free input, so untracked
redirects, including back-to-back ones, stay free around it.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - target
     - prove
     - covers
     - wall time, prove and covers
   * - ``formal-latency_ftq``
     - pass, unbounded (abc pdr)
     - 4 of 4 reached (redirect, pointer wrap, with a fence, with P2, P3 and a predecode correction in the same cycle)
     - 101 s
   * - ``formal-latency_icache``
     - pass, k-induction at depth 6
     - 5 of 5 reached (hit, window across a page, beat for a busy MSHR, both MSHRs busy, refill write in t+1)
     - 24 s
   * - ``formal-latency_deliver``
     - pass, k-induction at depth 6
     - 3 of 3 reached (delivery, eight lanes in the first bundle, decode stalled after delivery)
     - 41 s

Times are from the run times table above.

Simulation of the SVA
~~~~~~~~~~~~~~~~~~~~~

The bound checkers ``dmi_ftq_latency_checker``, ``dmi_icache_latency_checker``
and ``dmi_deliver_latency_checker`` hold the same properties as concurrent
assertions, with the hit condition of step 2 computed from the real arrays in
F1. ``make latency-sim`` builds the top-level testbench with them and runs the
redirect latency tests (``top_redirect_latency`` and
``top_redirect_latency_sv39``, seed 1). Both pass with no assertion failure,
and the testbench measures 598 qualified redirects at exactly 5 cycles in the
first. A build with the delivery bound moved to t+4 and the L1I bound to t+1
fails both assertions from the first redirect on, so their antecedents do
match in these tests. The checkers are not in the CI top-level build.
