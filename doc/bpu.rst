Prediction pipeline
===================

The prediction pipeline (``dmi_bpu``) predicts one fetch block per cycle and
writes it into the FTQ. It has three stages. P1 holds the block start in the
PC register and takes the next start from the micro BTB in the same cycle. P2
reads the main BTB and the bimodal table, pushes or pops the return stack and
overrides P1 when it disagrees. P3 writes the training metadata and holds the
place where ITTAGE will override. Commits come back through a training unit
that queues the table updates.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``dmi_bpu``
     - PC register, init sweep, P1 to P3, override, recovery checkpoint regfile
   * - ``dmi_ubtb``
     - micro BTB, 64 entries in flops
   * - ``dmi_bpu_table``
     - a banked table of ``dmi_ram_1rw`` macros, used for the main BTB and the bimodal table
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
offset, cfi, target). The next start of an exit is its target when it is
taken and ``start + 2 * (offset + 1)`` otherwise, so a full block (offset 15)
is followed by ``start + 32``. ``bp_p1_target``, ``bp_p2_target`` and
``bp_p3_target`` carry that next start, also for a fall-through exit.

Pipeline
--------

P1
~~

P1 looks the PC register up in the micro BTB. Its exit is taken when the
sweep is over, the lookup hits and the entry's counter is 2 or 3. A taken exit
takes the entry's offset, type and target. Any other lookup gives offset 15,
type ``NONE`` and next start ``start + 32``.

``bp_p1_valid`` is high in every cycle outside reset in which neither P2 nor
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

P1 also launches the main BTB set and the bimodal row of the PC register into
the macros in every cycle after the sweep in which ``ftq_alloc_ready`` is high
and reset is low. The launch does not wait for ``bp_p1_valid``, so an override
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
* it is a conditional branch whose bimodal counter has bit 1 set, or its type
  is anything other than ``BRANCH`` and ``NONE``
* its target code is not 3, or it is ``RET`` or ``RETCALL``

A ``RET`` or ``RETCALL`` slot takes its target from the return stack. Any
other slot rebuilds it as the upper candidate that its code selects, followed
by its 20 low target bits and a zero bit 0.

The P2 exit is the first row of this table that applies:

.. list-table::
   :header-rows: 1

   * - case
     - taken
     - offset and type
     - target (next start)
   * - no hit, P1 exit is a taken ``RET`` or ``RETCALL``
     - 1
     - P1's
     - return stack address
   * - no hit
     - P1's
     - P1's
     - P1's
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

P2 overrides (``bp_p2_valid``) when it holds a block, reset is low, and its
exit differs from the P1 exit in taken, offset or type, or both are taken and
their targets differ. Targets always have bit 0 clear when taken, so the
target compare covers bits 63:1. In the override cycle ``bp_p1_valid`` is low,
the P1 block is not written, and the PC register loads the P2 next start, so
P2 is empty in the next cycle. A main-BTB taken hit that the micro BTB missed
therefore costs one bubble. Comparing the type and offset as well as the next
start keeps the FTQ entry equal to the P2 exit for every block, which the
return stack relies on. ``bp_p2_valid`` is not gated by ``ftq_rec_valid``,
because the FTQ arbitrates the two. The redirect still wins for the PC
register.

P2 is the critical stage. A slot target's equality with the P1 target is
formed from the compare precomputed in P1 for its upper candidate and a
20-bit compare of the low bits. Every BTB way's exit is decoded and compared
with the P1 exit in parallel with the tag match, and the matching way then
selects precomputed bits, so the override decision is a mux and only a 5-bit
add follows the select.

A P2 block is live when it is held and ``ftq_rec_valid`` and reset are low. A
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
predicts another target for an indirect exit (see ITTAGE). There is no global history register yet, so the P2 override
does not compare history bits. TAGE and the history will add that compare
beside the exit compare.

Reset and init sweep
--------------------

During reset ``bp_p1_valid``, ``bp_p2_valid``, ``bp_cm_ready`` and
``bp_ras_drop`` are low.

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
   * - BTB and bimodal queues
     - empty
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
``n`` every BTB macro writes zero to row ``n`` when ``n`` is below 256, and
every bimodal macro writes zero to row ``n``. A zero BTB entry is invalid and
a zero bimodal row holds counter 0 in both slots. During the sweep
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

Bits of ``s`` above 46 are not hashed.

Micro BTB
~~~~~~~~~

A micro BTB entry holds a valid bit, the 16-bit tag, a two-bit counter, the
exit offset and type, and target bits 63:1. Training never leaves two valid
entries with one tag, so a lookup hits at most one entry. The counter
predicts taken when its bit 1 is set.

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
     - target unknown or out of reach, the slot is never taken unless it is a return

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

Recovery
--------

In the cycle ``ftq_rec_valid`` is high, the PC register loads
``ftq_rec_target`` and the checkpoint of ``ftq_rec_ptr`` is read. The block
in P2 is dropped, and its push or pop and its checkpoint write are skipped.
The P1 block does not enter P2.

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
``ftq_cm_start``. It does not reuse the P1 result. The final exit decides the
action:

.. list-table::
   :header-rows: 1

   * - search
     - final exit
     - action
   * - hit
     - taken, same offset, type and target bits 63:1
     - counter incremented, saturating at 3
   * - hit
     - taken, with a different offset, type or target
     - offset, type and target rewritten, counter 2
   * - hit
     - not taken
     - counter decremented, saturating at 0, the entry stays valid
   * - miss
     - taken
     - entry at the round-robin pointer written with counter 2 and made valid, pointer incremented
   * - miss
     - not taken
     - nothing

The round-robin pointer is 6 bits and moves only on an allocation, which
overwrites its entry whether or not it is valid. Entries are invalidated only
by reset.

Main BTB
~~~~~~~~

The new entry is built from the predecode records. A block with no valid
record gives an all-zero entry. Otherwise the entry has valid set, the tag of
``ftq_cm_start``, the cut bit equal to ``ftq_cm_br_more``, and slot ``k``
built from record ``k`` when ``ftq_cm_br_valid[k]`` is set (an all-zero slot
otherwise). A record is the exit when ``ftq_cm_taken`` is set and
``ftq_cm_offset`` equals the record's offset. The slot takes the record's
offset and type, and its target is chosen by type:

.. list-table::
   :header-rows: 1

   * - record type
     - target
   * - ``IJUMP``, ``ICALL``
     - ``ftq_cm_target`` when the record is the exit, otherwise none
   * - ``RET``, ``RETCALL``
     - none
   * - every other type
     - the record's target

A slot with no target gets code 3 and zero low bits. A slot with a target
gets the first matching code of 0, 1 and 2 for its bits 63:21, and its bits
20:1 as the low bits. When none matches it gets code 3 and zero low bits. An
``IJUMP`` or ``ICALL`` record that is not the exit copies the code and low
bits of the old entry's slot ``k`` when the block hit at P2 and that slot is
valid with the same offset and type.

The update is queued when the block hit at P2 or the new entry is valid,
except when it hit and the new entry equals, in all 128 bits, the entry read
at P2. A block with no records therefore clears a hitting entry. The way is
chosen in ``c + 1``:

#. the hit way when the block hit at P2
#. otherwise the lowest way whose valid bit was clear at P2
#. otherwise the victim pointer

The victim pointer is one 2-bit counter for the whole table. It is reset to 0
and increments modulo 4 each time it is used. The queued write carries the
set, the way and the whole entry.

Note that every decision uses the snapshot taken at P2. When a block commits
again before its earlier update has been written, both updates see the same
old entry, and after a miss in a full set they can install the same tag in
two ways. A lookup then takes the lowest way.

Bimodal
~~~~~~~

Counter ``k`` of the new row starts from counter ``k`` of the row read at P2.
For each valid record ``k`` of type ``BRANCH``, the counter increments
(saturating at 3) when the record is the exit and decrements (saturating at
0) otherwise. The other counter keeps its snapshot value. The update is
queued when some valid record is a ``BRANCH`` and the four counter bits
changed, and the written row is those bits with bits 7:4 zero.

Queues and banks
~~~~~~~~~~~~~~~~

The BTB and the bimodal table each have a queue of 4 updates, written in
commit order. The two queues run independently of each other and of the
micro BTB. ``bp_cm_ready`` is high outside reset when each queue's count, plus
one when a commit was accepted in the previous cycle, is below 4. The extra
one counts every such commit, whether or not it queues an update (a sweep or
``EXCEPT`` block, or an unchanged BTB entry, still counts).

The head of a queue is written in cycle ``t`` when the queue held it at the
start of ``t`` and the P1 lookup launched in ``t`` does not use its bank. An
update is never written in the cycle it is queued, and a queue can take one
update and write another in one cycle. During the sweep no lookup is launched,
so a head is always written. A head written in a cycle in which its table's
macros are swept is lost, because the sweep owns the macro port. This applies
to the BTB for ``n`` below 256 and to the bimodal table for every sweep cycle.

Regfiles
--------

Every FTQ entry has a checkpoint row and a metadata row, each in a
``dmi_ram_1r1w`` regfile of ``FTQ_ENTRIES`` rows. Both are written for every
live P2 block, the checkpoint in its P2 cycle and the metadata in its P3
cycle. Both describe the state entering the block.

.. list-table:: Checkpoint (18 bits)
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

.. list-table:: Metadata (145 bits)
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
``{s[63:50], entry[61:13], 1'b0}``. A target whose bits 63:50 differ from
those of its block start is therefore stored but never predicted. Canonical
Sv39 and Sv48 addresses have equal bits 63:47, so this only loses jumps
between the two halves of the address space.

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
lookup (after the sweep, ``ftq_alloc_ready`` high and reset low), one bank of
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

* reset is low and a block is in P3
* the block's P3 exit (the P2 exit) is taken and its type is ``IJUMP`` or
  ``ICALL``
* ITTAGE predicts, and the predicted target differs from the P3 next start
  in bits 63:1

``bp_p3_taken``, ``bp_p3_offset`` and ``bp_p3_cfi`` show the P3 exit.
``bp_p3_target`` is the ITTAGE target when the exit is a taken ``IJUMP`` or
``ICALL`` and ITTAGE predicts, and the P2 next start otherwise. Like the P2
override, the P3 override is not gated by ``ftq_rec_valid``.

In the override cycle the younger blocks in P1 and P2 are squashed:

* ``bp_p1_valid`` and ``bp_p2_valid`` are low, so the P1 block is not
  written and P2 does not override
* the P2 block does not push or pop the return stack, writes no checkpoint
  and does not enter P3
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
     - random program of 1,500 instructions, 20% allocation and commit stalls, redirects including ``EXCEPT`` and ``REFETCH``, reset in mid-traffic, redirects during the sweep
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

The last run of these tests passed with the default seed. With seeds 2 to 13
(100,000 cycles random, 20,000 cycles return stack) every run agreed with the
model, and every run passed except random seed 9, whose program calls without
ever returning, so the run reaches no predicted return and reports a failure.
``BPU_SEED`` and ``BPU_RANDOM_CYCLES`` select longer runs.

The formal check ``bpu_queue`` proves by k-induction (depth 6) at an 8-entry
FTQ that each update queue's count plus the update being formed never exceeds
4, that ``bp_cm_ready`` is low with a full BTB queue, and that the queue
pointers agree with the counts. The same properties are in the bound checker.

Not built yet: TAGE, ITTAGE, the global history and folded histories, and the
history compare in the P2 override. The return stack and the pipeline have no
formal proof, and timing has not been checked by synthesis.
