Synthesis and timing
====================

We synthesize the full-size IFU (``dmi_ifu`` with its default parameters)
for ASAP7 with the OpenROAD flow scripts and time the netlist at the slow
(WC) and fast (BC) corners before placement. The clock is the 384 MHz core
clock, a period of 2604 ps. The full block is far too large for the flow to
route here, so layout is done unit by unit, and stage by stage where a unit
stays too large at reduced sizes. The synthesized netlist is also simulated
at gate level. Earlier runs and their fixes are in the history of this note.

Running
-------

``make synth`` needs ``FLOW_HOME`` to point at the ``flow`` folder of an
OpenROAD flow installation with the ASAP7 platform. It runs these steps in
``build/syn`` (``build/syn_b`` with ``SYNTH_VARIANT=1``, variant B):

#. Yosys synthesis through the flow's ``synth`` step, always from a clean
   start, because the flow does not track headers or ``syn/config.mk``.
#. ``syn/timing.tcl`` in OpenROAD on the synthesized database. It reports the
   worst setup paths at every corner, counts the failing endpoints, and adds
   up cell area and macros per unit.
#. ``syn/summary.py``, which prints the summary and checks the macros and the
   inferred memories.

The last line starts with ``PASS`` only when setup is met at both corners,
the macro count of every type is as expected, and no array above 4,096 bits
is left in flops without a reason. Otherwise it starts with ``FAIL`` and
gives the worst slack of each corner. A missing or truncated report is a
failure. ``make synth-timing`` repeats steps 2 and 3 on the existing
netlist, and ``SYNTH_CORES`` (default 2) sets the flow's thread count. The
summary, the ten worst setup paths of each corner and the Yosys cell
statistics per module are written to ``synth_summary.txt``,
``synth_paths.rpt`` and ``synth_stat.txt`` in
``build/syn/reports/asap7/dmi_ifu/base``.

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
     - 1 for the full block, 0 for a unit
     - keeps the units apart, so area and paths can be given per unit
   * - ``VERILOG_DEFINES``
     - ``DMI_ASAP7_MACROS``
     - selects the macro view of the RAM wrappers
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are built as carry trees instead of chains of full-adder cells
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 16384
     - the instruction buffer and the variant B prefetch buffer stay in flops (see the arrays in flops below)
   * - ``CORNERS``
     - ``WC BC``
     - slow and fast corners, with the macro Liberty files added to both
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``MACRO_PLACE_HALO``, ``GDS_ALLOW_EMPTY``
     - 40, 0.55, 2 2, ``fake.*``
     - layout only
   * - ``POST_CTS_TCL``
     - ``syn/unit_clock.tcl``
     - layout only, moves the unit ports onto the clock tree (see the unit ports below)
   * - ``SKIP_CTS_REPAIR_TIMING``
     - 1
     - layout only, because the unit ports are retimed at the end of the clock tree step, and global routing repairs setup and hold on them

Macros
------

The single-port RAM wrapper puts every array of 4,096 bits or more into
macros, and the two-port wrapper every array above 4,096 bits. The Liberty
and LEF views that the flow reads are listed in ``DMI_MACROS`` in
``syn/config.mk``. A table shape that maps to a macro missing from that list
stops synthesis at elaboration, and one that maps to a listed macro of an
unexpected type is reported by the macro check.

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
   * - ITTAGE, 5 tables of 2 banks
     - ``fakeram_256x64``
     - 10
   * - bimodal table, 8 banks of 512 x 8 bits
     - ``fakeram_512x8``
     - 8
   * - tagged tables, 6 tables of 8 banks of 256 x 32 bits
     - ``fakeram7_256x32``
     - 48
   * - FTQ records, recovery checkpoints and training metadata
     - ``fakeregfile_64x64``
     - any

The expected counts are set in ``DMI_EXPECTED_MACROS``. The regfile count
follows the record widths, so any count is accepted. The check reads the
memories that Yosys inferred, so an array written as a flat vector or as
registers per entry is not seen by it.

Arrays in flops
~~~~~~~~~~~~~~~

Every array above 4,096 bits that is not in a macro, with the ports that
keep it in flops:

.. list-table::
   :header-rows: 1

   * - array
     - size
     - ports per cycle
   * - instruction buffer (``dmi_ibuf`` ``entry_reg``)
     - 48 x 194 bits (9,312)
     - 8 writes and 8 reads, in eight banks of six rows
   * - variant B prefetch buffer data (``dmi_pf_buffer``)
     - 32 rows of 256 bits (8,192)
     - 1 write and 3 reads, two of them in F2 in the cycle their physical addresses are known
   * - ITLB entries (``dmi_itlb`` ``g_store``, registers per entry)
     - 48 x 101 bits (4,848) and 48 valid bits
     - 3 fully associative lookups, the ``sfence.vma`` match and 1 write

The two inferred memories are named in ``DMI_FLOP_ARRAYS``. The ITLB
entries are not seen by the macro check. At exactly 4,096 bits, and so not
above the limit, sit the FTQ's start and target fields (64 x 64 bits each).

Constraints
-----------

``syn/constraint.sdc`` has one clock on ``clk`` with a period of 2604 ps.
The reset is synchronous, so every setup check ends on a flop data pin, a
macro input or an output port, and there are no recovery or removal checks.

Margins, drive and load
~~~~~~~~~~~~~~~~~~~~~~~

Sign-off keeps a margin on every check, so a run that passes at +0.1 ps
still has room for jitter and variation that the corners do not model.
Before the clock tree the clock is ideal, so the margins there also carry
an estimate of the skew that the tree will leave. ``syn/unit_clock.tcl``
sets ``dmi_clock_tree`` at the end of the clock tree step and reads the SDC
again, so global routing repairs and every later step signs off with the
values after the tree. ``make synth`` and ``make pnr-summary`` read the
uncertainty back from the constraints in force and fail when it is missing
or zero.

.. list-table::
   :header-rows: 1

   * - constraint
     - before the tree
     - after the tree
     - reason
   * - setup uncertainty
     - 100 ps
     - 50 ps
     - 30 ps of clock jitter and 20 ps for on-chip variation, plus 50 ps of skew before the tree
   * - hold uncertainty
     - 50 ps
     - 20 ps
     - 20 ps for on-chip variation, plus 30 ps of skew before the tree
   * - clock transition
     - 40 ps
     - from the tree
     - the slew of a tree's leaf buffers at an ideal clock pin
   * - input drive
     - ``BUFx4_ASAP7_75t_R``
     - the same
     - stands for the output buffer of the register on the far side
   * - reset input transition
     - 40 ps
     - the same
     - ``rst`` reaches every control register and is buffered only at placement, so a driving cell would charge the whole fan-out to one buffer before that
   * - output load
     - 4 fF
     - the same
     - about four x1 inputs with their wire

With 100 ps of setup uncertainty the required time before placement is
2,504 ps. The arrival budget of 2,350 ps below is unchanged and leaves the
rest for wires.

Block ports
~~~~~~~~~~~

Every port of the block (``rst``, ``s_*``, ``m_*`` and ``csr_*``) has a
maximum delay of 40% of the period (1041.6 ps) and a minimum delay of 5%
(130.2 ps) against the core clock, for a register on the far side. The full
block has no other port and no timing exception. A unit run keeps these
delays on the block ports it carries.

Before placement the clock is ideal and wires carry no parasitics, so the
slack of ``make synth`` is optimistic by the wire delay that placement will
add. Paths are therefore budgeted to 90% of the period before placement
(2,350 ps at WC). Hold is not checked before the clock tree exists.

Unit ports
~~~~~~~~~~

Every other port of a unit run connects two units. It keeps the 40%
maximum delay unless it has a split time, and its minimum delay is zero,
because the far side may be a flop with no logic in front of it and hold
must not be credited with delay that the block lacks.

In the full block the flops on both sides of such a port sit behind one
balanced tree, so a unit port is timed against a clock that stands for a
far-side flop in the unit's own tree:

* Before the clock tree step there is no tree on either side. The ports are
  timed against a virtual clock (``unit_clock``) with no latency, which is
  as ideal as the unit's own clock at that point.
* At the end of the clock tree step, ``syn/unit_clock.tcl`` picks the
  register clock pin with the least BC arrival (macro clock pins are left
  out, because the far side of a unit port is a flop), deletes the virtual
  clock and reads the SDC again with that pin as reference. Every unit port
  is then timed against the core clock as it arrives at that pin
  (``-reference_pin``). The SDC that the step writes carries the reference,
  so global routing repairs against it and every later step keeps it.
* The arrival at the reference pin is computed at each corner from the tree
  itself. Setup at WC therefore sees the slow tree and setup and hold at BC
  the fast one, and hold at a unit input is credited with no more delay
  than the shortest branch of the fast tree.
* ``syn/pnr_report.tcl`` signs off each corner on the extracted parasitics
  with that corner's own arrival, and writes the arrival at each corner with
  the slack.

A latency on the virtual clock cannot do this, because OpenSTA takes one
clock latency for every corner and applies a minimum and maximum pair by
launch and capture role, not by corner. The earlier single latency of 78 ps
(source latency, which the propagated clock keeps) was shallower than a
unit's own tree, so every register output lost the difference (the FTQ's
tree reaches its fetch pointer flops 324.4 ps after the clock pin at WC)
and every input into a macro or register needed it in hold buffers.

The clock tree step's own timing repair is skipped
(``SKIP_CTS_REPAIR_TIMING``), because it runs before the step's closing hook
and would repair against the virtual clock. The repair of global routing
takes its place.

Split budgets
~~~~~~~~~~~~~

A path that crosses two units in one cycle gets a split budget. Each such
port is given the time after the clock edge at which its producer must
present it. The producer's run sees an output delay of the period less that
time, and the consumer's run an input delay of that time plus a wire
allowance of 10% of the period (260.4 ps). The two SDC delays of a crossing
therefore add up to the period plus the allowance, and the two shares of
the path to the period less the allowance. A path through a unit between
two split ports gets the difference of their times less the allowance. Each
split is a timing exception in the SDC with its reason. These ports take
their times by name, in every unit that has them:

.. list-table::
   :header-rows: 1

   * - ports
     - producer to consumer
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
     - the pointer left the FTQ at 824 ps, and the FTQ's first layout at 800 ps failed by 182.4 ps on the correction pointer's feed-through
   * - ``dl_pdr_*``, ``dl_d2_ptr``
     - delivery to FTQ
     - 300
     - D2 registers
   * - ``ic_f0_ready``
     - L1I to FTQ
     - 800
     - not traced
   * - ``ctrl_*``
     - fence and monitor unit to prefetch engine
     - 300
     - control registers, which the engine's pointer select takes into ``pf_rd_ptr``
   * - ``ic_tlb_vaddr``, ``pf_tlb_vaddr``
     - L1I and prefetch engine to ITLB
     - 600
     - registers, and the L1I's increment to the next page
   * - ``tlb_ppn`` and ``pf_tlb_*`` results
     - ITLB to L1I and prefetch engine
     - 2,150
     - the lookup also starts from ``csr_satp`` at 40%, and the results go into registers behind at most an AND and a compare
   * - ``tlb_hit``, ``tlb_fault``
     - ITLB to L1I
     - 2,200
     - gated by the L1I's lookup valid in the ITLB, then loaded straight into F2's registers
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
     - the FTQ's record read, then the engine's line select into its T registers
   * - ``ftq_d2_*``
     - FTQ to delivery
     - 1,000
     - the FTQ's record read, then D2's checks into registers
   * - ``pf_set``, ``touch_set``
     - prefetch engine and F2 to the L1I event block
     - 400
     - registers, and F2's increment to the second set
   * - ``pf_marks``, ``lk_marks``
     - L1I event block to the miss unit
     - 1,900
     - the mark read, then the miss unit's victim choice into registers

The ITLB, prefetch-read, mark-read and D2-read times were set from the
registers at each end of each round trip in the RTL, not from traced
full-block paths. The L1I's lookup valid includes F1's flush compare
(``f1_named``) against the FTQ's flush, which reaches the L1I at 1,960 ps,
after the valid's own time of 1,750 ps, so the L1I's layout will fail there
until that term comes from registers.

Stage budgets
~~~~~~~~~~~~~

The stages of the prediction and delivery units see the same-cycle paths of
their unit as port paths, so their ports get split budgets from the
full-block netlist of ``make synth`` (commit ``55193d0``, variant F). ``make
pnr-port-times PNR_STAGE=<stage>`` runs ``syn/port_times.tcl`` in OpenSTA on
that netlist and writes, for every port bit of a stage, the WC arrival at
the driver of its net and the worst slack through it, and for every bus the
worst path through the stage's own pins, cut into the part that lies in
each unit or stage. A port whose net, driver or figures are not found fails
the target. The stages are found by their instance path
(``PNR_INSTANCE_<stage>`` in ``mk/synth.mk``). Synthesis flattened the
TAGE stage and the recovery stage into their parent, so TAGE's ports are
named by their neighbours' pins, and the recovery stage has no entry yet.

* A producer time is the full-block arrival plus 150 ps for placement,
  rounded up to 50 ps, and cut to the slack less the wire allowance where
  that is smaller.
* An output that its stage reaches from one of its own split inputs in the
  same cycle carries that input's margin and allowance as well (410 ps),
  because the path crosses two stage edges. This covers the micro BTB
  lookup, the history's P1 state, the table write readies and the top bit of
  ITTAGE's metadata, which compares the P3 target input. The metadata goes
  into the training queue's regfile behind no logic, so ITTAGE is given
  200 ps more there (1,300 ps) for the wire from its macros to the port.
  ITTAGE's write ready has the TAGE ready's 2,100 ps, because its bank
  compare crosses the same die.
* A delivery path that crosses two or more edges in one cycle (a chain) is
  budgeted as a whole. Its slack, less one allowance per edge, is shared
  among its parts in proportion to their logic, and each edge time is the
  full-block arrival there plus the shares and allowances before it, to
  10 ps. An edge that already has a split time keeps it, and the chain is
  shared from there. A chain that does not fit gets negative shares, so
  each stage run fails on it by its own share.

The budgets are ``dmi_stage_time`` lines in the SDC. Each names the stage
runs it applies to, both sides where a crossing lies between two stage runs
or between a stage and a unit (D1 with the L1I, D2's halves with D1 and
with the buffer, the training queue with TAGE, ITTAGE and the micro BTB), so
that its two delays add up to the period plus one allowance. A pattern that
matches no port of a named stage stops the SDC read. The ports between the
two halves of D2 (``block_load``, ``lane_slot``, ``lane_is_fault``) keep the
generic delays, because their paths have not been traced in a full-block
run. The return stack's port names carry no stage time, so its run keeps
the generic delays of its first layout.

The stage budgets from the ``55193d0`` netlist had five delivery chains that
crossed three or four edges in one cycle behind the FTQ's D2 read. The RTL
now takes them off the same cycle:

* D1 presents its own pointer and the FTQ's record goes into registers on
  D2's side (``ftq_d1_*``, 1,000 ps), so D2's exit check starts from
  registers. The buffer's target is a register in the FTQ
  (``ftq_d2_target``, 300 ps) with the one same-cycle P3 write bypassed.
* D2's ready and its correction leave registers, and ``dl_pkt_ready`` is
  formed from D1's skid entry and D2's correction register only.
* D1's straddler PC (``start - 2``) is a register loaded as the packet
  enters D1.

Before placement on the stage budgets, D1 (``make pnr-synth-timing-dmi_d1``,
22,155 cells) has +66.1 ps, D2's exit half (``make
pnr-synth-timing-dmi_d2_exit``, 18,247 cells) +143.1 ps and D2's lane half
+203.2 ps at WC. The worst D2 path is the lane count, which still follows the
FTQ's partial flush pointer in the same cycle (FTQ, D2, buffer: two edges).
The D1, D2 and buffer budgets in the SDC are those of the ``55193d0``
netlist and have not been read again from a netlist with the exit registers
(``make pnr-port-times``).

The prefetch engine's FTQ read still crosses three edges (the FTQ record
into the engine's merge and walk advance), and is described with the
engine's layout below.

Synthesis results
-----------------

Both variants were synthesized from commit ``2765a04`` (``make synth`` and
``make synth SYNTH_VARIANT=1``) with the margins above, and the current RTL
is that commit's. Both meet the clock at both corners and keep their worst
slow-corner arrival inside the 2,350 ps budget.

.. list-table::
   :header-rows: 1

   * - figure
     - variant F
     - variant B
   * - worst setup slack, WC
     - +150.4 ps (FTQ allocation pointer to ``m_tlb_req_valid``)
     - +73.4 ps (``s_redirect_idx`` to ``s_redirect_ready``)
   * - the redirect port's ready, WC
     - +153.3 ps
     - +73.4 ps
   * - worst setup slack, BC
     - +291.8 ps
     - +249.7 ps
   * - failing endpoints, WC and BC
     - 0 and 0
     - 0 and 0
   * - worst data arrival, WC
     - 2,270.8 ps (the ITLB's walk request ASID)
     - 2,310.7 ps (F2's fresh mask)
   * - cells
     - 637,685
     - 708,559
   * - macros
     - 126, every type as expected
     - 126, every type as expected

.. list-table::
   :header-rows: 1

   * - unit
     - variant F cells
     - variant B cells
   * - ``u_bpu``
     - 159,265
     - 154,972
   * - ``u_deliver``
     - 156,358
     - 155,227
   * - ``u_icache``
     - 150,639
     - 224,108
   * - ``u_ftq``
     - 104,882
     - 106,014
   * - ``u_itlb``
     - 42,964
     - 44,672
   * - ``u_prefetch``
     - 18,899
     - 19,549
   * - ``u_fence_mon``
     - 3,901
     - 3,994
   * - top
     - 777
     - 23

The redirect port's ready is one compare of the index with two FTQ
registers (the full flag and the youngest index), and it drives only
enables: the FTQ's state, F0's valid, the recovery valid, the flush of
everything, and the L1I's redirect read, write yield and F1 load. The
selects of the redirect's data, among them the L1I's read address, take the
port's valid alone. The ready's port-to-port path therefore holds the
compare and its fan-out only. The override exit leaves FTQ registers, and
its path through the undo of a second line lookup into the AR select reaches
the AXI port with 161.0 ps (F) and 137.7 ps (B) to spare.

Layout
------

``make pnr`` lays out each unit as its own top level from the same
``syn/config.mk`` and ``syn/constraint.sdc`` (``DMI_DESIGN`` names the top
module and ``DMI_TOP_PARAMS`` its parameters), synthesized flat, through
floorplan, placement, clock tree, routing and extraction. A unit under about
40,000 cells runs at full size, and a larger one at reduced sizes, so that
each routes in about an hour. The delivery and prediction units stay far
above 40,000 cells at every reduced size, so each of their stage modules is
its own top level with its module defaults, which are the sizes their unit
gives it.

``make pnr`` runs the units one at a time in ``build/pnr/<unit>`` and then
``make pnr-summary``. ``make pnr-<unit>`` runs one unit, and ``make
pnr-summary PNR_DESIGN=<unit>`` prints the summary of runs already made.
``PNR_CORES`` (default 2) sets the flow's thread count, and ``PNR_CLEAN=``
continues a unit's flow from the results in its folder. After the flow,
``syn/pnr_report.tcl`` loads the routed database with its extracted
parasitics and writes to ``pnr_summary.dat`` the reference pin of the unit
ports with its arrival at each corner, the worst setup and hold slack of
each corner, the unrouted nets and the cell area. ``syn/pnr_summary.py``
adds the router DRC count from ``5_route_drc.rpt`` and the run time and
peak memory from the step logs. It fails a unit for a missing report or an
unparsed line, unit ports left on the virtual clock, slack from estimated
instead of extracted parasitics, negative slack at either corner, an
unrouted net or a DRC violation, and ends with ``PASS`` only when every unit
passes.

``make pnr-synth-<unit>`` runs the flow's synthesis alone and prints the
cell count. ``make pnr-synth-timing-<unit>`` times that netlist before
placement against the SDC as it stands (``syn/stage_timing.tcl``), and
``make pnr-endpoints-<unit>`` prints the worst setup path into each register
group named in ``PNR_ENDPOINTS`` (``syn/endpoints.tcl``). Synthesis takes
only the clock period from the SDC, so a change of budgets needs no new
synthesis. Note that the flow copies the SDC at synthesis, while the clock
tree hook reads it from the tree again, so an SDC change made during a run
takes effect from the clock tree step on.

.. list-table::
   :header-rows: 1

   * - run
     - parameters
     - RTL files
   * - ``dmi_fence_mon``
     - full size
     - ``dmi_fence_mon``, ``dmi_event_counter``
   * - ``dmi_prefetch``
     - full size, variant B (hint port)
     - ``dmi_prefetch``, ``dmi_pf_lead``, ``dmi_pf_hint``, ``dmi_pmp_check``, ``dmi_pma_check``
   * - ``dmi_itlb``
     - 16 entries
     - ``dmi_itlb``, ``dmi_itlb_lookup``
   * - ``dmi_ftq``
     - 16 entries
     - ``dmi_ftq``, ``dmi_ram_1r1w`` (its records stay in flops at 16 entries)
   * - ``dmi_ic_events``
     - variant F
     - ``dmi_ic_events``, ``dmi_ic_mark``, ``dmi_event_backlog``
   * - ``dmi_icache``
     - variant B, 4 MSHRs, a cap of 3, 4 prefetch buffer lines
     - every other file of the L1I and the miss unit, ``dmi_ram_1rw``
   * - ``dmi_d1``
     - full size
     - ``dmi_d1``, ``dmi_predecode``, ``dmi_rvc_expand``, ``dmi_item_list``
   * - ``dmi_d2_exit``, ``dmi_d2_lanes``
     - full size
     - the two halves of D2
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
     - ``dmi_bpu_train``, ``dmi_bpu_queue``, ``dmi_bpu_tage_train``, ``dmi_ittage_train``, ``dmi_bpu_hash``, ``dmi_ram_1r1w`` on macros
   * - ``dmi_bpu_p1``, ``dmi_bpu_p3``, ``dmi_bpu_recover``
     - full size
     - P1, P3 and the recovery stage, with the micro BTB, ITTAGE and the return stack inside them (their own ports have no stage times yet)

The L1I runs as variant B so that the prefetch buffer is laid out. Its
prefetched marks are written only in variant F, so the event block that
holds them is laid out alone as variant F. Besides the top module
``dmi_ifu``, which is wiring only, five files are in no run:
``dmi_deliver`` and ``dmi_bpu``, whose own logic sits between their stages,
``dmi_d2``, which only connects its two halves, ``dmi_bpu_p2``, which has no
clock, and ``dmi_bpu_tables``, whose main BTB and bimodal tables sit beside
the TAGE and training stages. ``make
pnr-dmi_deliver`` and ``make pnr-dmi_bpu`` lay out the whole units at the
reduced sizes below, but they are not part of ``make pnr``.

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
hardly changes the cell count, and a smaller table would need a macro shape
that the PDK does not have.

Layout results
~~~~~~~~~~~~~~

Each row is the latest run of its unit, measured by ``make pnr-<unit>`` and
printed by ``make pnr-summary PNR_DESIGN=<unit>``. The runs shared the
machine with synthesis runs and test builds, so their times are not the
flow's own. A run on the current constraints has the unit ports on the
clock tree. Earlier runs had them against the virtual clock at one 78 ps
latency, or on the generic delays before the split budgets. A run is listed
as missed after two attempts on one set of constraints.

.. list-table::
   :header-rows: 1

   * - run (``make pnr-<unit>``)
     - constraints, commit
     - cells
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - result
   * - ``dmi_fence_mon``, full size
     - clock tree reference with margins, ``39cb9c6``
     - 4,187 (602.2 um2)
     - +94.7 / +26.3
     - +177.5 / +10.0
     - passes in the second attempt, every net routed, no DRC violation, 0.26 h, 3.2 GB
   * - ``dmi_prefetch``, full size, variant B
     - clock tree reference, ``a4f1751``
     - 18,421 after synthesis
     - -437.7 / not reached, estimated in global routing's repair
     -
     - first attempt, stopped: the FTQ record's chain crosses three edges (see below)
   * - ``dmi_ittage``, full size
     - clock tree reference, macros 5 um apart, ``b311efa``
     - 5,986 (670.9 um2)
     - +49.2 / +47.3
     - +199.4 / -18.5
     - missed after two attempts, every net routed, no DRC violation, 0.65 h, 8.3 GB
   * - ``dmi_itlb``, 16 entries
     - clock tree reference with margins, fetch results ungated, ``ea3e535``
     - 13,585 (2,099.8 um2)
     - +20.4 / +17.1
     - +294.0 / +8.7
     - passes in the second attempt, every net routed, no DRC violation, 0.62 h, 5.2 GB
   * - ``dmi_ras``, full size
     - generic unit delays, ``cc983aa``
     - 24,249 (3,394.8 um2)
     - +40.2 / +37.9
     - +308.6 / +37.6
     - passes, every net routed, no DRC violation, 3.62 h in two sittings, 8.5 GB
   * - ``dmi_ic_events``, variant F
     - 78 ps virtual clock, ``c0f0f6b``
     - 17,247 after synthesis
     - +206.6 / met, estimated after global routing
     -
     - unfinished, stopped 10% into detailed routing's first pass
   * - ``dmi_ftq``, 16 entries
     - 78 ps virtual clock, ``af816e7``
     - 41,255 after synthesis
     - -104.4 / +34.1, estimated after global routing
     -
     - missed after two attempts
   * - ``dmi_ubtb``, full size
     - clock tree reference, ``b311efa``
     - 36,664 after synthesis
     - -82.0 / not reached, estimated in global routing's repair
     -
     - first attempt, stopped in global routing's setup repair
   * - ``dmi_bpu_hist``, full size
     - 78 ps virtual clock, ``f5f0573``
     - 36,860 after synthesis
     - -278.9 / met after the clock tree step
     -
     - first attempt failed, stopped in global routing
   * - ``dmi_icache``, variant B, 4 MSHRs, a cap of 3, 4 prefetch buffer lines
     - 78 ps virtual clock, ``af816e7``
     - 137,586 after synthesis
     -
     -
     - stopped in detailed placement, more than three times the 40,000-cell guide

D1 and the halves of D2 were synthesized alone and timed before placement
with their stage budgets: D1 (22,155 cells) has +66.1 ps, D2's exit half
(18,247 cells) +143.1 ps and its lane half +203.2 ps at WC (``make
pnr-synth-timing-dmi_d1``, ``-dmi_d2_exit``, ``-dmi_d2_lanes``). The
instruction buffer (72,639 cells at full size) failed by 115.1 ps at WC
before the exit record registers and has not been timed since. It needs a
smaller ``DEPTH`` than its stage run sets. The TAGE, training, P1, P3 and
recovery stages were not run.

The fence and monitor unit is the check of the clock tree reference and
the margins. Its reference sink arrives at 130.8 ps at WC and 66.9 ps at BC
after routing. Its worst setup path is a control register into
``ctrl_lead_max``, which has to leave by 300 ps. Global routing found 154
hold endpoints and added 311 hold buffers. The first attempt on the margins
repaired hold to the 20 ps uncertainty alone and failed BC hold by 1.1 ps
after detailed routing (``pf_issued`` into a counter's event register), so
global routing now repairs with ``HOLD_SLACK_MARGIN`` of 10 ps beyond it.

ITTAGE's clock tree has a part for its ten macros and a part for its
registers, and the macro part reaches the macros over long unbuffered wires
(about 216 um from the last buffer to each clock pin). At the clock tree
step the macros' clock pins were 185 ps later than the fastest register at
BC (397.8 against 212.8 ps). Every macro input comes from a port with a zero
minimum delay, so each needs that skew in hold buffers at the macro's pins.
The clock tree options we tried on the same placement (macro clustering
size and diameter, buffer distance, balanced levels, a repair of long clock
wires) left the skew between 106 and 270 ps.

* The first attempt (``a4f1751``) found 706 hold endpoints in global
  routing, worst -231.5 ps at a macro's write data, repaired them to
  -53.5 ps on a chip enable and stopped when 14 of its buffers found no
  legal site. Setup stood at -52.5 ps on ``wr_ready`` after the repair, on
  the bank compare from ``lookup_start``.
* The second attempt spaced the macros 5 um apart with a 1 um blockage and
  gave ``wr_ready`` the TAGE ready's time. Global routing repaired setup to
  +14.1 ps and hold with 921 buffers on 456 endpoints. Its reference
  sink arrives at 231.4 ps at WC and 141.7 ps at BC after routing. Every
  net is routed with no DRC violation, and only BC hold fails, by 18.5 ps
  from ``wr_entry[190]`` into a macro's write data. Global routing's
  repair had ended at +0.0 ps on its estimated parasitics.

ITTAGE is listed as missed with this figure. A hold margin in global
routing's repair (``HOLD_SLACK_MARGIN``) should cover the difference to the
extracted parasitics, and a clock tree that buffers the macros' clock wires
would remove most of the hold buffers. Neither was tried.

The prefetch engine's first run on the reference (18,421 cells after
synthesis, reference sink at 203.6 ps WC and 130.4 ps BC at the clock tree
step) failed setup on a chain that cannot fit, and was stopped in global
routing's setup repair at -437.7 ps WC after 1,542 iterations on 219
endpoints, before its hold repair:

* The FTQ's record (``ftq_pf_start`` at 1,850 ps, 2,110.4 ps with its
  allowance) goes through the engine's merge compare of the block's first
  line with ``prev_line_reg`` and its line crossing into the walk's advance
  (``advance_ptr_reg``, ``pf_advance``, ``second_ptr_reg``,
  ``prev_line_reg``), about 930 ps at the clock tree step where 494 ps
  remain (-473.5 ps at the start of the repair). The record was read at the
  engine's own ``pf_rd_ptr``, which the engine selects from the FTQ's
  pointer registers, so the cycle crosses three edges (FTQ, engine, FTQ,
  engine) and needs about 2,960 ps with one allowance per edge.
* ``pf_rd_ptr`` missed its 1,200 ps by 198.0 ps from ``ctrl_pf_enable``,
  which had the generic 40% although it leaves a register of the fence and
  monitor unit. The control bits now have a split time of 300 ps.

The fix is in the engine's RTL and has not been made: the engine registers
the record it reads and advances its walk pointer by one block a cycle, and
the merge and the second line of a crossing block are taken from that
register in the next cycle, so the read cycle ends in registers as its
split time assumes. A second run on the current constraints would fail on
the same chain, so none was made.

The ITLB's first run on the margins (``f855e00``) failed WC setup by
46.4 ps from ``ic_tlb_valid[1]`` through the valid gating into
``tlb_hit[1]``, because the valid arrives from the L1I late in the cycle and
the result must leave soon after. The ITLB now gives the fetch ports'
results ungated, and the L1I gates them with its own valids where F2 and
F1's page record load them, so the valid only starts a walk inside the
ITLB. The second run (``ea3e535``) passes with its reference sink at
155.8 ps WC and 87.8 ps BC after routing. Its worst setup path runs from
``ic_tlb_valid[0]`` into the walk request registers, and global routing
added 153 hold buffers for 748 endpoints.

The micro BTB's first run on the reference (sink at 286.8 ps WC and
191.8 ps BC at the clock tree step) fails setup on its update. Global
routing's repair started at -258.6 ps on 5,899 endpoints, the entry
registers (``target_reg``, ``ctr_reg``) behind ``upd_start``: the tag match
of the update against every entry, the replacement choice and the write
enables take about 2,150 ps at the clock tree step, where the full block
had the same path about 1,420 ps after ``upd_start``. The two runs on the
78 ps virtual clock had missed by 32.9 ps after the clock tree step. The fix
is in the micro BTB's RTL and has not been made: the update's match and
replacement choice are registered a cycle ahead of the entry write, which
delays every update by one cycle, so the specification and the model must
allow it. The run was stopped at -82.0 ps after 130 iterations of the repair, because it could not pass.

The runs before the clock tree reference all met the limit of a single
virtual clock latency. A unit's own tree is deeper than 78 ps, so a
register output lost the difference against its split time (the FTQ's
pointers, -104.4 ps after global routing) and an input into a register or
macro with a zero minimum delay needed the difference in hold buffers (the
micro BTB's 5,466 hold endpoints, ITTAGE's buffer limit, the prefetch
engine's 4,136 buffers). These units have not been laid out again on the
reference. Other findings of those runs stand:

* The history stage's first run failed by 278.9 ps from ``restore_count``
  (960.4 ps with its allowance) to ``tage_folds`` (required by 1,100 ps), a
  pass-through that the budgets did not give the margin of two edges. The
  folds go on through the TAGE and ITTAGE bank compares into the write
  readies in the same cycle, so a larger fold time would cut those stages'
  share, and the chain has not been shared out.
* The L1I at its reduced size is 137,586 cells, so it has to be laid out
  by its submodules, as the delivery and prediction units are.
* The return stack passed on the generic unit delays, which are looser than
  the full block on its inputs (``spec_cancel`` arrives at 1,912.9 ps in the
  full block) and tighter on its ``drop`` output (2,059.7 ps).

Of the RTL files in a run, those of the fence and monitor unit, the ITLB,
the return stack and ITTAGE (``dmi_ittage``, ``dmi_bpu_table``) have been
placed and routed so far. On the current constraints the fence and monitor
unit and the ITLB pass, and ITTAGE misses BC hold.

Gate-level simulation
---------------------

Three targets check the netlist of ``make synth`` (``1_2_yosys.v`` of the
synthesis results, or ``GL_NETLIST``) with the ASAP7 cell models of the
platform's ``verilog/stdcell`` folder and our own models of the RAM macros in
``dv/gl``. There is one model per macro type, with the macro's port names.
The fakeram models have one port, a registered read and no write mask, and
the fakeregfile model has one read and one write port with a mask, as the
Liberty views have. A write returns no read data, and an unknown enable or
address makes the read data and every row it could write unknown. None of
the targets is part of CI, and ``GL_VARIANT`` must match the variant of the
netlist.

* ``make gl-program`` builds the top-level testbench in Verilator with the
  netlist in place of the behavioural IFU and runs one program
  (``GL_PROGRAM``, default ``callgraph``, for ``GL_INSTR`` instructions).
  The backend model checks every delivered instruction. The bound checkers
  and the prediction model need the RTL's internal signals, so they do not
  run. Verilator cannot run the UDP tables of the library's flops, so
  ``dv/gl`` has a flop model of its own. The C++ is compiled without
  optimization, which builds about ten times faster.
* ``make gl-reset`` builds ``dv/gl/tb_gl_reset.v`` in Icarus with the
  library's own flop models. No flop, macro row or read port has an initial
  value. Inputs are driven from time 0 with every valid low and every ready
  high, and reset is held for 2 cycles. In every reset cycle the decode
  valid, ARVALID, RREADY, the L2 TLB request valid, the hint valid, the
  redirect, commit, fence and register request readies and the register
  response valid must be low. In the 16 cycles after reset they must be
  known, and the boot fetch must present its AR with a known ID, address,
  length and burst.
* ``make gl-macros`` runs the RTL with the macro view of the RAM wrappers
  on our macro models, with every checker and the prediction model.

Verilator 5.052 does not finish building the full netlist. Its inlining
decision counts all instances of a cell's type again for every instance,
about 2.9e10 steps for the 620,000 cells of the block, and turning off gate
optimization or keeping the cells as instances only moves the count into
another pass. Verilator 5.032, the Debian package, has the earlier inliner,
and ``GL_VERILATOR`` names it for ``gl-program``. That build peaks at about
9 GB, so it should not run beside synthesis or layout on a 23 GB machine.

The latest runs:

.. list-table::
   :header-rows: 1

   * - target
     - netlist
     - build
     - run
     - result
   * - ``make gl-reset``
     - variant F, commit ``2765a04``
     - 66 s, 6.5 GB
     - 58 s
     - PASS, the boot AR in cycle 2 after reset
   * - ``make gl-reset SYNTH_VARIANT=1``
     - variant B, commit ``2765a04``
     - 73 s, 7.2 GB
     - 57 s
     - PASS, the boot AR in cycle 2 after reset
   * - ``make gl-program`` (Verilator 5.032)
     - variant F, commit ``55193d0``
     - about 3,600 s, 9.1 GB
     - 102 s, ``callgraph``, 2,000 instructions in 6,585 cycles
     - PASS, worst redirect 5 cycles
   * - ``make gl-macros``
     - RTL on the macro models, variant F, commit ``55193d0``
     -
     - ``callgraph``, 2,000 instructions in 6,573 cycles
     - PASS, no prediction model mismatch

``gl-program`` gives the port signature ``04e66a36c04dbfcf``, a hash of
every decode transfer and AR with its cycle. It has not run on a variant B
netlist or on a netlist of the current RTL.

The prefetch engine resets its pointers, lines, stage payloads and filter
lines, although the RTL reads each of them only under its own valid bit.
Without those resets the variant F netlist of ``a9b8fdb`` turned
``m_axi_arvalid`` unknown 8 cycles after reset: its netlist joins the hint
pointer's compare with its own inverse and shares the merge compare of W
with the load enable of the previous line, so Icarus made the engine's T
stage valid unknown. The FTQ's override flush pointer is reset for the same
reason (a flush search in the fetch buffer whose variant B netlist joins
pointer bits with their own inverses). The beat buffer resets the ID and
flag bits of its entries: while it is empty they still select MSHR state,
and the variant F netlist of ``1efd5d4`` turned F2's uncached line buffer
valid bits unknown from them in the boot block's first lookup. The FTQ's
override exit and the L1I's lookup undo and walk withdrawal registers are
reset too. ``make gl-reset`` gives the block an
executable boot region, because from an unknown state a faulting boot block
carries unwritten L1I data into D1's item count and ``m_dec_valid`` turns
unknown.

Open misses and runs not made
-----------------------------

* ``make pnr-dmi_prefetch``, which fails on the FTQ record's three-edge
  chain until the engine registers the record.
* ``make pnr-dmi_ittage``, missed after two attempts by 18.5 ps of BC hold
  at a macro's write data. Its macros are clocked about 185 ps after its
  registers, so every macro input depends on hold buffers.
* ``make pnr-dmi_ubtb``, which fails on the update's match and replacement
  in one cycle until the micro BTB registers them.
* ``make pnr`` on the current constraints for the FTQ, the L1I event block,
  the return stack and the history stage, and any layout of the L1I by its
  submodules, D1, the instruction buffer, the halves of D2, the TAGE,
  training, P1, P3 and recovery stages.
* ``make pnr-port-times`` on a netlist with the exit record registers. The
  stage budgets still come from ``55193d0``, and the recovery stage has no
  instance path for it.
* ``make gl-program`` on a netlist of the current RTL and on a variant B
  netlist.
