ITLB, PMP and PMA
=================

The ITLB (``dmi_itlb``) is a 48-entry fully associative translation buffer
held in flops. It answers three lookup ports in the cycle they are presented:
two fetch ports used by F1 and one prefetch port. Each port is an instance of
``dmi_itlb_lookup``, which compares the virtual page against every entry,
checks the privilege and forms the physical page. Misses on a fetch port start
a walk on the L2 TLB port, one at a time. The PMP and PMA checks
(``dmi_pmp_check``, ``dmi_pma_check``) are separate combinational modules that
the icache instantiates in F2 for each line.

Entries
-------

======  =====  ================================================================
field   width  meaning
======  =====  ================================================================
valid   1      reset to zero, cleared by ``sfence.vma``
VPN     36     virtual page as sent on the L2 TLB port (Sv39 uses bits 26:0)
ASID    16     ASID of the walk
global  1      G bit of the leaf
level   2      4 KiB, 2 MiB, 1 GiB or 512 GiB
Sv48    1      the walk was made in Sv48
user    1      U bit of the leaf
PPN     44     PPN of the leaf
======  =====  ================================================================

Only leaves that pass every privilege-independent check are installed (V and
A set, X set, no W without R, bits 63:54 clear, superpage aligned), so X, A
and V would always read as one and are not stored. The U bit is kept because
its check depends on the privilege at lookup time.

Lookup
------

An entry matches when it is valid, its mode bit equals the current one, its
ASID equals ``satp.ASID`` or it is global, and the VPN bits above its level
are equal. The lowest-numbered matching entry is used. Two entries can only
match together when software has marked a page global in one address space
and not in another, or has remapped a page without ``sfence.vma``. The
privileged specification lets either mapping be used then, and taking one
whole avoids mixing their PPNs. The PPN takes its low 9, 18 or 27 bits from
the VPN for superpages.

The result on each port, in priority order:

#. M mode, or ``satp.MODE`` neither Sv39 nor Sv48: a hit with the virtual
   page as physical page, or an access fault when any of bits 63:56 is set.
#. A non-canonical address: page fault.
#. The fault register holds this VPN and ASID: its fault.
#. A matching entry: page fault for a user page in S mode or a supervisor
   page in U mode, otherwise a hit.
#. Otherwise a miss.

``tlb_hit`` is high only when ``tlb_fault`` is ``NONE``. The two fetch ports
give their results whatever their valids, because the valids arrive late in
the cycle, and the L1I gates each result with its own valid where F2 loads
it. The prefetch port's results are low while its valid is low.

Walks and the fault register
----------------------------

A fetch miss starts a walk when no request is held or outstanding. Port 0
goes first. Port 1 walks only when port 0 hits, because a fault on the first
page already ends the block. The prefetch port (port 2, used by the
prefetch engine's T stage) never starts a walk, and its miss is final for
the candidate, which makes the engine stop. The
request registers hold VPN, ASID and ``satp`` until ``m_tlb_req_ready``, and
the walk then waits for a response whose VPN and ASID match. Any other
response is dropped without effect.

A walk is set up in the cycle of the F1 lookup, and its request reaches the
port in the next cycle. An override, a backend redirect, ``ftq_flush_all``
or ``fence.i`` in the lookup cycle can drop the block, and their registered
flushes arrive together with the request. In that first cycle the request is
withdrawn when ``ic_tlb_cancel`` is high (the icache raises it when the
partial flush names the block of the previous cycle's lookup, or when it
registered ``ftq_flush_all`` or ``fence.i`` in that cycle), so
``m_tlb_req_valid`` never rises for it. The walk logic counts as free in the
withdrawal cycle, so the lookup of that cycle (the block after a redirect,
which is in F1 then) starts its own walk at once. A request that the port has
shown is held until ``m_tlb_req_ready`` whatever ``ic_tlb_cancel`` says, as
the interface requires.

``tlb_walk_done`` is a registered pulse in the cycle after the response. The
walk logic is idle in that cycle, so a lookup that misses while a walk is in
flight always sees a later pulse, and a lookup in the pulse cycle sees the new
entry. A withdrawn walk gives no pulse, and a lookup in its withdrawal cycle
starts a walk of its own.

A response with a fault, or with a leaf that fails the checks above, sets the
one-entry fault register (VPN, ASID, fault code) instead of an entry. A walk
fault of 1 gives a page fault, any other non-zero code an access fault. The
register is cleared by the next walk, by ``sfence.vma``, by a ``satp`` change
and by a change of ``csr_priv``. The last one is our addition. A trap changes
privilege, so a user fetch that faulted walks again after its handler has
fixed the page, even when the handler did not execute ``sfence.vma``.

An ``sfence.vma`` or ``fn_satp_change`` while a request is held or outstanding
marks the walk stale. A stale response, or any response in the same cycle as
a flush, is dropped and still pulses ``tlb_walk_done``, so the parked block
replays and walks again. A walk that starts in the same cycle as a flush is
not stale, because its request leaves after the flush.

Replacement and flushes
-----------------------

Entries are filled round robin. Two fills in a row never use the same entry,
so the two pages of a block that crosses a page cannot evict each other.

``sfence.vma`` clears, in the cycle it arrives:

* with ``rs1`` and ``rs2`` both ``x0``, every entry;
* with ``rs2`` only, every non-global entry of that ASID;
* with ``rs1`` only, every entry whose page covers the address, at any level
  and in any ASID, global ones included;
* with both, the non-global entries of that ASID whose page covers the address.

The address is compared in the form of each entry's own mode, and no
canonical check is made, so an invalid address may flush more than the
specification requires, which it allows. A ``satp`` change flushes nothing.
Entries carry ASID and mode, and software must use ``sfence.vma`` after
changing the tables of an ASID it reuses.

PMP
---

``dmi_pmp_check`` checks execute permission for one line (address bits 55:6)
against 16 entries with a grain of 64 bytes. The count is the parameter
``PMP_ENTRIES``, which only the prefetch proof changes (to 2). The rules are:

* TOR compares line address with ``pmpaddr`` bits 53:4 of both bounds, so the
  low four bits of the entry below are ignored as well as its own.
* NAPOT reads ``pmpaddr`` bits 2:0 as ones, so the smallest region is 64 bytes.
* NA4, which the CSR file should never select, is taken as the 64-byte region
  that holds it.
* The lowest matching entry decides. In M mode an unlocked entry allows and a
  locked one needs X. S and U need X. With no match, M is allowed and S and U
  are denied.

Every region is then a whole number of aligned lines, so a line is either
wholly inside a region or wholly outside it.

PMA
---

``dmi_pma_check`` compares the 4 KiB page with each valid region (base <= page
< limit) and takes the executable and cacheable bits of the lowest matching
region. A page in no valid region is neither executable nor cacheable. There
are 8 regions, set by the parameter ``PMA_REGIONS``, which only the prefetch
proof changes (to 2).

Verification
------------

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - ``itlb_pmp_pma``
     - 1,500 random PMP and PMA configurations and directed corners (all entries off, whole-space NAPOT, TOR from zero, empty TOR, NA4, sub-grain NAPOT, top of the address space), about 440,000 line checks in U, S and M against a byte-granular reference that also applies the specification's whole-access rule
   * - ``itlb_tlb``
     - the ITLB against a page-table model and an L2 TLB model written from the privileged specification: Sv39 and Sv48 tables for two ASIDs, pages of every level, global pages and every fault; directed cases for a lookup in the first cycle after reset, refetches without a walk, every ``sfence.vma`` form, ``sfence.vma`` and ``satp`` changes with a walk held, in flight and answered in the flush cycle, the fault register, reset in mid-walk and prefetch lookups; random ASID, mode, privilege, ports, ``m_tlb_req_ready``, response delay up to 20 cycles and responses with a wrong VPN or ASID or nothing outstanding
   * - ``formal-itlb_walk``
     - unbounded proof (abc pdr) at 4 entries with every input free: no valid during reset, the request held and stable until ready, no request while one is outstanding, and ``tlb_walk_done`` exactly one cycle after each matching response

``dmi_itlb_checker`` carries the handshake properties as concurrent
assertions, with the lookup port rules above, in every simulation that
includes the ITLB. At the top level ``dmi_itlb_walk_checker`` follows the
block of each walk from its F1 lookup and asserts that no request is on the
port while the registered override flush names that block, nor in the cycle
after a backend redirect, ``ftq_flush_all`` or ``fence.i`` dropped it.
``itlb_tlb`` holds ``ic_tlb_cancel`` low, so the withdrawal is reached at the
top level and in ``formal-itlb_walk``, which leaves it free.

The lookup itself has no proof, and the lowest-entry rule for two matching
entries is not exercised, because the tests never break the global-page rule.
