Synthesis and timing
====================

We synthesize the full-size IFU (``dmi_ifu`` with its default parameters,
variant F) for ASAP7 with the OpenROAD flow scripts and time the synthesized
netlist at the slow (WC) and fast (BC) corners before placement. The clock is
the 384 MHz core clock, a period of 2604 ps. Layout, unit by unit, and the
gate-level runs of the synthesized netlist follow the synthesis results.

Running
-------

``make synth`` needs ``FLOW_HOME`` to point at the ``flow`` folder of an
OpenROAD flow installation that has the ASAP7 platform. It runs these steps in
``build/syn``:

#. Yosys synthesis through the flow's ``synth`` step, always from a clean
   start, because the flow does not track headers or ``syn/config.mk``.
#. ``syn/timing.tcl`` in OpenROAD on the synthesized database. It reports the
   worst setup paths at every corner, counts the failing endpoints, and adds
   up cell area and macros per unit.
#. ``syn/summary.py``, which prints the summary and checks the macros and the
   inferred memories.

The last line starts with ``PASS`` only when setup is met at both corners, the
macro count of every type is as expected, and no array above 4,096 bits was
left in flops without a reason. Otherwise it starts with ``FAIL`` and gives the
worst slack of each corner. A missing or truncated report is a failure.
``make synth-timing`` repeats steps 2 and 3 on the existing netlist.
``SYNTH_CORES`` (default 2) sets the flow's thread count.
``SYNTH_VARIANT=1`` synthesizes variant B, in ``build/syn_b``.

The outputs are in ``build/syn/reports/asap7/dmi_ifu/base``:

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``synth_summary.txt``
     - the printed summary
   * - ``synth_paths.rpt``
     - the ten worst setup paths of each corner, cell by cell
   * - ``synth_stat.txt``
     - Yosys cell statistics per module

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same elaboration as the lint and ``elab`` checks
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the flow maps the logic afterwards with its own timing-driven ABC script at the clock period
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - keeps the units apart, so area and paths can be given per unit
   * - ``VERILOG_DEFINES``
     - ``DMI_ASAP7_MACROS``
     - selects the macro view of the RAM wrappers
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are built as carry trees instead of chains of full-adder cells
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 16384
     - the instruction buffer (48 x 194 bits) is written and read eight entries a cycle, and the variant B prefetch buffer data (32 x 256 bits) has one write and three reads, two of them combinational in F2, so both stay in flops
   * - ``CORNERS``
     - ``WC BC``
     - slow and fast corners, with the macro Liberty files added to both
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - 40, 0.55, 2 2, ``fake.*``
     - layout only

The single-port RAM wrapper puts every array of 4,096 bits or more into
macros, and the two-port wrapper every array above 4,096 bits. The Liberty
and LEF views that the flow reads are listed in ``DMI_MACROS`` in
``syn/config.mk``. A table shape that maps to a macro missing from that list
stops synthesis at elaboration, and one that maps to a listed macro of an
unexpected type is reported by the macro check.

Constraints
-----------

``syn/constraint.sdc`` has one clock on ``clk`` with a period of 2604 ps. Every
input and output has a maximum delay of 40% of the period (1041.6 ps) and a
minimum delay of 5% (130.2 ps), for a register on the far side of the port.
The full block has no timing exceptions. The unit runs of ``make pnr`` add
their own port rules, given under Layout.

The reset is synchronous, so every setup check ends on a flop data pin, a
macro input or an output port, and there are no recovery or removal checks.
The ``rst`` port is timed like any other input. ABC buffers its fan-out inside
each unit (29 loads on the port itself), so its paths before placement are not
distorted by an unbuffered net.

Before placement the clock is ideal and wires carry no parasitics, so the
slack here is optimistic by the wire delay that placement will add. Hold
timing is not checked here, because it depends on the clock tree.

Macros
------

.. list-table::
   :header-rows: 1

   * - use
     - macro
     - expected
   * - L1I data, two 32-byte halves of each of 4 ways
     - ``fakeram7_256x256``
     - 8
   * - L1I tags, even and odd sets of 4 ways
     - ``fakeram7_128x64``
     - 8
   * - L1I tag copy for the prefetch probe
     - ``fakeram7_128x64``
     - 8
   * - main BTB, 4 banks of 4 ways
     - ``fakeram_256x128``
     - 16
   * - FTQ records, recovery checkpoints and training metadata
     - ``fakeregfile_64x64``
     - any
   * - bimodal table, 8 banks of 512 x 8 bits
     - ``fakeram_512x8``
     - 8
   * - tagged tables, 6 tables of 8 banks of 256 x 32 bits
     - ``fakeram7_256x32``
     - 48

The expected counts are set in ``DMI_EXPECTED_MACROS`` in ``syn/config.mk``.
The regfile count follows the record widths, so any count is accepted. Arrays
that stay in flops above 4,096 bits on purpose are named in
``DMI_FLOP_ARRAYS``. The check reads the memories that Yosys inferred, so an
array written as a flat vector is not seen by it.

The paths named below use the L1I hierarchy of the runs that reported them.
The L1I has since been split into submodules, which moves most of its
instances one level down. ``u_icache/u_park`` is now
``u_icache/u_f2/u_park``, the tag, data and valid arrays (``u_tags``,
``u_data``, ``u_valid``) sit under ``u_icache/u_arrays``, and ``u_miss``,
``u_events`` and the prefetch buffer sit under ``u_icache/u_refill``. The
fetch buffer stays at ``u_icache/u_fetch_buf``. ``syn/constraint.sdc`` names
no instance inside the L1I, so it needs no change.

Results
-------

The figures below come from the ``make synth`` run before the fixes listed
under the next heading, including the prediction pipeline changes described
at its end. The synthesis step took about 40 minutes and the timing step
about 2 minutes on two threads.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - cell area (um2)
     - macros
     - macro area (um2)
   * - ``u_bpu``
     - 272,630
     - 36,640.5
     - 19
     - 23,173.9
   * - ``u_deliver``
     - 158,422
     - 19,229.7
     - 0
     - 0
   * - ``u_icache``
     - 115,439
     - 13,027.5
     - 16
     - 25,233.2
   * - ``u_ftq``
     - 93,214
     - 11,003.2
     - 3
     - 702.2
   * - ``u_itlb``
     - 41,410
     - 6,206.4
     - 0
     - 0
   * - ``u_fence_mon``
     - 4,046
     - 573.8
     - 0
     - 0
   * - top level
     - 58
     - 4.2
     - 0
     - 0
   * - total
     - 685,219
     - 86,685.3
     - 38
     - 49,109.3

.. list-table::
   :header-rows: 1

   * - macro
     - found
     - expected
   * - ``fakeram7_256x256``
     - 8 (``u_icache``)
     - 8
   * - ``fakeram7_128x64``
     - 8 (``u_icache``)
     - 16
   * - ``fakeram_256x128``
     - 16 (``u_bpu``)
     - 16
   * - ``fakeregfile_64x64``
     - 6 (3 in ``u_bpu``, 3 in ``u_ftq``)
     - any

The eight tag copy macros are missing because the probe port of
``dmi_ic_tags`` is tied off until the prefetch engine is built, so Yosys
removes the copy. The check fails on this until then. The only array above
4,096 bits left in flops is the instruction buffer (48 x 194 bits), which is
named in ``DMI_FLOP_ARRAYS``. The variant B prefetch buffer data (16 lines
as 32 rows of 256 bits, 8,192 bits) is also named there: F2 reads the two
lines of its block in the cycle their physical addresses are known, and the
move reads a third, so the one-port macros with a registered read do not fit
it.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - failing endpoints
   * - WC
     - -975.2
     - 19,007
   * - BC
     - 336.6
     - 0

``make synth`` therefore ends with ``FAIL``. No path fails inside a single
unit. Every failing path crosses from the redirect port or the prediction
pipeline through the FTQ into the L1I miss unit, the instruction buffer, the
return stack or the counters. The summary groups the failing endpoints of WC
by the unit of the worst start and of the end, once for all paths and once
with the input ports cut:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst (ps)
   * - input ports
     - ``u_icache``
     - 3,803
     - -975.2
   * - input ports
     - ``u_deliver``
     - 13,448
     - -454.6
   * - input ports
     - ``u_bpu``
     - 1,735
     - -123.6
   * - input ports
     - ``u_fence_mon``
     - 21
     - -35.1
   * - ``u_bpu`` (inputs cut)
     - ``u_icache``
     - 1,950
     - -765.8
   * - ``u_bpu`` (inputs cut)
     - ``u_deliver``
     - 12,914
     - -245.2

Fixes of the failing paths
--------------------------

The run before these changes ended with ``FAIL`` at -975.2 ps (WC) and 19,007
failing endpoints, 685,219 cells. Its failing paths all started at the
redirect port or P2 and crossed the FTQ. Each was fixed in the unit where it
arose. Every cycle that the interface states is kept, except the count of
an event (fix 4):

#. FTQ live check (``s_redirect_idx`` to the L1I miss unit, -975.2 ps). The
   age subtract and compare per request is replaced by a live mask and a wrap
   mask of 64 bits, decoded from the commit and predict pointer registers at
   the start of the cycle. A request selects its bit with its pointer (see
   the FTQ note).
#. L1I abandon (same path, and ``u_bpu`` to the miss unit at -765.8 ps). The
   head block's flush is one compare of the head entry. The miss unit
   registers the abandon with its MSHR mask and converts the MSHRs one cycle
   later, counted against the cap with a prefix sum in four steps instead of a
   serial count over 16 MSHRs, and a prefetch waits in the conversion cycle
   instead of the abandon cycle. The interface states no cycle for the change
   of class (see the L1I note).
#. Instruction buffer writes (``s_redirect_idx`` to ``u_ibuf/entry_reg``,
   -454.6 ps). All eight banks are written at the tail whenever D2 holds a
   block and the buffer has room, and the flush and the lane count move only
   the tail and count. D2 checks its block against ``ftq_partial_flush_ptr``
   with a select from a mask of lower indices decoded from its pointer
   register (see the delivery note).
#. Counter events (``s_redirect_idx`` to ``u_fence_mon`` counter 6,
   -35.1 ps). Every event pulse is registered and counted one cycle later.
   This moves a cycle that the interface states, which now says so, and the
   register testbench models it.

The return stack's late select on ``ftq_rec_valid`` (``s_redirect_idx`` to
``u_bpu/u_ras/top_live_reg``, -123.6 ps) is part of the prediction pipeline
changes that land with the new predictor, and is not in this run.

The prediction pipeline was changed twice for these paths before the
previous run, with the same cycle behaviour. Both changes were checked with
the unit tests, the transaction-level model tests and the ``bpu_queue``
proof, and the P2 change was also proved equivalent to the previous P2 logic
with Yosys (``equiv_simple``, the submodules as black boxes).

* The exit of every BTB way is decoded and compared with the P1 exit in
  parallel with the tag match, and the matching way then selects
  precomputed bits. The fall-through after the select is a 5-bit add on the
  registered block start. On a run before this change the P2 override left
  the prediction pipeline at 1,180 ps from the BTB macros, and 925 ps after
  it.
* The recovery return address is added after the register instead of
  before, because the block start comes late from the FTQ read that the
  redirect index selects. Before the change this path failed by 193.7 ps.

Results after the fixes
-----------------------

One ``make synth`` run on the RTL with the four fixes above (variant F, full
size) gave the figures below. It ended with ``FAIL``. The synthesis step took
about 100 minutes on two threads on a loaded machine.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - failing endpoints
   * - WC
     - -752.9
     - 14,862
   * - BC
     - 378.7
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - cell area (um2)
     - macros
     - macro area (um2)
   * - ``u_bpu``
     - 268,880
     - 36,339.3
     - 19
     - 23,173.9
   * - ``u_deliver``
     - 155,069
     - 18,917.7
     - 0
     - 0
   * - ``u_icache``
     - 119,898
     - 13,553.1
     - 16
     - 25,233.2
   * - ``u_ftq``
     - 98,091
     - 11,231.0
     - 3
     - 702.2
   * - ``u_itlb``
     - 45,065
     - 6,374.8
     - 0
     - 0
   * - ``u_fence_mon``
     - 3,983
     - 573.2
     - 0
     - 0
   * - top level
     - 58
     - 4.2
     - 0
     - 0
   * - total
     - 691,044
     - 86,993.3
     - 38
     - 49,109.3

The macro check still fails on the eight missing tag copy macros, and the
instruction buffer is still the only inferred array above 4,096 bits. The
failing endpoints at WC by start and end unit:

.. list-table::
   :header-rows: 1

   * - start
     - end
     - endpoints
     - worst (ps)
   * - input ports
     - ``u_icache``
     - 1,956
     - -752.9
   * - input ports
     - ``u_deliver``
     - 12,905
     - -166.2
   * - input ports
     - ``u_bpu``
     - 1
     - -37.7
   * - ``u_bpu`` (inputs cut)
     - ``u_icache``
     - 1,869
     - -566.3

The counter events no longer fail. The ten worst paths all start at the
``rst`` port, which gates the FTQ's redirect ready like any input at 40% of
the period, and end on the PLRU tree flops of the miss unit
(``u_plru/tree_reg``). They leave the FTQ's arbitration at 1,640 ps, and in the L1I the F2 flush check of
``younger(f2_ptr_reg, ftq_flush_ptr)`` is a ripple subtract (five majority
cells, 320 ps). It decides ``lk_fire``, the allocation and the PLRU update
enable, whose set decode over 256 trees takes the last 640 ps. Fixes for the
next attempt:

* In the L1I, check F1, F2 and the fetch buffer against the flush pointer
  with a mask decoded from their pointer registers, as D2 now does, instead
  of the subtract.
* Register the PLRU update of an allocation and apply it in the next cycle,
  as the hit touches already could be. The victim of a second allocation to
  the same set in the next cycle must then see the pending update.
* The delivery paths (-166.2 ps) and the return stack path (-37.7 ps, the
  late select that lands with the new predictor) were not traced cell by
  cell in this run.

Results with TAGE, ITTAGE and the prefetch engine
-------------------------------------------------

We ran ``make synth`` once more on the design with TAGE, the global history,
ITTAGE and the prefetch engine merged in (variant F, full size, before the P2
check of a not-taken next start and the prefetch mark fix, which change a few
gates of P2 and of the miss unit). It ended with ``FAIL``. The run took about
60 minutes on three threads.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - failing endpoints
   * - WC
     - -890.3
     - 9,922 (3,702 of them on paths from registers and macros)
   * - BC
     - 332.5
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
   * - ``u_bpu``
     - 146,797
     - 99
   * - ``u_deliver``
     - 158,873
     - 0
   * - ``u_icache``
     - 136,082
     - 24
   * - ``u_ftq``
     - 104,548
     - 3
   * - ``u_itlb``
     - 44,555
     - 0
   * - ``u_prefetch``
     - 12,682
     - 0
   * - ``u_fence_mon``
     - 3,985
     - 0
   * - total
     - 607,523
     - 126

Every macro type matches its expected count, so the macro check passes: the
tag copies are read by the prefetch engine now, and the bimodal banks, the
tagged tables and the ITTAGE tables sit in ``fakeram_512x8``,
``fakeram7_256x32`` and ``fakeram_256x64``. The cell count fell from 691,044
because the bimodal banks left the flops.

The failing groups at WC:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - endpoints
     - worst (ps)
   * - ports
     - ``u_ftq``
     - 7
     - -890.3
   * - ports
     - ``u_icache``
     - 4,451
     - -855.6
   * - ports
     - ``u_deliver``
     - 3,595
     - -176.6
   * - ports
     - ``u_prefetch``
     - 738
     - -477.9
   * - ports
     - ``u_bpu``
     - 1,131
     - -27.3
   * - ``u_bpu``
     - ``u_ftq``
     - 7
     - -570.1
   * - ``u_bpu``
     - ``u_icache``
     - 2,961
     - -535.3
   * - ``u_bpu``
     - ``u_prefetch``
     - 734
     - -157.7

The worst path starts at ``rst`` (input delay 1,041.6 ps) and ends on the
FTQ's prefetch pointer (``ftq_pf_ptr``). It runs through six cells of the
prediction pipeline, where ``rst`` gates the P1 and P2 valid outputs, through
the FTQ's redirect and override arbitration, into the L1I and its miss unit
(the abandon and the prefetch acceptance), through the prefetch engine's stop
and advance, and back into the FTQ, which moves the prefetch pointer from
them in the same cycle. The paths into the L1I end on the PLRU tree as
before. From registers, the P2 and P3 overrides of the prediction pipeline
feed the same FTQ arbitration and reach the L1I and the prefetch engine.

The fixes we plan:

* Gate no valid output with ``rst`` combinationally. Outputs that must be
  low in reset are driven from registers that reset clears, so ``rst`` only
  reaches the reset pins of the flops.
* Register the engine's advance and stop before the FTQ moves the prefetch
  pointer with them, so the pointer no longer waits in the same cycle on the
  miss unit's acceptance of a prefetch.
* Register the PLRU update of an allocation, as listed above.

This is the third synthesis run of the design against the 384 MHz clock and
the second since the first set of fixes. The clock is not met. The best
figure is -752.9 ps on the design before the new predictors, and -890.3 ps on
the design with them.

Fixes
-----

These changes follow the third run. The next section gives the run made with
them:

* ``rst`` gates no ready or valid inside the FTQ, the delivery unit, the
  fence monitor or the prefetch engine. Registered outputs are low from the
  second reset cycle, and every register that a transfer in a reset cycle
  would write is reset in that cycle. The block's seven ready and valid
  ports that these units drive are gated with ``rst`` at the top level only,
  so ``rst`` reaches them on port-to-port paths and otherwise only flop
  resets. This removes ``rst`` from the FTQ's redirect, prediction and
  predecode readies (the start of the worst path), from the fence pulses,
  from ``dl_pkt_ready`` and the D1 load enables behind it, and from the
  engine's request.
* The prefetch engine's advance and stop leave it from flops, and the FTQ
  moves ``ftq_pf_ptr`` from them one cycle later. The FTQ's prefetch pointer
  no longer waits on the miss unit's acceptance of a prefetch, which was the
  end of the worst path and of the 7 endpoints of the ``u_bpu`` to
  ``u_ftq`` group.
* The engine's request no longer waits on sfence.vma, a ``satp`` change or
  a privilege change in the same cycle (the fence port and the CSR compares
  went through the miss unit's acceptance into the engine's stage
  enables). The engine's PMP and PMA checks read a copy of the protection
  inputs registered one cycle earlier, so the CSR ports no longer run
  through the checks into Q1.
* The engine's tag copy read enable no longer depends on its flush, which
  carried the FTQ's redirect arbitration into the tag copy macros. A read in
  a flush cycle is discarded with the stages.
* In the prediction unit ``rst`` no longer gates the P1 valid, the P2 and
  P3 override signals, the P2 live signal, the return stack inputs, the
  lookup enable or the commit ready. Only flop resets see it.
* In the L1I and its miss unit ``rst`` reaches only flop resets and one AND
  gate on each valid and ready output. The PLRU updates of hits and
  allocations, the valid-bit writes of a refill and the prefetched-mark
  writes are registered and applied one cycle later, and every read of a set
  applies the updates still pending for it, so a second allocation to the
  same set in the next cycle sees the first. F1, F2 and the fetch buffer are
  checked against the flush pointer with masks decoded from their own
  pointer registers instead of a subtract.

Results after the reset and L1I fixes
-------------------------------------

We ran ``make synth`` (variant F, full size) on the design with every fix of
the previous section. It ended with ``FAIL``. The run took about 84 minutes
on two threads on a loaded machine.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - failing endpoints
   * - WC
     - -1,108.7
     - 8,904 (all on paths from registers)
   * - BC
     - 329.3
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
   * - ``u_bpu``
     - 147,333
     - 99
   * - ``u_deliver``
     - 156,773
     - 0
   * - ``u_icache``
     - 147,650
     - 24
   * - ``u_ftq``
     - 106,441
     - 3
   * - ``u_itlb``
     - 43,496
     - 0
   * - ``u_prefetch``
     - 17,035
     - 0
   * - ``u_fence_mon``
     - 3,782
     - 0
   * - total
     - 622,519
     - 126

Every macro type matches its expected count. No path from an input port
fails any more: ``rst`` and the redirect port are off every failing path, and
the failing endpoints fell from 9,922 to 8,904. The failing groups all start
in the prediction unit:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - endpoints
     - worst (ps)
   * - ``u_bpu``
     - ``u_icache``
     - 4,556
     - -1,108.7
   * - ``u_bpu``
     - ``u_prefetch``
     - 746
     - -337.2
   * - ``u_bpu``
     - ``u_deliver``
     - 3,602
     - -152.8

The paths from the prediction unit into the L1I got longer: the worst of
that group was -535.3 ps in the third run. The worst path starts at a flop of
the return stack, runs through
the P2 override of the prediction unit and the FTQ's arbitration into the
L1I, through the miss unit's refill write decision (a redirect read wins over
a refill write) and the prefetched-mark read of the evicted line, which now
also applies the pending mark writes, and ends on the PF_UNUSED backlog
(``u_events.u_unused_backlog``). We read the cell list of the worst path
only. Fixes for the next attempt:

* Register the unused event of an eviction before the backlog adds it, so the
  mark read of the victim no longer sits behind the refill write decision in
  the same cycle.
* Take the P2 override into the FTQ from flops of the prediction unit where
  the return stack's late select feeds it, or move the return target
  compare a cycle earlier.

This is the fourth synthesis run against the 384 MHz clock. The clock is not
met. The best figure is -752.9 ps on the design before the new predictors,
and -890.3 ps on the design with them.

Variant B before these fixes
----------------------------

``make synth SYNTH_VARIANT=1`` builds variant B. Its first run was made on
the design before the fixes above (the same RTL as the third run of variant
F, plus the P2 check of a not-taken next start and the prefetch mark fix).
It ended with ``FAIL``. The run took about 81 minutes on two threads on a
loaded machine.

.. list-table::
   :header-rows: 1

   * - corner
     - worst setup slack (ps)
     - failing endpoints
   * - WC
     - -1,481.6
     - 27,102 (22,010 of them on paths from registers and macros)
   * - BC
     - 111.1
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
   * - ``u_bpu``
     - 147,698
     - 99
   * - ``u_deliver``
     - 157,427
     - 0
   * - ``u_icache``
     - 209,744
     - 24
   * - ``u_ftq``
     - 106,640
     - 3
   * - ``u_itlb``
     - 44,470
     - 0
   * - ``u_prefetch``
     - 13,692
     - 0
   * - ``u_fence_mon``
     - 3,903
     - 0
   * - total
     - 683,575
     - 126

The L1I grows by about 74,000 cells over variant F, which holds the
prefetch buffer with its 32 x 256-bit flop array. Every macro type matches
its expected count. The worst path starts at ``rst`` as in variant F and
ends on the PF_UNUSED backlog of the L1I (``u_unused_backlog``). From
registers, the prediction unit reaches the L1I through 17,617 failing
endpoints (worst -1,329.6 ps). The summary gives only the end points of the
worst paths, and the paths were not traced cell by cell in this run.

Results after the override timing change
----------------------------------------

The overrides now stay inside the prediction unit and the FTQ in their own
cycle and reach the other units from the FTQ's registered flush (see the
microarchitecture note). The counter events of the L1I are registered before
the backlogs add them. We ran ``make synth`` (variant F) and
``make synth SYNTH_VARIANT=1`` (variant B) at full size on this design, with
the far indirect rule of the prediction unit included. The runs used the
design before three later changes of the L1I and the prefetch engine (both
PLRU touches kept in one cycle, the hint port rule with the control bits
cleared, and a prefetched line counted once when it is used in the cycle of
its eviction) and before the PMP and PMA counts became parameters, so those
changes are not timed here. This is the first run of each variant on the new
override timing. The runs took about 135 and 140 minutes on two threads each,
on a machine loaded with simulations.

.. list-table::
   :header-rows: 1

   * - variant
     - corner
     - worst setup slack (ps)
     - failing endpoints
   * - F
     - WC
     - -493.7
     - 9,028 (none on a path from a register or macro)
   * - F
     - BC
     - 370.0
     - 0
   * - B
     - WC
     - -585.6
     - 15,947 (none on a path from a register or macro)
   * - B
     - BC
     - 393.3
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells (F)
     - cell area (um2, F)
     - macros
   * - ``u_bpu``
     - 147,856
     - 18,866.2
     - 99
   * - ``u_deliver``
     - 156,309
     - 19,226.1
     - 0
   * - ``u_icache``
     - 146,862
     - 16,610.1
     - 24
   * - ``u_ftq``
     - 106,643
     - 12,072.6
     - 3
   * - ``u_itlb``
     - 44,509
     - 6,327.7
     - 0
   * - ``u_prefetch``
     - 16,774
     - 2,521.2
     - 0
   * - ``u_fence_mon``
     - 3,782
     - 567.4
     - 0
   * - total
     - 622,744
     - 76,192.0
     - 126

In variant B the L1I has 210,701 cells (25,161.9 um2) with its prefetch
buffer, and the block 688,971 cells and 126 macros. The other units are
within 1,500 cells of variant F.

Every macro type matches its expected count. No path from a register or a
macro fails in variant F: the 8,904 endpoints from the prediction unit of
the previous run are gone. Every failing path now starts at the backend
redirect port, whose input delay is 40% of the period (1,041.6 ps):

.. list-table::
   :header-rows: 1

   * - from
     - to
     - endpoints
     - worst (ps)
   * - ports
     - ``u_icache``
     - 4,667
     - -493.7
   * - ports
     - ``u_prefetch``
     - 746
     - -270.5
   * - ports
     - ``u_deliver``
     - 3,595
     - -154.4
   * - ports
     - ``u_bpu``
     - 20
     - -6.2

We read the worst path cell by cell. It starts at ``s_redirect_idx[0]`` at
1,041.6 ps and goes through the FTQ's live select and redirect fire (eight
cells, 1,444.8 ps), a buffer tree of six stages on the F0 redirect select
(1,941.5 ps, the last stage driving 22 loads), the L1I's ``redirect_take``
(2,146.6 ps), the miss unit's refill write decision, in which a redirect read
wins over a refill write (2,505.9 ps), and the prefetched-mark read of the
evicted line with its pending writes (eleven cells), to the registered
unused event (``u_events.evict_unused_reg``), where it arrives at
3,077.5 ps against a required time of 2,583.8 ps. The next endpoints are the mark's pending clear, F2's dirty flag
and the address pins of the tag macros and their probe copies (-316.8 ps),
all behind the same redirect fire. The timing report keeps only the ten worst
paths of each corner, all of them into the L1I, so the paths into the
prefetch engine, delivery and the prediction unit were not traced cell by
cell.

Fixes for the next attempt, all on the same-cycle redirect chain that target
1 needs:

* Let a refill write yield to the raw redirect valid of the port rather than
  to the FTQ's checked fire, so the write decision no longer waits on the
  live select. A write that yields to a redirect that does not fire only
  waits a cycle.
* Launch the redirect read address from ``s_redirect_target`` under the raw
  valid, and drop the read in F1 when the redirect did not fire, as F1
  already drops a block that an override squashes.
* Read the victim's prefetched mark at allocation and keep it in the MSHR,
  so the eviction's unused event does not wait on the write decision.

Variant B fails on the same redirect chain: 14,501 endpoints in the L1I
(worst -563.3 ps), 746 in the prefetch engine (worst -585.6 ps) and 700 in
delivery (worst -11.3 ps). Its worst path leaves the FTQ's redirect fire at
1,905 ps, passes the L1I's F2 lookup and the miss unit's prefetch acceptance
(2,762 ps), and ends on the engine's advance pointer at 3,167.9 ps. Nothing
from the prefetch buffer's F2 lookup (the 16-line compare and the 256-bit
select) fails, because no path from a register fails. A fourth fix follows
for variant B: take the engine's acceptance from the miss unit's registered
state, so that a redirect in the same cycle cancels the request in the next
one instead of gating its acceptance.

This is the first synthesis run on the override timing change. The clock is
not met. The best figures are now -493.7 ps (variant F) and -585.6 ps (variant B).

Second run after the override timing change
-------------------------------------------

This run times the redirect port fixes planned above. The L1I reads at
``s_redirect_target`` under the port's valid and drops the read in F1 when
the redirect does not fire, refill writes yield to that valid, the victim's
prefetched mark is kept in the MSHR from allocation, delivery and the
prefetch engine take the backend flush one cycle later, and the miss unit's
prefetch acceptance yields to F2 terms taken before F2's flushes. The run
also includes the counting of abandoned demand MSHRs against the prefetch
cap and the ITLB's withdrawal of a walk that the override flush names. We ran
``make synth`` and ``make synth SYNTH_VARIANT=1`` on the design at commit
86d5ac5, on two threads each, on a machine shared with simulations and a
layout run.

.. list-table::
   :header-rows: 1

   * - variant
     - corner
     - worst setup slack (ps)
     - failing endpoints
   * - F
     - WC
     - -347.7
     - 1,401 (all from the ports into ``u_icache``, none from a register or macro)
   * - F
     - BC
     - 399.8
     - 0
   * - B
     - WC
     - -430.4
     - 11,801 (335 into ``u_prefetch``, worst -430.4, and 11,466 into ``u_icache``, worst -303.0; none from a register or macro)
   * - B
     - BC
     - 384.9
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells (F)
     - cell area (um2, F)
     - cells (B)
     - cell area (um2, B)
   * - ``u_bpu``
     - 150,468
     - 19,142.2
     - 149,803
     - 19,051.2
   * - ``u_deliver``
     - 159,929
     - 19,577.2
     - 156,278
     - 19,179.1
   * - ``u_icache``
     - 150,626
     - 16,995.7
     - 212,447
     - 25,393.7
   * - ``u_ftq``
     - 106,597
     - 12,036.7
     - 106,033
     - 12,014.2
   * - ``u_itlb``
     - 45,919
     - 6,497.3
     - 44,443
     - 6,263.5
   * - ``u_prefetch``
     - 17,196
     - 2,561.5
     - 17,808
     - 2,659.8
   * - ``u_fence_mon``
     - 3,782
     - 567.4
     - 3,830
     - 566.7
   * - total
     - 634,540
     - 77,380.7
     - 690,665
     - 85,130.9

Both variants have 126 macros of the expected types. The paths into
delivery and the prediction unit no longer fail, and in variant F neither do
those into the prefetch engine. The worst slack improved from -493.7 to
-347.7 ps (F) and from -585.6 to -430.4 ps (B), and the failing endpoints
from 9,028 to 1,401 (F) and from 15,947 to 11,801 (B).

We read the worst path of each failing group cell by cell.

* Variant F, into the L1I (-347.7 ps, ending on the mark's pending write
  ``u_events.u_mark.pend_mark_valid_reg``). It leaves ``s_redirect_idx[1]`` at
  1,041.6 ps and passes the FTQ's compare with the youngest entry and the
  live select (ten cells, 1,484.6 ps), the redirect fire and its buffer tree
  (1,826.2 ps), a carry chain of five MAJ cells in the L1I that compares F2's
  block with the flush pointer (2,093.8 ps), F2's kill and lookup fire
  (2,312.5 ps), the miss unit's free mask and allocation (2,877.2 ps) and the
  refill and mark decision to the register at 2,932.7 ps, against 2,585.1 ps
  required. The next endpoints are the allocated MSHR's set and way
  registers (-330.8 ps) on the same path.
* Variant B, into the prefetch engine (-430.4 ps, ending on
  ``u_prefetch.hint_ptr_reg``). It takes the same route to F2's lookup fire
  (2,174.5 ps), then the miss unit's free count after the demand allocation
  into the prefetch acceptance (2,534.5 ps), and the engine's hint walk that
  the acceptance advances (3,024.2 ps against 2,593.9 ps required).
* Variant B, into the L1I (-303.0 ps): the same route as in variant F, with
  the prefetch buffer's allocation behind the MSHR allocation.

Every failing path therefore runs through one term: the FTQ's partial flush
(``ftq_flush_valid`` and ``ftq_flush_ptr``) takes the predecode correction
only when no backend redirect fires, so F2's flush compare, its lookup fire
and the MSHR allocation behind it wait on the live select of
``s_redirect_idx``. Fixes for a next attempt:

* Give the L1I the partial flush without the backend term, as delivery
  already has it (``ftq_dl_flush_valid``). In the cycle of a backend redirect
  the flush of every block covers what the partial flush leaves.
* Let F2's lookup allocate for a block that a backend redirect drops in the
  same cycle and abandon the MSHRs in the next cycle, as a redirect abandons
  a parked block, so that the allocation no longer waits on the fire.
* Take the prefetch acceptance's free count from the registered free mask
  less the previous cycle's allocations.

Main has changed since commit 86d5ac5 in three ways that are not timed here:
the L1I reads and holds refill writes only for a redirect with
``s_redirect_ready`` high (a 6-bit compare of the index with the youngest
entry, which the failing path already passes), demand lookups reclaim
prefetch MSHRs (a registered candidate mask, with the R channel's ID and
the lookup's second line on the allocation path), and the prefetch engine
forms a block's second line from its own register. This is the second run of
the override timing change, so the clock is listed as missed with the best
figures of -347.7 ps (variant F) and -430.4 ps (variant B).

Backend redirect timing change
------------------------------

After the second run the backend redirect was made a plain transfer, as the
interface note describes. The FTQ fires it on ``s_redirect_valid`` and
``s_redirect_ready`` without a live select, and the L1I and delivery take
one partial flush (``ftq_partial_flush``) without the backend term. In its
own cycle the redirect reaches only the L1I macro read with the refill and
move write yield, F0's request and the fetch buffer, the F1 and F2 valid
bits, the FTQ and the prediction unit's restart. F2's lookup, packet and
allocation, the park, the prefetch acceptance, the ITLB walk cancel and the
L1I's lookup events take it from ``flush_all_reg`` one cycle later. The
eviction and completion events follow the refill write, which yields to the
redirect read in its cycle, and ``RAS_DROP`` follows the return stack's
cancel, as the interface note states. Reclaim
candidates leave out the R channel and F2's tag compare, and the probe's
done no longer waits on the write yield. This covers the three fixes listed
above. Its figures follow.

Results after the backend redirect timing change
------------------------------------------------

This run times the backend redirect timing change above. The FTQ fires the
redirect on ``s_redirect_valid`` and ``s_redirect_ready`` alone, the L1I and
delivery take one partial flush without the backend term, and F2's lookup,
the MSHR allocation, the park and the prefetch acceptance take the redirect
from ``flush_all_reg`` one cycle later. We ran ``make synth`` and
``make synth SYNTH_VARIANT=1`` on the design at commit 7f4c1d3, on three
threads each, on a machine loaded with simulations and a layout run. They
took 2:00:59 (variant F) and 2:01:56 (variant B) of wall time.

.. list-table::
   :header-rows: 1

   * - variant
     - corner
     - worst setup slack (ps)
     - failing endpoints
   * - F
     - WC
     - 110.6
     - 0
   * - F
     - BC
     - 364.1
     - 0
   * - B
     - WC
     - 66.6
     - 0
   * - B
     - BC
     - 360.3
     - 0

.. list-table::
   :header-rows: 1

   * - unit
     - cells (F)
     - cell area (um2, F)
     - cells (B)
     - cell area (um2, B)
     - macros
   * - ``u_bpu``
     - 149,944
     - 19,259.9
     - 150,160
     - 19,212.4
     - 99
   * - ``u_deliver``
     - 158,563
     - 19,448.5
     - 155,458
     - 19,132.0
     - 0
   * - ``u_icache``
     - 148,188
     - 16,758.8
     - 210,032
     - 25,329.6
     - 24
   * - ``u_ftq``
     - 104,145
     - 11,971.4
     - 106,253
     - 12,008.9
     - 3
   * - ``u_itlb``
     - 43,363
     - 6,204.6
     - 46,564
     - 6,472.9
     - 0
   * - ``u_prefetch``
     - 17,892
     - 2,637.4
     - 18,510
     - 2,737.7
     - 0
   * - ``u_fence_mon``
     - 3,782
     - 567.4
     - 3,830
     - 566.7
     - 0
   * - top
     - 24
     - 2.8
     - 24
     - 2.8
     - 0
   * - total
     - 625,901
     - 76,850.8
     - 690,831
     - 85,463.0
     - 126

Both variants have the same 126 macros of the expected types, with
80,556.3 um2 of macro area. At the fast corner the worst endpoint in both
variants is the output ``s_redirect_ready``, which depends combinationally
on ``s_redirect_idx``.

We read the worst slow-corner paths cell by cell. The cell names in the
report do not name the RTL signals, so the stages below are matched to the
RTL by unit and order.

* Variant F, into the prediction unit's global history buffer (110.6 ps,
  ending on ``u_bpu/u_hist/buffer_reg[1013]``). It leaves
  ``s_redirect_idx[1]`` at 1,041.6 ps and passes the FTQ's compare of the
  index with the youngest entry for ``s_redirect_ready`` and the fire
  (1,462.6 ps), a chain of five buffers that carries the fire to the
  prediction unit (1,815.7 ps), the history's choice between the correction
  and the restore pointer (2,108.6 ps), the decode of that pointer into
  1,024 bit enables with its buffers (2,297.8 ps) and the bit's write select,
  to arrive at 2,474.3 ps against 2,585.0 ps required. The next eight
  endpoints are other bits of the same buffer (113.1 to 118.7 ps).
* Variant F, into the L1I park (113.1 ps, ending on
  ``u_icache/u_park.park_seen_free_reg``). ``s_fence_kind`` is decoded and
  accepted in the fence monitor (1,098.1 ps), cuts the L1I's fetch stages
  (1,411.3 ps), passes 21 cells of the miss unit (2,381.6 ps) and the park's
  update select, to arrive at 2,483.2 ps against 2,596.3 ps required.
* Variant B, into the L1I park (66.6 ps, the same endpoint). The fence
  monitor's decode (1,115.6 ps), the L1I's cut terms (1,457.2 ps) and 20
  cells of the miss unit (2,428.0 ps) bring it to 2,529.7 ps against
  2,596.3 ps required.
* Variant B, into the tag macros' write data (106.5 ps, ending on ``wd_in``
  of ``u_tags.g_way[0]``, even and odd banks). It leaves
  ``s_redirect_idx[4]`` at 1,041.6 ps, passes the FTQ's ready compare
  (1,237.2 ps) and the fire with the port's valid at the top level (1,378.6 ps), the L1I's
  redirect read and the refill write yield (1,550.3 ps) and the miss unit's
  write enable with its buffers (1,917.9 ps). A single AO21x1 then drives
  16 macro pins and takes 529.5 ps, so the path arrives at 2,447.5 ps
  against 2,554.0 ps required (the macro's setup is 50 ps).

No path from a register or macro fails in either variant.

Timing is therefore met before placement at both corners in both variants
on commit 7f4c1d3. The worst paths still exceed the budget of 90% of the
period that we keep for wires (2,343.6 ps at the slow corner). The worst
arrival is 130.7 ps above it in variant F and 186.1 ps above it in variant
B, and the tag write data path of variant B is 103.9 ps above it. Fixes that
these paths suggest:

* Take the history buffer's restore write from the registered fire, or
  decode the correction and restore pointers apart and select late, so that
  the redirect index does not pass the ready compare ahead of a 1,024-way
  write decode.
* Give the park and F2's lookup the registered ``fence.i`` (``fencei_reg``)
  in place of ``fn_fencei``, as they already take the backend redirect from
  ``flush_all_reg``.
* Form the tag write data without the refill write yield, which then gates
  only the write enable, and buffer the write data driver of the tag macros.

Main has changed since commit 7f4c1d3 in three ways that are not timed by
these runs. The reclaim candidate alias fold is logically the same. The
stale-record rule after ``fence.i`` re-arms a stale MSHR, and stale records
hold no way. The retag masks of F1 and F2 for a held packet add 8 flops each
behind the refill write yield, so they sit behind the redirect port.

Second run of the backend redirect timing change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two of the three fixes above went in before the second run. The history
buffer decodes the correction, restore and P1 writes apart and applies the
redirect fire last, per bit (proved equivalent to the buffer before it). The
tag write data is chosen from registers (``wr_macro``) and the write yield
gates only the write enable. The park and F2's lookup still take the raw
``fence.i``, because the L1I model judges a lookup in the fence's cycle
against the records after the fence (see the known issues). The run also
carries the stale-record rule, the retag masks, the alias fold and the
split of the L1I top and the miss unit into submodules, which hierarchical
synthesis keeps as separate blocks.

``make synth`` and ``make synth SYNTH_VARIANT=1`` ran on commit 55193d0.
Later commits change only the testbench, the models and the documents.

.. list-table::
   :header-rows: 1

   * - figure
     - variant F
     - variant B
   * - worst setup slack, WC
     - -443.3 ps
     - -289.4 ps
   * - failing endpoints, WC
     - 45, all in the L1I and worst from ``s_fence_kind``; with the input ports cut, 5 fail from FTQ registers
     - 14 (all from L1I registers)
   * - worst setup slack, BC
     - +350.6 ps
     - +341.6 ps
   * - failing endpoints, BC
     - 0
     - 0
   * - cells
     - 632,529
     - 699,517
   * - macros
     - 126
     - 126

Cells per unit:

.. list-table::
   :header-rows: 1

   * - unit
     - variant F
     - variant B
   * - ``u_bpu``
     - 155,174
     - 154,092
   * - ``u_deliver``
     - 155,591
     - 156,996
   * - ``u_icache``
     - 150,997
     - 211,096
   * - ``u_ftq``
     - 106,024
     - 105,931
   * - ``u_itlb``
     - 42,536
     - 48,736
   * - ``u_prefetch``
     - 18,029
     - 18,445
   * - ``u_fence_mon``
     - 3,901
     - 3,944
   * - top
     - 277
     - 277

Neither the history buffer nor the tag write data appears among the ten
worst endpoints of either variant. Every failing path ends in the L1I, on
the park's ``park_seen_free_reg`` or on the miss unit's ``reclaim_reg`` and
``drain_reg`` bits, and runs through one chain of the stale-record rule.

* Variant F (-443.3 ps, ``u_icache.u_f2/u_park.park_seen_free_reg``).
  ``s_fence_kind`` leaves the port at 1,041.6 ps and is decoded in the fence
  monitor (1,121.3 ps). F2's cut and lookup fire take it to 1,444.2 ps, the
  miss unit's allocation, with the line match, the stale re-arm and the
  reclaim choice, to 2,036.9 ps, and the drain count of a re-armed MSHR in
  the beat block to 2,232.4 ps. The MSHR next state takes it to 2,683.6 ps,
  the refill block's free mask to 2,939.0 ps and the park's seen-free update
  to 3,039.6 ps, against 2,596.3 ps required.
* Variant B (-289.4 ps, the same endpoint). It starts at F2's block start
  register (``u_icache.u_pipe/f2_start_reg[8]``), passes F2's line select
  and the prefetch buffer's hit compare (1,237.0 ps), F2's hit and lookup
  terms (1,474.8 ps), the allocation (2,018.2 ps), the beat block
  (2,193.1 ps), the MSHR next state (2,612.1 ps) and the refill block
  (2,822.8 ps), to arrive at 2,883.6 ps against 2,594.2 ps required.
* With the input ports cut, five variant F endpoints still fail from FTQ
  registers into the L1I (worst -360.9 ps). These paths were not traced.

The first run met timing on the same rule before the stale-record rule and
the splits, with the park endpoint at +113.1 ps (F) and +66.6 ps (B). The
allocation, re-arm and drain chain of the stale-record rule is what the
second run adds ahead of the park. The fixes it points to are to give the
park's seen-free update and the reclaim and drain registers the registered
allocation, as the registered drop already does for a dropped lookup, and to
take F2's lookup off the raw ``fence.i`` once the L1I model follows that
timing.

This is the second run of the change, so the clock is listed as missed with
the best figures, those of the first run (WC +110.6 ps in variant F and
+66.6 ps in variant B, commit 7f4c1d3, with the worst arrivals 130.7 ps and
186.1 ps above the 90% budget).

Registered frees into the park
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the second run two of the fixes it points to went in, and F2's lookup
still takes the raw ``fence.i``:

* The miss unit registers every free (an MSHR leaving the done or check
  state, the move record's release) and keeps the previous cycle's
  reclaimable mask, and the park's seen-free update takes both from
  registers. The park sees a free one cycle later, as the L1I note states,
  so F2's lookup and allocation no longer reach ``park_seen_free_reg``.
* The MSHR next state applies the prefetch allocation and re-arm ahead of
  the demand lookup's merge, allocation and re-arm. ``reclaim_reg`` and
  ``drain_reg`` are formed without the lookup, which clears a reclaim bit
  and chooses one of three drain counts in their last gate. Their values
  are unchanged. A Yosys equivalence check of the miss unit against the one
  before (4 MSHRs, variant F) proved all but two drain-count bits, which
  differ only where two MSHRs hold one line (listed as a known issue).

We measured the change on the L1I alone, not on the full block. ``make
pnr-synth-dmi_icache`` (variant B, 4 MSHRs, flat) ran on commit af816e7
and on commit af84b98. ``make pnr-endpoints-dmi_icache`` timed each
netlist with ``syn/constraint.sdc`` (the script came with the change and
was run on the older netlist from a copy). The split budget has
``ftq_partial_flush_ptr`` arrive at 1,438.4 ps. The slow-corner setup slack
of the worst path into each register group:

.. list-table::
   :header-rows: 1

   * - endpoints
     - paths
     - before (ps)
     - after (ps)
   * - ``park_seen_free_reg``
     - every path
     - +133.4 (from ``ftq_f0_pdr``)
     - +618.9 (from ``ftq_partial_flush_ptr``)
   * - ``park_seen_free_reg``
     - from ``ftq_partial_flush_ptr``
     - +189.3
     - +618.9
   * - ``park_seen_free_reg``
     - from registers
     - +1,310.9
     - +1,552.0
   * - ``reclaim_reg``
     - every path
     - +148.6 (from ``ftq_f0_pdr``)
     - +215.0 (from ``ftq_f0_pdr``)
   * - ``reclaim_reg``
     - from ``ftq_partial_flush_ptr``
     - +210.0
     - +313.8
   * - ``reclaim_reg``
     - from registers
     - +1,331.6
     - +1,300.2
   * - ``drain_reg``
     - every path
     - +221.2 (from ``ftq_partial_flush_ptr``)
     - +337.4 (from ``ftq_partial_flush_ptr``)
   * - ``drain_reg``
     - from registers
     - +1,339.1
     - +1,316.7
   * - ``freed_reg``
     - every path
     - (not in the design)
     - +581.8 (from ``ftq_partial_flush_ptr``)

The path from the partial flush into the park now ends at 1,966.6 ps
(2,405.4 ps before), through F2's flush compare and the park's enables
alone. The unit had 137,586 cells before and 139,579 after. At 4 MSHRs
and flat the unit met timing before the change too, so these figures show
the shorter chain, not the full-block slack. A third ``make synth`` was
not run, so the full-block figures above stand.

fence.i from a register
~~~~~~~~~~~~~~~~~~~~~~~

F2's lookup, the park, the miss unit's allocation and stale marks, the move
record and the prefetch acceptance now take ``fence.i`` from a register one
cycle late (see the L1I note), and the partial flush drops a block's hold on
a prefetch buffer line at the last gate of the hold. ``make
pnr-synth-dmi_icache`` (variant B, 4 MSHRs, flat) gave 138,621 cells.
``make pnr-endpoints-dmi_icache`` on that netlist:

.. list-table::
   :header-rows: 1

   * - endpoints
     - paths
     - WC slack (ps)
   * - ``park_seen_free_reg``
     - every path, and from ``ftq_partial_flush_ptr``
     - +494.1
   * - ``park_seen_free_reg``
     - from registers
     - +1,585.8
   * - ``reclaim_reg``
     - every path (from ``ftq_f0_pdr``)
     - +205.5
   * - ``reclaim_reg``
     - from ``ftq_partial_flush_ptr``
     - +302.0
   * - ``drain_reg``
     - every path, and from ``ftq_partial_flush_ptr``
     - +315.8
   * - MSHR state, move state and beat registers
     - from ``ftq_partial_flush_ptr``
     - +283.5
   * - MSHR state, stale bits, beat registers, move state, park
     - from ``fn_fencei``
     - no path
   * - valid bits, the registered valid write, F1's sampled valid bits
     - from ``fn_fencei``
     - +1,178.0

The fence port now reaches only the fence register, the valid bits and the
clears of the marks, buffers and F1. ``make pnr-synth-timing-dmi_icache``
times the netlist against the stage budgets of ``syn/constraint.sdc``. Its
worst slack is -549.0 ps with 3,006 failing endpoints, and no failing path
runs from one register to another. Every failing path starts or ends at a
port with its split time:

- ``ic_tlb_vaddr`` (27 outputs, worst -549.0 ps), the F1 address increment
  from ``f1_start_reg`` against the 600 ps split of the ITLB lookup;
- ``ic_f0_ready`` (-397.2 ps, from ``rst``), ``ic_pkt_fault_hi`` and
  ``ic_pkt_fault_lo`` (-396.5 and -347.5 ps, from ``csr_pmpaddr``),
  ``ic_pkt_valid`` and ``ic_tlb_cancel`` (-241.2 and -198.7 ps, from
  ``ftq_partial_flush_ptr``) and ``pf_accept`` (-33.6 ps, from ``pf_line``);
- ``ftq_f0_pdr``, which arrives at 1,960.4 ps, into F1's sampled valid bits
  (-198.3 ps), the data and tag macro addresses (-105.3 ps), F1 and F2's
  dirty and retag bits, the uncached line buffer data (1,024 endpoints,
  -93.4 ps) and the data macro write data (1,744 endpoints, -24.7 ps).

None of these paths passes through the fence port or the registered fence.
The unit runs were made on the L1I alone, and ``make synth`` was not run.

Arrays in flops
---------------

Every array above 4,096 bits that is not in a macro, with the ports that keep
it in flops:

.. list-table::
   :header-rows: 1

   * - array
     - size
     - ports per cycle
   * - instruction buffer (``dmi_ibuf`` ``entry_reg``)
     - 48 x 194 bits (9,312)
     - 8 writes and 8 reads, in eight banks of six rows
   * - ITLB entries (``dmi_itlb`` ``g_store``, written as registers per entry)
     - 48 x 101 bits (4,848) and 48 valid bits
     - 3 fully associative lookups (two L1I, one prefetch), the ``sfence.vma``
       match and 1 write

Only the instruction buffer is an inferred memory, so only it is named in
``DMI_FLOP_ARRAYS``. The ITLB entries are not seen by the macro check. At
exactly 4,096 bits, and so not above the limit, sit the FTQ's start field
(64 x 64 bits, 4 reads and 1 write), its target field (64 x 64 bits, 2 reads
and 2 writes). The micro BTB target field is 64 x 63 bits (4,032).

Layout
------

The full block is about 620,000 cells, far past what the OpenROAD flow routes
in reasonable time here, so ``make pnr`` lays out each unit as its own top
level. The flow is the same as for ``make synth`` (the same ``syn/config.mk``
and ``syn/constraint.sdc``), taken on from synthesis through floorplan,
placement, clock tree, routing and extraction. ``DMI_DESIGN`` names the top
module and ``DMI_TOP_PARAMS`` its parameters, and a unit is synthesized flat.
A unit under about 40,000 cells runs at full size, and a larger one with
reduced parameters so that it routes in about an hour.

``make pnr`` runs the units one at a time in ``build/pnr/<unit>`` and then
``syn/pnr_summary.py``. ``make pnr PNR_DESIGN=<unit>`` runs one unit, and
``make pnr-summary PNR_DESIGN=<unit>`` prints the summary of runs already
made. After the flow, ``syn/pnr_report.tcl`` loads the routed database with
its extracted parasitics and writes the worst setup and hold slack of each
corner, the count of unrouted nets and the cell area to
``pnr_summary.dat`` in the unit's report folder. The script adds the router
DRC count from ``5_route_drc.rpt`` and the run time and peak memory from the
step logs. It prints ``FAIL`` for a unit with a missing report or an
unparsed line, slack from estimated instead of extracted parasitics,
negative slack at either corner, an unrouted net or a DRC violation, and
ends with ``PASS`` only when every unit passes. ``PNR_CORES`` (default 2)
sets the flow's thread count.

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - RTL files
   * - ``dmi_fence_mon``
     - full size
     - ``dmi_fence_mon``, ``dmi_event_counter``
   * - ``dmi_prefetch``
     - full size, variant B (hint port)
     - ``dmi_prefetch``, ``dmi_pf_lead``, ``dmi_pf_hint``, ``dmi_pmp_check``,
       ``dmi_pma_check``
   * - ``dmi_itlb``
     - 16 entries
     - ``dmi_itlb``, ``dmi_itlb_lookup``
   * - ``dmi_ftq``
     - 16 entries
     - ``dmi_ftq`` and ``dmi_ram_1r1w`` (its records, 16 x 145 bits, stay in
       flops below the 4,096-bit limit)
   * - ``dmi_ic_events``
     - variant F
     - ``dmi_ic_events``, ``dmi_ic_mark``, ``dmi_event_backlog``
   * - ``dmi_icache``
     - variant B, 4 MSHRs, a cap of 3, 4 prefetch buffer lines
     - every other file of the L1I and the miss unit, the PMP and PMA checks
       and ``dmi_ram_1rw``
   * - ``dmi_d1``
     - full size
     - ``dmi_d1``, ``dmi_predecode``, ``dmi_rvc_expand``, ``dmi_item_list``
   * - ``dmi_d2_exit``
     - full size
     - ``dmi_d2_exit``
   * - ``dmi_d2_lanes``
     - full size
     - ``dmi_d2_lanes``
   * - ``dmi_ibuf``
     - full size
     - ``dmi_ibuf``
   * - ``dmi_ubtb``
     - full size
     - ``dmi_ubtb``
   * - ``dmi_bpu_hist``
     - full size
     - ``dmi_bpu_hist``, ``dmi_bpu_fold``
   * - ``dmi_bpu_tage``
     - full size
     - ``dmi_bpu_tage``, ``dmi_bpu_table``, ``dmi_ram_1rw`` on macros
   * - ``dmi_ittage``
     - full size
     - ``dmi_ittage``, ``dmi_bpu_table``
   * - ``dmi_ras``
     - full size
     - ``dmi_ras``
   * - ``dmi_bpu_train``
     - full size
     - ``dmi_bpu_train``, ``dmi_bpu_queue``, ``dmi_bpu_tage_train``,
       ``dmi_ittage_train``, ``dmi_bpu_hash``, ``dmi_ram_1r1w`` on macros

The delivery unit and the prediction unit are laid out stage by stage,
because they stay far above 40,000 cells at every reduced size. Each stage
module is its own top level (``make pnr-<stage>``), from the same
configuration and SDC, with its module defaults, which are the sizes that
``dmi_deliver`` and ``dmi_bpu`` give it. The stages are D1, the two halves
of D2 and the instruction buffer, and the prediction unit's submodules that
have a clock. ``make pnr-synth-<unit>`` runs the flow's synthesis step alone and
prints the cell count, to choose a stage's parameters. ``make
pnr-synth-timing-<unit>`` then times that netlist before placement against
``syn/constraint.sdc`` as it stands (``syn/stage_timing.tcl``). Synthesis
takes only the clock period from the SDC, so a change of budgets needs no
new synthesis. The target prints the worst setup slack and the count of
failing endpoints, and writes the worst paths to ``stage_timing.txt`` in
the unit's report folder. ``make pnr-endpoints-<unit>`` times the same
netlist with ``syn/endpoints.tcl`` and prints the worst setup path into each
register group named in ``PNR_ENDPOINTS``, over every path, from the ports
named in ``PNR_ENDPOINT_FROM`` and from registers alone. Four files are in no
stage run: ``dmi_deliver`` and ``dmi_bpu``, whose own logic sits between
their stages, ``dmi_d2``, which only connects its two halves, and
``dmi_bpu_p2``, which has no clock and whose inputs would all need split
budgets. D2 has no size parameter but the FTQ index width and was 54,002
cells after the flow's synthesis (``make pnr-synth-dmi_d2``), so it was
split into ``dmi_d2_exit`` (the exit check, correction, stage control and
lane control) and ``dmi_d2_lanes`` (the instruction fields of the 17 slots
and their lane select). ``make pnr-dmi_deliver`` and ``make pnr-dmi_bpu``
still lay out the whole units with the reduced parameters of the table
below, but they are not part of ``make pnr``.

The L1I runs as variant B so that the prefetch buffer is laid out. Its
prefetched marks are written only in variant F, so Yosys empties
``dmi_ic_mark`` in that run, and the event block that holds the marks is
laid out alone as variant F. The top module ``dmi_ifu`` is only wiring and is
not laid out.

The sizes that the unit runs reduce are parameters of the unit's top module.
Their defaults are the full sizes, which ``dmi_ifu`` keeps.

.. list-table::
   :header-rows: 1

   * - parameter
     - unit
     - default
     - unit run
   * - ``FTQ_ENTRIES``, ``FTQ_IDX_W``
     - FTQ, prediction unit, delivery unit
     - 64, 6
     - 16, 4
   * - ``ITLB_ENTRIES``
     - ITLB
     - 48
     - 16
   * - ``MSHR_COUNT``, ``PF_MSHR_CAP``
     - L1I
     - 16, 12
     - 4, 3
   * - ``PB_LINES``
     - L1I (variant B)
     - 16
     - 4
   * - ``IBUF_DEPTH``
     - delivery unit
     - 48
     - 16
   * - ``UBTB_ENTRIES``
     - prediction unit
     - 64
     - 16

The predictor tables are not reduced. They sit in macros, so their size
hardly changes the cell count, and a smaller table would need a macro
shape that the PDK does not have. At 16 FTQ entries the prediction unit's
recovery checkpoints (16 x 333 bits) and training metadata (16 x 511 bits)
are still above the 4,096-bit limit, so ``dmi_ram_1r1w`` places a table of
32 rows or fewer in the low rows of ``fakeregfile_32x46`` (8 and 12
macros). The FTQ's own records at 16 entries (2,320 bits) stay in flops,
like every table under the limit at full size.

The reductions do not bring every unit under 40,000 cells. The delivery
unit (155,069 cells at full size in ``make synth``) keeps its D1 and D2
stages, whose width is set by the fetch block and the eight lanes, and the
prediction unit (268,880 cells) keeps its global history, return stack and
P2 logic, none of which is a table size. Both would have to be laid out
stage by stage to route in about an hour.

Port constraints of a unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit port that is also a port of the block (``rst``, ``s_*``, ``m_*`` and
``csr_*``) keeps the block's 40% maximum and 5% minimum delays. Every other
port connects two units. It keeps the 40% maximum delay, and its minimum
delay is zero, because the far side may be a flop with no logic in front of
it, and hold must not be credited with delay that the block lacks.

The far side's flop is clocked through a tree like the unit's own, so the
ports between units are timed against a virtual clock (``unit_clock``) with
a source latency of 78 ps, the smallest BC insertion delay of the
``dmi_fence_mon`` clock tree. Against the ideal clock, every such input
needed hold buffers worth a whole clock tree: the first ``dmi_prefetch`` run
found 2,429 hold endpoints after the clock tree, and the flow stopped after
inserting 4,150 buffers with the worst hold at -137.4 ps (``pf_tlb_hit``
into ``q0_tlb_ok_reg``). The full block has no such ports, so ``make
synth`` is not affected.

The clock tree step marks every clock as propagated. A propagated clock
keeps its source latency and drops its network latency, so the latency is
given as source latency. Earlier runs gave it as network latency, which the
clock tree step dropped. The SDC that the step wrote (``4_cts.sdc``) set
``unit_clock`` propagated without a latency, so from that step on the far
side launched and captured at the clock edge itself. The second
``dmi_prefetch`` run found 2,531 hold endpoints in its clock tree step that
way and stopped again after 4,136 buffers, with the worst hold at -123.1 ps
(``q1_way_valid_reg[1]``, loaded from the unit input ``ic_probe_valid``).

The latency is a single value. We first gave 78 ps as the minimum and
161 ps (the largest WC insertion delay of the same tree) as the maximum,
but the STA uses the maximum for the launch and the minimum for the capture
within one corner, which took 83 ps from every path between two unit ports
although the two figures never occur in one corner. With one value, a
producer's output is timed against a far side that captures early and its
consumer's input against a far side that launches early, so what one half
of a split loses the other gains, and the halves still add up to the
period. Hold is never credited with more far-side latency than the smallest
BC tree we have measured. At WC, and in units with deeper trees, this is
pessimistic for hold on unit inputs.

A path that crosses two units in one cycle gets a split budget instead.
Each such port is given the time after the clock edge at which its producer
must present it. The producer's run sees an output delay of the period less
that time, and the consumer's run an input delay of that time plus a wire
allowance of 10% of the period (260.4 ps). The halves of one path therefore
add up to the period less the wire allowance, and a path through a unit
between two split ports gets the difference of their times less the
allowance. The times come from the full-block synthesis paths:

.. list-table::
   :header-rows: 1

   * - ports
     - producer
     - time (ps)
     - basis
   * - ``bp_p1_*``, ``bp_p2_*``, ``bp_p3_*``
     - prediction unit to FTQ
     - 1,300
     - the P2 override left the prediction unit at 925 ps before placement
   * - ``ftq_f0_*``, ``ftq_rec_*``
     - FTQ to L1I and prediction unit
     - 1,700
     - the redirect port at 1,041.6 ps plus about 600 ps of FTQ arbitration
   * - ``ftq_flush_all``
     - FTQ to L1I and delivery
     - 1,300
     - the backend redirect without arbitration
   * - ``ftq_partial_flush``, ``ftq_partial_flush_ptr``
     - FTQ to L1I and delivery
     - 1,100
     - in the second synthesis run of the redirect change the pointer left the FTQ at 824 ps (from the commit pointer) and 731 ps (from D2's register); the FTQ's first layout at 800 ps failed by 182.4 ps on the correction pointer's feed-through, which also carries the wire allowance
   * - ``dl_pdr_*``
     - delivery to FTQ
     - 300
     - D2 registers
   * - ``ic_f0_ready``
     - L1I to FTQ
     - 800
     - not traced
   * - ``ic_tlb_vaddr``, ``pf_tlb_vaddr``
     - L1I and prefetch engine to ITLB
     - 600
     - registers, and the L1I's increment to the next page
   * - ``tlb_hit``, ``tlb_ppn``, ``tlb_fault``, ``pf_tlb_*`` results
     - ITLB to L1I and prefetch engine
     - 2,150
     - the lookup also starts from ``csr_satp`` at 40%, and the results go
       into registers behind at most an AND and a compare
   * - ``pf_tlb_valid``
     - prefetch engine to ITLB
     - 1,400
     - ``ctrl_pf_enable`` at 40%
   * - ``ic_tlb_valid``
     - L1I to ITLB
     - 1,750
     - gates only the hits and faults and starts a walk
   * - ``ftq_pf_ptr``, ``ftq_fetch_ptr``, ``ftq_predict_ptr``
     - FTQ to prefetch engine and others
     - 300
     - FTQ registers
   * - ``pf_rd_ptr``
     - prefetch engine to FTQ
     - 1,200
     - the engine's pointer select, about 560 ps at WC in its second layout
   * - ``ftq_pf_start``, ``ftq_pf_taken``, ``ftq_pf_offset``
     - FTQ to prefetch engine
     - 1,850
     - the FTQ's record read, then the engine's line select into its T
       registers
   * - ``pf_set``, ``touch_set``
     - prefetch engine and F2 to the L1I event block
     - 400
     - registers, and F2's increment to the second set
   * - ``pf_marks``, ``lk_marks``
     - L1I event block to the miss unit
     - 1,900
     - the mark read, then the miss unit's victim choice into registers
   * - ``dl_d2_ptr``
     - delivery to FTQ
     - 300
     - D2 register
   * - ``ftq_d2_*``
     - FTQ to delivery
     - 1,000
     - the FTQ's record read, then D2's checks into registers

Other ports between units keep 40% on both sides. The ITLB, prefetch-read,
mark-read and D2-read times were set from the RTL, from the registers at each end of
each round trip, and not from traced full-block paths. They give the ITLB
lookup 1,290 ps from the address (the first ITLB run needed about 985 ps
between its ports), the engine's pointer select 640 ps, the FTQ's prefetch
read 390 ps and its D2 read 440 ps.

One of them does not fit the L1I as it stands. The L1I's lookup valid
includes F1's flush compare (``f1_named``) against the FTQ's flush, which
reaches the L1I at 1,960 ps, after the valid's own time of 1,750 ps. That
term must come from registers, as the cancel of a walk request does for a
flush in the following cycle (``ic_tlb_cancel``). The L1I RTL has not been
changed for it on this tree, and the L1I layout will fail there until it is.

Stage budgets
^^^^^^^^^^^^^

The stages of the prediction unit see the same-cycle paths of their unit as
port paths, and the generic 40% gave the first micro BTB layout a lookup
start at 1,119.6 ps that the full block has at 106 ps. The stage ports
therefore get split budgets from the full-block netlist of ``make synth`` at
commit ``55193d0`` (variant F). ``make pnr-port-times PNR_STAGE=<stage>``
runs ``syn/port_times.tcl`` in OpenSTA on that netlist and writes, for every
port bit of the stage, the WC arrival at the driver of its net and the worst
slack of any path through that driver. A port whose net or driver is not
found, or whose arrival or slack does not parse, fails the target. The
stages are found by their instance path (``PNR_INSTANCE_<stage>`` in
``mk/synth.mk``). Synthesis flattened the TAGE stage into its parent, so its
ports are named by the neighbouring pins on the same nets.

A producer time is the full-block arrival plus 150 ps for placement,
rounded up to 50 ps, and cut to the slack less the wire allowance where that
is smaller. An output that its stage reaches from one of its own split
inputs in the same cycle (the micro BTB lookup, the history's P1 state and
the table write readies) also carries that input's margin and wire
allowance, 410 ps, because its path crosses two stage edges. The consumer
sees the time plus the wire allowance, as for the unit ports. These budgets
are stage-specific exceptions in ``syn/constraint.sdc`` (``dmi_stage_time``)
that apply only when the design read is that stage. The return stack keeps
its generic budgets, because its run was under way. The slack is that of the
whole net, so a net that also feeds other units can show a path that does
not enter the stage.

.. list-table::
   :header-rows: 1

   * - ports
     - producer to consumer
     - time (ps)
     - arrival (ps)
     - slack (ps)
   * - ``lookup_start``
     - micro BTB
     - 300
     - 106.0
     - 1,089.8
   * - ``lookup_hit``, ``lookup_cfi``, ``lookup_target``
     - micro BTB
     - 1,350
     - 747.3
     - 1,089.8
   * - ``lookup_use``, ``lookup_taken``, ``lookup_count``, ``lookup_offset``
     - micro BTB
     - 1,300
     - 738.2
     - 1,120.2
   * - ``upd_start``, ``upd_taken``, ``upd_offset``, ``upd_cfi`` (``ubtb_upd_*`` in training)
     - training to micro BTB
     - 300
     - 141.3
     - 1,044.8
   * - ``upd_valid``
     - training to micro BTB
     - 350
     - 152.0
     - 1,483.2
   * - ``upd_count``, ``upd_keep``
     - training to micro BTB
     - 700
     - 532.8
     - 1,603.5
   * - ``upd_target``
     - training to micro BTB
     - 1,050
     - 860.1
     - 1,227.7
   * - ``hold``
     - FTQ to history
     - 1,700
     - 1,729.6
     - 327.0
   * - ``advance``
     - prediction unit to history
     - 1,600
     - 1,429.2
     - 638.1
   * - ``correct``, ``correct_last``
     - prediction unit to history
     - 1,500
     - 1,335.4
     - 559.9
   * - ``correct_count``
     - prediction unit to history
     - 1,300
     - 1,123.3
     - 890.7
   * - ``p1_count``, ``p1_last``
     - P1 to history
     - 1,150
     - 964.2
     - 1,089.8
   * - ``correct_state``, ``restore_*``
     - prediction unit to history
     - 350 to 800
     - 644.6
     - 1,139.3
   * - ``p1_state``
     - history to P2
     - 1,950
     - 1,365.5
     - 1,152.2
   * - ``p1_pointer``
     - history
     - 1,250
     - 1,092.1
     - 1,350.5
   * - ``tage_folds``, ``ittage_folds`` (``p1_folds``, ``hist_folds``)
     - history to TAGE and ITTAGE
     - 1,100
     - 942.7
     - 1,192.5
   * - ``p1_fire``
     - prediction unit to TAGE and ITTAGE
     - 1,600
     - 1,429.2
     - 638.1
   * - ``p1_start``, ``lookup_start``
     - P1 to TAGE and ITTAGE
     - 1,400
     - 1,221.1
     - 521.3
   * - ``lookup_en``
     - prediction unit to TAGE and ITTAGE
     - 900
     - 729.1
     - 1,386.1
   * - ``wr_ready`` (``tage_wr_ready`` in training)
     - TAGE to training
     - 2,100
     - 1,540.5
     - 823.9
   * - ``wr_ready`` (``itt_wr_ready`` in training)
     - ITTAGE to training
     - 2,050
     - 1,451.9
     - 925.8
   * - ``direction``, ``alt_pred``, ``provider``, ``snapshot``
     - TAGE to P2 and P3
     - 500 to 950
     - 752.8
     - 559.9
   * - ``p3_meta`` (``itt_meta_wr_data``)
     - ITTAGE to training
     - 700
     - 519.0
     - 2,035.0
   * - ``btb_wr_ready``, ``bim_wr_ready``
     - tables to training
     - 1,600
     - 1,422.5
     - 896.8
   * - other write ports of the training queue
     - training to tables
     - 300 to 700
     - 506.5
     - 946.4
   * - other ITTAGE and TAGE inputs (registers, sweep)
     - prediction unit
     - 300 to 600
     - 421.2
     - 864.9

With these budgets the micro BTB netlist of ``make pnr-synth-dmi_ubtb``
(36,664 cells) met setup at WC before placement with +103.7 ps, from
``lookup_start[18]`` to ``lookup_offset[0]``, and no failing endpoint. The
worst path into a register had +453.0 ps (``upd_start[26]`` to
``cfi_reg[62][0]``). The other stages were not synthesized or timed alone
with the new budgets.

Delivery stages
"""""""""""""""

D1 and the instruction buffer take their budgets from the same netlist and
the same rule, with one addition for chains. ``make pnr-port-times`` also
writes a ``path`` line for every bus of a stage: the worst full-block path
through the stage's own pins, cut into the parts that lie in each unit or
stage, with the arrival at which each part ends. Its slack is that of paths
through the stage pin, not of the whole net, and the delivery budgets use
it. A bus whose pins lie on no timed path gets ``none`` (in the runs so far
``p1_pointer`` of the history stage and three write buses of the TAGE
stage, whose pins are named through its neighbours), and only its net's
figures count. The parts are named by the top-level instance, so the L1I shows as its
submodules (``u_icache.u_f2``, ``u_icache.u_refill``), which are one layout
run and one part here.

Many delivery paths cross two or more stage or unit edges in one cycle, for
example from D2's straddle source through D1's successor compare back into
D2, or from the FTQ's D2 read through D2's exit check into the instruction
buffer. Such a chain is budgeted as a whole:

* The chain's slack, less one wire allowance for every edge it crosses, is
  shared among its parts in proportion to their logic, which is the span of
  full-block arrival that each part takes.
* The time of each edge is its full-block arrival plus the shares and
  allowances of the parts before it, rounded to 10 ps.
* An edge that already has a split time (the FTQ's D2 read at 1,000 ps and
  partial flush at 1,100 ps) keeps it. The chain is shared from that edge
  on, and the margin and allowance given there come off its slack.
* A chain that does not fit has negative shares, so each stage run fails on
  it by its own share until the RTL changes. These chains are listed below.

A port takes its time from the worst path through it, a chain or a single
edge. The block ports (``rst``, ``m_dec_*``) keep 40% and 5%. D2 gets no
budgets while it is being split into submodules, so its side of each chain
appears here only as the time its neighbours leave it. D1's
``ftq_flush_all`` is the delivery unit's own register, so its stage time
replaces the FTQ's 1,300 ps that the port name would pick up.

.. list-table::
   :header-rows: 1

   * - ports
     - path
     - edges
     - time (ps)
     - arrival (ps)
     - slack (ps)
   * - ``ic_pkt_ptr``, ``ic_pkt_start``
     - L1I to D1
     - 1
     - 300
     - 149.5
     - 2,191.1
   * - ``ic_pkt_data``
     - L1I to D1
     - 1
     - 1,350
     - 1,168.7
     - 1,364.2
   * - ``ic_pkt_fault_lo``, ``ic_pkt_fault_hi``
     - L1I to D1, from the PMP check
     - 1
     - 1,950
     - 1,793.9
     - 743.3
   * - ``ic_pkt_valid``
     - fence monitor to L1I to D1
     - 2
     - 2,000
     - 1,366.0
     - 1,067.5
   * - ``ftq_flush_all``
     - delivery register to D1 to D2
     - 2
     - 550
     - 122.5
     - 2,124.5
   * - ``ftq_partial_flush``, ``ftq_partial_flush_ptr``
     - FTQ to D1 to D2
     - 2
     - 1,100 (the FTQ's)
     - 839.3
     - 1,117.8
   * - ``d2_hold``
     - D2 to D1 to L1I
     - 2
     - 140
     - 102.1
     - 1,130.3
   * - ``straddle_parcel``, then ``d1_rec_target``
     - D2 to D1 to D2
     - 2
     - 470, 2,240
     - 320.1, 1,352.5
     - 1,176.0
   * - ``straddle_ptr``, ``straddle_valid``
     - D2 to D1 to D2
     - 2
     - 930, 960
     - 329.3
     - 1,879.4
   * - ``straddle_end``, then ``d1_succ``
     - D2 to D1 to D2
     - 2
     - 1,650, 2,250
     - 1,207.4, 1,453.3
     - 1,074.8
   * - ``d1_rec_inst``, ``d1_rec_cfi``
     - D2 to D1 to D2 (the straddler)
     - 2
     - 2,220, 2,160
     - 861.7
     - 1,680.9
   * - ``d2_ready``, then ``dl_pkt_ready``
     - D2 to FTQ to D2 to D1 to L1I
     - 4
     - 1,470, 1,830
     - 1,064.4, 1,287.8
     - 146.3, does not fit
   * - ``d2_correct``, then ``d1_keep``
     - D2 to FTQ to D2 to D1 to D2
     - 4
     - 1,830, 2,140
     - 1,414.0, 1,493.3
     - 827.4, does not fit
   * - other D1 outputs
     - D1 to D2's block register
     - 1
     - 300 to 1,800
     - 108.3 to 1,645.2
     - 897.4
   * - ``flush``
     - delivery register to the buffer
     - 1
     - 300
     - 122.5
     - 2,345.7
   * - ``in_ftq_idx``, ``in_offset``
     - D2 to the buffer
     - 1
     - 350, 650
     - 162.1, 488.1
     - 1,906.9
   * - ``in_inst``, ``in_rvc``, ``in_raw``, ``in_cfi``, ``in_pc``, ``in_fault``, ``in_fault_upper``
     - D2's lane select to the buffer
     - 1
     - 900 to 950
     - 759.4
     - 1,606.5
   * - ``in_write``
     - buffer to D2 to buffer
     - 2
     - 1,240
     - 306.5
     - 1,941.9
   * - ``space_ok``
     - buffer to D2 to D1 to L1I
     - 3
     - 260
     - 265.5
     - 769.5, does not fit
   * - ``in_count``
     - D2 to FTQ to D2 to buffer
     - 3
     - 2,050
     - 1,544.5
     - 711.5, does not fit
   * - ``in_pred_taken``, ``in_pred_target``
     - D2 to FTQ to D2 to buffer
     - 3
     - 2,120, 2,130
     - 1,580.9
     - 793.7, does not fit
   * - ``empty``
     - buffer to the fence monitor's counters
     - 1
     - 550
     - 398.1
     - 2,125.8

These chains do not fit with an allowance on every edge. Each is given with
its full-block arrivals, its slack and the amount by which it is short:

* ``d2_ready`` to ``dl_pkt_ready``: D2's pointer register (115.0 ps), the
  FTQ's D2 read (``ftq_d2_offset``, 583.8 ps), D2's ready (1,064.4 ps), D1's
  packet ready (1,287.8 ps), then the L1I's F2 and miss unit into
  ``park_seen_free_reg`` (2,450.1 ps). Slack 146.3 ps, short by 1,051.1 ps,
  of which D1's share is 125.8 ps.
* ``d2_correct`` to ``d1_keep``: the same read (``ftq_d2_target``,
  579.0 ps), D2's exit check (1,414.0 ps), D1's keep (1,493.3 ps), then D2's
  load into its block register (1,757.2 ps). Slack 827.4 ps, short by
  374.8 ps, of which D1's share is 25.2 ps.
* ``in_count``: the same read, D2's lane count from the exit offset
  (1,544.5 ps), then the buffer's count and tail (1,873.6 ps). Slack
  711.5 ps, short by 225.5 ps, of which the buffer's share is 57.5 ps.
* ``in_pred_target`` and ``in_pred_taken``: the same read, D2's exit target
  and lane select (1,580.9 and 1,532.1 ps), then the buffer's entries
  (1,790.8 and 1,753.6 ps). Slack 793.7 and 830.9 ps, short by 147.6 and 110.4 ps, of
  which the buffer's shares are 26.6 and 21.1 ps.
* ``space_ok``: the buffer's room test (265.5 ps), D2's ready (441.1 ps),
  D1's packet ready (664.5 ps), then the L1I into ``park_seen_free_reg``
  (1,826.8 ps). Slack 769.5 ps across three edges, short by 11.7 ps.

Four of the five follow the FTQ's D2 read. Its split time of 1,000 ps was
set on the assumption that the record only reaches D2's registers, but the
exit offset and target also pass D2's exit check into D1, the L1I and the
buffer in the same cycle. The read itself gets 439.6 ps between
``dl_d2_ptr`` at 300 ps and the fields at 1,000 ps, where it took 468.8 ps
in the full block. The L1I's own run keeps the generic 40% on
``dl_pkt_ready`` and the ``ic_pkt_*`` outputs. It therefore does not see
the ready chain, and it requires the fault outputs by 1,562.4 ps, where the
full block has them at 1,793.9 ps.

We synthesized both stages alone at full size (``make pnr-synth-dmi_ibuf``
and ``make pnr-synth-dmi_d1``, one after the other) and timed them before
placement with these budgets (``make pnr-synth-timing-dmi_ibuf`` and ``make
pnr-synth-timing-dmi_d1``):

.. list-table::
   :header-rows: 1

   * - stage
     - cells
     - WC setup (ps)
     - failing endpoints
     - worst path
   * - ``dmi_d1``
     - 20,143
     - -124.3
     - 13
     - ``d2_ready`` to ``dl_pkt_ready``
   * - ``dmi_ibuf``
     - 72,639
     - -115.1
     - 3,237
     - ``in_count[1]`` to ``count_reg[5]``

In D1 the ready chain fails by about its share. The other 12 failing
endpoints are bits 52 to 63 of the straddler's PC in ``d1_rec_pc`` (worst
-92.9 ps, bit 55). D1's own synthesis builds ``start - 2`` as a borrow
chain of OR gates from ``start_reg``, which reaches the output at
1,120.9 ps where the full block has every ``d1_rec_pc`` bit by 797.7 ps, so
it misses its 950 ps time. The correction chain meets with +4.9 ps, and
the next worst is the successor compare (``straddle_end`` to ``d1_succ``,
+70.9 ps). In the
buffer every failing endpoint is on ``in_count``, ``in_pred_target`` or
``in_pred_taken`` (-115.1, -98.3 and -85.8 ps), and the worst path off
those chains is the room test (+63.4 ps). An input that ends in a register
loses the 78 ps source latency of ``unit_clock`` against the ideal clock
before placement, which the stage's own clock tree gives back after the
clock tree step, so these three are that much worse here than their
shares. At 72,639 cells the buffer at full size is past the 40,000 cells
that route in about an hour, so its layout needs a smaller ``DEPTH``,
which its stage run does not yet set. Neither stage was placed.

D2 to D1 crossings
""""""""""""""""""

Two D2 outputs into D1 have less full-block slack on their nets than one
wire allowance: ``d2_hold`` (64.9 ps) and ``d2_ready`` (146.3 ps). We traced
both with OpenSTA on the netlist of ``55193d0``. Neither is a path that ends
in D1.

``d2_hold`` is D2's correction valid register (``pdr_valid_reg``), which
also drives ``dl_pdr_valid``. The 64.9 ps path leaves that register at
91.1 ps, takes the predecode redirect through the FTQ's arbitration
(397.8 ps) into F2's flush compare and lookup (936.0 ps), then the miss
unit's allocation, beat and MSHR logic and the refill free mask into
``u_park.park_seen_free_reg`` (2,531.4 ps). That is the L1I chain that
misses the clock, entered from the predecode redirect, whose partial flush
reaches F2 in the redirect's own cycle by design. Through D1 the same
register has 1,130.3 ps of slack. It passes D1's packet ready
(``pkt_ready``, 303.8 ps) into the L1I, where ``dl_pkt_ready`` moves F2 and
the miss unit into the same park register (1,466.1 ps). Into D1's own
registers it has 2,214.1 ps.

``d2_ready`` starts at D2's pointer register (``dl_d2_ptr``, 115.0 ps),
reads the exit offset from the FTQ (583.8 ps), compares it with the ninth
item's end for ``need_second_predicted``, and leaves D2 at 1,064.4 ps. D1
turns it into ``dl_pkt_ready`` (1,287.8 ps), and the L1I takes that through
F2 and the miss unit into ``park_seen_free_reg`` (2,450.1 ps). The crossing
from D2 into D1 is one of four edges of that cycle. Into D1's own registers
(the payload enables) the path has 1,239.4 ps, which leaves 302.4 ps after
the FTQ's split time and one allowance.

On their way through D1, both reach the L1I only by D1's combinational
packet ready. An RTL change in D1 alone takes them off the same cycle, and
we have not made it:

* D1 gets a one-entry skid register beside its packet register (pointer,
  start, data and faults, 331 flops) and a register ``hold_reg`` that takes
  ``d2_correct || d2_hold``.
* ``dl_pkt_ready`` becomes ``!skid_valid_reg && !hold_reg``, from registers.
  A packet that arrives while the packet register cannot move into D2 goes
  into the skid, and the packet register loads from the skid ahead of the
  port.
* The skid entry is checked against the same flushes as the packet register
  and dropped with it on ``d2_correct``. The flush of every block also
  clears ``hold_reg``, so the first block after a backend redirect waits no
  extra cycle.
* ``d2_ready``, ``d2_hold`` and ``d2_correct`` then end in D1's registers,
  and the L1I sees ``dl_pkt_ready`` from a register.

No cycle is added while packets stream, because the skid stays empty. After
a stall that filled the skid, and after a correction, the ready rises one
cycle later than it does now. The delivery checker's rule
that no packet is accepted while a correction waits still holds. The
packet accepted in the correcting cycle is dropped as it is now. The
``d2_correct`` to ``d1_keep`` chain also needs D2 to mask its own load with
its correction instead of reading it back through ``d1_keep``, a change to
D2 that is left to its split.

The ports between the two halves of D2 keep the 40% delays of other unit
ports, and two groups of them carry paths that cross the halves in one
cycle. Neither has been traced in a full-block run, so no split time is set
for them yet, and the halves are not laid out on these delays:

* ``block_load`` is D1's ``d1_keep`` and D2's ready. ``d1_keep`` follows the
  correction decision (``d2_correct``), which starts at the FTQ exit read
  (``ftq_d2_*`` at 1,000 ps), and ``block_load`` then enables the 1,921
  instruction field registers of ``dmi_d2_lanes``. The same path already
  crosses between the D1 and D2 runs on ``d2_correct`` and ``d1_keep`` with
  40% on each side.
* ``lane_slot`` and ``lane_is_fault`` leave registers through the path and
  item selects, and ``dmi_d2_lanes`` uses them to select the lane fields
  that go to the buffer and the decode register's bypass. With 40% on both
  of its sides that select has about 520 ps.

Layout results
~~~~~~~~~~~~~~

The runs were made on a machine shared with synthesis runs and test builds
(load average 7 to 41 on 8 cores), so their step times are not the flow's
own. Each row was measured by ``make pnr-<unit>`` and printed by ``make
pnr-summary``, which fails every unit that has not reached its report. The
commit is that of the tree the run used. The runs from ``089b0b5`` to
``c0f0f6b`` have the RTL of ``e026fed`` and differ only in their
constraints.

.. list-table::
   :header-rows: 1

   * - unit, parameters
     - commit
     - cells
     - cell area (um2)
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - unrouted nets
     - DRC
     - result
   * - ``dmi_fence_mon``, full size
     - not recorded
     - 4,008
     - 590.0
     - 157.0 / 19.6
     - 360.9 / 12.6
     - 0
     - 0
     - passes, with the constraints before ``unit_clock``
   * - ``dmi_itlb``, 16 entries
     - e7ed905
     - 14,165
     - 2,074.4
     - 3.3 / 25.6
     - 74.5 / 36.0
     - 0
     - 0
     - passes (3.01 h, 5.5 GB peak)
   * - ``dmi_ic_events``, variant F
     - c0f0f6b
     - 17,247 after synthesis
     -
     - +206.6 / met, estimated after global routing
     -
     -
     -
     - stopped in detailed routing, third run
   * - ``dmi_prefetch``, full size, variant B
     - b70d51a
     - 17,467 after synthesis
     -
     - -36.3 / -123.1 in the clock tree step
     -
     -
     -
     - stopped twice in the clock tree step's hold repair
   * - ``dmi_ftq``, 16 entries
     - cc983aa
     - 41,255 after synthesis
     -
     - -182.4 / met, estimated after global routing
     -
     -
     -
     - first attempt, stopped 40% into detailed routing's first pass (2,278 violations)
   * - ``dmi_ftq``, 16 entries
     - af816e7
     - 41,255 after synthesis
     -
     - -104.4 / +34.1, estimated after global routing
     -
     -
     -
     - second attempt, fails setup; detailed routing stopped 40% into its first pass (2,160 violations)
   * - ``dmi_ubtb``, full size
     - cc983aa
     - 36,664 after synthesis
     -
     - -295.2 in the clock tree step's setup repair
     -
     -
     -
     - first attempt, generic unit port delays, stopped in the clock tree step
   * - ``dmi_ubtb``, full size
     - f5f0573
     - 36,664 after synthesis
     -
     - -32.9 / met after the clock tree step
     -
     -
     -
     - second attempt, with the stage budgets; fails setup, stopped before global routing
   * - ``dmi_ittage``, full size
     - f5f0573
     - 3,952 after synthesis
     -
     - -312.4 / -256.5 in the clock tree step
     -
     -
     -
     - first attempt, stopped in the clock tree step's hold repair at its buffer limit
   * - ``dmi_bpu_hist``, full size
     - f5f0573
     - 36,860 after synthesis
     -
     - -278.9 / met after the clock tree step
     -
     -
     -
     - first attempt, fails setup, stopped in global routing at about -290
   * - ``dmi_ras``, full size
     - cc983aa
     - 24,692 after synthesis
     -
     - +40.2 / +37.9
     - +308.6 / +37.6
     - 0
     - 0
     - first attempt, generic unit port delays; passes (24,249 cells, 3,394.8 um2, 3.62 h over two sittings, 8.5 GB peak)
   * - ``dmi_icache``, variant B, 4 MSHRs, a cap of 3, 4 prefetch buffer lines
     - af816e7
     - 137,586 after synthesis
     -
     -
     -
     -
     -
     - first attempt, stopped in detailed placement
   * - ``dmi_d2``, full size
     - cf613f0
     - 54,002 after synthesis
     -
     -
     -
     -
     -
     - synthesized by ``make pnr-synth-dmi_d2`` before D2 was split, layout not started
   * - ``dmi_d2_exit``, full size
     - c0e206d
     - 18,678 after synthesis
     -
     -
     -
     -
     -
     - synthesized by ``make pnr-synth-dmi_d2_exit``, layout not started
   * - ``dmi_d2_lanes``, full size
     - c0e206d
     - 31,477 after synthesis
     -
     -
     -
     -
     -
     - synthesized by ``make pnr-synth-dmi_d2_lanes``, layout not started

``dmi_d1``, ``dmi_ibuf``, the two halves of D2 and the TAGE and training
stages were not laid out. D1 and the instruction buffer were synthesized
and timed alone before placement with their stage budgets (see the stage
budgets above).

The third ``dmi_itlb`` run (``e7ed905``, 16 entries, 14,083 cells after
synthesis) met setup from its floorplan on: +61.8 ps after the floorplan,
-29.7 ps after placement and +2.3 ps after the clock tree step's repair,
all at WC on estimated parasitics. The worst path is the lookup valid
(``ic_tlb_valid``) through the fault gating to ``tlb_fault``, which has
140 ps between the two split times. The clock tree step found 576 hold
endpoints and added 140 buffers. Global routing left no overflow, no setup
or hold violation, and a worst WC setup slack of +0.7 ps on the same path.
Detailed routing ended with no violation after five passes (4,454, 684,
539 and 12 violations after the first four). On the extracted
parasitics the worst setup path is still ``ic_tlb_valid`` to ``tlb_hit``
(+3.3 ps at WC, +74.5 ps at BC), and the worst hold slack is +25.6 ps at
WC and +36.0 ps at BC. The lookup from the address (``ic_tlb_vaddr`` to
``tlb_ppn``) is not the worst path at either corner. The ITLB's two files
are therefore placed and routed.

The third ``dmi_ic_events`` run (``c0f0f6b``, variant F, 17,247 cells
after synthesis, 30% utilization) met setup at +271.6 ps after its clock
tree step, which found 86 hold endpoints and added 175 buffers. Global
routing left no overflow, no setup or hold violation, and a worst WC setup
slack of +206.6 ps on estimated parasitics. With a load average of 20 to
29 on the machine, its router was 10% through the first pass after eight
minutes, and it was stopped there so that the ITLB run could finish, because
it could not have finished in the layout time left.


Runs with the stage budgets
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The second ``dmi_ftq`` attempt (``af816e7``) gave the partial flush its
time of 1,100 ps. The feed-through that failed the first attempt is gone.
After detailed placement setup failed by 143.5 ps, and the clock tree
step's repair ended at -134.3 ps on ``ftq_fetch_ptr[3]``, a register output
with a time of 300 ps. The FTQ's clock tree reaches that flop 324.4 ps
after the clock pin at WC, so the output leaves at 512.3 ps against 378.0 ps
required from the virtual clock's 78 ps. Global routing found 423 setup
endpoints and ended at -104.4 ps WC (total -12,296.2 ps), worst from
``dl_pdr_target[54]`` to ``ftq_f0_read_start[54]``, with hold met
(+34.1 ps). Detailed routing was 40% into its first pass with 2,160 violations when it was stopped. This is the FTQ's second attempt, so it is
listed as missed with this figure.

The second ``dmi_ubtb`` attempt (``f5f0573``) had the stage budgets. Setup
after detailed placement improved from -625.4 to -172.6 ps (``upd_start``
to ``target_reg``), and the clock tree step's setup repair ended at
-32.9 ps on 70 endpoints (``lookup_count[1]``). Its hold repair found 5,466
endpoints, the update inputs into the target and tag registers. It repaired every one of them, and the run was stopped after the clock tree step with setup at -32.9 ps on 70 endpoints. This is the micro BTB's second attempt, so it is listed as missed with this figure.

The first ``dmi_ittage`` run (``f5f0573``, 3,952 cells) failed setup by
359.6 ps after detailed placement, and the clock tree step's repair ended
at -312.4 ps on ``p3_meta[159]``, the tables' read data across a die that
the macros make large. Its hold repair found 1,108 endpoints, worst
-325.2 ps at the macros' write data inputs, which take the write port
inputs with no logic between, and it stopped at the flow's buffer limit
after 1,330 buffers at -256.5 ps.

The first ``dmi_bpu_hist`` run (``f5f0573``, 36,860 cells) failed setup by
348.9 ps after detailed placement, from the correction input (1,760 ps with
its allowance) into the history buffer, and the clock tree step's repair
stood at -283 ps on the fold outputs (350 endpoints). The worst path runs from ``restore_count`` (960.4 ps with its allowance) to ``tage_folds`` (required by 1,100 ps), a pass-through that the stage budgets did not give the margin of two edges. Hold was met after 1,144 buffers. Global routing was repairing at about -290 ps when the run was stopped.

The first ``dmi_ras`` run used the RTL of ``cc983aa``, which is the return
stack's RTL on this tree, and the generic unit port delays, because it was
started before the stage budgets. Its ports are timed looser than the full
block on the inputs (``spec_cancel`` arrives at 1,912.9 ps in the full
block, against 1,041.6 ps here) and tighter on the ``drop`` output
(2,059.7 ps in the full block). Global routing met setup at WC with
+13.8 ps. Detailed routing ended with no violation after its passes (5,877, 594 and 257 violations after the first three), and on the extracted parasitics the return stack meets setup and hold at both corners: +40.2 and +37.9 ps at WC and +308.6 and +37.6 ps at BC, worst setup from ``restore_valid`` to ``drop`` and worst hold from ``spec_addr[51]`` into ``node_addr``. The return stack's file is therefore placed and routed, on the generic unit port delays.

The first ``dmi_icache`` run (``af816e7``) has 137,586 cells at its reduced
size, more than three times the 40,000-cell guide, and its synthesis alone
took about 80 minutes on the loaded machine. It was in detailed placement when it was stopped. The L1I has
to be laid out by its submodules, as the delivery and prediction units are.

Every one of these runs meets the same limit of the unit port constraints.
The virtual clock has one latency of 78 ps, while a unit's own tree is
deeper (the FTQ's reaches the fetch pointer 324.4 ps after the clock pin at
WC). A register output then loses the difference against its split time
(the FTQ's pointers), and an input into a register or macro with a zero
minimum delay needs the difference in hold buffers (the micro BTB, ITTAGE
and the prefetch engine). In the full block both ends of such a path sit behind one
tree. The next round should time each unit's ports against a virtual clock
with the unit's own insertion delay, taken from its clock tree step, so
that the split times keep their meaning as times after the far side's
flop clock.

Earlier runs
^^^^^^^^^^^^

The first ``dmi_ic_events`` run (commit ``e3dfdfc``, with the unit ports
against the ideal clock) met setup and hold through global routing. Its
clock tree step found 119 hold endpoints and added 374 buffers, and global
routing left no overflow, with a worst setup slack of +386.0 ps on
estimated parasitics. Detailed routing was still converging when the run
was stopped (in its fourth optimization pass, with 6,251, 1,018 and 810
violations left after the first three). A second run (``089b0b5``, with the
latency as source latency but still 78 ps early and 161 ps late, and no
split for the mark reads) was stopped after its clock tree step, which
ended at -202.8 ps WC setup (2,317.8 ps total) on ``pf_set`` to
``pf_marks``. That path reads the prefetched marks for the engine's set
and returns them to the miss unit in the same cycle, and the 83 ps between
the two latencies was part of the loss. It showed that the source latency
survives the clock tree step: ``4_cts.sdc`` keeps both latencies, and the
step's report times the unit ports from 78 ps and 161 ps of propagated
clock network delay.

The second ``dmi_prefetch`` run (``b70d51a``) stopped in the clock tree
step as described under the port constraints. Before its hold repair, its
setup repair left 7 endpoints failing at WC, the worst by 36.3 ps, all on
``pf_rd_ptr``, whose round trip then had no split budget. The engine has
not been run again on the source latency and the new split budgets, for
lack of layout time, so it stays listed with that figure.

The first ``dmi_itlb`` run (``b70d51a``) failed setup from its floorplan
on, with 141 failing lookup outputs (``tlb_ppn`` and ``pf_tlb_ppn``), the
worst at -464.0 ps in the clock tree step. It was stopped after 1,420
iterations of setup repair that made no progress. A second run on the
split budgets with the 78/161 ps latencies (``3176ff6``) was stopped after its floorplan
(-67.5 ps on ``ic_tlb_valid`` to ``tlb_hit``, 74 ps of logic against a
budget that the 83 ps between the two latencies had cut to 7 ps), and
restarted on the single latency.

Of the planned runs, only ``dmi_fence_mon`` and ``dmi_itlb`` have been routed, so only their four files
have been placed and routed so far.

Gate-level simulation
---------------------

Two targets run the netlist of ``make synth`` (``1_2_yosys.v`` of the
synthesis results, or ``GL_NETLIST``) with the ASAP7 cell models of the
platform's ``verilog/stdcell`` folder and our own models of the RAM macros
in ``dv/gl``. There is one model per macro type the block uses, with the
macro's port names. The fakeram models have one port, a registered read and
no write mask, and the fakeregfile model has one read and one write port
with a mask, as the Liberty views have. A write returns no read data, and
an unknown enable or address makes the read data and every row it could
write unknown. Neither target is part of CI. ``GL_VARIANT`` must match the
variant of the netlist.

* ``make gl-program`` builds the top-level testbench in Verilator with the
  netlist in place of the testbench's behavioural IFU and runs one program
  (``GL_PROGRAM``, default ``callgraph``, for ``GL_INSTR`` instructions).
  The backend model checks every delivered instruction as in the RTL
  tests. The bound checkers and the prediction model need the RTL's
  internal signals, so they do not run. Verilator cannot run the UDP tables
  of the library's flops, so ``dv/gl`` has a flop model of its own for
  Verilator, next to the platform's ``dff.v``. The model is compiled
  without C++ optimization, which builds about ten times faster here.
* ``make gl-reset`` builds ``dv/gl/tb_gl_reset.v`` in Icarus with the
  library's own flop models. No flop, macro row or read port has an initial
  value. Inputs are driven from time 0, with every valid low and every ready
  high, and reset is held for 2 cycles. In every reset cycle the decode
  valid, ARVALID, RREADY, the L2 TLB request valid, the hint valid and the
  redirect, commit, fence and register request readies and the register
  response valid must be low. In the 16 cycles after reset they must be
  known, and the boot fetch must present its AR with a known ID, address,
  length and burst.
* ``make gl-macros`` checks the macro models: the RTL with the macro view of
  the RAM wrappers runs one program with every checker and the prediction
  model.

``GL_VERILATOR`` names the Verilator that builds ``gl-program`` (by default
the one of the other targets). Verilator 5.052 does not finish on the full
netlist. Its inlining decision counts all instances of a cell's type once for
every instance, about 2.9e10 steps for the 620,000 cells of the block, and
that loop was still running after 25 minutes. At the 2.5 million steps a
second we sampled, the loop alone would take over three hours. Turning off
gate optimization (``-fno-gate``) does not avoid it, and keeping the library
cells as instances (``no_inline``) moves the same count into the scoping
pass, where we stopped it after 17 minutes. Verilator 5.032, the Debian
package, has the earlier inliner, and we build the netlist with it.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gl-macros`` passed (variant F, ``callgraph``, 2,000 instructions in
6,573 cycles, no prediction model mismatch), the same cycle count as the
RTL with the behavioural RAM models.

``make gl-reset`` and ``make gl-program`` ran on the variant F netlist of the
full block that ``make synth`` wrote for the design at commit ``eb3e159``
(``GL_NETLIST`` pointing at a copy, ``GL_VARIANT=0``, and for
``gl-program`` ``GL_VERILATOR`` naming the Debian package's ``verilator``). Since that commit the
RTL has changed in the P2 target of a far indirect slot, the PMP and PMA
count parameters and the prefetch engine. The ports of ``dmi_ifu`` are the
same, so the harness runs the netlist unchanged, but these runs say nothing
about the later changes. Times are wall-clock on the shared machine, with
synthesis and layout runs beside them, and peak memory is the resident set
of the largest process.

.. list-table::
   :header-rows: 1

   * - target
     - step
     - wall time
     - peak resident set
     - result
   * - ``make gl-reset`` (Icarus 13)
     - build
     - 161 s
     - 6,250,340 KB
     -
   * -
     - run, 2 reset cycles and 16 after
     - 134 s
     - 2,219,000 KB
     - PASS
   * - ``make gl-reset``, variant B netlist
     - build
     - 116 s
     - 6,880,292 KB
     -
   * -
     - run, 2 reset cycles and 16 after
     - 86 s
     - 2,450,624 KB
     - PASS
   * - ``make gl-program`` (Verilator 5.032)
     - build, 2 jobs
     - 1,656 s
     - 9,003,892 KB
     -
   * -
     - run, ``callgraph``, 2,000 instructions
     - 45 s
     - 48,908 KB
     - PASS, 6,585 cycles

In ``gl-reset`` every control output was low in both reset cycles and known
in the 16 cycles after, and the boot fetch presented its AR (ID 0, address
``0x8000_0000``) in cycle 2 of the testbench's count after reset. An earlier
run without the AR check also passed, in 119 s and 89 s. We also ran
``gl-reset`` on the variant B netlist of the same synthesis round, whose
design commit is not recorded with it. It passed with the same first AR, and
its hint valid was low in reset and known after it.

In ``gl-program`` the backend model checked all 2,000 delivered instructions,
and the worst of the 51 qualified redirects reached decode in 5 cycles. The
build spent about 10 minutes in Verilator, which sets the peak memory, and
17 minutes compiling 321 files. The run gives port signature
``04e66a36c04dbfcf``, a hash of every decode transfer and AR with its cycle.
We built the RTL of commit ``eb3e159`` with the same command line, the RTL
file list in place of the netlist and cells, under Verilator 5.032. It gives
the same signature and 6,585 cycles, so on this program the netlist matches
its RTL cycle for cycle at those ports. Under Verilator 5.052 the RTL of that
commit takes 6,573 cycles with the same seed (``make test-top_callgraph
TOP_INSTR=2000`` at that commit), as the current RTL does in ``gl-macros``.
We did not trace which part of the testbench runs differently under the two
releases.

Because the build peaks at about 9 GB, it should not run beside synthesis or
layout on a 23 GB machine.

Runs on the netlists of commit 55193d0
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We ran the same targets on the netlists of the second run of the backend
redirect timing change (commit ``55193d0``). The RTL after that commit
differs from it only in the override flush pointer reset described below.

.. list-table::
   :header-rows: 1

   * - target
     - step
     - wall time
     - peak resident set
     - result
   * - ``make gl-reset``, variant F
     - build, run
     - 97 s, 90 s
     - 6.4 GB (build)
     - PASS
   * - ``make gl-reset``, variant B
     - build
     - 296 s
     - 7,043,604 KB
     -
   * -
     - run, 2 reset cycles and 16 after
     - 269 s
     - 2,503,820 KB
     - FAIL, 19 errors
   * - ``make gl-program`` (Verilator 5.032), variant F
     - build, 2 jobs
     - about 3,600 s
     - 9,086,036 KB
     -
   * -
     - run, ``callgraph``, 2,000 instructions
     - 102 s
     - 50,588 KB
     - PASS, 6,585 cycles

``gl-program`` gave the same port signature (``04e66a36c04dbfcf``), cycle
count and worst redirect latency (5 cycles, 51 qualified redirects) as the
netlist of commit ``eb3e159``. Its build spent 24 minutes in Verilator and
36 minutes compiling, both slowed by the layout runs beside it. Because the
idle Verilator process kept its 9 GB through the compile while the machine
ran out of memory, we stopped that process once the C++ was written and let
its compile finish, so the build time and peak come from the log times and
from the process list, not from ``/usr/bin/time``.

In ``gl-reset`` on the variant B netlist, ``m_axi_arvalid`` turns unknown 8
cycles after reset, ``m_dec_valid`` 10 and ``s_redirect_ready`` 11 cycles
after. The unknown comes from the FTQ's ``override_flush_ptr_reg``, which
had no reset and is loaded only by an override, so it stays unknown in this
testbench. The partial flush pointer carries it to the fetch buffer. With
the flush valid low it cannot change the buffer's flush search, but the
variant B netlist of that search joins pointer bits with their own inverses
(for example ``p | !p`` for bit 5), which the cell models leave unknown. Three
cycles after reset, with the buffer full, ``read_flushed`` turns unknown,
and one cycle later the buffer's head, tail and read pointers. From there
the unknown reaches the F0 handshake, the miss unit's AR and delivery. We
found the unit by running the RTL with units of the netlist in place of
their RTL, alone and in groups, which gave the failure only with both the
fetch buffer and the refill unit (which holds the miss unit) from the
netlist. With the RTL refill unit the unknown buffer pointers do not reach
the ports, because Icarus takes the else branch of an RTL ``if`` on an
unknown condition. The fetch buffer netlist alone, driven with the inputs of
this run, gives the same known outputs for each of the 128 known pointer
values and an unknown count only for the unknown pointer. The variant F
netlist of the same unit and the RTL give known outputs with the unknown
pointer.

The register now has a synchronous reset, and the FTQ checker asserts that
the partial flush pointer leaves reset at zero. We did not synthesize the
changed RTL. In a copy of the reset testbench that forces the D inputs of
the seven pointer flops of the same variant B netlist low during reset, as
the new reset does, ``gl-reset`` passes for 16 cycles and for 64 cycles
after reset, with the boot fetch's AR in cycle 2.

When the boot address has no executable PMA region, the RTL from an unknown
state drives ``m_dec_valid`` unknown 10 cycles after reset in Icarus. The
faulting block carries the unwritten L1I data into D1, whose item count,
and the decode valid behind it, depend on those bits. ``make gl-reset``
gives the block an executable boot region, so it does not test this case.

Not run
-------

* ``make pnr`` to the end on ``dmi_prefetch`` and ``dmi_itlb``, and the
  layouts of ``dmi_icache``, ``dmi_ftq``, ``dmi_deliver`` and ``dmi_bpu``.
* ``make gl-reset`` and ``make gl-program`` on a netlist of the current
  design. The runs above used the netlists of commit ``55193d0``, and the
  override flush pointer reset that came after it was checked only by
  forcing the same reset onto that netlist in a copy of the testbench.
* ``make gl-program`` on the variant B netlist. Its netlist file is about 10%
  larger than variant F's, whose build already peaked at 9 GB.
* ``make gl-program`` with Verilator 5.052 to the end.
