Predecode and delivery
======================

``dmi_deliver`` takes one 32-byte packet per cycle from F2, finds the
instruction boundaries, expands RVC, checks the block's predicted exit and
corrects it early where it can, and feeds decode through a 48-entry
instruction buffer. Its stages are all in flops:

.. list-table::
   :header-rows: 1

   * - stage
     - module
     - work
   * - D1
     - ``dmi_d1``
     - skid entry, packet register, predecode of every parcel and of the straddler, both boundary chains, fault cut, item lists
   * - D2
     - ``dmi_d2_exit``
     - exit record register, exit check and correction, stage control, lane valids and slot selects, predecode records, pending half
   * - D2
     - ``dmi_d2_lanes``
     - instruction, RVC flag, raw parcel and PC of the 17 slots, and the lane select of those fields
   * - out
     - ``dmi_ibuf``
     - instruction buffer and the registered decode port

``dmi_d2`` only connects its two halves, so that each can be laid out alone.
A packet accepted in cycle 2 is in D1 in cycle 3, in D2 in cycle 4, and on
the decode port in cycle 5 when the buffer is empty (the redirect chain of
the microarchitecture note). Every control signal that leaves a stage for
another unit comes from registers or crosses one more stage at most.
``dl_pkt_ready`` depends on D1's skid entry and D2's correction register
alone, D2's ready on D2's registers and the buffer's registered room test,
and D2's exit check on the exit record in D2's own registers.

D1
--

Each of the 16 parcels gets its own ``dmi_predecode``, which sees the parcel
and the one after it. It expands a compressed parcel (``dmi_rvc_expand``),
classifies control flow from the raw bits, and adds the sign-extended
immediate of ``jal``, a branch, ``c.j`` or ``c.beqz``/``c.bnez`` to the
parcel's PC. ``c.jr`` and ``c.jalr`` follow the link rule of the interface
specification, with ``c.jalr`` writing ``x1``. A 17th instance decodes the
straddler, the 32-bit instruction whose first half ended the previous block.
Its PC (``start - 2``) is computed as the packet enters D1 and held in
``straddle_pc_reg``.

Whether the previous block left a pending half is only known when that block
finishes D2, so we keep two boundary chains, each a 16-step ripple:

* path n starts an instruction at parcel 0;
* path p treats parcel 0 as the end of the straddler and starts at parcel 1.

A 32-bit instruction starting at parcel 15 is the block's tail, not an item,
and becomes the pending half when the block ends there. Instructions are held
in 17 slots (slot 0 the straddler, slot s+1 the instruction starting at
parcel s), and each path lists its slots in order with the offset each one
ends at, so D2 selects lanes with registered selects.

Skid entry
~~~~~~~~~~

D1 has one skid entry in front of its packet register. ``dl_pkt_ready`` is
high when the skid entry is empty and no correction waits. D1 moves when it
is empty or D2 is ready (``d2_ready``, from D2's registers). The L1I
therefore sees a stall one cycle late: a block that takes a second D2 cycle,
or a buffer without room, holds D1, and the packet of that cycle waits in the
skid entry.

=============  =========  ==================================  ==============================
skid entry     D1 moves   D1 takes                            skid entry next
=============  =========  ==================================  ==============================
empty          yes        the packet, if one is accepted      empty
empty          no         nothing, D1 holds its block         the packet, if one is accepted
full           yes        the skid entry                      empty
full           no         nothing, D1 holds its block         full
=============  =========  ==================================  ==============================

A full entry keeps ``dl_pkt_ready`` low, so packets never pass each other. An
empty entry is passed through, so the redirect chain keeps its five cycles
and one block per cycle flows in steady state. Both payload registers load on
register terms alone, and the packet valid reaches only the valid bits.
Every flush that drops D1 drops the skid entry in the same cycle (the
registered flush of every block, a correction in D2, and a partial flush
that names the entry's block), because the entry is never older than D1's
block.

Short packets
~~~~~~~~~~~~~

The L1I hands over a block that ends in its first line without its second
line when that line misses, and also a redirect target whose second line
misses or whose second page is not translated in its first lookup, whatever
its exit. It marks such a packet with ``ic_pkt_whole`` low (the term of its
whole-packet report, see the L1I note). A block with a 32-bit instruction in
its line's last halfword always waits for its second line. D1 registers the bit with the packet, through the skid entry. A
packet that crosses into the next line, is not whole and has no fault is
short: its bytes past the first line are undefined, and the block ends at the
first line's end at the latest.

D1 cuts a short packet's items at the line end exactly as it cuts them at a
faulting second line, but adds no fault lane. Items ending at or after
parcel L, the first parcel of the next line, are dropped, so neither the
exit check nor the lanes see a decode of the undefined bytes. A 32-bit
instruction that starts at parcel L-1 becomes the block's tail, in place of
one that starts at parcel 15. ``d1_short`` tells D2 that the block's last
offset is L-1.

Faults
~~~~~~

``ic_pkt_fault_lo`` puts the fault lane at the block start, or at the
straddler (PC ``start - 2``, upper flag set) on path p. ``ic_pkt_fault_hi``
counts only when the window crosses into the next line, at parcel L. The
fault lane is then the 32-bit instruction starting at parcel L-1 (upper flag
set) or the instruction starting at parcel L. Only the lengths of parcels
before L are used, so undefined data in the faulting line never moves a
boundary. Items ending at or after L are dropped, and no item follows the
fault lane.

D2
--

D2 picks path p when the pending half belongs to the block, that is when the
block's pointer is one past the pending block's and its start equals that
block's end. The match is computed in D1 from registers (D2's
``end_full_reg`` and the pending register) and registered.

Exit record
~~~~~~~~~~~

D1 presents its pointer to the FTQ (``dl_d1_ptr``), and the FTQ answers in
the same cycle with the entry's exit (``ftq_d1_*``). The FTQ registers the
target a second time (``ftq_d2_target``) on D2's ready (``dl_d2_load``), with
the bypass of a P3 override of the same cycle (see the FTQ note). A lane
that ends at a taken exit carries ``ftq_d2_target``, or the corrected target.

.. list-table::
   :header-rows: 1

   * - register
     - loads
     - value
   * - ``exit_taken_reg``, ``exit_offset_reg``, ``exit_target_reg``
     - block enters D2
     - ``ftq_d1_taken``, ``ftq_d1_offset``, ``ftq_d1_target``
   * - the same three
     - first D2 cycle fires, block stays
     - the checked exit, with ``ftq_d2_target`` as the target when no correction is made
   * - ``path_p_reg``
     - first D2 cycle fires
     - the path of the block
   * - ``end_full_reg``
     - block enters D2
     - the block's end when it runs to its last offset, ``d1_start + 32``, or the first line's end for a short packet
   * - ``last_reg``
     - block enters D2
     - the block's last offset, 15, or the first line's last halfword for a short packet
   * - ``straddle_pc_reg`` (D1)
     - D1 moves
     - start of the incoming packet less 2

The compared fields are final when D1 reads them, because a block reaches D1
after its P2, and its P3 can rewrite only the target of an indirect exit,
which the check never compares. A second D2 cycle delivers up to the
corrected exit and never corrects again.

``dmi_d2_exit`` holds the block's control fields, the exit of a block that
takes a second cycle, the pending half, the correction, the predecode
records, the lane valids, the lane count and each lane's predicted exit.
``dmi_d2_lanes`` holds and selects the fields that only the lanes carry.
Three signals pass between them:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
     - source
   * - ``block_load``
     - 1
     - the block in D1 enters D2
     - D1's ``d1_keep``, which follows the partial flush in the same cycle, ``d2_ready`` and D2's own correction
   * - ``lane_slot``
     - 8 x 5
     - the slot of each lane's item
     - registers through the path and item selects
   * - ``lane_is_fault``
     - 8
     - the lane is the fault lane
     - registers through the path and item selects

Exit check
~~~~~~~~~~

Only instructions before the fault lane take part. In priority order:

#. The first ``jal``, ``c.j`` (type ``JUMP`` or ``CALL``) ends before the
   predicted exit, or at a predicted not-taken exit. The new exit is that
   jump, taken, with its computed target.
#. The exit lies before the fault lane and holds no instruction end of a
   control-flow type (predicted taken), or holds no instruction end at all
   (predicted not taken, offset other than the last). The block is extended
   to its first ``jal`` if there is one, and otherwise to its last offset, not
   taken.
#. The exit is a predicted-taken direct instruction whose computed target
   differs from the predicted one. The exit stays and the target is fixed.

The last offset is 15, and the first line's last halfword for a short
packet, whose items end there at the latest. A short block that the second
rule would extend past its first line therefore ends at the line end, with
the line end as its fall-through, and the next block is fetched from there.
A short redirect target whose predicted exit lies past its first line takes
this correction too, and the rest of the block is predicted again from the
line end.
A 32-bit instruction in the line's last halfword belongs to that next block.
An exit at the last offset that holds no instruction end is legal for a
short packet, as it is at offset 15.

Conditional branches missing from the BTB, and indirect jumps past an
extended exit, are left to the backend. A correction is registered and
driven on ``dl_pdr_*`` from the next cycle, with ``dl_pdr_target`` the next
block's start (``end_full_reg`` for a fall-through), and held until
``ftq_pdr_ready``. The block in D1, the skid entry and the packet arriving
in the correcting cycle are dropped, and ``dl_pkt_ready`` stays low while
the correction waits. The drop of D1 (``d2_correct``) depends on D2's
registers and the buffer's room test alone and reaches only D1's valid bits,
and D2 leaves D1's block out of its own load in that cycle, so the
correction never runs from D2 through D1 back into D2.

Lanes, records and pending half
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Items ending at or before the final exit are delivered, at most 8 per cycle:
items 0 to 7 in the first cycle and the rest in a second, with the checked
exit and the path held in registers while D1 waits. The lane that ends at a
taken exit carries ``pred_taken`` and the exit's target, and every other lane
a zero target.

The first two control-flow instructions up to the final exit, and the more
flag, are registered in the block's first D2 cycle and written on
``dl_pd_*`` in the next cycle, once per block. Indirect types carry a zero
target.

When a block finishes with its exit at its last offset, a tail and no fault
lane, its pointer, end (``end_full_reg``) and tail parcel go into the pending
register. The next block, which starts at that end, takes path p. A flush that
drops the block drops the pending half, and one that keeps it (the FTQ's
flush after the block's own correction) keeps it.

Buffer and decode port
----------------------

The buffer holds 48 entries as eight banks of six rows. Entry ``p`` is bank
``p % 8`` and row ``p / 8``, so a write is a rotation of D2's lanes by the
tail's bank and a read a rotation of the banks by the head's bank. Pointers
wrap at 48, which keeps the bank of an entry unchanged.

When the decode register is free and the buffer is empty, D2's lanes go
straight into the decode register. Otherwise the register takes up to eight
entries from the head and D2 writes to the tail. A bundle is taken from the
buffer or from D2, never from both, so it can hold fewer than eight lanes
while the buffer refills. D2 moves only while the buffer holds at most 40
entries, a registered test. All eight banks are written at the tail in every
cycle in which D2 holds a block and the buffer has that room, and only the
tail and count update take in the valid lanes, so a flush gates only the
pointer update.

Flushes and reset
-----------------

``ftq_flush_all`` empties the skid entry, D1, D2, the pending register, a
waiting correction, the buffer and the decode register. Delivery registers
it, so a backend redirect or fence in cycle t empties the stages at the end
of cycle t+1. In cycle t+1 ``m_dec_valid``, the lane valids,
``dl_pdr_valid`` and ``dl_pd_valid`` are held low and ``dl_ibuf_empty`` is
high. A packet that the L1I hands over in cycle t is taken and dropped in
cycle t+1, and the L1I offers none in cycle t+1.

``ftq_partial_flush`` drops the skid entry, D1, the incoming packet and D2
when they are younger than ``ftq_partial_flush_ptr``, and the pending half
and a waiting correction of a younger block. The buffer is not touched. The
FTQ presents a correction's flush here whether or not a backend redirect
fires in the same cycle, so the redirect stays off this port. An override
flush arrives one cycle late and finds nothing to drop in D1 or D2, because
a block in F2 or later is never younger than an override of its cycle. The
compare is kept against a later change of the fetch start rule, and the
top-level checker asserts that no block younger than an override reaches D1
or D2.

``rst`` gates no ready or valid. The valid outputs come from registers that
reset clears, so they are low from the second reset cycle on, and
``dl_pkt_ready`` may be high in reset because D1 is reset in the same cycle.
The top level holds ``m_dec_valid`` low in every reset cycle.

Decisions left open by the interface
------------------------------------

* The fault lane's offset is the offset of the first halfword of the faulting
  line (0 for a fault on the first line), and it carries no instruction, a zero
  ``m_dec_raw`` and type ``NONE``.
* ``m_dec_raw`` is zero for a 32-bit instruction.
* A ``jalr`` needs funct3 zero and a branch a defined funct3 to be a control
  flow type.
* Corrections and predecode records leave D2 through registers, one cycle
  after the check, to keep the FTQ's write paths off the D2 logic.
* ``ftq_d1_start`` is not used by the logic. The checker compares it with the
  start of every block that enters D2.
* D1 does not refill from the skid entry in the cycle a partial flush drops
  D1's block while D2 holds, so that cycle costs a bubble. The flush drops
  every younger packet as well, so the bubble never delays a correct-path
  block.

Timing
------

D1 holds 17 predecode blocks and target adders beside the two boundary
ripples and the item lists. The parcel offset is added to the immediate
before the 64-bit add, so one carry chain crosses the address, and each item
rank is its own population count. D2 is the deeper stage: slot compares
against the exit record register, the correction decision, the lane valid
thermometer and the bypass mux into the decode register. The buffer write
enables come from the D2 valid register and the registered room test alone.
D2 checks its block against ``ftq_partial_flush_ptr`` by selecting from a
mask of lower indices decoded from its pointer register, so the late flush
pointer passes only the select and the wrap bit compare. Lane data selects
are registered, so only the valid bits wait for the exit check.

.. list-table:: Chains that leave delivery in one cycle
   :header-rows: 1

   * - chain
     - edges
   * - D1's pointer through the FTQ's D1 read into D2's exit record and the FTQ's target register
     - 2
   * - D2's and the skid's registers through ``dl_pkt_ready`` into the L1I's F2
     - 2
   * - the partial flush through ``d1_keep`` into D2's load
     - 2
   * - D2's and the pending registers through D1's successor compare into D2's block register
     - 2
   * - ``ftq_d2_target`` through D2's exit select into the buffer
     - 2
   * - D2's correction register through the FTQ into F0 and the L1I
     - 2

Each stage was synthesized alone with the project flow and timed before
placement against the split times of the one SDC (``make pnr-synth-dmi_d1``
then ``make pnr-synth-timing-dmi_d1``, and the same for ``dmi_d2_exit`` and
``dmi_d2_lanes``):

==================  ======  =============  =========  =========================================
stage               cells   WC setup (ps)  failing    worst path
==================  ======  =============  =========  =========================================
``dmi_d1``          22,155  +66.1          0          ``ic_pkt_valid`` to ``valid_reg``
``dmi_d2_exit``     18,247  +143.1         0          ``ftq_partial_flush_ptr`` to ``lane_count``
``dmi_d2_lanes``    31,477  +203.2         0          ``lane_slot`` to ``lane_inst``
==================  ======  =============  =========  =========================================

``dmi_d2_exit`` is timed with the buffer's own times on ``space_ok`` and
``lane_count`` and 40% on its other unit ports. With 40% on every port the
same netlist has a worst slack of -344.5 ps with 5 failing endpoints (the
four ``lane_count`` bits from ``ftq_partial_flush_ptr`` into a 40% output,
and ``dl_d2_load`` from ``space_ok`` arriving at 40%). Every register input
meets its time in both runs (worst +231.5 ps, into ``end_full_reg``).

The split times of the D1 ports, except ``straddle_end``, which is timed as
a register output, are taken from a full-block run of an older D2 whose
ready and correction followed the FTQ's D2 read. They are conservative and
need new values from the next full-block synthesis, which we did not run.

Verification
------------

The reference models are written from the RISC-V C extension listings and
from the rules above, separately from the RTL. The decoder reference decodes
each parcel to fields and an integer immediate and re-encodes the instruction
with the base formats. The block model walks each block one instruction at a
time and never reads a parcel of a faulting line. ``DELIVER_SEED`` and
``DELIVER_BLOCKS`` set the seed and length.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``deliver_predecode``
     - all 65,536 parcels with random upper halves and PCs, and 200,000 random 32-bit words weighted to ``jal``, ``jalr`` and branches with link registers; expansion, illegal flag, type and direct target
   * - ``deliver_flow``
     - 20,000 blocks of random RV64GC code on 4 pages (one faulting page, three faulting lines), an FTQ model with right, near and wrong predictions, correction handshakes with ``ftq_pdr_ready`` low while the FTQ is full behind the corrected block, registered override flushes that name the youngest fetched block or a later one (the blocks after it arrive again from the cycle after next), backend redirects to directed starts (straddles across blocks, lines and pages, a fault on the second page, a block that exits before its faulting line, RVC code to the end of a line in a packet without its second line, predicted taken where no control flow ends and in half the cases with a 32-bit instruction in the line's last halfword), packets without their second line for one in four of the other crossing blocks whose predicted exit is in the first line and that do not start in its last halfword, with noise in the second line's bytes, resets in mid-traffic with the boot packet two cycles after reset, decode stalls that fill the buffer, and random initial state; the L1I stand-in keeps an offered packet until it is taken, withdraws one that a flush drops and offers nothing in reset; it fails if any of these cases is not reached, and prints how often the skid entry was full at each flush kind and how many corrections came in the first of two D2 cycles
   * - ``deliver_latency``
     - redirects to every halfword of a line and to the last halfword of two pages; the packet must be accepted in cycle 2 and the first instruction must be on the decode port in cycle 5
   * - ``deliver_skid``
     - 20,000 blocks of mostly RVC code, so that most blocks take two D2 cycles, a packet offered nearly every cycle, two wrong-path packets behind most corrections, phases of heavy and of no decode backpressure, backend redirects every 12 to 60 cycles (40% after a fence and 1 to 4 idle cycles), packets handed over in the cycle of a redirect or fence, and the override flushes of ``deliver_flow``; directed redirects to 16 RVC instructions with a ``c.j`` at the tenth, predicted to fall through (a correction in the first of two D2 cycles), and to 12 blocks of eight 32-bit instructions, which must be taken one a cycle and delivered as full bundles; redirects and fences wait up to 20 cycles for a packet taken in the cycle before, one about to be taken and D2 not loading, and override flushes come often while the ready is low. It fails unless it reaches 20 corrections of blocks of more than 8 lanes, 20 flushes of each kind just after two packets taken in a row, 20 such blocks taken right behind another packet, 10 streams, 20 full skid entries in the cycle after a redirect flush, after a fence flush and at an override flush, 20 blocks of more than 8 lanes taken into the skid entry and 20 skid entries filled while such a block is in its first D2 cycle, and every cover in ``DELIVER_SKID_COVERS`` (by default ``c_skid_full_at_correction``, ``c_skid_full_at_flush_all``, ``c_skid_full_at_override_flush``, ``c_skid_drain`` and ``c_correct_first_of_two`` of ``dmi_deliver_checker``)

In ``deliver_flow`` and ``deliver_skid`` every lane, record and correction is
checked, and every redirect and reset checks the cycle 5 bound. Because
``dl_pkt_ready`` is low exactly while the skid entry is full or a correction
waits, ``deliver_skid`` reads a full skid entry from a low ready while no
correction is planned or presented. It fails when the skid entry is still
full two cycles after a backend redirect or fence flush, or the ready is low
in the cycle after a correction was taken. A full skid entry in the cycle D2
corrects is not seen at the ports, so the test takes it from the covers. The
build counts cover properties, and outside ``make test`` each run writes its
data to ``build/deliver/<test>.dat``. The FTQ stand-in registers
``ftq_d2_target`` on ``dl_d2_load`` as the FTQ does.

The bound checkers ``dmi_deliver_checker`` (also at the top level) and
``dmi_ibuf_checker`` run in both tests and check the decode handshake and lane
order, the correction handshake, buffer occupancy and pointers, the empty
flag and the reset outputs. ``dmi_exit_record_checker`` is bound into
``dmi_ifu`` and runs in the top-level tests only, because it needs the FTQ's
entries and the kind of each flush. Their skid entry and exit record
assertions and covers:

.. list-table::
   :header-rows: 1

   * - name
     - checker
     - rule
   * - ``a_pkt_ready_registered``
     - ``dmi_deliver_checker``
     - ``dl_pkt_ready`` is high exactly when the skid entry is empty and no correction waits
   * - ``a_skid_no_overwrite``
     - ``dmi_deliver_checker``
     - no packet is accepted while the skid entry is full
   * - ``a_skid_capture``, ``a_skid_pass_through``
     - ``dmi_deliver_checker``
     - an accepted packet that no flush drops is in the skid entry or in D1 in the next cycle, with its pointer and data
   * - ``a_skid_hold``, ``a_skid_drain``
     - ``dmi_deliver_checker``
     - a full skid entry stays unchanged while D1 holds, and moves into D1 exactly once when D1 moves
   * - ``a_skid_order``
     - ``dmi_deliver_checker``
     - the skid entry's block is younger than D1's
   * - ``a_skid_clear``, ``a_skid_partial_flush``
     - ``dmi_deliver_checker``
     - the registered flush of every block and a correction leave the skid entry and D1 empty, and a partial flush that names the skid entry's block empties it
   * - ``a_short_first_line``
     - ``dmi_deliver_checker``
     - no lane that D2 writes for a packet accepted with ``ic_pkt_whole`` low and crossing a line ends past the first line, except the fault lane of a faulting second line, at that line's first halfword and last in its cycle (kept per pointer from the packet port)
   * - ``a_record_final``, ``a_target_final``
     - ``dmi_exit_record_checker``
     - in every first D2 cycle that no flush drops, D2's taken bit and offset and ``ftq_d2_target`` equal the FTQ entry
   * - ``c_skid_full_at_correction``
     - both
     - the skid entry is full when D2 corrects
   * - ``c_skid_full_at_flush_all``
     - ``dmi_deliver_checker``
     - the skid entry is full in the cycle of the registered flush of every block
   * - ``c_skid_full_at_redirect``, ``c_skid_full_at_fence``
     - ``dmi_exit_record_checker``
     - the same, for a backend redirect and for a fence
   * - ``c_skid_full_at_override_flush``
     - both
     - the skid entry is full at a registered override flush
   * - ``c_skid_drain``
     - ``dmi_deliver_checker``
     - a full skid entry moves into D1
   * - ``c_correct_first_of_two``
     - both
     - a correction in the first of two D2 cycles
   * - ``c_short_delivered``
     - ``dmi_deliver_checker``
     - D2 writes lanes of a short packet
   * - ``c_short_fault_lane``
     - ``dmi_deliver_checker``
     - D2 writes the fault lane of a packet accepted with ``ic_pkt_whole`` low and a faulting second line

``formal-deliver_ibuf`` is a bounded proof of the buffer and decode register
over 9 cycles from reset. The harness numbers every lane it writes and
asserts that the decode lanes carry consecutive numbers, with the occupancy,
pointer and empty properties of the checker. A separate cover run (16 cycles)
fills the buffer. The bound does not reach a pointer wrap, so wraps are
checked by simulation only. Induction and deeper bounds did not finish in
minutes and are not part of the target. The skid entry has no proof of its
own, and ``formal-latency_deliver`` covers it on the redirect chain, where it
must be passed through. That proof assumes that a target packet with a
32-bit instruction in its line's last halfword is whole or faults in its
first line, which the L1I keeps.
