Microarchitecture
=================

Delmar is a decoupled fetch unit. The prediction pipeline (``dmi_bpu``)
writes one fetch block per cycle into the fetch target queue (``dmi_ftq``).
The FTQ hands blocks in order to the fetch pipeline in the L1I
(``dmi_icache``), which translates them through the ITLB (``dmi_itlb``),
reads the cache and passes each block as a 32-byte packet to predecode and
delivery (``dmi_deliver``). Delivery finds the instruction boundaries, expands
RVC, corrects the prediction early where it can, and feeds decode through a
48-entry instruction buffer. The prefetch engine (``dmi_prefetch``) reads the
FTQ ahead of fetch and asks the miss unit for the lines that the predicted
blocks will need. The fence and monitor unit (``dmi_fence_mon``)
turns fences into flushes and holds the registers and counters. The unit
designs are described in the notes beside this one, and the ports of the
block in the interface note.

Units and storage
-----------------

====================================  ==============================  ==============================
module                                unit                            storage
====================================  ==============================  ==============================
``dmi_bpu``                           prediction pipeline, micro      BTB 16 macros 256x128, bimodal
                                      BTB, main BTB, bimodal, TAGE,   8 macros 512x8, tagged 48
                                      ITTAGE, RAS, training queues    macros 256x32, ITTAGE 10
                                                                      macros 256x64, checkpoint and
                                                                      metadata regfiles, the rest in
                                                                      flops
``dmi_ftq``                           fetch target queue, redirect    fetch-facing fields in flops,
                                      arbitration, commit             predecode records in a regfile
``dmi_icache``                        L1I, fetch pipeline F0 to F2,   data 8 macros 256x256, tags 8
                                      miss unit, AXI master,          macros 128x64, tag copy 8
                                      prefetch buffer (variant B)     macros 128x64
``dmi_prefetch``                      prefetch engine, hint port      flops
                                      (variant B)
``dmi_itlb``                          ITLB, L2 TLB port               flops
``dmi_pmp_check``, ``dmi_pma_check``  PMP and PMA checks of one       none
                                      line, instantiated by the L1I
                                      and the prefetch engine
``dmi_deliver``                       predecode, RVC expansion,       flops
                                      early correction, aligner,
                                      instruction buffer
``dmi_fence_mon``                     fences, registers, counters     flops
====================================  ==============================  ==============================

Every RAM is reached through ``dmi_ram_1rw`` or ``dmi_ram_1r1w``. Both have a
registered read. Read data holds until the next read, and a read of a row
that is written in the same cycle returns unknown data, so users bypass it.

FTQ pointers
------------

An FTQ pointer is an index with a wrap bit above it (``FTQ_IDX_W + 1`` bits).
Pointer ``a`` is younger than pointer ``b`` when ``(a - b)`` modulo
``2 * FTQ_ENTRIES`` lies in 1 to ``FTQ_ENTRIES``. Live entries run from the
commit pointer up to, but not including, the predict pointer, and the order
commit <= fetch <= predict always holds. Every block in the fetch and delivery
pipelines carries its pointer, so that a flush can drop blocks by age.

Exit encoding
-------------

Predictions, corrections and resolved outcomes all describe a block's exit
with four fields:

* ``taken``: the block ends in a taken control-flow instruction.
* ``offset``: offset of the exit's last halfword (15 for a block that runs its
  full 32 bytes).
* ``cfi``: control-flow type of the instruction at the exit, or ``NONE``.
* ``target``: the next block's start when ``taken`` is set.

The next block starts at ``target`` when the exit is taken, and at
``start + 2 * (offset + 1)`` otherwise.

Unit boundaries
---------------

Signals between units are named after the unit that drives them (``bp_``,
``ftq_``, ``ic_``, ``tlb_``, ``dl_``, ``fn_``, ``ctrl_``, ``pf_``), and every
unit port has the same name as the net it connects to. The rules below hold
at every boundary.

Prediction to FTQ
~~~~~~~~~~~~~~~~~

* ``ftq_alloc_ready`` is high while the FTQ has a free entry, and
  ``ftq_alloc_ptr`` is the predict pointer. ``bp_p1_valid`` is high in every
  cycle, and the P1 block is written when ``ftq_alloc_ready`` is high. The BPU
  holds its P1 block otherwise, unless an override squashes it. In an override
  cycle the P1 write lands past the new predict pointer and is dropped, so the
  override stays off ``bp_p1_valid`` and the FTQ's F0 bypass.
  ``bp_p1_sweep`` marks a block predicted during the init sweep, which trains
  nothing at commit.
* ``bp_p2_valid`` rewrites the exit of the entry at ``bp_p2_ptr`` and drops
  every younger entry (the predict pointer becomes ``bp_p2_ptr + 1``).
  ``bp_p3_valid`` does the same from P3. When both fire in one cycle P3 wins,
  because its block is older. The BPU fires an override only for a block that
  P1 has written. Other units see the override one cycle later, as the
  registered flush below.
* Backend and predecode redirects win over overrides in the same cycle. The
  BPU sees them on ``ftq_rec_valid`` in the same cycle and drops the internal
  effects of its own override. ``bp_p2_valid`` can still be high in that
  cycle, and the FTQ's arbitration ignores it. The FTQ arbitrates the two
  redirects without the override inputs.

Recovery and training
~~~~~~~~~~~~~~~~~~~~~

* ``ftq_rec_valid`` is high for one cycle when a backend or predecode redirect
  is accepted. ``ftq_rec_ptr`` names the redirected entry ``k``,
  ``ftq_rec_offset`` and ``ftq_rec_kind`` the instruction, ``ftq_rec_start``
  the start of ``k``, and ``ftq_rec_target`` the start of the new block, which
  goes into entry ``k + 1``. The BPU loads its P1 register with the target in
  the same cycle and restores history and the return stack from the
  checkpoint of ``k`` plus the instruction's own effect. A predecode
  correction reports ``JUMP`` or ``CALL`` for a new taken exit, ``BRANCH_NT``
  for a new exit at a not-taken conditional branch, and ``REFETCH`` otherwise.
* ``ftq_cm_valid`` offers one committed entry, in commit order, and waits for
  ``bp_cm_ready``. Its fields are the entry's final exit (the last one written
  by P1, an override, a predecode correction or a backend redirect),
  ``ftq_cm_redirected`` and ``ftq_cm_kind`` for the last backend redirect that
  named the entry, the sweep flag, and the predecode records of the block.
  ``s_commit_ready`` follows the FTQ's ability to pass commits on.

Fetch requests and flushes
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``ftq_f0_valid`` offers the block at the fetch pointer, with its pointer and
  start. The source is the FTQ entry when it has been written, or the P1
  block in the cycle P1 writes the entry with that pointer, never P1's next
  start. The request moves when ``ic_f0_ready`` is high. It may name a block
  that an override of the same cycle drops, which the registered flush of the
  next cycle removes from F1.
* ``ftq_f0_redirect`` marks the target of a backend or predecode redirect. The
  icache takes it in the same cycle whatever ``ic_f0_ready`` says, and its L1I
  read goes ahead of every refill write. The fetch pointer then becomes the
  entry after the target's.
* ``ftq_flush_all`` comes with every backend redirect and with
  ``fn_flush``. In its own cycle it restarts F0's request and the fetch
  buffer and clears the F1 and F2 valid bits, and nothing else. The icache
  and delivery register it. One cycle later the icache drops the parked
  block, frees the MSHRs that F2's lookup allocated in the flush cycle,
  undoes that lookup's merges and withdraws a walk request of the block that
  F1 looked up, and delivery empties D1, D2, the buffer and the decode
  register, with its decode, correction and record valids held low in that
  cycle. After ``fn_flush`` the FTQ issues no fetch request until the next
  backend redirect.
* ``ftq_partial_flush`` drops every block younger than
  ``ftq_partial_flush_ptr`` in F1, F2, the fetch buffer, the parked block, D1
  and D2. The block at the pointer itself stays. A predecode redirect raises
  it in its own cycle. An override in cycle t raises it in cycle t+1 from
  registers, with the pointer naming the override's entry, unless a
  predecode redirect takes it in t+1 (its entry is never younger, so its
  flush covers the override). It never carries a backend redirect, so the
  icache and delivery take it without waiting on the redirect port.
* A block that the partial flush names starts no ITLB walk, allocates no MSHR
  and touches no PLRU or prefetched mark in that cycle. F1 withholds its ITLB
  lookup valid, the ITLB withdraws a request that the block's lookup of the
  cycle before set up (``ic_tlb_cancel``), and F2 neither parks nor delivers
  it. A block that ``ftq_flush_all`` drops in F2 is still looked up, and the
  registered flush undoes the lookup as the interface note describes.
* ``ftq_pf_flush`` empties the prefetch engine's stages. It rises in the cycle
  after a backend or predecode redirect, and in the cycle after an override
  that cut the prefetch pointer.
* A request offered in the same cycle as a flush is not dropped by it. In the
  cycle of an override's registered flush the icache reads the new request
  from F0 as usual, unless the fetch buffer entry it would read next is one of
  those flushed.

Fetch to delivery
~~~~~~~~~~~~~~~~~

* ``ic_pkt_valid`` and ``dl_pkt_ready`` hand over one block. ``dl_pkt_ready``
  is low while delivery's skid entry holds a packet or a correction waits,
  and depends on nothing else. ``ic_pkt_data``
  holds the 32 bytes from ``ic_pkt_start`` (byte 0 at bits 7:0).
  ``ic_pkt_fault_lo`` applies to the bytes in the line of the start and
  ``ic_pkt_fault_hi`` to the bytes in the next line, when the window crosses
  into it. Data bytes in a faulting line are undefined. ``ic_pkt_whole`` is
  high when every byte of the window up to a faulting line is valid. A
  packet of a block that ends in its first line can come without its second
  line, unless the block starts in that line's last halfword, and delivery
  cuts such a packet at the first line's end. A packet that waits for
  ``dl_pkt_ready`` holds its pointer, start, faults and first-line bytes. A
  packet without its second line can take that line's bytes and raise
  ``ic_pkt_whole`` while it waits, and a whole packet holds unchanged.
* F2 drives the packet, and delivery registers it into D1. A redirect's packet
  leaves F2 in cycle 2 and is in D1 in cycle 3.

Delivery to FTQ
~~~~~~~~~~~~~~~

* ``dl_d1_ptr`` is the pointer of the block in D1. The FTQ answers in the same
  cycle with the entry's start and exit (``ftq_d1_*``), which delivery
  registers as the block enters D2.
* ``ftq_d2_target`` is a register in the FTQ. It takes the target of the
  entry at ``dl_d1_ptr`` at the end of every cycle with ``dl_d2_load`` (D2's
  ready) high, or ``bp_p3_target`` when a P3 request for that live entry
  comes in the same cycle. It is the target of the lane that ends at a
  predicted-taken exit.
* ``dl_pd_valid`` writes the predecode records of a block once, in its last D2
  cycle: the first two control-flow instructions up to the block's exit
  (offset, type, and target when direct) and ``dl_pd_br_more`` when there is a
  third.
* ``dl_pdr_valid`` asks for a predecode correction of the block at
  ``dl_pdr_ptr``, with its new exit and, in ``dl_pdr_target``, the start of the
  next block. D2 holds the block while ``ftq_pdr_ready`` is low, which happens
  only when the FTQ is full and the block is the youngest entry. The FTQ
  rewrites the entry's exit, drops younger entries, flushes younger blocks,
  sends the target to F0 as a redirect and reports the correction on
  ``ftq_rec_*``.

Translation
~~~~~~~~~~~

* In F1 the icache looks up one page (``ic_tlb_valid[0]``) or two
  (``ic_tlb_valid[1]`` for the page of the window's end when it crosses a
  page). The ITLB answers in the same cycle: ``tlb_fault`` not ``NONE`` is a
  fault, otherwise ``tlb_hit`` with ``tlb_ppn``, otherwise a miss. M mode and
  bare mode always hit with the virtual page as physical page.
* On a miss the ITLB starts a walk when none is in flight and pulses
  ``tlb_walk_done`` when the walk ends, whether it installed an entry, held a
  fault or was dropped as stale. The icache parks the block and replays it on
  that pulse. A fault response is held in a one-entry fault register, which
  answers lookups of that page and ASID until the next walk, ``sfence.vma`` or
  ``satp`` change, so that the replay sees the fault.
* ``dmi_pmp_check`` and ``dmi_pma_check`` are combinational and are
  instantiated by the icache for each line of a block in F2. Their result is
  registered and gates the AR of the miss in the next cycle.

Events
~~~~~~

* ``ic_demand_miss`` pulses once for each demand fetch that allocates an MSHR
  or merges into one.
* ``ic_miss_parked`` is high in every cycle a demand block is parked on a miss
  or a walk.
* ``dl_ibuf_empty`` is high when the instruction buffer and the decode port
  register hold nothing.
* ``bp_ras_drop`` pulses for every speculative push dropped because all 32
  return stack nodes are live.

Redirect chain
--------------

A backend redirect transferred in cycle 0 reaches decode in cycle 5. Cycle 0
is the cycle of the transfer, and a redirect held with ``s_redirect_ready``
low has not started the chain:

=====  ============================================  ===============================================
cycle  fetch and delivery                            prediction
=====  ============================================  ===============================================
0      target sent to F0, L1I read launched          target loaded into the P1 register, checkpoint
                                                     read launched
1      F1, ITLB lookup; the old path's lookup in F2  P1 writes entry ``k + 1``, indices hashed from
       dropped from registers                        the checkpoint
2      F2, tag compare, packet                       P2 finishes the exit
3      D1, predecode                                 P3 finishes the target
4      D2 reads the exit, corrects, selects,         none
       bypasses the buffer
5      instructions on the decode port               none
=====  ============================================  ===============================================

F0 has nothing to fetch in cycle 1, because the block after the target is only
written by P1 in cycle 2, so one fetch bubble follows every redirect. The
chain has no slack, and no stage may be added to it.
