Prediction pipeline
===================

The prediction pipeline (``dmi_bpu``) predicts one fetch block per cycle and
writes it into the FTQ. It has three stages. P1 holds the block start in the
PC register, takes the next start from the micro BTB in the same cycle and
shifts the micro BTB's branch bits into the global history. P2 reads the main
BTB, the bimodal table and six tagged tables (TAGE), pushes or pops the
return stack and overrides P1 when its exit or its history bits disagree. P3
writes the training metadata and holds the place of the ITTAGE override.
Commits come back through a training unit that queues the table updates.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``dmi_bpu``
     - PC register, init sweep, P1 to P3 registers, overrides, recovery checkpoint regfile
   * - ``dmi_bpu_p2``
     - P2 tag match, the exit of every way for each direction pair, way select and the difference from the P1 exit
   * - ``dmi_ubtb``
     - micro BTB, 64 entries in flops
   * - ``dmi_bpu_table``
     - a banked table of ``dmi_ram_1rw`` macros, used for the main BTB, the bimodal table and each tagged table
   * - ``dmi_bpu_tage``
     - six tagged tables, their hashes and the P2 direction of both slots
   * - ``dmi_bpu_hist``
     - global history buffer, pointer, folded histories, speculative update and repair
   * - ``dmi_bpu_fold``
     - one folded history register
   * - ``dmi_bpu_queue``
     - one table's update queue
   * - ``dmi_ras``
     - speculative return stack (linked list of 32 nodes) and the committed stack
   * - ``dmi_bpu_train``
     - metadata regfile, update formation, BTB and bimodal update queues
   * - ``dmi_bpu_hash``
     - table indices and tags of a block start
   * - ``dmi_ittage``
     - ITTAGE tables, lookup, provider and the P3 target
   * - ``dmi_ittage_train``
     - ITTAGE metadata regfile, update formation and queues

Every exit below has the four fields of the microarchitecture note (taken,
offset, cfi, target). The next start of a P2 or P3 exit is its target when it
is taken and ``start + 2 * (offset + 1)`` otherwise, so a full block (offset
15) is followed by ``start + 32``. ``bp_p2_target`` and ``bp_p3_target``
carry that next start, also for a not-taken exit. ``bp_p1_target`` carries
the next start that P1 predicts (see P1), which for a not-taken exit can
differ from this rule.

Pipeline
--------

P1
~~

P1 looks the PC register up in the micro BTB. The entry is used when the
sweep is over, the lookup hits and the entry's counter is 2 or 3. A used entry
gives its stored exit (taken bit, offset, type and next start) and its history
bit count. Any other lookup gives a not-taken exit with offset 15, type
``NONE``, next start ``start + 32`` and no history bits.

The stored next start of a not-taken exit is the fall-through of the block
that trained the entry. Because the tags are partial, a lookup can hit the
entry of another block, and P1 then predicts that block's fall-through. P2
overrides such a block (see P2).

``bp_p1_valid`` is high in every cycle in which neither P2 nor
P3 overrides. It does not depend on ``ftq_alloc_ready`` or ``ftq_rec_valid``. The
block is written when ``bp_p1_valid`` and ``ftq_alloc_ready`` are both high,
and it moves to P2 unless ``ftq_rec_valid`` is high in the same cycle.

The PC register loads, in priority order:

#. ``csr_boot_addr`` during reset
#. ``ftq_rec_target`` when ``ftq_rec_valid`` is high
#. the P3 next start when P3 overrides
#. the P2 next start when P2 overrides
#. the P1 next start when the block is written
#. ``csr_boot_addr`` in the first cycle after reset

Otherwise it holds. In the first cycle after reset the block start is
``csr_boot_addr`` as it stands in that cycle, not the PC register, because the
boot address may settle only as reset falls. The micro BTB still looks up the
register, and its result is unused because the sweep is running.

P1 also launches the main BTB set, the bimodal row and both entries of every
tagged table into the macros in every cycle after the sweep in which
``ftq_alloc_ready`` is high. The tagged tables are indexed
from the block start and the folded histories that P1 sees (see Global
history). The launch does not wait for ``bp_p1_valid``, so an override
or redirect cycle still reads, and still occupies a bank. The read data
reaches P2 in the next cycle. For the P2 compare, P1 also computes the upper
start bits (63:21) plus one, unchanged and minus one, and compares each with
the upper bits of its own next start.

P2
~~

P2 holds a block when P1 wrote one in the previous cycle without a redirect in
that cycle. It sees the four ways of the set, the bimodal row and the return
stack's predicted address as they stand at the start of the cycle.

Way ``w`` matches when its valid bit (entry bit 0) is set and entry bits 20:1
equal the block's BTB tag. The BTB hits when some way matches and the block
was not predicted during the sweep. The hit way is the lowest matching way.

A slot of the hit entry is taken when all of these hold:

* its valid bit is set
* it is a conditional branch whose TAGE direction for its slot is taken, or
  its type is anything other than ``BRANCH`` and ``NONE``
* its target code is not 3, or its type is ``RET``, ``RETCALL``, ``IJUMP``
  or ``ICALL``

A ``RET`` or ``RETCALL`` slot takes its target from the return stack. An
``IJUMP`` or ``ICALL`` slot with code 3 (a far indirect slot) takes P1's next
start of the block (``bp_p1_target`` as P1 offered it one cycle earlier)
when P1's exit is taken with the slot's offset and type, and its own
fall-through ``start + 2 * (offset + 1)`` otherwise. Any other slot rebuilds
its target as the upper candidate that its code selects, followed by its 20
low target bits and a zero bit 0.

The P2 exit is the first row of this table that applies:

.. list-table::
   :header-rows: 1

   * - case
     - taken
     - offset and type
     - next start
   * - no hit, P1 exit is a taken ``RET`` or ``RETCALL``
     - 1
     - P1's
     - return stack address
   * - no hit, P1 exit taken
     - 1
     - P1's
     - P1's
   * - no hit
     - 0
     - P1's
     - ``start + 2 * (offset + 1)``
   * - hit, slot 0 taken
     - 1
     - slot 0's
     - slot 0 target
   * - hit, slot 1 taken
     - 1
     - slot 1's
     - slot 1 target
   * - hit, cut bit set, slot 1 valid
     - 0
     - slot 1's
     - ``start + 2 * (offset + 1)``
   * - hit
     - 0
     - 15, ``NONE``
     - ``start + 32``

Note that the cut case reports slot 1's type although the exit is not taken.
A not-taken P2 exit never takes P1's next start, even without a hit.

A far indirect slot is an indirect jump or call whose target the BTB entry
cannot hold, either because the target lies outside the block's own 2 MiB
region and its two neighbours, or because the slot was built from a record
that was not the exit (see the main BTB under Training). We still predict it
as a taken exit, so that ITTAGE can supply the target at P3. We chose its
P2 next start for these reasons:

* the micro BTB stores the whole next start (bits 63:1), so when P1
  predicted the same exit, P1's next start is the last committed target of
  the jump, and keeping it means P2 never overrides on the target
* when P1 predicted another exit, P2 overrides on the exit fields anyway. The
  slot's fall-through is then right for the one case the BTB can know about,
  an indirect jump that has only ever gone to the next instruction (its
  record was never the exit, as in a dispatch to the handler placed right
  after the jump)
* neither choice needs a target compare. The fall-through is a 5-bit add on
  the slot's offset beside the tag match, like the other slot targets, so
  nothing is added after the way select

With P1's exit equal in taken bit, offset, type and history bit count, a far
indirect exit therefore never overrides at P2, whatever P1's next start is.
Otherwise P2 overrides. Its next start is P1's when only the history bit
count differs, and the slot's fall-through in every other case. In every
case P3 overrides when ITTAGE predicts a target that differs from the P2
next start in bits 63:1 (see P3 override). A far ``ICALL`` exit pushes its
return address like any other taken ``ICALL``. Training treats a far exit like any other indirect
exit. The committed target still gives the slot code 3 and zero low bits,
and ITTAGE updates its provider and allocates from ``ftq_cm_target`` (see
ITTAGE), storing bits 49:1 of the target.

The history bits of the P2 exit are counted from the hit entry. Every valid
``BRANCH`` slot at or before the exit gives one bit, so the count ``n2`` is:

* slot 0 taken: 1 when slot 0 is a ``BRANCH``, else 0
* slot 1 taken, or no slot taken: one for each of slots 0 and 1 that is a
  valid ``BRANCH``
* no hit: the P1 count

Every bit is 0 except the last, which is 1 when the exit is a taken
``BRANCH``. The bits of any exit are therefore fixed by its count, its taken
bit and its type.

P2 overrides (``bp_p2_valid``) when it holds a block and its
exit differs from the P1 exit in taken bit, offset, type, history bit count
or next start (all 64 bits). When both exits are not taken with the same
offset, the next starts differ exactly when P1's next start is not
``start + 2 * (offset + 1)``, as after a micro BTB tag alias. The alias then
costs one bubble instead of a backend redirect. In the override cycle
``bp_p1_valid`` is low, the P1 block is not written, and the PC register loads
the P2 next start, so P2 is empty in the next cycle. A main-BTB taken hit that
the micro BTB missed therefore costs one bubble. Comparing every field keeps
the FTQ entry equal to the P2 exit, including its next start, for every block,
which the return stack relies on and the bound checker asserts.
``bp_p2_valid`` is not gated by ``ftq_rec_valid``, because the FTQ arbitrates
the two. The redirect still wins for the PC register.

P2 is the critical stage. A slot target's equality with the P1 target is
formed from the compare precomputed in P1 for its upper candidate and a
20-bit compare of the low bits. A far indirect slot's target equals P1's
exactly when the slot's exit equals P1's, so it needs no target compare. The
next start check of a not-taken P1 exit uses no BTB data. P2 forms ``start + 2 * (offset + 1)`` from the registered
start and P1's registered offset beside the macro read, compares it with
P1's registered next start, and adds the result to the difference of the
no-hit case and of both not-taken rows of every way. Every BTB way's exit,
count and difference from P1 are formed for each of the four direction pairs
of the two slots in parallel with the tag match and the TAGE resolution. The
TAGE directions then pick a pair and the matching way selects its precomputed
bits, so the override decision is a mux and only a 5-bit add follows the
select.

A P2 block is live when it is held and ``ftq_rec_valid`` is low. A
live block pushes or pops the return stack from its P2 exit, whether or not it
overrides, and writes its recovery checkpoint with the stack state entering
that push or pop. Only a taken exit acts: ``CALL`` and ``ICALL`` push,
``RET`` pops, and ``RETCALL`` pops then pushes. The pushed address is
``start + 2 * (offset + 1)``.

P3
~~

The P3 registers load the pointer and the P2 exit (with its next start) in
every cycle in which P2 holds a block, including a block dropped by a redirect
in that cycle. They hold otherwise and are not reset, so the P3 outputs show
the last block that was in P2. A block is in P3 in the cycle after it was live
in P2, and it writes its metadata row then. It overrides when ITTAGE
predicts another target for an indirect exit (see ITTAGE). A P3 override
keeps the P2 history bits of its block and repairs the history from the
block's own entering state (see Global history).

Reset and init sweep
--------------------

Reset gates no output and no stage enable, because ``rst`` arrives late in
the cycle and would otherwise lead the paths through the override into the
FTQ. It only resets flops. The P2, P3 and recovery stages are empty from the
second cycle of a reset on, so ``bp_p2_valid``, ``bp_p3_valid`` and
``bp_ras_drop`` are low then. ``bp_p1_valid`` and ``bp_cm_ready`` can be high
in any reset cycle, and any output can be high in the first one. Nothing
written, overridden or committed in a reset cycle survives, because the FTQ
and every control register of this unit clear at the same clock edge. Data
written into a regfile or a node then is never read before it is written
again.

.. list-table::
   :header-rows: 1

   * - state
     - after reset
   * - PC register
     - ``csr_boot_addr``
   * - P2, P3, recovery and commit stages
     - empty
   * - micro BTB
     - every valid bit clear, round-robin pointer 0
   * - main BTB victim pointer
     - 0
   * - BTB, bimodal and tagged table queues
     - empty
   * - history pointer, history buffer, every folded history
     - zero
   * - use-alternate counter
     - 8
   * - return stack
     - top 0 and not live, write pointer 0, bottom pointer 0, position 0, every link-live bit clear
   * - committed stack
     - every entry zero, position 0
   * - sweep counter
     - 0

The micro BTB fields, the node addresses and links, the regfiles and the P2
and P3 data registers are not reset. The table macros hold unknown data until
the sweep has written them.

The sweep runs in the first 512 cycles after reset is released (cycle ``n``
from 0 to 511, where cycle 0 is the first cycle with reset low). In cycle
``n`` every BTB macro and every tagged table macro writes zero to row ``n``
when ``n`` is below 256, and every bimodal macro writes zero to row ``n``. A
zero BTB or tagged entry is invalid and a zero bimodal row holds counter 0 in
both slots. During the sweep
``bp_p1_sweep`` is high, P1 predicts fall-through and launches no lookup. A
sweep block never hits in P2, never overrides and never touches the return
stack. The first lookup is launched in cycle 512.

Tables
------

Indices and tags are formed from the block start ``s``:

.. list-table::
   :header-rows: 1

   * - table
     - index
     - bank
     - tag
   * - micro BTB
     - fully associative
     -
     - ``s[16:1] ^ s[32:17]``
   * - main BTB set (10 bits)
     - ``s[14:5] ^ s[24:15]``
     - set bits 1:0, macro row is set bits 9:2
     - ``{s[4:1], s[30:15] ^ s[46:31]}`` (20 bits)
   * - bimodal row (12 bits)
     - ``s[16:5] ^ s[28:17] ^ {8'b0, s[4:1]}``
     - row bits 2:0, macro row is row bits 11:3
     -
   * - tagged table ``t``, slot ``k`` (11 bits)
     - ``{h_t, k}``, ``h_t = s[14:5] ^ s[24:15] ^ {6'b0, s[4:1]} ^ I_t``
     - ``{h_t[1:0], k}``, macro row is ``h_t[9:2]``
     - ``s[12:1] ^ s[24:13] ^ T_t ^ {U_t, 1'b0}`` (12 bits)

Bits of ``s`` above 46 are not hashed. ``I_t``, ``T_t`` and ``U_t`` are the
folded histories of table ``t`` that P1 sees for the block (see Global
history). Both slots of a block use the same ``h_t`` and tag, so a lookup
reads two banks of each tagged table, ``2 * h_t[1:0]`` and
``2 * h_t[1:0] + 1``.

Micro BTB
~~~~~~~~~

A micro BTB entry holds a valid bit, the 16-bit tag, a two-bit counter and
an exit: its taken bit, offset, type, next start bits 63:1 and a two-bit
history bit count (0 to 2). The next start of a not-taken exit is its
fall-through, so a lookup needs no adder. Training never leaves two valid
entries with one tag, so a lookup hits at most one entry. The entry is used
when its counter has bit 1 set.

Main BTB
~~~~~~~~

The main BTB has 1,024 sets of 4 ways in 4 banks, one 256x128 macro per bank
and way, so a row holds one entry:

.. list-table:: Main BTB entry
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 16:1
     - tag bits 15:0, ``s[30:15] ^ s[46:31]``
   * - 20:17
     - tag bits 19:16, ``s[4:1]``
   * - 21
     - cut, the block ends after slot 1 when neither slot is taken
   * - 51:22
     - slot 0
   * - 81:52
     - slot 1
   * - 127:82
     - zero

.. list-table:: Slot, bits relative to the slot's bit 0
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 4:1
     - offset of the instruction's last halfword
   * - 7:5
     - type (``DMI_CFI_*`` encoding)
   * - 9:8
     - target code
   * - 29:10
     - target bits 20:1, zero when the code is 3

.. list-table:: Target code
   :header-rows: 1

   * - code
     - target bits 63:21
   * - 0
     - ``s[63:21]``
   * - 1
     - ``s[63:21] + 1``
   * - 2
     - ``s[63:21] - 1``
   * - 3
     - target unknown or out of reach, the slot is never taken unless its type is ``RET``, ``RETCALL``, ``IJUMP`` or ``ICALL``

The upper candidates wrap modulo ``2**43``.

Bimodal table
~~~~~~~~~~~~~

The bimodal table holds 8K counters as 4K rows of two, in 8 banks of 512x8
macros:

.. list-table:: Bimodal row
   :header-rows: 1

   * - bits
     - field
   * - 1:0
     - counter of slot 0
   * - 3:2
     - counter of slot 1
   * - 7:4
     - zero

A counter is an unsigned value from 0 to 3 that saturates at both ends. It
predicts taken when bit 1 is set (2 and 3), and 0 is strongly not taken.

Tagged tables
~~~~~~~~~~~~~

Six tagged tables (``t`` from 1 to 6) sit over the bimodal table. Each holds
2,048 entries in 8 banks of one 256x32 macro, so a row holds one entry. Table
``t`` uses history length ``L_t`` (see Global history), and the entry of
slot ``k`` of a block is at index ``{h_t, k}``.

.. list-table:: Tagged entry (the macro row, bits 31:18 zero)
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 12:1
     - tag
   * - 15:13
     - counter, two's complement from -4 to 3
   * - 17:16
     - useful, unsigned from 0 to 3

A counter predicts taken when it is 0 or more (bit 2 clear). It is weak when
it is 0 or -1.

P2 resolves both slots from the entries read in P1, the tags registered in P1,
the bimodal row and the use-alternate counter as they stand at the start of
the cycle. For slot ``k``:

#. Table ``t`` hits when its entry is valid and its tag equals the block's
   tag of table ``t``.
#. The provider ``P`` is the highest hitting table, 0 when none hits. The
   alternate ``A`` is the highest hitting table below ``P``, 0 when there is
   none.
#. The base prediction is bit 1 of the slot's bimodal counter. The alternate
   prediction is table ``A``'s prediction, or the base prediction when ``A`` is
   0.
#. The provider is new when ``P`` is above 0, its useful field is 0 and its
   counter is weak.
#. The direction is the base prediction when ``P`` is 0, the alternate
   prediction when the provider is new and the use-alternate counter is 8 or
   more, and the provider's prediction otherwise.

The use-alternate counter is one 4-bit unsigned register for the whole
predictor, reset to 8 and saturating at 0 and 15.

Return stack
------------

.. list-table::
   :header-rows: 1

   * - state
     - width
     - meaning
   * - top
     - 6
     - node pointer with wrap bit
   * - top live
     - 1
     - the top node holds the predicted return
   * - write pointer
     - 6
     - next node to allocate, with wrap bit
   * - bottom pointer
     - 6
     - oldest live node, with wrap bit
   * - position
     - 5
     - speculative stack depth modulo 32
   * - node ``i``
     - 70
     - return address bits 63:1, link (pointer of the previous top), link live
   * - committed entry ``i``
     - 63
     - return address bits 63:1
   * - committed position
     - 5
     - committed stack depth modulo 32

A pointer ``p`` is in the window of bottom ``b`` and write pointer ``w`` when
``(p - b) mod 64 < (w - b) mod 64``. A pointer names node ``p[4:0]``. The predicted return address is the top
node's address when top live is set, and otherwise the committed entry at the
speculative position (not the committed position).

Push and pop
~~~~~~~~~~~~

A push or pop comes from a live P2 block or from a recovery, never both in
one cycle. The new state is formed in four steps:

#. Base. In the cycle after ``ftq_rec_valid`` the top, write pointer and position come from
   the checkpoint, and the base is live when the checkpoint's top-live bit is
   set and its top is in the window of the current bottom pointer and the
   checkpoint's write pointer. Otherwise the base is the current state.
#. Pop. When the base is live, the top moves to the base node's link and
   takes the node's link-live bit as its liveness. When it is not live, the
   top stays and becomes not live. The position always decrements.
#. Push. The stack is full when ``(base write pointer - bottom pointer) mod 64``
   is 32, using the bottom pointer before any commit in this cycle. When it is
   not full, the node at the write pointer takes the address, the top after
   the pop as its link and the liveness after the pop as its link-live bit.
   The top becomes that node and is live, and the write pointer increments.
   When it is full, the push is dropped: ``bp_ras_drop`` is high in that
   cycle, no node is written, the write pointer holds, and the top is the top
   after the pop, marked not live. The position increments in both cases.
#. Register. Top live is stored as the liveness from step 3 and the new top
   being in the window of the new bottom pointer (after this cycle's commit)
   and the new write pointer.

Step 4 runs in every cycle, with or without a push or pop, and it is the only
place where a popped link is checked against the bottom pointer. A top that
falls behind the bottom pointer is therefore marked not live at the same clock
edge, and the wrap bit is enough because a window never exceeds 32 nodes.

Committed stack and freeing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are updated at the end of the cycle after a commit is accepted, once the
metadata row has been read, so their effect is seen from two cycles after the
acceptance.

* Every accepted commit, including a sweep or ``EXCEPT`` block, sets the
  bottom pointer to the write pointer recorded in the block's metadata, which
  frees every node pushed by older blocks. A node is therefore freed one
  commit after the block that pushed it, while the committed stack already
  holds its address.
* A committed block whose final exit is taken and whose last backend
  redirect was not ``EXCEPT`` updates the committed stack, also when it is a
  sweep block. ``RET`` and ``RETCALL`` decrement the committed position.
  ``CALL``, ``ICALL`` and ``RETCALL`` then increment it and write
  ``start + 2 * (offset + 1)`` at the new position, so a ``RETCALL``
  overwrites the entry at the old position.

The committed stack is reset to zero, so a return from an empty stack
predicts address zero.

Global history
--------------

The global history is a circular buffer ``g`` of 1,024 bits with a 10-bit
pointer ``p``. A block adds one bit per conditional branch up to its exit, so
zero to two bits. Its bits are all 0 except the last, which is 1 when the exit
is a taken ``BRANCH``, so a count fixes them. Bits enter in program order: the
first is written to ``g[p]``, the second to ``g[p + 1]``, and ``p`` advances
by the count, all modulo 1,024. History bit ``i`` (bit 0 is the newest) is
``g[(p - 1 - i) mod 1024]``. Bits at and above the pointer are stale and are
never read before they are written again.

.. list-table:: History lengths
   :header-rows: 1

   * - table ``t``
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
   * - ``L_t``
     - 8
     - 19
     - 46
     - 111
     - 266
     - 640

The lengths are ``round(8 * 80 ** ((t - 1) / 5))``, geometric from 8 to 640.

Folded histories
~~~~~~~~~~~~~~~~

A fold of length ``L`` into width ``W`` is a ``W``-bit register ``F`` that
always equals the XOR of history bits 0 to ``L - 1``, bit ``i`` landing on bit
``i mod W``:

``F[j] = XOR of g[(p - 1 - i) mod 1024] over 0 <= i < L with i mod W = j``

Adding one bit ``b`` uses the bit ``e = g[(p - L) mod 1024]`` that leaves the
window, read before the write:

``F' = {F[W-2:0], F[W-1]} ^ b ^ (e << (L mod W))``

where ``b`` lands on bit 0. Two bits are added as two steps in order, and the
second step's leaving bit is ``g[(p + 1 - L) mod 1024]``. Both leaving bits are
older than any bit a wrong path can have written, because at most 2 bits per
FTQ entry run ahead of the oldest checkpoint and 640 + 128 is below 1,024.

.. list-table:: Folds (one ``dmi_bpu_fold`` each)
   :header-rows: 1

   * - fold
     - length
     - width
     - use
   * - ``I_t``, ``t`` from 1 to 6
     - ``L_t``
     - 10
     - tagged table index
   * - ``T_t``
     - ``L_t``
     - 12
     - tagged table tag
   * - ``U_t``
     - ``L_t``
     - 11
     - tagged table tag
   * - ``J_k``, ``k`` from 1 to 5
     - ``L_k``
     - 9
     - ITTAGE table ``k`` index and first tag fold
   * - ``X_k``
     - ``L_k``
     - 8
     - ITTAGE table ``k`` second tag fold

ITTAGE asks for an index fold of width 9 and tag folds of widths 9 and 8 of
each of its five lengths. The index fold and the first tag fold fold the same
bits into the same width, so one register ``J_k`` serves both.

The history unit exports the folds that P1 sees for the block in P1 (the same
timing as the TAGE indices) on two flat buses of ``dmi_bpu_hist``, which
``dmi_bpu`` carries as ``hist_tage_folds`` and ``hist_ittage_folds``:

.. list-table::
   :header-rows: 1

   * - bus
     - width
     - bits of table ``t`` or ``k``
   * - ``tage_folds``
     - 198
     - base ``33 * (t - 1)``: ``I_t`` at 9:0, ``T_t`` at 21:10, ``U_t`` at 32:22
   * - ``ittage_folds``
     - 130
     - base ``26 * (k - 1)``: index fold ``J_k`` at 8:0, tag fold ``J_k`` at 17:9, tag fold ``X_k`` at 25:18

Update
~~~~~~

The pointer, buffer and folds are one state ``H``. Adding bits to ``H``
writes them into the buffer at the pointer, steps every fold and advances the
pointer. In every cycle the first matching row decides the next state:

.. list-table::
   :header-rows: 1

   * - cycle
     - next ``H``
   * - reset
     - zero
   * - ``ftq_rec_valid`` high
     - unchanged
   * - the cycle after ``ftq_rec_valid`` (restore)
     - the restored state, plus the P1 bits when the P1 block is written
   * - P3 overrides
     - the P3 block's entering state plus its P2 bits
   * - P2 overrides
     - the P2 block's entering state plus its P2 bits
   * - the P1 block is written
     - ``H`` plus the P1 bits
   * - otherwise
     - unchanged

The history that P1 sees is ``H``, except in the restore cycle, where it is
the restored state (see Recovery) through a bypass. P1 reads the two leaving
bits of every length at the pointer it sees, and the block carries that
state (pointer, every fold, the twelve leaving bits) into P2 and P3. A P2 or
P3 correction therefore needs no buffer read, and it overwrites the bits the
block wrote in P1. In the restore cycle the P1 bits follow the restored bits
in the buffer and in every fold.

Recovery
--------

In the cycle ``ftq_rec_valid`` is high, the PC register loads
``ftq_rec_target`` and the checkpoint of ``ftq_rec_ptr`` is read. The block
in P2 is dropped, and its push or pop and its checkpoint write are skipped.
The P1 block does not enter P2, and the history registers hold. These are
the restart that the interface note lets a backend redirect drive in its own
cycle. The return stack's cancel of the P2 push also gates ``bp_ras_drop``
in that cycle, so ``RAS_DROP``'s pulse waits on the redirect. It feeds only
the counter's event register, and the prediction model checks the pulse in
this cycle.

In the next cycle the return stack is restored from the checkpoint and the
instruction's own effect is applied through the steps above, with
``start + 2 * (offset + 1)`` from ``ftq_rec_start`` and ``ftq_rec_offset`` as
the pushed address. The FTQ fields are registered in the redirect cycle and
the address is added in the next one, because they arrive late:

.. list-table::
   :header-rows: 1

   * - ``ftq_rec_kind``
     - effect
   * - ``CALL``, ``ICALL``
     - push
   * - ``RET``
     - pop
   * - ``RETCALL``
     - pop then push
   * - every other kind
     - restore only

In the same cycle the history is restored from the checkpoint's history
state plus the redirecting instruction's own bits. The bits are formed from
the checkpoint's slot fields and the registered offset ``o`` and kind:

#. a 0 for slot 0 when the checkpoint marks it conditional and its offset is
   below ``o``
#. a 0 for slot 1 under the same rule
#. a 1 when the kind is ``BRANCH_T``, a 0 when it is ``BRANCH_NT``, nothing
   for every other kind

When this gives three bits, the first is dropped. The checkpoint's leaving
bits step the folds, so the restore reads nothing from the buffer. The
restored state is what P1 sees in that cycle, so the target block's indices
are hashed from the checkpoint through a bypass while the history registers
reload. Every source repairs the same way.

A push in the recovery can be dropped and pulses ``bp_ras_drop`` in that
cycle like any other. P2 is empty in that cycle, and the target block is in
P1. Every source (``ftq_rec_src``) repairs the same way, and each of two
redirects in consecutive cycles restores in the cycle after it.

A redirect must not name the block in P2 or P3, because its checkpoint and
metadata rows are being written. Delivery takes five cycles, so this cannot
happen in the IFU, and an assertion checks it.

Training
--------

A commit is accepted in cycle ``c`` when ``ftq_cm_valid`` and
``bp_cm_ready`` are high. Its metadata row is read in the first cycle the
commit is offered, which is ``c`` itself unless the commit waits, and the read
data is held until ``c + 1``. The FTQ frees an entry when the backend commits
it, so while a commit waits on a full update queue the FTQ can fill and give
the same row to a new block. That block's P3 write comes at least two cycles
after the first offer, so the held data is still the committed block's. An
assertion checks that no metadata write meets the read. The updates are
formed in cycle ``c + 1`` from the commit fields registered in ``c`` and the
metadata. An entry flagged by the sweep, or whose last backend redirect was
``EXCEPT`` (``ftq_cm_redirected`` set and ``ftq_cm_kind`` equal to
``EXCEPT``), trains no table.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``c``
     - commit accepted, metadata read launched unless the commit was already offered
   * - ``c + 1``
     - updates formed. At the end of the cycle the micro BTB is written, the BTB and bimodal updates enter their queues, and the bottom pointer and committed stack move
   * - ``c + 2``
     - the micro BTB update is seen by the P1 lookup, and a queue head can be written
   * - ``t + 1``
     - a macro row written in cycle ``t`` is seen by a lookup launched in ``t + 1`` or later

Micro BTB
~~~~~~~~~

The update searches the micro BTB afresh in ``c + 1`` for the tag of
``ftq_cm_start``. It does not reuse the P1 result. The final exit is
``ftq_cm_taken``, ``ftq_cm_offset`` and ``ftq_cm_cfi`` with the next start
``ftq_cm_target`` when taken and ``start + 2 * (offset + 1)`` otherwise. Its
history bit count is the number of records ``k`` with ``ftq_cm_br_valid[k]``
set, type ``BRANCH`` and an offset not above ``ftq_cm_offset``. The exit is
kept when it is taken, when it is not taken at record 1's offset below 15
with record 1 valid (a block cut after its second branch, the rule that also
sets the BTB cut bit), or when it is not taken at offset 15 with a history bit
count above 0. The last case keeps a block with not-taken branches from a P2
override on its history bits alone. The exit decides the action:

.. list-table::
   :header-rows: 1

   * - search
     - final exit
     - action
   * - hit
     - kept, same taken bit, offset, type, next start bits 63:1 and count
     - counter incremented, saturating at 3
   * - hit
     - kept, with any of those different
     - exit rewritten, counter 2
   * - hit
     - not kept
     - counter decremented, saturating at 0, the entry stays valid
   * - miss
     - kept
     - entry at the round-robin pointer written with counter 2 and made valid, pointer incremented
   * - miss
     - not kept
     - nothing

A steady loop through a cut block therefore runs from the micro BTB, whose
not-taken exit, next start and count of 2 agree with P2. A not-taken exit
that is not kept (for example one cut short by a redirect) is never stored, so
it cannot shorten the block at P1.

The round-robin pointer is 6 bits and moves only on an allocation, which
overwrites its entry whether or not it is valid. Entries are invalidated only
by reset.

Main BTB
~~~~~~~~

The new entry is built from the predecode records. A block with no valid
record gives an all-zero entry. Otherwise the entry has valid set, the tag of
``ftq_cm_start``, the cut bit, and slot ``k``
built from record ``k`` when ``ftq_cm_br_valid[k]`` is set (an all-zero slot
otherwise). A record is the exit when ``ftq_cm_taken`` is set and
``ftq_cm_offset`` equals the record's offset. The cut bit is set when
``ftq_cm_br_more`` is set, or when record 1 is valid and the final exit is
not taken at record 1's offset below 15. A block cut at its second branch
ends there and reports no further branch, so the second rule keeps its cut. The slot takes the record's
offset and type, and its target is chosen by type:

.. list-table::
   :header-rows: 1

   * - record type
     - target
   * - ``IJUMP``, ``ICALL``
     - ``ftq_cm_target`` when the record is the exit, otherwise none
   * - ``RET``, ``RETCALL``
     - none, and the slot always has code 3 and zero low bits
   * - every other type
     - the record's target

A slot with no target gets code 3 and zero low bits. A slot with a target
gets the first matching code of 0, 1 and 2 for its bits 63:21, and its bits
20:1 as the low bits. When none matches it gets code 3 and zero low bits. An
``IJUMP`` or ``ICALL`` slot with code 3 is a far indirect slot at P2. An
``IJUMP`` or ``ICALL`` record that is not the exit copies the code and low
bits of the old entry's slot ``k`` when the block hit at P2 and that slot is
valid with the same offset and type.

The update is queued when the block hit at P2 or the new entry is valid,
except when it hit and the new entry equals, in all 128 bits, the entry read
at P2. A block with no records therefore clears a hitting entry.

Every decision uses the snapshot taken at P2, which can be older than
writes of the same block that are queued or already written. The way is
therefore chosen in ``c + 1`` as the first of:

#. the way of the newest queued BTB update to the same set whose entry bits
   20:0 (valid and tag) equal valid and the block's tag
#. the way of the newest of the last 8 BTB macro writes (the write log) with
   the same set, valid and tag
#. the hit way when the block hit at P2
#. the lowest way whose valid bit was clear at P2
#. the victim pointer

A block that missed at P2, finds no match in steps 1 and 2, and whose
snapshot is older than the log is not queued, because its block may have been
installed since. The snapshot age is the BTB write count (8 bits, reset to 0,
incremented by every macro write of a queue head) at the cycle the block's
lookup was launched, recorded in the metadata, subtracted from the count in
``c + 1``. It is older than the log when the difference is above 8. The write
log and the count ignore heads lost to the sweep.

The victim pointer is one 2-bit counter for the whole table. It is reset to 0
and increments modulo 4 each time it is used. The queued write carries the
set, the way and the whole entry. No set ever holds two valid entries with
one tag, which the bound checker asserts on every BTB write.

Bimodal
~~~~~~~

Counter ``k`` of the new row starts from counter ``k`` of the row read at P2.
For each valid record ``k`` of type ``BRANCH``, the counter increments
(saturating at 3) when the record is the exit and decrements (saturating at
0) otherwise. The other counter keeps its snapshot value. The update is
queued when some valid record is a ``BRANCH`` and the four counter bits
changed, and the written row is those bits with bits 7:4 zero.

Tagged tables
~~~~~~~~~~~~~

Slot ``k`` of a committed block trains when record ``k`` is valid and of
type ``BRANCH``. Its outcome ``o`` is 1 when the record is the exit. The
metadata gives, for the slot, the provider ``P``, the alternate prediction
and the direction used at P2, and for every table ``t`` the entry ``E_t`` read
at P2 with the block's ``h_t`` and tag. The prediction of the provider is
``pred_P``. The new entries start as the snapshots, and the steps run in
order:

#. Provider. When ``P`` is above 0, its counter moves towards ``o``
   (incremented when ``o`` is 1, decremented otherwise, saturating at 3 and
   -4). When ``pred_P`` differs from the alternate prediction, its useful
   field is incremented (saturating at 3) when ``pred_P`` equals ``o`` and
   decremented (saturating at 0) otherwise.
#. Use-alternate counter. When the provider was new at P2 (``P`` above 0,
   snapshot useful 0 and snapshot counter weak) and ``pred_P`` differs from
   the alternate prediction, the counter is incremented when the alternate
   prediction equals ``o`` and decremented otherwise, saturating at 15 and 0.
#. Allocation. When the direction used at P2 differs from ``o`` and ``P`` is
   below 6, the lowest table ``t`` above ``P`` whose snapshot useful field is
   0 takes a new entry: valid, the block's tag of table ``t``, counter 0 when
   ``o`` is 1 and -1 otherwise, useful 0. When every table above ``P`` has a
   useful field above 0, each of them instead has its useful field
   decremented. This is the graceful useful-bit reset, which needs no sweep
   and no read.

Table ``t`` writes the row of slot ``k`` when the new entry differs from the
snapshot in any of its 18 bits. Slot 0 is processed before slot 1 for the
use-alternate counter, which is updated at the end of ``c + 1`` and seen by
P2 from ``c + 2``. A table's update is queued when it writes either slot, and
it carries ``h_t``, a write enable per slot and both new entries. The macro
row written is the new entry with bits 31:18 zero.

An update is dropped when it equals, in all 48 bits, the update just before
it in its table's queue: the newest queued one, or, with an empty queue, the
last one written from the queue (a head lost to the sweep does not count,
and nothing counts after reset). Commits of a block that was predicted before
its previous update landed form that update again from the same stale
snapshot, and in a tight loop the lookup of the same row would block each
repeat in every cycle until the FTQ fills.

Queues and banks
~~~~~~~~~~~~~~~~

The BTB, the bimodal table and each tagged table have a queue of 4
updates, written in commit order. The eight queues run independently of each
other and of the micro BTB. ``bp_cm_ready`` is high when each
queue's count, plus one when a commit was accepted in the previous cycle, is
below 4. The extra
one counts every such commit, whether or not it queues an update (a sweep or
``EXCEPT`` block, or an unchanged BTB entry, still counts).

The head of a queue is written in cycle ``t`` when the queue held it at the
start of ``t`` and the P1 lookup launched in ``t`` does not use its bank. A
tagged table's update uses the bank pair ``h_t[1:0]`` (both slot banks),
which is the pair its lookup reads, so it waits whenever the lookup of the
same table reads the same pair, whatever slots it writes. An
update is never written in the cycle it is queued, and a queue can take one
update and write another in one cycle. During the sweep no lookup is launched,
so a head is always written. A head written in a cycle in which its table's
macros are swept is lost, because the sweep owns the macro port. This applies
to the BTB and the tagged tables for ``n`` below 256 and to the bimodal
table for every sweep cycle.

Regfiles
--------

Every FTQ entry has a checkpoint row and a metadata row, each in a
``dmi_ram_1r1w`` regfile of ``FTQ_ENTRIES`` rows. Both are written for every
live P2 block, the checkpoint in its P2 cycle and the metadata in its P3
cycle. Both describe the state entering the block.

.. list-table:: Checkpoint (333 bits)
   :header-rows: 1

   * - bits
     - field
   * - 5:0
     - return stack top
   * - 6
     - top live
   * - 12:7
     - write pointer
   * - 17:13
     - position
   * - 27:18
     - history pointer ``p``
   * - 39:28
     - leaving bits, table ``t`` at ``28 + 2 * (t - 1)``: ``g[p - L_t]`` then ``g[p + 1 - L_t]``
   * - 40
     - slot 0 conditional, set when the block hit at P2 and slot 0 is a valid ``BRANCH``
   * - 44:41
     - slot 0 offset, zero without a hit
   * - 45
     - slot 1 conditional
   * - 49:46
     - slot 1 offset, zero without a hit
   * - 247:50
     - TAGE folds, the ``tage_folds`` layout
   * - 332:248
     - ITTAGE folds, table ``k`` at ``248 + 17 * (k - 1)``: ``J_k`` at 8:0, ``X_k`` at 16:9

The history fields are the state that P1 saw for the block, and the return
stack fields the state entering its P2 push or pop. The regfile is tiled into
64x64 macros by ``dmi_ram_1r1w``.

.. list-table:: Metadata (511 bits)
   :header-rows: 1

   * - bits
     - field
   * - 127:0
     - hit way's entry, zero without a hit
   * - 128
     - BTB hit
   * - 130:129
     - hit way, 0 without a match
   * - 134:131
     - valid bit of each way as read at P2
   * - 138:135
     - bimodal row bits 3:0 as read at P2
   * - 144:139
     - return stack write pointer entering the block
   * - 152:145
     - BTB write count when the lookup was launched
   * - 500:153
     - table ``t`` at ``153 + 58 * (t - 1)``: ``h_t`` at 9:0, tag at 21:10, slot 0 entry at 39:22, slot 1 entry at 57:40 (entry bits 17:0 as read)
   * - 510:501
     - slot ``k`` at ``501 + 5 * k``: provider at 2:0, alternate prediction at 3, direction at 4

Observation signals
-------------------

The reference model sees these signals in the ``dmi_bpu`` scope, beside the
ports:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``tage_p2_valid``
     - 1
     - P2 holds a block (the cycle its TAGE fields below are valid)
   * - ``tage_p2_provider``
     - 6
     - provider of slot ``k`` at ``3 * k``
   * - ``tage_p2_direction``
     - 2
     - direction of slot ``k``
   * - ``tage_wr_fire``
     - 6
     - the head of table ``t``'s queue leaves it in this cycle (bit ``t - 1``), written or lost to the sweep
   * - ``tage_wr_index``
     - 60
     - ``h_t`` of that head at ``10 * (t - 1)``
   * - ``tage_wr_slots``
     - 12
     - slot write enables at ``2 * (t - 1)``
   * - ``tage_wr_entries``
     - 216
     - slot 0 entry at ``36 * (t - 1)``, slot 1 entry 18 bits above
   * - ``hist_p1_pointer``
     - 10
     - history pointer that P1 sees
   * - ``itt_wr_fire``
     - 5
     - the head of ITTAGE table ``k``'s queue leaves it in this cycle (bit ``k - 1``), written or lost to the sweep
   * - ``itt_wr_index``
     - 45
     - index of that head at ``9 * (k - 1)``, bank at index bit 0 and macro row at bits 8:1
   * - ``itt_wr_entry``
     - 320
     - entry of that head at ``64 * (k - 1)``

ITTAGE
------

ITTAGE predicts the target of an indirect exit that is not a return
(``IJUMP`` and ``ICALL``). It has five tagged tables of 512 entries. Table
``k`` (1 to 5) uses the ``k``-th shortest of the six TAGE history lengths,
which are the lengths of TAGE tables 1 to 5, so table 5 has the longest
history. Each table has 2 banks of one 256x64 macro, and a row holds one
entry.

Entry
~~~~~

.. list-table:: ITTAGE entry
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 9:1
     - tag
   * - 11:10
     - confidence counter
   * - 12
     - useful bit
   * - 61:13
     - target bits 49:1
   * - 63:62
     - useful epoch

The predicted target of an entry for block start ``s`` is
``{s[63:50], entry[61:13], 1'b0}``, so ITTAGE reaches every target within
the block's 1 PiB region, far beyond the main BTB's reach. A target whose
bits 63:50 differ from those of its block start is stored (bits 49:1) but
never predicted. The training never finds such a provider correct, so its
counter falls to 0, it keeps the same field, and the jump allocates again on
every mispredict. Once such an entry provides, P3 also overrides a correct
micro BTB target of that jump with the wrong upper bits. Canonical Sv39 and
Sv48 addresses have equal bits 63:47, so this only affects jumps between the
two halves of the address space, and in bare mode jumps across a 2**50
boundary.

The confidence counter is an unsigned value from 0 to 3 that saturates at
both ends. The useful bit counts only while the entry's useful epoch equals
the global epoch (see below). We call an entry useful when its useful bit is
set and its epoch equals the global epoch as it stands at update formation.

Index and tag
~~~~~~~~~~~~~

The history unit provides, for table ``k``, the folds ``J_k`` (9 bits) and
``X_k`` (8 bits) of history length ``L_k`` on ``hist_ittage_folds`` (see
Folded histories), valid in P1 for the block in P1. ``J_k`` serves as the
index fold and the first tag fold. For block start ``s``:

.. list-table::
   :header-rows: 1

   * - value
     - formula
   * - index (9 bits)
     - ``s[9:1] ^ s[18:10] ^ J_k``
   * - bank
     - index bit 0
   * - macro row
     - index bits 8:1
   * - tag (9 bits)
     - ``s[18:10] ^ s[27:19] ^ J_k ^ {X_k, 1'b0}``

Lookup
~~~~~~

P1 launches the five lookups in the cycles in which it launches the main BTB
lookup (after the sweep and with ``ftq_alloc_ready`` high), one bank of
every table per cycle. The read data and the tags registered from P1 reach
P2 in the next cycle. In P2, table ``k`` hits when its entry's valid bit is
set and entry bits 9:1 equal the block's tag ``k``. A block predicted during
the sweep never hits.

* The provider is the hitting table with the largest ``k``.
* The alternate is the hitting table with the largest ``k`` below the
  provider.
* ITTAGE predicts when the provider exists. Its target is the alternate's
  target when the provider's counter is 0 and the alternate exists, and the
  provider's target otherwise.

The P2 results are registered with the rest of the P3 registers, in every
cycle in which P2 holds a block.

P3 override
~~~~~~~~~~~

P3 overrides (``bp_p3_valid``) when all of these hold:

* a block is in P3
* the block's P3 exit (the P2 exit) is taken and its type is ``IJUMP`` or
  ``ICALL``
* ITTAGE predicts, and the predicted target differs from the P3 next start
  in bits 63:1

A far indirect exit (see P2) follows the same rule. A far exit for which
ITTAGE does not predict goes to its P2 next start, and the backend redirects
it when that is wrong.

``bp_p3_taken``, ``bp_p3_offset`` and ``bp_p3_cfi`` show the P3 exit.
``bp_p3_target`` is the ITTAGE target when the exit is a taken ``IJUMP`` or
``ICALL`` and ITTAGE predicts, and the P2 next start otherwise. Like the P2
override, the P3 override is not gated by ``ftq_rec_valid``.

In the override cycle the younger blocks in P1 and P2 are squashed:

* ``bp_p1_valid`` and ``bp_p2_valid`` are low, so the P1 block is not
  written and P2 does not override
* the P2 block does not push or pop the return stack (and a push dropped on
  a full stack does not pulse ``bp_ras_drop``), writes no checkpoint and
  does not enter P3
* the PC register loads ``bp_p3_target`` unless ``ftq_rec_valid`` is high
* the FTQ rewrites the exit of the P3 entry and drops every younger entry, in
  the queue and in fetch

In the next cycle P2 and P3 are empty and P1 holds the block at the ITTAGE
target, which is written unless the FTQ is full. The two squashed blocks are
the two bubbles of an ITTAGE override, and a block of a correctly predicted
target follows its overriding block three cycles after it was written in
P1.

The override leaves the P3 block's own exit unchanged except for its target,
so its return stack push (an ``ICALL`` pushes ``start + 2 * (offset + 1)``)
and its history bits, which were applied in its P2 and P1 cycles, stay
correct. The only state to repair is that of the two squashed blocks, and
the repair is the same as for the block squashed by a P2 override: the P2
block's push or pop is suppressed above, and the history seen by the next
P1 block is the history after the P3 block, exactly as if the two squashed
blocks had never been predicted. No checkpoint is read.

Metadata
~~~~~~~~

Every block in P3 writes an ITTAGE metadata row beside its metadata row, in
a second ``dmi_ram_1r1w`` regfile of ``FTQ_ENTRIES`` rows with the same write
and read timing. The alternate target used for the useful bit is the
alternate's target when the alternate exists and the P2 next start
otherwise.

.. list-table:: ITTAGE metadata (160 bits)
   :header-rows: 1

   * - bits
     - field
   * - ``21*(k-1)+8 : 21*(k-1)``
     - index of table ``k`` (``k`` from 1 to 5)
   * - ``21*(k-1)+17 : 21*(k-1)+9``
     - tag of table ``k``
   * - ``21*(k-1)+18``
     - useful bit of table ``k``'s entry as read at P2
   * - ``21*(k-1)+20 : 21*(k-1)+19``
     - useful epoch of table ``k``'s entry as read at P2
   * - 107:105
     - provider ``k``, 0 when no table hits
   * - 109:108
     - provider's counter, 0 without a provider
   * - 158:110
     - provider's entry bits 61:13, 0 without a provider
   * - 159
     - alternate differs, the provider's target differs from the alternate
       target in bits 63:1 (0 without a provider)

The index, tag, useful bit and epoch of a table are recorded whether or not
it hits.

Training
~~~~~~~~

The ITTAGE update is formed in cycle ``c + 1`` with the other updates, from
the ITTAGE metadata and the commit fields. Only a committed block that
trains (not a sweep or ``EXCEPT`` block) whose final exit is taken with type
``IJUMP`` or ``ICALL`` updates ITTAGE. Let ``T`` be ``ftq_cm_target``, ``p``
the provider and ``E`` the global epoch at formation. The block was
mispredicted when ``ftq_cm_redirected`` is set and ``ftq_cm_kind`` is
``IJUMP`` or ``ICALL``.

When a provider exists, the provider's target is correct when
``{s[63:50], field, 1'b0}`` equals ``T`` in bits 63:1, and its new entry is:

.. list-table::
   :header-rows: 1

   * - field
     - new value
   * - valid, tag
     - 1, the provider's tag from the metadata
   * - counter
     - plus one saturating at 3 when correct, otherwise minus one saturating
       at 0
   * - target bits 49:1
     - ``T[49:1]`` when not correct and the old counter is 0, otherwise the
       old field
   * - useful bit
     - ``correct`` when the alternate differs, otherwise the old useful state
       (bit set and epoch equal to ``E``)
   * - useful epoch
     - ``E``

The provider write is queued only when the counter, the target field or the
useful bit differs from the old value (the useful bit compared with the old
useful state).

When the block was mispredicted and the provider is not table 5 (or there is
no provider), one entry is allocated. The candidate is the lowest table
above the provider (above 0 without a provider) whose entry was not useful.
It is written with valid 1, the table's tag from the metadata, counter 1,
useful bit 0, ``T[49:1]`` and epoch ``E``. The provider update and the
allocation go to different tables, so a commit queues at most one write per
table.

Useful bits are aged by the epoch. A 6-bit failure counter, reset to 0,
increments when an allocation finds no candidate and decrements, saturating
at 0, when it finds one. A failure that finds the counter at 63 clears it
and increments the 2-bit global epoch (reset to 0), which ends the useful
state of every entry not rewritten since. An entry from four epochs ago
counts as useful again, which only affects the choice of a victim.

Queues and banks
~~~~~~~~~~~~~~~~

Each ITTAGE table has a queue of 4 writes (index and entry), in commit
order. A write enters its queue at the end of ``c + 1``. The head is written
in cycle ``t`` when the queue held it at the start of ``t`` and the lookup
launched in ``t`` does not use its bank. ``bp_cm_ready`` also requires each
ITTAGE queue's count, plus one when a commit was accepted in the previous
cycle, to be below 4. The sweep writes zero to row ``n`` of every ITTAGE
macro in sweep cycles ``n`` below 256, like the BTB, so a zero entry is
invalid.

Checks
~~~~~~

The bound checker ``dmi_ittage_checker`` holds the override rules: an
override comes only from a live P3 block with a taken ``IJUMP`` or ``ICALL``
exit and a different target, P1 and P2 are squashed in its cycle and empty
in the next, the overriding block was written two cycles before, and the
block at the new target is offered in the next cycle. ``dmi_ittage_train_checker``
holds the queue bounds, and the formal check ``bpu_queue`` proves them for the
five ITTAGE queues with the BTB and bimodal queues.

``dmi_ittage_checker`` also observes every ITTAGE table write, so that a
reference model can compare the writes directly rather than through later
predictions. In its instance ``u_ittage_checker`` in the ``dmi_bpu`` scope,
these signals describe the cycle in which a queue head leaves its queue:

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``itt_obs_fire``
     - 5
     - table ``k``'s head leaves its queue (bit ``k - 1``)
   * - ``itt_obs_written``
     - 5
     - that head reaches its macro, which is every head that leaves outside sweep cycles ``n`` below 256
   * - ``itt_obs_bank``
     - 5
     - bank of table ``k``'s head (bit ``k - 1``)
   * - ``itt_obs_row``
     - 40
     - macro row of table ``k``'s head at ``8 * (k - 1)``
   * - ``itt_obs_entry``
     - 320
     - written entry of table ``k`` at ``64 * (k - 1)``

The same checker asserts that every written entry is valid and that a head
never leaves its queue in a cycle in which its bank is read.

The top-level test ``top_ittage_override`` runs the interpreter program and
times every P3 override that the FTQ takes, from the P1 write of the
overriding block to the P1 write at its new target. It fails unless every
measured override costs exactly two bubbles and at least 50 are measured.
``top_ittage_itlb`` runs a dispatch loop in S mode that flushes the TLB
before every indirect call to one of four handler pages, so every ITTAGE
target is on a page that misses in the ITLB. It fails unless at least 50
overrides are followed by an L2 TLB request for the target page, and the
backend checks that the walked target delivers the correct path. Every
top-level test prints the indirect misprediction rate (``IJUMP`` and
``ICALL`` lanes whose predicted next address was wrong, over all such lanes
retired).

``top_ras_wrongpath`` recurses to a random depth of 1 to 16, so the base
case mispredicts and the wrong path keeps calling past the 32 nodes of the
return stack until the redirect. The committed nesting never exceeds 18
calls, so every return is within the stack's reach. The test fails unless
pushes were dropped and every retired return that was predicted taken went
to the right address, which shows that the checkpoint restores the stack
exactly after the overflow.

A return that is not predicted taken is not counted, because its block
never reached the return stack. Such a block was predicted during the init
sweep, which predicts fall-through and trains nothing, or it missed in both
the micro BTB and the main BTB. Every one of them is redirected as a return
and repaired by the recovery pop. With seed 1 (``make test-top_ras_wrongpath``
and ``make test-top_b_ras_wrongpath``) 13 of 2,086 retired returns mispredict
in both variants and none of them was predicted taken:

* ten are in blocks predicted during the sweep
* two are in the first blocks after the sweep that start at the return
  address inside the recursion, the second predicted before the commit of
  the first had written the BTB
* one is in the first block after the sweep that starts at the return
  instruction itself (the target of the base case's branch)

How many returns fall inside the sweep depends on how fast the program
runs, so a limit on all mispredicted returns would measure the memory
latency rather than the return stack.

Verification
------------

The unit testbench (``dv/unit/bpu``) drives the BPU ports with an FTQ and
backend model. The backend executes a program held in the testbench, resolves
each block against the final FTQ exit after P2, and redirects a mispredicted
block after a random delay. Commits follow in order with predecode records
taken from the program. A transaction-level model of the micro BTB, main BTB,
bimodal table, return stack, queues and sweep, written from this note, runs
on the same inputs, and every P1, P2 and P3 output, ``bp_cm_ready`` and
``bp_ras_drop`` must agree with it bit for bit in every cycle. The bound
checkers in ``dv/checkers`` hold the handshake, override, recovery, queue and
return stack properties.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
     - checked
   * - ``bpu_random``
     - random program of 1,500 instructions, commits held back in 20% of cycles and, about every 500 cycles, for 40 to 120 cycles so that the FTQ fills and P1 waits, redirects including ``EXCEPT`` and ``REFETCH``, reset in mid-traffic, redirects during the sweep
     - model agreement, overrides, redirects during the sweep, a reset and correctly predicted returns are reached
   * - ``bpu_loop``
     - one-block loop with a taken branch to its own start
     - a taken block written in every cycle of the second half of the run (target 2)
   * - ``bpu_bubble``
     - ring of 80 jumps, more than the micro BTB holds
     - every block overridden by a main-BTB taken hit, two cycles per block (target 2)
   * - ``bpu_ras``
     - shallow calls whose first blocks after a call and a return mispredict, and a guard that sends the wrong path into a recursion of more than 32 calls with redirects 60 to 70 cycles late
     - model agreement, dropped pushes, and no mispredicted return target once the wrong-path overflows have been repaired
   * - ``bpu_far``
     - ring of 40 indirect calls and jumps near the boot address to handlers 12 MiB below and 16 MiB above it, every third with two targets, 20% stalls, reset in mid-traffic
     - model agreement, at least 1,000 far exits after the sweep, at least 100 P3 overrides to a far target, and at least 40% of far exits predicted right

The testbench FTQ raises ``ftq_alloc_ready`` whenever it has a free entry
and keeps a commit offered until ``bp_cm_ready`` takes it, as the FTQ does.
With this FTQ the four tests pass with the default seed, and other seeds
were not run. With an earlier FTQ that also dropped ready and withdrew commit
offers at random, seeds 2 to 13 (100,000 cycles random, 20,000 cycles
return stack) all agreed with the model, and every run passed except random seed 9, whose program calls without
ever returning, so the run reaches no predicted return and reports a failure.
``BPU_SEED`` and ``BPU_RANDOM_CYCLES`` select longer runs.

``bpu_far`` fails until the reference model predicts far indirect slots as
this note states. Run from a copy of the testbench that does not stop at a
model mismatch, at seeds 1 to 4 it predicted 1,237 of 2,813, 1,289 of 2,823,
1,389 of 2,879 and 1,305 of 2,851 far exits right, with 1,367 to 1,501 P3
overrides to a far target. With the earlier P2 rule, seed 1 predicted none of
2,245 right.

The formal check ``bpu_queue`` proves by k-induction (depth 6) at an 8-entry
FTQ that each update queue's count plus the update being formed never exceeds
4, that ``bp_cm_ready`` is low with a full BTB queue, and that the queue
pointers agree with the counts. The same properties are in the bound checker.

Three bound checkers cover the history and the queues. ``dmi_bpu_hist_checker``
keeps its own copy of every checkpoint's pointer and slots and checks the
pointer after every redirect, override and written P1 block, and checks that
no BTB write leaves two valid ways of a set with one tag.
``dmi_bpu_fold_checker`` recomputes every fold from the buffer in every cycle
outside a restore. ``dmi_bpu_queue_checker`` checks that every update a
queue takes is written exactly once and in order. The top-level test
``top_cut_loop`` runs a ring of blocks cut after their second branch and
requires two cycles per taken jump (two blocks, no bubble).

The transaction-level model and the unit tests above were written before
TAGE and the history. Until the model follows this note, the unit and model
tests disagree wherever TAGE changes a direction. The return stack and the
pipeline have no formal proof.
