Prediction pipeline
===================

The prediction pipeline (``dmi_bpu``) predicts one fetch block per cycle and
writes it into the FTQ. P1 holds the block start in the PC register, takes the
next start from the micro BTB in the same cycle and shifts the micro BTB's
branch bits into the global history. P2 reads the main BTB, the bimodal table
and six tagged tables (TAGE), pushes or pops the return stack and overrides P1
when its exit or its history bits disagree. P3 overrides an indirect target
from ITTAGE and writes the training metadata. Commits come back through a
training unit that queues the table updates.

=====================  =============================================================================
module                 contents
=====================  =============================================================================
``dmi_bpu``            init sweep, P1 handshake and lookup launch, history, P2 registers and
                       override, connections
``dmi_bpu_p1``         PC register, boot cycle, P1 exit from the micro BTB
``dmi_bpu_p2``         tag match, exit of every way for each direction pair, way select and
                       difference from the P1 exit
``dmi_bpu_p3``         P3 registers, metadata word, ITTAGE, P3 override
``dmi_bpu_recover``    checkpoint regfile, restored history bits, return stack
``dmi_bpu_tables``     main BTB, bimodal and tagged tables with their training
``dmi_ubtb``           micro BTB, 64 entries in flops
``dmi_bpu_table``      one banked table of ``dmi_ram_1rw`` macros
``dmi_bpu_tage``       six tagged tables, hashes, P2 direction of both slots
``dmi_bpu_hist``       history buffer, pointer, folded histories, update and repair
``dmi_bpu_fold``       one folded history register
``dmi_bpu_queue``      one table's update queue
``dmi_ras``            speculative return stack (32 linked nodes), committed stack
``dmi_bpu_train``      metadata regfile, update formation, BTB and bimodal queues
``dmi_bpu_hash``       table indices and tags of a block start
``dmi_ittage``         ITTAGE tables, lookup, provider and P3 target
``dmi_ittage_train``   ITTAGE metadata regfile, update formation and queues
=====================  =============================================================================

Every exit has the four fields of the microarchitecture note (taken, offset,
cfi, target). The next start of a P2 or P3 exit is its target when taken and
``start + 2 * (offset + 1)`` otherwise, so a full block (offset 15) is
followed by ``start + 32``. ``bp_p2_target`` and ``bp_p3_target`` carry that
next start, also for a not-taken exit. ``bp_p1_target`` carries the next start
that P1 predicts, which for a not-taken exit can differ from this rule.

Pipeline
--------

P1
~~

P1 looks the PC register up in the micro BTB. The entry is used when the
sweep is over, the lookup hits and the entry's counter is 2 or 3. A used entry
gives its stored exit (taken bit, offset, type, next start) and its history
bit count. Any other lookup gives a not-taken exit with offset 15, type
``NONE``, next start ``start + 32`` and no history bits. Because the tags are
partial, a lookup can hit another block's entry and predict that block's
fall-through, which P2 then overrides.

``bp_p1_valid`` is high in every cycle and does not depend on
``ftq_alloc_ready``, ``ftq_rec_valid`` or an override. The block is written
when ``ftq_alloc_ready`` is high, and it moves to P2 unless ``ftq_rec_valid``
is high in the same cycle. In an override cycle the FTQ drops the write,
because it lands past the new predict pointer, and the block does not enter
P2.

The PC register loads, in priority order:

#. ``csr_boot_addr`` during reset
#. ``ftq_rec_target`` when ``ftq_rec_valid`` is high
#. the P3 next start when P3 overrides
#. the P2 next start when P2 overrides
#. the P1 next start when the block is written
#. ``csr_boot_addr`` in the first cycle after reset

Otherwise it holds. In the first cycle after reset the block start is
``csr_boot_addr`` as it stands then, not the PC register, because the boot
address may settle only as reset falls.

In every cycle after the sweep with ``ftq_alloc_ready`` high, P1 launches the
main BTB set, the bimodal row, both entries of every tagged table and the
five ITTAGE entries into the macros, indexed from the block start and the
folded histories that P1 sees. The launch does not wait for an override or a
redirect, so such a cycle still reads and still occupies a bank. For the P2
compare, P1 also computes the upper start bits (63:21) plus one, unchanged and
minus one, and compares each with the upper bits of its own next start.

P2
~~

P2 holds a block when P1 wrote one in the cycle before without a redirect in
that cycle. It sees the four ways of the set, the bimodal row and the return
stack's predicted address as they stand at the start of the cycle.

Way ``w`` matches when its valid bit is set and entry bits 20:1 equal the
block's BTB tag. The BTB hits when some way matches and the block was not
predicted during the sweep, and the hit way is the lowest matching way. A slot
of the hit entry is taken when it is valid, is a conditional branch whose TAGE
direction is taken or has any type other than ``BRANCH`` and ``NONE``, and has
a target code other than 3 unless its type is ``RET``, ``RETCALL``, ``IJUMP``
or ``ICALL``. A ``RET`` or ``RETCALL`` slot takes its target from the return
stack. An ``IJUMP`` or ``ICALL`` slot with code 3 (a far indirect slot) takes
P1's next start when P1's exit is taken with the slot's offset and type, and
its own fall-through otherwise. Any other slot rebuilds its target from the
upper candidate of its code, its 20 low target bits and a zero bit 0.

The P2 exit is the first row that applies:

===============================================  =====  ===============  ===========================
case                                             taken  offset and type  next start
===============================================  =====  ===============  ===========================
no hit, P1 exit a taken ``RET`` or ``RETCALL``   1      P1's             return stack address
no hit, P1 exit taken                            1      P1's             P1's
no hit                                           0      P1's             ``start + 2 * (offset +
                                                                         1)``
hit, slot 0 taken                                1      slot 0's         slot 0 target
hit, slot 1 taken                                1      slot 1's         slot 1 target
hit, cut bit set, slot 1 valid                   0      slot 1's         ``start + 2 * (offset +
                                                                         1)``
hit                                              0      15, ``NONE``     ``start + 32``
===============================================  =====  ===============  ===========================

Note that the cut case reports slot 1's type although the exit is not taken,
and that a not-taken P2 exit never takes P1's next start.

A far indirect slot is one whose target the BTB entry cannot hold, because it
lies outside the block's 2 MiB region and its two neighbours or because the
slot was built from a record that was not the exit. It is still a taken exit,
so that ITTAGE can supply the target at P3. With P1's exit equal in taken
bit, offset, type and history bit count it never overrides at P2, because the
micro BTB holds the whole last target. Otherwise P2 overrides, with P1's next
start when only the count differs and the slot's fall-through in every other
case. The fall-through is right for the one case the BTB can know about, a
jump that has only gone to the next instruction, and needs no target compare.

The history bit count ``n2`` of the P2 exit is counted from the hit entry:

* slot 0 taken: 1 when slot 0 is a ``BRANCH``, else 0
* slot 1 taken, or no slot taken: one for each valid ``BRANCH`` of slots 0
  and 1
* no hit: the P1 count

Every bit is 0 except the last, which is 1 when the exit is a taken
``BRANCH``, so the count, taken bit and type fix the bits.

P2 overrides (``bp_p2_valid``) when it holds a block and its exit differs from
the P1 exit in taken bit, offset, type, history bit count or next start (all
64 bits). A micro BTB tag alias therefore costs one bubble instead of a
backend redirect, and so does a main-BTB taken hit that the micro BTB missed.
In the override cycle the PC register loads the P2 next start and P2 is empty
in the next cycle. Comparing every field keeps the FTQ entry equal to the P2
exit for every block, which the return stack relies on and the bound checker
asserts. ``bp_p2_valid`` is not gated by ``ftq_rec_valid``, because the FTQ
arbitrates the two, and the redirect still wins for the PC register.

P2 is the critical stage. Every way's exit, count and difference from P1 are
formed for each of the four direction pairs of the two slots in parallel with
the tag match and the TAGE resolution, using the upper-candidate compares from
P1 and a 20-bit compare of the low bits. The not-taken next start
``start + 2 * (offset + 1)`` is formed from registers beside the macro read.
The TAGE directions then pick a pair and the matching way selects its bits, so
the override decision is a mux and only a 5-bit add follows the select.

A P2 block is live when it is held and ``ftq_rec_valid`` is low. A live block
pushes or pops the return stack from its P2 exit, whether or not it overrides,
and writes its recovery checkpoint with the stack state entering that push or
pop. Only a taken exit acts: ``CALL`` and ``ICALL`` push, ``RET`` pops and
``RETCALL`` pops then pushes. The pushed address is ``start + 2 * (offset + 1)``.

P3
~~

The P3 registers load the pointer and the P2 exit in every cycle in which P2
holds a block, also one dropped by a redirect or squashed by a P3 override in
that cycle. They hold otherwise and are not reset, so the P3 outputs show the
last block that was in P2. Only a block that was live in P2 is in P3 in the
next cycle, where it writes its metadata rows and may override (see ITTAGE).

Reset and init sweep
--------------------

Reset gates no output and no stage enable, because ``rst`` arrives late in the
cycle and would otherwise lead the override paths into the FTQ. It only
resets flops. ``bp_p2_valid``, ``bp_p3_valid`` and ``bp_ras_drop`` are low from
the second reset cycle on. ``bp_p1_valid`` and ``bp_cm_ready`` can be high in
any reset cycle, and any output can be high in the first one. Nothing written,
overridden or committed in a reset cycle survives, because the FTQ and every
control register of this unit clear at the same edge.

==================================  ================================================================
state                               after reset
==================================  ================================================================
PC register                         ``csr_boot_addr``
P2, P3, recovery and commit stages  empty
micro BTB                           every valid bit clear, round-robin pointer 0
main BTB victim pointer             0
every update queue                  empty
history pointer, buffer and folds   zero
use-alternate counter               8
ITTAGE epoch and failure counter    0
return stack                        top 0 and not live, write pointer, bottom pointer and position
                                    0, every link-live bit clear
committed stack                     every entry zero, position 0
sweep counter                       0
==================================  ================================================================

The micro BTB fields, node addresses and links, the regfiles and the P2 and P3
data registers are not reset. The sweep runs in cycles ``n`` from 0 to 511
after reset is released. In cycle ``n`` every BTB, tagged and ITTAGE macro
writes zero to row ``n`` when ``n`` is below 256, and every bimodal macro
writes zero to row ``n``. A zero BTB, tagged or ITTAGE entry is invalid, and a
zero bimodal row holds counter 0 in both slots. During the sweep
``bp_p1_sweep`` is high and P1 predicts fall-through without a lookup. A sweep
block never hits, never overrides and never touches the return stack. The
first lookup is launched in cycle 512.

Tables
------

Indices and tags are formed from the block start ``s``. Bits above 46 are not
hashed. ``I_t``, ``T_t`` and ``U_t`` are the folded histories of table ``t``
that P1 sees for the block.

========================  ========================  ============  ==================================
table                     index                     bank, macro   tag
                                                    row
========================  ========================  ============  ==================================
micro BTB                 fully associative         none          ``s[16:1] ^ s[32:17]``
main BTB set              ``s[14:5] ^ s[24:15]``    set[1:0],     ``{s[4:1], s[30:15] ^ s[46:31]}``
                          (10 bits)                 set[9:2]      (20 bits)
bimodal row               ``s[16:5] ^ s[28:17] ^    row[2:0],     none
                          {8'b0, s[4:1]}`` (12      row[11:3]
                          bits)
tagged ``t``, slot ``k``  ``{h_t, k}`` with ``h_t   ``{h_t[1:0],  ``s[12:1] ^ s[24:13] ^ T_t ^ {U_t,
                          = s[14:5] ^ s[24:15] ^    k}``,         1'b0}`` (12 bits)
                          {6'b0, s[4:1]} ^ I_t``    ``h_t[9:2]``
========================  ========================  ============  ==================================

Both slots of a block use the same ``h_t`` and tag, so a lookup reads banks
``2 * h_t[1:0]`` and ``2 * h_t[1:0] + 1`` of each tagged table.

Micro BTB
~~~~~~~~~

An entry holds a valid bit, the 16-bit tag, a two-bit counter and an exit: its
taken bit, offset, type, next start bits 63:1 and a history bit count of 0 to
2. The next start of a not-taken exit is its fall-through, so a lookup needs no
adder. Training never leaves two valid entries with one tag. The entry is used
when its counter has bit 1 set.

Main BTB
~~~~~~~~

The main BTB has 1,024 sets of 4 ways in 4 banks, one 256x128 macro per bank
and way, so a row holds one entry. The upper target candidates wrap modulo
``2**43``.

==========  ==========================  =========  =================================================
entry bits  field                       slot bits  field
==========  ==========================  =========  =================================================
0           valid                       0          valid
16:1        tag bits 15:0               4:1        offset of the last halfword
20:17       tag bits 19:16              7:5        type (``DMI_CFI_*``)
            (``s[4:1]``)
21          cut, the block ends after   9:8        target code
            slot 1 when neither slot
            is taken
51:22       slot 0                      29:10      target bits 20:1, zero for code 3
81:52       slot 1
127:82      zero
==========  ==========================  =========  =================================================

====  ==============================================================================================
code  target bits 63:21
====  ==============================================================================================
0     ``s[63:21]``
1     ``s[63:21] + 1``
2     ``s[63:21] - 1``
3     unknown or out of reach; the slot is taken only as ``RET``, ``RETCALL``, ``IJUMP`` or
      ``ICALL``
====  ==============================================================================================

Bimodal table
~~~~~~~~~~~~~

The bimodal table holds 8K counters as 4K rows of two, in 8 banks of 512x8
macros. Row bits 1:0 hold the counter of slot 0, bits 3:2 that of slot 1, and
bits 7:4 are zero. A counter runs from 0 (strongly not taken) to 3, saturates
at both ends and predicts taken when bit 1 is set.

Tagged tables
~~~~~~~~~~~~~

Six tagged tables (``t`` from 1 to 6) sit over the bimodal table. Each holds
2,048 entries in 8 banks of one 256x32 macro, so a row holds one entry, and
table ``t`` uses history length ``L_t``. An entry holds valid (bit 0), the tag
(12:1), a two's complement counter from -4 to 3 (15:13) and an unsigned useful
field from 0 to 3 (17:16), and bits 31:18 of the row are zero. A counter
predicts taken when it is 0 or more and is weak when it is 0 or -1.

P2 resolves slot ``k`` from the entries read in P1, the tags registered in P1,
the bimodal row and the use-alternate counter at the start of the cycle:

#. Table ``t`` hits when its entry is valid and its tag equals the block's tag.
#. The provider ``P`` is the highest hitting table, 0 when none hits, and the
   alternate ``A`` the highest hitting table below ``P``, 0 when none.
#. The base prediction is bit 1 of the slot's bimodal counter, and the
   alternate prediction is table ``A``'s, or the base prediction when ``A`` is
   0.
#. The provider is new when ``P`` is above 0, its useful field is 0 and its
   counter is weak.
#. The direction is the base prediction when ``P`` is 0, the alternate
   prediction when the provider is new and the use-alternate counter is 8 or
   more, and the provider's prediction otherwise.

The use-alternate counter is one 4-bit register for the whole predictor,
reset to 8 and saturating at 0 and 15.

Return stack
------------

=====================  =====  ======================================================================
state                  width  meaning
=====================  =====  ======================================================================
top                    6      node pointer with wrap bit
top live               1      the top node holds the predicted return
write pointer          6      next node to allocate, with wrap bit
bottom pointer         6      oldest live node, with wrap bit
position               5      speculative depth modulo 32
node ``i``             70     return address bits 63:1, link (previous top), link live
committed entry ``i``  63     return address bits 63:1
committed position     5      committed depth modulo 32
=====================  =====  ======================================================================

A pointer ``p`` is in the window of bottom ``b`` and write pointer ``w`` when
``(p - b) mod 64 < (w - b) mod 64``, and it names node ``p[4:0]``. The
predicted return is the top node's address when top live is set, and the
committed entry at the speculative position otherwise.

A push or pop comes from a live P2 block or from a recovery, never both in one
cycle. The new state is formed in four steps:

#. Base. In the cycle after ``ftq_rec_valid`` the top, write pointer and
   position come from the checkpoint, and the base is live when the
   checkpoint's top-live bit is set and its top is in the window of the
   current bottom pointer and the checkpoint's write pointer. Otherwise the
   base is the current state.
#. Pop. A live base moves the top to its node's link and takes the node's
   link-live bit as its liveness. A base that is not live keeps the top and
   makes it not live. The position always decrements.
#. Push. The stack is full when ``(base write pointer - bottom pointer) mod 64``
   is 32, with the bottom pointer before this cycle's commit. When it is not
   full, the node at the write pointer takes the address, the top after the
   pop as its link and the liveness after the pop as its link-live bit, the
   top becomes that node and is live, and the write pointer increments. When
   it is full, the push is dropped: ``bp_ras_drop`` is high, no node is
   written, the write pointer holds and the top after the pop is marked not
   live. The position increments in both cases.
#. Register. Top live is stored as the liveness from step 3 and the new top
   being in the window of the new bottom pointer (after this cycle's commit)
   and the new write pointer.

Step 4 runs in every cycle and is the only place where a popped link is
checked against the bottom pointer, so a top that falls behind the bottom
pointer is marked not live at the same edge.

The bottom pointer and the committed stack are updated at the end of the cycle
after a commit is accepted, once the metadata row has been read:

* Every accepted commit, a sweep or ``EXCEPT`` block included, sets the bottom
  pointer to the write pointer recorded in its metadata, which frees every
  node pushed by older blocks.
* A committed block whose final exit is taken and whose last backend redirect
  was not ``EXCEPT`` updates the committed stack, also a sweep block. ``RET``
  and ``RETCALL`` decrement the committed position, then ``CALL``, ``ICALL``
  and ``RETCALL`` increment it and write ``start + 2 * (offset + 1)`` there.

A return from an empty stack predicts address zero, because the committed
stack is reset to zero. Recursion past 32 levels wraps the committed stack and
loses the oldest returns.

Global history
--------------

The global history is a circular buffer ``g`` of 1,024 bits with a 10-bit
pointer ``p``. A block adds one bit per conditional branch up to its exit
(zero to two). The first is written to ``g[p]``, the second to ``g[p + 1]``,
and ``p`` advances by the count, all modulo 1,024. History bit ``i`` (bit 0
newest) is ``g[(p - 1 - i) mod 1024]``.

The history lengths are ``L_t = round(8 * 80 ** ((t - 1) / 5))``:

=========  ===  ===  ===  ===  ===  ===
``t``      1    2    3    4    5    6
``L_t``    8    19   46   111  266  640
=========  ===  ===  ===  ===  ===  ===

A fold of length ``L`` into width ``W`` is a ``W``-bit register ``F`` equal to
the XOR of history bits 0 to ``L - 1``, bit ``i`` landing on bit ``i mod W``.
Adding one bit ``b`` uses the bit ``e = g[(p - L) mod 1024]`` that leaves the
window, read before the write:

``F' = {F[W-2:0], F[W-1]} ^ b ^ (e << (L mod W))``

Two bits are added as two steps, and the second step's leaving bit is
``g[(p + 1 - L) mod 1024]``. Both leaving bits are older than any bit a wrong
path can have written, because at most 2 bits per FTQ entry run ahead of the
oldest checkpoint and 640 + 128 is below 1,024.

==========================  =======  =====  ========================================================
fold                        length   width  use
==========================  =======  =====  ========================================================
``I_t``, ``t`` from 1 to 6  ``L_t``  10     tagged table index
``T_t``                     ``L_t``  12     tagged table tag
``U_t``                     ``L_t``  11     tagged table tag
``J_k``, ``k`` from 1 to 5  ``L_k``  9      ITTAGE table ``k`` index and first tag fold
``X_k``                     ``L_k``  8      ITTAGE table ``k`` second tag fold
==========================  =======  =====  ========================================================

The folds that P1 sees go out on two buses, which ``dmi_bpu`` carries as
``hist_tage_folds`` and ``hist_ittage_folds``:

================  =====  ===========================================================================
bus               width  bits of table ``t`` or ``k``
================  =====  ===========================================================================
``tage_folds``    198    base ``33 * (t - 1)``: ``I_t`` at 9:0, ``T_t`` at 21:10, ``U_t`` at 32:22
``ittage_folds``  130    base ``26 * (k - 1)``: ``J_k`` at 8:0, ``J_k`` again at 17:9, ``X_k`` at
                         25:18
================  =====  ===========================================================================

Pointer, buffer and folds form one state ``H``. Adding bits writes them at
the pointer, steps every fold and advances the pointer. In every cycle the
first matching row decides the next state:

============================================  ======================================================
cycle                                         next ``H``
============================================  ======================================================
reset                                         zero
``ftq_rec_valid`` high                        unchanged
the cycle after ``ftq_rec_valid`` (restore)   the restored state, plus the P1 bits when the P1 block
                                              is written
P3 overrides                                  the P3 block's entering state plus its P2 bits
P2 overrides                                  the P2 block's entering state plus its P2 bits
the P1 block is written                       ``H`` plus the P1 bits
otherwise                                     unchanged
============================================  ======================================================

The history that P1 sees is ``H``, except in the restore cycle, where it is
the restored state through a bypass. P1 reads the two leaving bits of every
length at the pointer it sees, and the block carries that state (pointer,
folds, twelve leaving bits) into P2 and P3, so a P2 or P3 correction needs no
buffer read.

Recovery
--------

In the cycle ``ftq_rec_valid`` is high, the PC register loads
``ftq_rec_target`` and the checkpoint of ``ftq_rec_ptr`` is read. The P2 block
is dropped with its push or pop and its checkpoint write, the P1 block does
not enter P2, and the history registers hold. The return stack's cancel of
the P2 push also gates ``bp_ras_drop`` in that cycle.

In the next cycle the return stack is restored from the checkpoint and the
instruction's own effect is applied by the four steps, with
``start + 2 * (offset + 1)`` from ``ftq_rec_start`` and ``ftq_rec_offset`` as
the pushed address: ``CALL`` and ``ICALL`` push, ``RET`` pops, ``RETCALL``
pops then pushes, and every other kind only restores. A push there can be
dropped and pulses ``bp_ras_drop`` like any other.

In the same cycle the history is restored from the checkpoint plus the
instruction's own bits, formed from the checkpoint's slot fields, the offset
``o`` and the kind:

#. a 0 for slot 0 when the checkpoint marks it conditional with an offset
   below ``o``;
#. a 0 for slot 1 under the same rule;
#. a 1 for ``BRANCH_T``, a 0 for ``BRANCH_NT``, nothing for other kinds.

When this gives three bits the first is dropped. The checkpoint's leaving bits
step the folds, so the restore reads nothing from the buffer, and the target
block's indices are hashed from the restored state through the bypass. Every
source (``ftq_rec_src``) repairs the same way, and each of two redirects in
consecutive cycles restores in the cycle after it. A redirect never names the
block in P2 or P3, whose checkpoint and metadata rows are being written,
because delivery takes five cycles, and an assertion checks it.

Training
--------

A commit is accepted in cycle ``c`` when ``ftq_cm_valid`` and ``bp_cm_ready``
are high. Its metadata row is read in the first cycle it is offered and held
until ``c + 1``, because the FTQ can give the row to a new block while the
commit waits, and that block's P3 write comes at least two cycles after the
first offer. An assertion checks that no metadata write meets the read. The
updates are formed in ``c + 1`` from the registered commit fields and the
metadata. An entry flagged by the sweep, or whose last backend redirect was
``EXCEPT``, trains no table.

=========  =========================================================================================
cycle      event
=========  =========================================================================================
``c``      commit accepted, metadata read launched unless the commit was already offered
``c + 1``  updates formed; the micro BTB is written, the updates enter their queues, and the bottom
           pointer and committed stack move
``c + 2``  the micro BTB update is seen by P1, and a queue head can be written
``t + 1``  a row written in cycle ``t`` is seen by a lookup launched in ``t + 1`` or later
=========  =========================================================================================

Micro BTB
~~~~~~~~~

The update searches the micro BTB afresh in ``c + 1`` for the tag of
``ftq_cm_start``. The final exit is ``ftq_cm_taken``, ``ftq_cm_offset`` and
``ftq_cm_cfi``, with next start ``ftq_cm_target`` when taken and
``start + 2 * (offset + 1)`` otherwise. Its history bit count is the number of
records ``k`` with ``ftq_cm_br_valid[k]``, type ``BRANCH`` and an offset not
above ``ftq_cm_offset``. The exit is kept when it is taken, when it is not
taken at record 1's offset below 15 with record 1 valid (a block cut after its
second branch), or when it is not taken at offset 15 with a count above 0.

======  ==================================  ========================================================
search  final exit                          action
======  ==================================  ========================================================
hit     kept, with the same taken bit,      counter incremented, saturating at 3
        offset, type, next start bits 63:1
        and count
hit     kept, with any of those different   exit rewritten, counter 2
hit     not kept                            counter decremented, saturating at 0, entry stays valid
miss    kept                                entry at the round-robin pointer written with counter 2
                                            and made valid, pointer incremented
miss    not kept                            nothing
======  ==================================  ========================================================

The 6-bit round-robin pointer moves only on an allocation, which overwrites
its entry whether valid or not. Entries are invalidated only by reset.

Main BTB
~~~~~~~~

The new entry is built from the predecode records. A block with no valid
record gives an all-zero entry. Otherwise the entry has valid set, the tag of
``ftq_cm_start``, the cut bit, and slot ``k`` built from record ``k`` when
``ftq_cm_br_valid[k]`` is set (all zero otherwise). A record is the exit when
``ftq_cm_taken`` is set and ``ftq_cm_offset`` equals its offset. The cut bit is
set when ``ftq_cm_br_more`` is set, or when record 1 is valid and the final
exit is not taken at record 1's offset below 15. A slot takes the record's
offset and type, and its target by type:

* ``IJUMP``, ``ICALL``: ``ftq_cm_target`` when the record is the exit, none
  otherwise;
* ``RET``, ``RETCALL``: none, so always code 3 and zero low bits;
* any other type: the record's target.

A slot with no target gets code 3 and zero low bits. A slot with a target gets
the first matching code of 0, 1 and 2 for its bits 63:21 and its bits 20:1,
and code 3 with zero low bits when none matches. An ``IJUMP`` or ``ICALL``
record that is not the exit copies the code and low bits of the old entry's
slot ``k`` when the block hit at P2 and that slot is valid with the same
offset and type.

The update is queued when the block hit at P2 or the new entry is valid,
except when it hit and the new entry equals the entry read at P2 in all 128
bits. A block with no records therefore clears a hitting entry. The way is
chosen in ``c + 1`` as the first of:

#. the way of the newest queued BTB update to the same set whose bits 20:0
   equal valid and the block's tag;
#. the way of the newest of the last 8 macro writes (the write log) with the
   same set, valid and tag;
#. the hit way when the block hit at P2;
#. the lowest way whose valid bit was clear at P2;
#. the victim pointer, one 2-bit counter for the whole table, reset to 0 and
   incremented modulo 4 each time it is used.

A block that missed at P2, matched neither queue nor log, and whose snapshot
is older than the log is not queued, because it may have been installed since.
The snapshot age is the BTB write count (8 bits, reset to 0, incremented by
every macro write of a queue head) at the block's launch, recorded in the
metadata and subtracted from the count in ``c + 1``. It is older than the log
when the difference is above 8. The log and the count ignore heads lost to the
sweep. No set ever holds two valid entries with one tag, which the bound
checker asserts on every BTB write.

Bimodal
~~~~~~~

Counter ``k`` of the new row starts from counter ``k`` of the row read at P2.
For each valid ``BRANCH`` record ``k`` it increments (saturating at 3) when the
record is the exit and decrements (saturating at 0) otherwise. The update is
queued when some valid record is a ``BRANCH`` and the four counter bits
changed, and the row is written with bits 7:4 zero.

Tagged tables
~~~~~~~~~~~~~

Slot ``k`` trains when record ``k`` is a valid ``BRANCH``, with outcome ``o`` 1
when the record is the exit. The metadata gives the provider ``P``, the
alternate prediction and the direction used at P2, and for every table ``t``
the entry ``E_t`` read with the block's ``h_t`` and tag. The new entries start
as the snapshots, and the steps run in order:

#. Provider. When ``P`` is above 0, its counter moves towards ``o``,
   saturating at 3 and -4. When ``pred_P`` differs from the alternate
   prediction, its useful field is incremented (saturating at 3) when
   ``pred_P`` equals ``o`` and decremented (saturating at 0) otherwise.
#. Use-alternate counter. When the provider was new at P2 and ``pred_P``
   differs from the alternate prediction, the counter is incremented when the
   alternate prediction equals ``o`` and decremented otherwise.
#. Allocation. When the direction used at P2 differs from ``o`` and ``P`` is
   below 6, the lowest table above ``P`` whose snapshot useful field is 0
   takes a new entry: valid, the block's tag of that table, counter 0 when
   ``o`` is 1 and -1 otherwise, useful 0. When every table above ``P`` has a
   useful field above 0, each of them has it decremented instead (the graceful
   useful-bit reset).

Table ``t`` writes slot ``k`` when its new entry differs from the snapshot in
any of its 18 bits. Slot 0 is processed before slot 1 for the use-alternate
counter, which is updated at the end of ``c + 1`` and seen by P2 from
``c + 2``. A table's update carries ``h_t``, a write enable per slot and both
new entries, and the row is written with bits 31:18 zero.

An update is dropped when it equals, in all 48 bits, the update just before it
in its table's queue: the newest queued one or, with an empty queue, the last
one written from the queue (a head lost to the sweep does not count, nor
anything before reset). A block predicted before its previous update landed
forms that update again from the same stale snapshot, and in a tight loop the
lookup of the same row would otherwise hold each repeat until the FTQ fills.

Queues and banks
~~~~~~~~~~~~~~~~

The BTB, the bimodal table, each tagged table and each ITTAGE table have a
queue of 4 updates in commit order, and the queues run independently.
``bp_cm_ready`` is high when every queue's count, plus one when a commit was
accepted in the cycle before, is below 4. The extra one counts every such
commit, whether or not it queues an update.

The head of a queue is written in cycle ``t`` when the queue held it at the
start of ``t`` and the lookup launched in ``t`` does not use its bank. A
tagged update uses the bank pair ``h_t[1:0]``, the pair its lookup reads. An
update is never written in the cycle it is queued, and a queue can take one
update and write another in one cycle. During the sweep no lookup is launched,
so a head is always written, but a head written in a cycle in which its
table's macros are swept is lost (BTB, tagged and ITTAGE tables for ``n``
below 256, the bimodal table in every sweep cycle).

Regfiles
--------

Every FTQ entry has a checkpoint row, a metadata row and an ITTAGE metadata
row, each in a ``dmi_ram_1r1w`` regfile of ``FTQ_ENTRIES`` rows. The
checkpoint is written in the block's P2 cycle and the metadata in its P3
cycle, and both describe the state entering the block: the history that P1
saw and the return stack entering the block's push or pop.

========  ==========================================================================================
bits      checkpoint (333 bits)
========  ==========================================================================================
5:0       return stack top
6         top live
12:7      write pointer
17:13     position
27:18     history pointer ``p``
39:28     leaving bits, table ``t`` at ``28 + 2 * (t - 1)``: ``g[p - L_t]`` then ``g[p + 1 - L_t]``
40        slot 0 conditional, set when the block hit at P2 and slot 0 is a valid ``BRANCH``
44:41     slot 0 offset, zero without a hit
45        slot 1 conditional
49:46     slot 1 offset, zero without a hit
247:50    TAGE folds in the ``tage_folds`` layout
332:248   ITTAGE folds, table ``k`` at ``248 + 17 * (k - 1)``: ``J_k`` at 8:0, ``X_k`` at 16:9
========  ==========================================================================================

========  ==========================================================================================
bits      metadata (511 bits)
========  ==========================================================================================
127:0     hit way's entry, zero without a hit
128       BTB hit
130:129   hit way, 0 without a match
134:131   valid bit of each way as read at P2
138:135   bimodal row bits 3:0 as read at P2
144:139   return stack write pointer entering the block
152:145   BTB write count when the lookup was launched
500:153   table ``t`` at ``153 + 58 * (t - 1)``: ``h_t`` at 9:0, tag at 21:10, slot 0 entry at
          39:22, slot 1 entry at 57:40 (entry bits 17:0 as read)
510:501   slot ``k`` at ``501 + 5 * k``: provider at 2:0, alternate prediction at 3, direction at 4
========  ==========================================================================================

ITTAGE
------

ITTAGE predicts the target of an indirect exit that is not a return
(``IJUMP`` and ``ICALL``). It has five tagged tables of 512 entries, and table
``k`` uses the ``k``-th of the TAGE lengths, so table 5 has the longest
history. Each table has 2 banks of one 256x64 macro, and a row holds one
entry: valid (bit 0), tag (9:1), a confidence counter from 0 to 3 (11:10), a
useful bit (12), target bits 49:1 (61:13) and a useful epoch (63:62).

The predicted target for block start ``s`` is ``{s[63:50], entry[61:13],
1'b0}``, which reaches every target in the block's 1 PiB region. A target
whose bits 63:50 differ from its block's is stored but never predicted.
Canonical Sv39 and Sv48 addresses have equal bits 63:47, so only jumps between
the two halves of the address space, or across a ``2**50`` boundary in bare
mode, are affected. An entry is useful when its useful bit is set and its
epoch equals the global epoch at update formation.

==============  ====================================================================================
value           formula
==============  ====================================================================================
index (9 bits)  ``s[9:1] ^ s[18:10] ^ J_k``
bank            index bit 0
macro row       index bits 8:1
tag (9 bits)    ``s[18:10] ^ s[27:19] ^ J_k ^ {X_k, 1'b0}``
==============  ====================================================================================

P1 launches the five lookups with the main BTB lookup, one bank of every table.
In P2, table ``k`` hits when its entry is valid and its bits 9:1 equal the
block's tag. A sweep block never hits. The provider is the hitting table with
the largest ``k`` and the alternate the one with the largest ``k`` below it.
ITTAGE predicts when a provider exists, with the alternate's target when the
provider's counter is 0 and an alternate exists, and the provider's otherwise.

P3 override
~~~~~~~~~~~

P3 overrides (``bp_p3_valid``) when a block is in P3, its exit (the P2 exit)
is a taken ``IJUMP`` or ``ICALL``, and ITTAGE predicts a target that differs
from the P3 next start in bits 63:1. A far indirect exit follows the same
rule, and one without a prediction goes to its P2 next start. ``bp_p3_taken``,
``bp_p3_offset`` and ``bp_p3_cfi`` show the P3 exit, and ``bp_p3_target`` is
the ITTAGE target when it applies and the P2 next start otherwise. The
override is not gated by ``ftq_rec_valid``.

In the override cycle the younger blocks in P1 and P2 are squashed. P2 does not
override, push, pop, write a checkpoint or enter P3 (a push dropped on a full
stack does not pulse ``bp_ras_drop``). The P1 write lands past the new predict
pointer and is dropped. The PC register loads ``bp_p3_target`` unless
``ftq_rec_valid`` is high, and the FTQ rewrites the P3 entry's exit and drops
every younger entry. In the next cycle P2 and P3 are empty and P1 holds the
block at the ITTAGE target, so an override costs two bubbles. The P3 block's
own push and history bits stay correct, and the history seen by the next P1
block is the history after the P3 block, so no checkpoint is read.

ITTAGE metadata
~~~~~~~~~~~~~~~

===============================  ===================================================================
bits                             ITTAGE metadata (160 bits)
===============================  ===================================================================
``21*(k-1)+8:21*(k-1)``          index of table ``k`` (``k`` from 1 to 5)
``21*(k-1)+17:21*(k-1)+9``       tag of table ``k``
``21*(k-1)+18``                  useful bit of table ``k``'s entry as read at P2
``21*(k-1)+20:21*(k-1)+19``      useful epoch of table ``k``'s entry as read at P2
107:105                          provider ``k``, 0 when no table hits
109:108                          provider's counter, 0 without a provider
158:110                          provider's entry bits 61:13, 0 without a provider
159                              the provider's target differs from the alternate target (the
                                 alternate's, or the P2 next start without an alternate) in bits
                                 63:1, 0 without a provider
===============================  ===================================================================

Fields of a table are recorded whether or not it hits, and provider fields are
0 without a provider.

ITTAGE training
~~~~~~~~~~~~~~~

Only a training block whose final exit is a taken ``IJUMP`` or ``ICALL``
updates ITTAGE, in ``c + 1``. Let ``T`` be ``ftq_cm_target`` and ``E`` the
global epoch at formation. The block was mispredicted when
``ftq_cm_redirected`` is set and ``ftq_cm_kind`` is ``IJUMP`` or ``ICALL``.

With a provider, its target is correct when ``{s[63:50], field, 1'b0}`` equals
``T`` in bits 63:1. Its new entry keeps valid and tag, moves the counter up
(saturating at 3) when correct and down (saturating at 0) otherwise, takes
``T[49:1]`` when not correct and the old counter is 0, sets the useful bit to
``correct`` when the alternate differs and keeps the old useful state
otherwise, and takes epoch ``E``. It is queued only when the counter, target
field or useful bit changed.

When the block was mispredicted and the provider is not table 5, one entry is
allocated in the lowest table above the provider (above 0 without one) whose
entry was not useful: valid, the table's tag, counter 1, useful 0,
``T[49:1]`` and epoch ``E``. A commit therefore queues at most one write per
table. A 6-bit failure counter increments when an allocation finds no
candidate and decrements, saturating at 0, when it finds one. A failure that
finds it at 63 clears it and increments the 2-bit global epoch, which ends the
useful state of every entry not rewritten since.

Observation signals
-------------------

The reference model sees these signals in the ``dmi_bpu`` scope beside the
ports. A head leaves its queue when it is written or lost to the sweep.

=====================  =====  ======================================================================
signal                 width  meaning
=====================  =====  ======================================================================
``tage_p2_valid``      1      P2 holds a block (its TAGE fields below are valid)
``tage_p2_provider``   6      provider of slot ``k`` at ``3 * k``
``tage_p2_direction``  2      direction of slot ``k``
``tage_wr_fire``       6      the head of table ``t``'s queue leaves it (bit ``t - 1``)
``tage_wr_index``      60     ``h_t`` of that head at ``10 * (t - 1)``
``tage_wr_slots``      12     slot write enables at ``2 * (t - 1)``
``tage_wr_entries``    216    slot 0 entry at ``36 * (t - 1)``, slot 1 entry 18 bits above
``hist_p1_pointer``    10     history pointer that P1 sees
``itt_wr_fire``        5      the head of ITTAGE table ``k``'s queue leaves it (bit ``k - 1``)
``itt_wr_index``       45     index of that head at ``9 * (k - 1)``, bank at index bit 0, macro row
                              at bits 8:1
``itt_wr_entry``       320    entry of that head at ``64 * (k - 1)``
=====================  =====  ======================================================================

``dmi_ittage_checker`` (instance ``u_ittage_checker``) gives the same ITTAGE
writes as ``itt_obs_fire``, ``itt_obs_written``, ``itt_obs_bank``,
``itt_obs_row`` and ``itt_obs_entry``, and asserts that every written entry is
valid and that no head leaves in a cycle in which its bank is read.

Verification
------------

The unit testbench (``dv/unit/bpu``) drives the ports with an FTQ and a
backend that executes a program held in the testbench, resolves each block
against its final exit and redirects a mispredicted block after a random
delay. The FTQ raises ``ftq_alloc_ready`` whenever it has a free entry and
keeps a commit offered until it is taken. The bound reference model (see the
reference model note) gives every expected value, and the bound checkers hold
the handshake, override, recovery, queue and return stack properties.
``BPU_SEED`` and ``BPU_RANDOM_CYCLES`` select longer runs.

==============  ==============================  ====================================================
test            traffic                         required
==============  ==============================  ====================================================
``bpu_random``  random program, commits held    model agreement, overrides, redirects in the sweep,
                back so that the FTQ fills and  a reset, predicted returns
                P1 waits, every redirect kind,
                redirects in the sweep, reset
                in mid-traffic
``bpu_loop``    one-block loop with a taken     a taken block written in every cycle of the second
                branch to its own start         half (target 2)
``bpu_bubble``  ring of 80 jumps, more than     every block overridden by a main-BTB hit, two cycles
                the micro BTB holds             per block (target 2)
``bpu_ras``     calls whose next blocks         dropped pushes, no wrong return target once the
                mispredict, and a wrong path    overflows are repaired
                recursing past 32 calls with
                late redirects
``bpu_far``     ring of indirect calls and      1,000 far exits, 100 P3 overrides to a far target,
                jumps to handlers 12 MiB below  40% of far exits right
                and 16 MiB above the boot
                address
==============  ==============================  ====================================================

The bound checkers also cover the history and the queues.
``dmi_bpu_hist_checker`` keeps its own copy of every checkpoint's pointer and
slots and checks the pointer after every redirect, override and written
block. ``dmi_bpu_fold_checker`` recomputes every fold from the buffer in every
cycle outside a restore. ``dmi_bpu_queue_checker`` checks that every queued
update is written exactly once and in order, and ``dmi_ittage_checker`` and
``dmi_ittage_train_checker`` hold the override rules and the ITTAGE queue
bounds. ``make formal-bpu_queue`` proves by k-induction (depth 6) at an 8-entry
FTQ that each queue's count plus the update being formed never exceeds 4, that
``bp_cm_ready`` is low with a full queue and that the queue pointers agree
with the counts. The return stack and the pipeline have no proof.

The top-level tests of the pipeline are ``top_ittage_override`` (every P3
override exactly two bubbles), ``top_ittage_itlb`` (ITTAGE targets on pages
that miss in the ITLB), ``top_ras_wrongpath``, ``top_cut_loop`` and
``top_far_dispatch`` (see the verification note). ``top_ras_wrongpath``
counts only returns predicted taken, because a return in a sweep block, or in
a block that missed in both BTBs, never reached the return stack and is
repaired by the recovery pop.
