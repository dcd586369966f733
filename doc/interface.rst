Interface
=========

This note specifies what is seen at the ports and registers of ``dmi_ifu``.
It is written so that the block can be verified from it alone. Widths and
encodings come from the shared header ``rtl/include/dmi_defs.vh``, and the
names below are those of the header.

Clock, reset and parameters
---------------------------

There is one clock (``clk``, 384 MHz) and one synchronous, active-high reset
(``rst``). Every input is sampled and every output changes on the rising edge
of ``clk``.

While ``rst`` is high, every ``ready`` output is low and every ``valid``
output is low, so no port accepts or offers a transfer. ``rst`` is also the
reset of the AXI4 read port (ARESETn is its inverse) and of the L2 TLB port.
The L2 and the L2 TLB must drop every outstanding response when ``rst`` is
asserted, so no response crosses a reset. In the same way, a register access
accepted in the cycle before ``rst`` rises gets no response, and the register
master must drop it at the reset. A reset may be asserted in any
cycle, including in mid-burst and mid-walk, and must be held for at least one
cycle.

In the first cycle after ``rst`` falls, the block starts predicting and
fetching at ``csr_boot_addr`` and every port is able to accept a transfer. The
predictor tables are cleared by an init sweep of 512 cycles, during which
every block is predicted to fall through. Fetch, redirects, commits and fences
work normally during the sweep.

.. list-table:: Parameters
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``VARIANT``
     - 0
     - 0 is variant F (prefetches fill the L1I), 1 is variant B (prefetch buffer and hint port)
   * - ``FTQ_ENTRIES``
     - 64
     - FTQ entries, a power of two (8 in the proof build)
   * - ``FTQ_IDX_W``
     - 6
     - log2 of ``FTQ_ENTRIES``
   * - ``MSHR_COUNT``
     - 16
     - MSHRs (2 in the proof build)
   * - ``PF_MSHR_CAP``
     - 12
     - live prefetch MSHRs at most (1 in the proof build)
   * - ``ITLB_ENTRIES``
     - 48
     - ITLB entries

Fetch blocks and FTQ entries
----------------------------

The IFU fetches fetch blocks. A block starts at any halfword address and
covers at most 32 bytes. Each block lives in one FTQ entry from prediction
until the backend commits it, and the entry's index (``FTQ_IDX_W`` bits) is
carried on every decode lane.

An instruction belongs to the block that holds its last halfword. Its
*offset* is the halfword offset of that last halfword from the block start
(0 to 15). A 32-bit instruction that starts in the last halfword of block A
therefore belongs to the next block B, at offset 0. The same offset names the
instruction in a redirect. Every block owns at least one instruction or one
fault lane.

The exit of a block is the instruction at which it ends. A block whose exit
is at offset ``e`` ends at ``start + 2 * (e + 1)``. A block with no predicted
exit covers its 32 bytes. The IFU reads only the lines and pages from a
block's start to its predicted end, so a block that ends in its first line
makes no AR, walk or fault for the next line or page. The predicted end is
the latest one: when a P2 or P3 override ends a block in its first line
after the L1I took the block, the L1I withdraws a walk or undoes a lookup of
the next line or page in the cycle after the override, before any AR or
walk request.

A block that starts in a line's last halfword with its exit there needs the
next line only when the instruction there is 32 bits long. The IFU learns
that from the first line, so while the first line misses it reads both
lines. It looks up the next page of such a block at a page end, and may walk
it, whatever the instruction's length.

Backend redirect port
---------------------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_redirect_valid``
     - in
     - 1
     - redirect request
   * - ``s_redirect_ready``
     - out
     - 1
     - accepted when both are high
   * - ``s_redirect_idx``
     - in
     - ``FTQ_IDX_W``
     - FTQ entry of the instruction, as delivered on its decode lane
   * - ``s_redirect_offset``
     - in
     - 4
     - offset of the instruction, as delivered on its decode lane
   * - ``s_redirect_kind``
     - in
     - 4
     - what the instruction turned out to be (table below)
   * - ``s_redirect_target``
     - in
     - 64
     - address of the next correct-path instruction

A redirect transfers in a cycle in which ``s_redirect_valid`` and
``s_redirect_ready`` are both high, and it takes effect in that cycle. The
IFU truncates the named entry after the instruction, records the resolved
exit (kind and target) for training, drops every younger entry and every
instruction of the old path, restores the speculative history and return
stack from the entry's checkpoint plus the named instruction's own effect,
and starts fetching at the target in the same cycle.

A redirect must name a live instruction. ``s_redirect_idx`` and
``s_redirect_offset`` name an instruction that meets three conditions:

- the decode port transferred it, in a cycle in which no redirect
  transferred;
- no commit of its entry has been accepted before the redirect's cycle;
- no redirect transferred after its delivery has dropped it. A redirect drops
  every instruction younger than the one it names and keeps the older ones.

A redirect can therefore name an instruction older than the one named by the
previous redirect, in the very next cycle, as when an older branch resolves
after a younger one. The older redirect wins and drops the younger one's new
path. The backend never sends any other redirect, because it drops the same
younger instructions as the IFU. The IFU does not check the rule, so a
redirect that breaks it leaves the FTQ's pointers undefined.

``s_redirect_ready`` is low in exactly two cases:

- during reset;
- while the FTQ holds ``FTQ_ENTRIES`` entries and ``s_redirect_idx`` names
  the youngest of them, because the target then has no free entry. The
  redirect transfers once a commit frees the oldest entry, so the backend
  must keep committing while a redirect waits.

``s_redirect_ready`` depends only on ``s_redirect_idx`` and the FTQ's state,
never on ``s_redirect_valid`` or another input of the same cycle. The
backend may hold a redirect with the ready low and change it, because no
transfer has taken place.

While a redirect waits, the IFU starts no fetch: F0 takes no block and a
predecode correction waits. The named instruction was delivered, so every
block before it has been delivered too, and the blocks held back are the
ones that the redirect drops once it transfers.

Target 1 is counted from the transfer. The first instruction of the target
is on the decode port within 5 cycles when the target block hits in the L1I
and the ITLB (in variant B, a line valid in the prefetch buffer counts as a
hit). The block hits when every line and page from the target to the
block's predicted end hits: a redirect transferred in cycle 0 gives ``m_dec_valid`` with
the target in cycle 5 or earlier, provided ``m_dec_ready`` is high. Cycles in
which the redirect waited with ``s_redirect_ready`` low are not counted.

A decode bundle transferred in the same cycle as a redirect's transfer belongs
to the old path, and the backend drops it. From the next cycle on, the decode
port carries only instructions of the new path.

.. list-table:: Redirect kinds
   :header-rows: 1

   * - kind
     - code
     - effect on history and return stack
   * - ``BRANCH_NT``
     - 0
     - a not-taken conditional branch; one history bit
   * - ``BRANCH_T``
     - 1
     - a taken conditional branch; one history bit
   * - ``JUMP``
     - 2
     - a direct jump without link
   * - ``CALL``
     - 3
     - a call (``jal`` with link); pushes the address after the instruction
   * - ``IJUMP``
     - 4
     - an indirect jump without link
   * - ``ICALL``
     - 5
     - an indirect call; pushes the address after the instruction
   * - ``RET``
     - 6
     - a return; pops
   * - ``RETCALL``
     - 7
     - ``jalr`` with link destination and a different link source; pops, then pushes
   * - ``EXCEPT``
     - 8
     - a trap, or ``mret`` or ``sret``; the instruction has no effect, and the entry trains nothing at its exit
   * - ``REFETCH``
     - 9
     - refetch after the named instruction (after a fence, a CSR write or a privilege change); no effect

An instruction that is not a control-flow instruction but was delivered as a
predicted-taken exit, or after which the next delivered instruction is not
the next one in program order, is named with ``REFETCH``.

Link registers are ``x1`` and ``x5``, as in the RISC-V unprivileged
specification, section "Unconditional Jumps". The address after an instruction
is ``start + 2 * (offset + 1)`` of its entry, so the IFU does not need the
instruction length.

Commit port
-----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_commit_valid``
     - in
     - 1
     - the oldest entry is committed
   * - ``s_commit_ready``
     - out
     - 1
     - accepted when both are high
   * - ``s_commit_idx``
     - in
     - ``FTQ_IDX_W``
     - index of the committed entry, always the oldest live entry

The backend commits every entry in order, one per cycle at most, once every
instruction of the entry has retired or been discarded and no redirect can
still name it. An entry truncated by a redirect is still committed. Commit
trains the predictor from the entry, and ``s_commit_ready`` drops while the
training queue is full. It is low during reset. A commit and a redirect can be
accepted in the same cycle. They name different entries, because the backend
never redirects on a committed entry, and both take effect.

Fence port
----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_fence_valid``
     - in
     - 1
     - fence request
   * - ``s_fence_ready``
     - out
     - 1
     - accepted when both are high; high except during reset
   * - ``s_fence_kind``
     - in
     - 1
     - 0 is ``fence.i``, 1 is ``sfence.vma``
   * - ``s_fence_vaddr``
     - in
     - 64
     - ``rs1`` value of ``sfence.vma``
   * - ``s_fence_vaddr_valid``
     - in
     - 1
     - ``rs1`` is not ``x0``
   * - ``s_fence_asid``
     - in
     - 16
     - ``rs2`` value of ``sfence.vma``
   * - ``s_fence_asid_valid``
     - in
     - 1
     - ``rs2`` is not ``x0``

The backend sends a fence when the fence instruction commits, and follows it
with a ``REFETCH`` redirect naming the fence instruction with the next
instruction as target. A redirect accepted in the same cycle as the fence
counts as that following redirect.

``fence.i`` clears every L1I valid bit in the cycle it is accepted, makes
every miss in flight stale, empties the prefetch buffer (variant B), and
flushes fetch, the instruction buffer and the decode port. ``sfence.vma``
invalidates ITLB entries as the RISC-V privileged specification defines in
section "Supervisor Memory-Management Fence Instruction" (every entry; every
entry of one ASID except global ones; every entry mapping one address; or
entries mapping one address in one ASID, except global ones), marks a page
walk in flight stale, and flushes fetch in the same way. After either fence
the decode port stays idle until the following redirect.

Outcome when a fence meets work in flight:

* ``fence.i`` accepted in cycle t clears the valid bits in cycle t. Its clear
  wins over a refill or move that sets a valid bit in that cycle.
* F2's lookup in cycle t runs and is dropped in cycle t+1 exactly as a
  backend redirect drops one (see "Backend redirect timing"): its new MSHRs
  present no AR and free with their ways, its merges are undone, and it
  counts no ``DEMAND_MISS`` or ``PF_LATE``. A move that it starts (variant B)
  writes nothing. The miss unit may accept a prefetch in cycle t.
* ``fence.i`` makes every miss in flight and the move in flight (variant B)
  stale in cycle t+1, also one accepted or started in cycle t. In cycle t+1
  every miss and move counts as stale, so none writes between the valid
  clear and its stale mark, and no prefetch is accepted.
* From cycle t+1 a stale miss writes no data, tag, valid bit, prefetched
  mark, prefetch buffer line or uncached line buffer, and from cycle t+2 it
  holds no L1I way and no buffer line. It keeps its MSHR, its line and its
  AXI ID until its burst has been received, so every AR still gets exactly
  one burst. A stale move is free from cycle t+2.
* A demand or a prefetch for a line that a stale miss holds re-arms that MSHR
  instead of waiting for it. The MSHR leaves the stale state and takes a
  victim way (or buffer line) as a new miss does. When the stale request's AR
  had not been accepted before the re-arm cycle, that AR serves the re-armed
  request, because the L2 answers it after the fence. Otherwise the MSHR sends
  a new AR on its own ID, a demand one at the same time as a new demand miss
  would, and the beats still owed to the stale request are discarded as for a
  reclaimed MSHR (see the AXI4 read port). A line therefore has at most one
  MSHR, stale or not, and the AR timing of a demand miss holds after a
  ``fence.i``. A request in cycle t+1 would find the miss live and merge
  into it, and one from cycle t+2 re-arms it. The fence empties fetch and
  the prefetch engine in cycle t, so no demand or prefetch reaches the miss
  unit in cycle t+1.
* A demand waits for the stale miss to finish, and then misses again, only
  when every way of its set is held, the MSHR's ID already owes more than 5
  beats, or a beat that three earlier re-arms of the MSHR overtook still
  waits in the L1I's beat buffer (see the L1I note). A prefetch in that case
  is not accepted: ``pf_match`` is high when the ID owes too many beats or
  such a beat waits, and otherwise the engine presents the line again, as
  for any prefetch that finds no room.
* In variant B a prefetch refill can also be made stale by a use of its
  buffer line (see "Where requests meet"). It is then re-armed by these
  rules, as a miss that a ``fence.i`` made stale is.
* A walk in flight at ``sfence.vma`` or at a change of ``csr_satp`` is
  dropped when it returns, and the lookup is repeated with a new L2 TLB
  request.

CSR state
---------

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``csr_priv``
     - 2
     - privilege of fetch (0 U, 1 S, 3 M)
   * - ``csr_satp``
     - 64
     - ``satp`` (MODE 0 bare, 8 Sv39, 9 Sv48; ASID; root PPN)
   * - ``csr_pmpcfg``
     - 16 x 8
     - ``pmp0cfg`` in bits 7:0 to ``pmp15cfg`` in bits 127:120
   * - ``csr_pmpaddr``
     - 16 x 54
     - ``pmpaddr0`` in bits 53:0 and so on; each holds physical address bits 55:2
   * - ``csr_pma_base``
     - 8 x 44
     - first 4 KiB page of each PMA region
   * - ``csr_pma_limit``
     - 8 x 44
     - first 4 KiB page after each PMA region
   * - ``csr_pma_attr``
     - 8 x 3
     - per region: bit 0 valid, bit 1 executable, bit 2 cacheable
   * - ``csr_boot_addr``
     - 64
     - reset fetch address

These are level signals. The backend changes them only in a cycle in which it
also presents a redirect, or while fetch is idle after a fence, so that no
instruction fetched under the old state reaches decode. M mode fetches are not
translated. PMP follows the RISC-V privileged specification, section
"Physical Memory Protection", with a granularity of 64 bytes (G = 4): the
backend's CSR file makes NA4 unselectable, and the IFU ignores ``pmpaddr``
bits 3:0 of TOR entries and treats a NAPOT entry smaller than 64 bytes as a
64-byte region. A page in no valid PMA region is inaccessible. A line in a
region that is executable but not cacheable is fetched uncached and never
filled into the L1I.

The prefetch engine checks its lines against the PMP and PMA inputs of the
cycle before. After a change of ``csr_pmpcfg``, ``csr_pmpaddr``,
``csr_pma_base``, ``csr_pma_limit`` or ``csr_pma_attr`` in cycle t, no
prefetch reaches the miss unit and no hint is presented in cycle t + 1, and
every prefetch or hint candidate checked before the change is dropped. A
hint waiting for ``m_hint_ready`` is withdrawn in cycle t + 1.

Decode port
-----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width per lane
     - meaning
   * - ``m_dec_valid``
     - out
     - 1 (bundle)
     - a bundle is offered
   * - ``m_dec_ready``
     - in
     - 1 (bundle)
     - the bundle is taken when both are high
   * - ``m_dec_lane_valid``
     - out
     - 1
     - lanes 0 to n-1 are valid, with no gap
   * - ``m_dec_inst``
     - out
     - 32
     - instruction, RVC expanded to its 32-bit form
   * - ``m_dec_rvc``
     - out
     - 1
     - the instruction was compressed
   * - ``m_dec_raw``
     - out
     - 16
     - the compressed encoding when ``m_dec_rvc`` is set
   * - ``m_dec_pc``
     - out
     - 64
     - address of the instruction's first byte
   * - ``m_dec_ftq_idx``
     - out
     - ``FTQ_IDX_W``
     - FTQ entry the instruction belongs to
   * - ``m_dec_offset``
     - out
     - 4
     - offset of the instruction's last halfword in that entry
   * - ``m_dec_cfi``
     - out
     - 3
     - control-flow type found by predecode (table below)
   * - ``m_dec_pred_taken``
     - out
     - 1
     - the instruction is its block's exit and is predicted taken
   * - ``m_dec_pred_target``
     - out
     - 64
     - predicted target when ``m_dec_pred_taken`` is set
   * - ``m_dec_fault``
     - out
     - 2
     - 0 none, 1 instruction page fault (cause 12), 2 instruction access fault (cause 1)
   * - ``m_dec_fault_upper``
     - out
     - 1
     - the fault is on the upper half of a 32-bit instruction that crosses into the faulting line or page

A bundle holds up to eight instructions in program order of the predicted
path, and can span several blocks. ``m_dec_valid`` and the lanes are held
stable until ``m_dec_ready`` is high, unless a redirect or a fence is
accepted, which may withdraw them.

An illegal compressed encoding is delivered with ``m_dec_rvc`` set, its bits
in ``m_dec_raw`` and ``m_dec_inst`` zero, so that decode raises an illegal
instruction exception.

A fault is delivered as one lane with ``m_dec_fault`` set. Its PC is the
address of the first instruction that needs a byte of the faulting line or
page, and ``m_dec_fault_upper`` is set when that instruction starts before the
faulting line. Every instruction of the block that lies wholly before the
faulting line is delivered normally first. When the block exits before the
faulting line, no fault is delivered. When the first line of a block faults,
the fault lane is at the block start. The fault lane's offset is that of the
first halfword of the faulting line in its block (0 when the first line
faults), and a redirect names the fault lane by that offset. The fault lane carries no instruction,
and the backend is expected to redirect with ``EXCEPT``.

.. list-table:: Control-flow types
   :header-rows: 1

   * - type
     - code
     - instruction
   * - ``NONE``
     - 0
     - not a control-flow instruction
   * - ``BRANCH``
     - 1
     - conditional branch
   * - ``JUMP``
     - 2
     - ``jal`` without link destination
   * - ``CALL``
     - 3
     - ``jal`` with link destination
   * - ``IJUMP``
     - 4
     - ``jalr`` without link destination, source not a link register
   * - ``ICALL``
     - 5
     - ``jalr`` with link destination and source not a link register, or the same link register
   * - ``RET``
     - 6
     - ``jalr`` with a link source and no link destination
   * - ``RETCALL``
     - 7
     - ``jalr`` with link destination and a different link source

AXI4 read port
--------------

The port is an AXI4 read master with 56-bit addresses, 256-bit data and 4-bit
IDs. Every AR is a line request of two 32-byte beats:

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - ``ARID``
     - index of the MSHR
   * - ``ARADDR``
     - 32-byte aligned address of the half line holding the missed window start (critical half first)
   * - ``ARLEN``
     - 1 (two beats)
   * - ``ARSIZE``
     - 5 (32 bytes)
   * - ``ARBURST``
     - WRAP
   * - ``ARCACHE``
     - 1111 for a line fill, 0010 for an uncached fetch
   * - ``ARPROT``
     - 100 (instruction, secure, unprivileged)

The L2 answers every AR with exactly one burst of two beats, the second with
``RLAST``. Beats of different IDs may interleave, and the bursts of one ID
come in the order of their ARs, as AXI4 requires. ``RRESP`` of SLVERR or
DECERR on either beat fails the whole line. The IFU may hold ``RREADY`` low
while its beat buffer is full. ``ARVALID`` and the AR fields are held until
``ARREADY``, as AXI requires.

A miss is detected in the first F2 lookup of its block (cycle 2 for the
target of a backend redirect transferred in cycle 0). This holds for the
second line of a redirect target too, whose first line may leave F2 without
it in cycle 2. A block whose page misses in the ITLB makes its first lookup
after the walk has returned. A redirect target's second page is walked only
by the block fetched from its first line's end, because the target's exit
is final only after cycle 2. A
line that a refill or move made valid after its block's F0 read is not a
miss: the block reads it again, and that read goes ahead of every refill
write. A demand miss detected
in cycle t presents its AR with ``ARVALID`` in cycle t + 2 at the latest,
even with every prefetch MSHR busy, unless an earlier AR is still waiting for
``ARREADY`` (AXI forbids withdrawing it). This holds for every block that no
redirect or fence drops in cycle t. An MSHR presents its AR at the earliest
in the cycle after its allocation.

Prefetches never hold an MSHR that a demand miss needs. The MSHRs of a block
abandoned by a redirect or ``fence.i`` join the prefetch class and count
against ``PF_MSHR_CAP``, even past it, and the prefetch engine allocates only
while the class is below the cap. A demand lookup that finds fewer free MSHRs
than missing lines reclaims MSHRs of the prefetch class (engine prefetches
and abandoned demand misses):

- A reclaimed MSHR whose AR has not been accepted is reused, and its AR is
  never sent.
- A reclaimed MSHR whose AR was accepted is reused at once. Its ID then owes
  that burst, which arrives before any burst of the new request on the same
  ID. The owed beats are accepted and discarded. They write no data, tag,
  valid bit or prefetched mark and report no error.
- The reclaimed request no longer holds its line, so a later miss to that
  line allocates again and sends a new AR, possibly while the discarded burst
  is still outstanding on the other ID.
- A re-armed MSHR (see the fence port) whose stale AR was accepted owes the
  beats of that burst not yet received in the same way, and beats of it that
  were received but not yet written are discarded too. When a redirect then
  drops the lookup that re-armed it, the MSHR frees before its new AR, and a
  later miss to the line allocates again as after a reclaim.

An MSHR can be reclaimed while it is of the prefetch class, is not
presenting its AR, has taken no beat of its own burst before the lookup
cycle, its ID owes at most 5 beats, and its line is neither line of the
lookup. These are known from registers before the lookup's tag compare. A
beat that arrives on the reclaimed MSHR's ID in the lookup cycle is
discarded like the owed beats. A lookup is therefore left without an MSHR
only when the other MSHRs have finished writing, are receiving their burst,
are presenting an AR, owe more beats or hold a line of the lookup. Exactly
one burst still completes every AR.

A failed demand fill leaves the line invalid and delivers an instruction
access fault; a failed prefetch is dropped.

L2 TLB port
-----------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_tlb_req_valid``
     - out
     - 1
     - walk request, held until ``m_tlb_req_ready``
   * - ``m_tlb_req_ready``
     - in
     - 1
     - accepted when both are high
   * - ``m_tlb_req_vpn``
     - out
     - 36
     - virtual page number (Sv39 uses bits 26:0)
   * - ``m_tlb_req_asid``
     - out
     - 16
     - ASID of the request
   * - ``m_tlb_req_satp``
     - out
     - 64
     - ``satp`` the walk uses
   * - ``m_tlb_resp_valid``
     - in
     - 1
     - response, one cycle, no backpressure
   * - ``m_tlb_resp_vpn``
     - in
     - 36
     - echo of the request's VPN
   * - ``m_tlb_resp_asid``
     - in
     - 16
     - echo of the request's ASID
   * - ``m_tlb_resp_pte``
     - in
     - 64
     - leaf PTE
   * - ``m_tlb_resp_level``
     - in
     - 2
     - level of the leaf: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
   * - ``m_tlb_resp_fault``
     - in
     - 2
     - 0 none, 1 page fault during the walk, 2 access fault during the walk

The IFU has at most one request outstanding. A response arrives at least one
cycle after its request is accepted. A response whose VPN and ASID do not
match the outstanding request, or that arrives with no request outstanding,
is dropped. A response in the cycle in which the request is accepted is
dropped.

The IFU checks the leaf itself. A fetch takes an instruction page fault
when:

- its page is not valid, not executable or not accessed (A clear);
- its leaf has W set without R, or any of bits 63:54 set;
- its leaf is a superpage leaf whose PPN is not aligned to its size;
- its page is a user page in S mode or a supervisor page in U mode;
- its address is not canonical (bits 63 to 39 in Sv39, or 63 to 48 in Sv48,
  not equal to the top bit of the VPN).

In bare mode and M mode, a fetch address with any of bits 63 to 56 set takes
an instruction access fault. Faults are not kept in the ITLB.

L2 prefetch hint port
---------------------

Variant B passes line addresses of predicted blocks beyond the L1 prefetch
lead, up to the predict pointer, to the L2 prefetcher. ``m_hint_valid`` is
held with ``m_hint_addr`` (a 64-byte aligned physical address) until
``m_hint_ready``. There is no response. fence.i, sfence.vma, a ``satp``
change and a privilege change empty the hint queue, so a hint can be
withdrawn in the cycle after one of them, and from that cycle on every hint
presented was translated and checked after the event. A hint presented in
the cycle of the event is ordered before it. Only lines whose page hits in the
ITLB without fault and that PMP allows and PMA marks executable and cacheable
are hinted. Hints wait in a queue of 4 lines, and a new hint that finds it
full is dropped, so prediction and fetch never wait on ``m_hint_ready``.

The port is active only with ``CTRL`` bits 0 and 1 set. From the first cycle
in which either bit reads clear, ``m_hint_valid`` does not rise and no line
enters the queue. A hint that was presented in the cycle before and not
accepted stays valid with its address until ``m_hint_ready`` (or a clearing
event above), because a valid hint is never withdrawn for a register write.
Every other line of the queue is dropped at the end of that first cycle.
Setting the bits again starts from an empty queue, or from the one hint
still held. In variant F ``m_hint_valid`` is always low.

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``m_hint_valid``
     - out
     - 1
     - hint, held until ``m_hint_ready`` or a clearing event
   * - ``m_hint_ready``
     - in
     - 1
     - accepted when both are high
   * - ``m_hint_addr``
     - out
     - 56
     - physical line address, bits 5:0 zero, stable while valid

Register port
-------------

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``s_reg_req_valid``
     - in
     - 1
     - register access
   * - ``s_reg_req_ready``
     - out
     - 1
     - high except during reset
   * - ``s_reg_req_write``
     - in
     - 1
     - 1 write, 0 read
   * - ``s_reg_req_addr``
     - in
     - 8
     - byte address of a 64-bit register
   * - ``s_reg_req_wdata``
     - in
     - 64
     - write data
   * - ``s_reg_resp_valid``
     - out
     - 1
     - one cycle after each accepted access
   * - ``s_reg_resp_rdata``
     - out
     - 64
     - read data (zero for a write)
   * - ``s_reg_resp_error``
     - out
     - 1
     - the address is not a register, or a read-only register was written

.. list-table:: Register map
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0x1
     - bit 0 prefetch enable, bit 1 hint enable (variant B)
   * - 0x08
     - ``LEAD``
     - RW
     - 0x20_0410
     - bits 5:0 initial lead, 13:8 minimum lead, 21:16 maximum lead, in blocks (at most 32)
   * - 0x10
     - ``STATUS``
     - RO
     - variant
     - bit 0 variant (1 for B), bits 13:8 current lead
   * - 0x20
     - ``DEMAND_MISS``
     - RW
     - 0
     - demand misses, each a demand fetch that allocates an MSHR or merges into one (a re-arm counts as an allocation)
   * - 0x28
     - ``MISS_STALL``
     - RW
     - 0
     - cycles in which a demand miss is parked and the instruction buffer and decode port are empty
   * - 0x30
     - ``PF_ISSUED``
     - RW
     - 0
     - prefetch requests accepted by the miss unit, each allocating an MSHR (a re-arm counts as an allocation) and sending one AR unless a demand lookup reclaims the MSHR first
   * - 0x38
     - ``PF_USED``
     - RW
     - 0
     - first demand hits on prefetched lines, one per line
   * - 0x40
     - ``PF_LATE``
     - RW
     - 0
     - demand lookup lines that merged into a prefetch MSHR in flight
   * - 0x48
     - ``PF_UNUSED``
     - RW
     - 0
     - prefetched lines evicted unused, the prefetched lines still marked at a ``fence.i``, and engine prefetches that a demand lookup reclaims in flight
   * - 0x50
     - ``RAS_DROP``
     - RW
     - 0
     - speculative pushes dropped because every return stack node was live

Bits outside the listed fields read as zero and ignore writes.

Counters are 64 bits, count up by one per event and wrap. An event is counted
one cycle after the cycle in which its pulse is high, so it first shows in a
read accepted two cycles after the pulse. A write sets a counter to the
written value, and an event counted in the cycle of the write is lost. This
is intended, so that a read after a write starts from exactly the written
value.

``PF_USED``, ``PF_LATE`` and ``PF_UNUSED`` take their events through a
backlog that passes one a cycle, so several events in one cycle (up to 1,024
at a ``fence.i``) are counted over the following cycles. This is intended,
because it keeps every counter and the prefetch engine's lead rule to one
event a cycle. No event is lost or counted twice, and each is counted within
1,030 cycles of the cycle in which it happened. A prefetched line that is
used in the cycle in which it is evicted, or in the cycle of a ``fence.i``,
counts as used only. The prefetch note gives each event exactly, the marks
behind them, the bound and the lead rule.

A use counts for the copy of a line that the block's L1I read found. A block
accepted by predecode some cycles after its read may find that a refill or a
move has since put another line into the way it hit. Its packet still
delivers the copy it read, but that line makes no PLRU update and no
prefetched-mark clear, so it counts no ``PF_USED``. This is intended, because
no fetch has used the line now in the way, and it keeps its mark until a
later use, eviction or ``fence.i``. A way whose first write comes in the
cycle in which the packet is accepted still held the copy read, so that line
is used.

``CTRL`` bit 0 clear turns the prefetch engine off, and with it the hint
port as the hint port section describes. The lead is reloaded from the
initial lead while the bit is clear and whenever a ``LEAD`` field changes.
The C header ``sw/dmi_ifu_regs.h`` lists the same map.

Overrides and flushes
---------------------

An override by P2 or P3 is not seen at the block's ports, but it sets the
cycle in which the units inside the block learn of it, and the checkers hold
the following rules. An override that wins in cycle t changes only the
prediction unit's registers and the FTQ's entry fields and pointers in
cycle t. In cycle t+1 the FTQ flushes every block younger than the
override's entry from F1, F2, the fetch buffer, D1 and D2, and the prefetch
engine's stages when the override cut the prefetch pointer. No unit other
than the prediction unit and the FTQ reads the override in cycle t.

* A backend redirect or predecode correction wins over an override of its
  cycle. A predecode correction in cycle t+1 takes the partial flush in
  place of the override's (its entry is never younger), and a backend
  redirect in cycle t+1 flushes everything.
* F0 takes a block from P1 at the earliest in the cycle P1 writes it. A block
  in F2, D1, D2 or the instruction buffer is therefore never younger than the
  block of an override of the same cycle.
* F0 may launch the L1I read of a block that an override of the same cycle
  drops. F1 drops it in cycle t+1. A block that the flush names makes no ITLB
  walk request, MSHR allocation, PLRU update or prefetched-mark write, and no
  prefetch request is made for it.
* An override costs the prediction stream one bubble from P2 and two from P3.
  The registered flush adds none, because F0 takes the new target from P1 in
  cycle t+1 alongside the flush.

The FTQ gives the other units three flushes:

.. list-table::
   :header-rows: 1

   * - signal
     - cycle
     - meaning
     - taken by
   * - ``ftq_flush_all``
     - t
     - a backend redirect or a fence transferred in cycle t
     - F0's request, the F1 and F2 valid bits; the L1I and delivery
       register it for everything else
   * - ``ftq_partial_flush``, ``ftq_partial_flush_ptr``
     - t
     - every block younger than the pointer: a predecode correction of cycle
       t, or else an override of cycle t-1; never a backend redirect
     - the L1I and delivery
   * - ``ftq_ovr_valid``, ``ftq_ovr_ptr``, ``ftq_ovr_offset``
     - t
     - the entry of an override of cycle t-1 and its new exit offset
     - the L1I, which ends that block at the new exit
   * - ``ftq_pf_flush``
     - t
     - a backend redirect or predecode correction of cycle t-1, or an
       override of cycle t-1 that cut the prefetch pointer
     - the prefetch engine

A predecode correction comes from D2's registers, so its partial flush
reaches F2's lookup in its own cycle.

Backend redirect timing
~~~~~~~~~~~~~~~~~~~~~~~

A backend redirect that transfers in cycle t drives, in cycle t, only the
L1I macro read of its target (which goes ahead of every refill and move
write), F0's request and the fetch buffer behind it, the F1 and F2 valid
bits, the FTQ's pointers and truncated entry, and the prediction unit's P1
restart and checkpoint reads. Every other unit takes it from registers in
cycle t+1. Two same-cycle paths belong to these:

- The macro read includes its arbitration with refill and move writes. A
  write that the read holds back waits a cycle, so the beat buffer's pop,
  the MSHR's write state, the L1I and prefetch buffer writes and the
  ``PF_UNUSED`` eviction and completion pulses that follow them depend on
  the redirect in its cycle, through the port's valid and ready alone. This
  is needed because the read must win the macro in cycle 0 for target 1.
- The prediction unit's restart clears P2 and P3, skips the checkpoint write
  and return stack update of P2's block and holds the history, and the
  cancelled update gates the ``RAS_DROP`` pulse of that cycle.

The rest takes the redirect in cycle t+1:

* Delivery empties its stages and holds its decode, correction and record
  valids low. This also drops a packet that the L1I handed to predecode in
  cycle t.
* The prefetch engine is flushed and holds back its request. The FTQ drops
  the engine's advance and stop of that cycle.
* The ITLB withdraws the walk request of a block that F1 looked up in cycle
  t, in the request's first cycle, so the L2 TLB port never shows it. The
  same holds for a block that a fence (``fence.i`` included) drops in F1.
* The miss unit undoes the lookup of the block that the redirect dropped in
  F2, as below, and abandons a parked block.
* Counter events that the dropped lookup made in cycle t are not counted
  (``DEMAND_MISS``, ``PF_LATE``), and a park that the redirect drops counts
  no ``MISS_STALL`` cycle after cycle t.

A fence drops F2's block in the same way, ``fence.i`` included (see the fence
port for what ``fence.i`` does to the misses in flight).

F2's demand lookup does not wait on the redirect, so a block that a backend
redirect drops in F2 in cycle t still looks up its lines in cycle t:

* A line that hits is used, unless a refill or move retagged its way after
  the read (see the register port section). Its PLRU touch and the clear of
  its prefetched mark stand, so ``PF_USED`` counts a prefetched line that the block hits in
  variant F, and in variant B the block's first use of a prefetch buffer line
  counts ``PF_USED`` and moves the line into the L1I. We keep them because a
  hit only refreshes a valid line that the block did read, as for a
  wrong-path block that leaves F2 one cycle before the redirect, and undoing
  them would need the PLRU bits and marks of the set as they were before the
  touch.
* An MSHR that the lookup allocates in cycle t never presents its AR, gets
  no response and does not join the prefetch class. It is free from cycle
  t+2 and holds its victim way until then. The PLRU update made when its
  victim was chosen stands.
* A prefetch-class MSHR that the lookup reclaims stays reclaimed. Its
  prefetch is lost and counts as ``PF_UNUSED`` as for any reclaim, and the
  beats owed on its ID are discarded.
* A merge into a prefetch MSHR is undone in cycle t+1. The MSHR returns to
  the prefetch class and to the state it had before the merge, so it fills
  its line as an unused prefetch (marked in variant F, not used in variant
  B), and no ``PF_LATE`` is counted. When the MSHR writes its last beat in
  cycle t, the line is written as merged (unmarked in variant F, used in
  variant B) and no ``PF_LATE`` is counted either.
* The block's park is dropped in cycle t+1. Its MSHRs that are still of the
  demand class (those of earlier lookups of the same block) are abandoned in
  cycle t+1 and join the prefetch class in cycle t+2, as for any abandoned
  block. A block that was already parked when the redirect came is
  abandoned in the same cycles.

In cycle t+1 the MSHRs that the lookup allocated still count as taken, for
prefetch acceptance too, which uses the miss unit's registered free state,
and the miss unit accepts no prefetch in that cycle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - backend redirect and a refill write in the same cycle
     - the redirect's L1I read goes first and the beat waits in the beat buffer (``RREADY`` may drop); the redirect keeps its 5-cycle bound
   * - ``s_redirect_valid`` high while ``s_redirect_ready`` is low, and a refill write
     - the write goes ahead, because the L1I reads and yields only for a redirect that transfers; F0 takes no block until the redirect transfers
   * - backend redirect and F2's demand miss of a block that it drops
     - the lookup's new MSHRs never present an AR and are free two cycles later, a merge into a prefetch is undone, hits keep their PLRU touch and mark clear (see the backend redirect timing above)
   * - a refill and a lookup of the same line
     - the lookup either hits the completed line or waits for the fill; the line gets one AR and one MSHR
   * - a refill and a lookup of the same set, different line
     - the victim way is fixed when the miss is allocated and is never one that another miss in flight holds; the lookup sees either the old line or a miss, never a mixed line
   * - ``fence.i`` and misses in flight
     - see the fence port; no line filled by a miss that was in flight becomes valid
   * - ``fence.i`` and a refill or move write that sets a valid bit in the same cycle
     - the fence wins and the line is left invalid
   * - ``fence.i`` in cycle t and a last beat, move write or prefetch buffer refill in cycle t+1
     - nothing is written, because every miss and move counts as stale in cycle t+1; the beat is drained
   * - ``fence.i`` and F2's demand lookup in the same cycle
     - the lookup is dropped one cycle later as for a backend redirect (new MSHRs never present an AR, merges undone, hits keep their PLRU touch and mark clear), and a move it starts writes nothing
   * - ``fence.i`` and a prefetch request in the same cycle
     - the prefetch may be accepted, and it is made stale in the next cycle with every other miss
   * - a demand or prefetch for a line that a stale miss holds
     - the stale MSHR is re-armed and keeps being the line's only MSHR; its owed beats are discarded
   * - ``sfence.vma`` or a ``satp`` change and a walk in flight
     - the walk's response is dropped and the lookup is repeated
   * - commit and redirect in one cycle
     - both are accepted and take effect
   * - predecode correction and backend redirect in one cycle
     - the backend redirect wins and the correction is dropped with the rest of the old path
   * - P2 or P3 override and a backend redirect or predecode correction in one cycle
     - the redirect or correction wins and the override is dropped
   * - a predictor training write and a lookup in the same bank
     - the lookup goes first and the write waits; commit stalls only when the training queue is full
   * - a demand and a prefetch for the same line
     - one MSHR serves both; a demand that finds the prefetch in flight merges into it, counts as late and marks the line used
   * - a packet waiting for predecode and a refill or move into the way it hit
     - the packet delivers the copy it read, with no PLRU update or prefetched-mark clear for that line unless the first write came in the cycle of the handshake (see the register port section)
   * - a demand miss and every MSHR in flight
     - the demand reclaims a prefetch-class MSHR, and a reclaimed engine prefetch counts as ``PF_UNUSED`` (see the AXI4 read port and the prefetch note)
   * - a demand and a prefetch for the same way
     - a prefetch never takes the last way of a set that no miss holds, so a demand finds a victim unless misses already hold every way of the set, in which case it waits for one to finish
   * - a fence and a redirect in one cycle
     - the fence takes effect, and the redirect is the one that restarts fetch
   * - backend redirect and a move write in one cycle (variant B)
     - the redirect's L1I read goes first and the move write waits, as a refill write does
   * - ``fence.i`` and a move in flight (variant B)
     - the moved line never becomes valid in the L1I from that move, the move writes nothing in the cycle after the fence and is free from the cycle after that, the buffer is emptied, and the next fetch of the line reads it from the L2
   * - a demand and a prefetch for the same line (variant B)
     - a line valid in the prefetch buffer is delivered from it and is never requested again while it is there; a demand that finds the buffer refill in flight merges into it as above
   * - a prefetch buffer line that the block in F2 takes, and a refill's first beat into that line or the release of a move out of it (variant B)
     - the beat or release waits while the block's packet waits for predecode, and in a cycle in which the block looks up its lines and parks without a packet. A packet accepted in the cycle does not hold a move's release, but it does hold a refill's first beat: that refill is made stale and writes nothing, a later demand or prefetch for its line re-arms it as the fence port's rules re-arm a stale miss, and the used line stays in the buffer until it moves. A used line that cannot move at once stays in the buffer, is never chosen as a victim, and moves in a later cycle, so no used line is lost before its move. Nothing waits for a block that a partial flush drops in F2 in that cycle, because that block makes no lookup and its packet is withdrawn, so a wrong-path block never delays a refill or makes a later demand for the line late. A block in F2 in the cycle of a backend redirect or of a fence (``fence.i`` included) still looks up its lines and may present its packet, so it holds the line as any other block does
