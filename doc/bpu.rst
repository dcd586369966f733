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

Pipeline
--------

P1 looks the PC register up in the micro BTB. A hit whose counter is 2 or 3
predicts a taken exit with the entry's offset, type and target. Anything else
predicts a fall-through at offset 15. The block is written when
``bp_p1_valid`` and ``ftq_alloc_ready`` are both high, and the PC register
then loads the next start. Otherwise it holds. In every cycle after the sweep
in which ``ftq_alloc_ready`` is high, P1 also launches the BTB set and the
bimodal row of its start into the macros, whether or not the block is written.
P1 computes the upper start bits (63:21) plus one, unchanged and minus one,
and compares each with the upper bits of its own predicted next start.

P2 compares the tags of the four ways of the set and takes the lowest hitting
way. A slot is taken when it is valid, its target is known (or it is a return)
and it is either unconditional or a conditional branch whose counter is 2 or
3. The exit is the first taken slot. With no taken slot the exit is slot 1 not
taken when the entry is cut, and offset 15 otherwise. A return takes its
target from the return stack. Without a BTB hit P2 keeps the P1 exit, except
that a predicted return takes the return stack's top as its target. A slot
target is rebuilt from its low bits and the precomputed upper candidate, and
its equality with the P1 target is formed from the precomputed compare and a
20-bit compare. Every candidate exit (either slot taken, the cut, the full
block, the P1 exit) is compared with the P1 exit before the direction select,
so the override decision is a mux of precomputed bits.

P2 overrides (``bp_p2_valid``) when its exit differs from the P1 exit in the
taken bit, the offset or the type, or, for a taken exit, in the target. P1 is
then squashed (``bp_p1_valid`` is low in that cycle) and loads the P2 next
start, so a main-BTB taken hit that the micro BTB missed costs one bubble.
Comparing the type and offset as well as the next start keeps the FTQ entry
equal to the P2 exit for every block, which the return stack relies on.

P2 also pushes or pops the return stack from its own exit (``CALL`` and
``ICALL`` push, ``RET`` pops, ``RETCALL`` pops then pushes) and writes the
block's recovery checkpoint with the stack state entering that push or pop.
P3 registers the P2 exit and writes the training metadata. Its override port
never fires until ITTAGE lands. There is no global history register yet, so
the P2 override does not compare history bits. TAGE and the history will add
that compare beside the exit compare.

``bp_p1_target``, ``bp_p2_target`` and ``bp_p3_target`` carry the next start
also for a fall-through exit.

Tables
------

Indices and tags are formed from the block start ``s``:

.. list-table::
   :header-rows: 1

   * - table
     - index
     - tag
   * - micro BTB
     - fully associative
     - ``s[16:1] ^ s[32:17]``
   * - main BTB set (bank is set bits 1:0)
     - ``s[14:5] ^ s[24:15]``
     - ``{s[4:1], s[30:15] ^ s[46:31]}``
   * - bimodal row (bank is row bits 2:0)
     - ``s[16:5] ^ s[28:17] ^ s[4:1]``
     -

A micro BTB entry holds a valid bit, the 16-bit tag, a two-bit counter, the
exit offset and type, and the target (bits 63:1). The main BTB has 1,024 sets
of 4 ways in 4 banks, one 256x128 macro per bank and way, so a row holds one
entry:

.. list-table:: Main BTB entry
   :header-rows: 1

   * - bits
     - field
   * - 0
     - valid
   * - 20:1
     - tag
   * - 21
     - cut, the block ends after slot 1 when neither slot is taken
   * - 51:22
     - slot 0
   * - 81:52
     - slot 1
   * - 127:82
     - zero

A slot holds valid (bit 0), offset (4:1), type (7:5), target code (9:8) and
target bits 20:1 (29:10). The code gives the target's bits 63:21 as the
start's (0), plus one (1), minus one (2), or marks the target unknown (3).
Direct targets are always within reach. An indirect jump or call keeps the
target it resolved to when it was the exit and the code allows it.

The bimodal table holds 8K counters as 4K rows of two, one per BTB slot, in 8
banks of 512x8 macros. Bits 3:0 of a row hold slot 0 and slot 1, and bits 7:4
are zero.

Every FTQ entry has a metadata row and a checkpoint row, each in a
``dmi_ram_1r1w`` regfile of ``FTQ_ENTRIES`` rows:

.. list-table::
   :header-rows: 1

   * - regfile
     - written
     - contents
   * - metadata (145 bits)
     - P3
     - hit way's entry (zero on a miss), hit, hit way, valid bit of each way, the bimodal row, the return stack write pointer entering the block
   * - checkpoint (18 bits)
     - P2
     - return stack top, top-live bit, write pointer, stack position

Return stack
------------

Nodes are allocated in order at the write pointer and hold a return address, a
link to the previous top and a link-live bit. A node is live between the
bottom pointer and the write pointer. Pointers carry a wrap bit, and a top
that falls behind the bottom pointer is marked not live at once, so the wrap
bit is enough. The speculative state is the top, the top-live bit, the write
pointer and a 5-bit stack position.

* A pop moves the top to its node's link when the top is live, and always
  decrements the position.
* A push writes a node at the write pointer and increments the position. When
  32 nodes are live the push is dropped, ``bp_ras_drop`` pulses and the top
  becomes not live.
* The predicted return address is the top node's address when the top is
  live, and otherwise the committed stack's entry at the stack position.

The committed stack has 32 entries and its own position. A committed block
whose final exit is a taken call pushes its return address there, and a
return pops it. At the commit of a block the bottom pointer moves to the
write pointer recorded in that block's metadata, which frees every node pushed
by older blocks. A node is therefore freed one commit after the block that
pushed it, while the committed stack already holds its address. The committed
stack is reset to zero, so a return from an empty stack predicts address zero.

Recovery
--------

On ``ftq_rec_valid`` the PC register loads ``ftq_rec_target`` and the
checkpoint of ``ftq_rec_ptr`` is read. In the next cycle the return stack is
restored from it and the instruction's own effect is applied (``CALL`` and
``ICALL`` push ``ftq_rec_start + 2 * (offset + 1)``, ``RET`` pops,
``RETCALL`` pops then pushes). Blocks in P2 and P3 are dropped, and the P2
block's push or pop in the redirect cycle is ignored. A redirect wins over an
override in the same cycle, and ``bp_p2_valid`` can still be high then
because the FTQ arbitrates.

A redirect must not name the block in P2 or P3, and a commit must not name
the block in P3, because the checkpoint and metadata rows are being written.
Delivery takes five cycles, so neither can happen in the IFU. Both rules are
checked by assertions.

Training
--------

A commit is accepted when ``ftq_cm_valid`` and ``bp_cm_ready`` are high. The
metadata row is read in that cycle, and the updates are formed in the next
one. An entry flagged by the sweep, or whose last backend redirect was
``EXCEPT``, trains no table, although it still updates the committed stack
(except for ``EXCEPT``) and frees nodes.

* Micro BTB. A taken exit that matches the entry's offset, type and target
  increments the counter. A different taken exit rewrites the entry with
  counter 2. A miss with a taken exit allocates the next entry in round-robin
  order with counter 2. A fall-through exit that hits decrements the counter.
  The update is written in the cycle it is formed.
* Main BTB. The new entry is built from the predecode records. Slot 0 and
  slot 1 are the block's first two control-flow instructions up to its exit,
  and the entry is cut when there is a third (``ftq_cm_br_more``), so the next
  block starts after slot 1. A block with no records clears a hitting entry.
  The entry is written to the hit way, else to the first invalid way of the
  set as read at P2, else to a round-robin way. An entry equal to the one read
  at P2 is not written.
* Bimodal. The counter of each conditional branch slot moves towards taken
  when the branch is the taken exit and towards not taken otherwise. The row
  is written only when it changes.

BTB and bimodal updates go into queues of 4. The head of a queue is written in
a cycle in which the P1 lookup does not use its bank, so a lookup never
waits. ``bp_cm_ready`` is high while each queue's count plus the update being
formed is below 4.

Init sweep
----------

After reset a counter writes zero to one row of every macro per cycle for 512
cycles (BTB rows 0 to 255, bimodal rows 0 to 511). During the sweep P1
predicts fall-through without lookups and sets ``bp_p1_sweep``.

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
ever returning, so the run reaches no predicted return and reports a failure. ``BPU_SEED`` and ``BPU_RANDOM_CYCLES`` select longer runs.

The formal check ``bpu_queue`` proves by k-induction (depth 6) at an 8-entry
FTQ that each update queue's count plus the update being formed never exceeds
4, that ``bp_cm_ready`` is low with a full BTB queue, and that the queue
pointers agree with the counts. The same properties are in the bound checker.

Not built yet: TAGE, ITTAGE, the global history and folded histories, and the
history compare in the P2 override. The return stack and the pipeline have no
formal proof, and timing has not been checked by synthesis.
