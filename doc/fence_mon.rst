Fence and monitor unit
======================

``dmi_fence_mon`` turns fences into flush pulses, detects ``satp`` changes,
and holds the control registers and event counters behind the register port.
Every output towards the other units is either combinational from the fence
port or a register, and none of it is on a critical path.

Fences
------

The unit's fence and register readies are always high, and ``rst`` does not
gate its pulses, because every register that a fence or an access in a reset
cycle would touch is reset in that cycle. The top level holds the block's
ports low during reset. An accepted fence drives its pulses in the same
cycle:

==============  ===============================================================
fence           pulses
==============  ===============================================================
``fence.i``     ``fn_fencei``, ``fn_flush``
``sfence.vma``  ``fn_sfence_valid`` with the operands passed through,
                ``fn_flush``
==============  ===============================================================

``fn_satp_change`` is high in the first cycle in which ``csr_satp`` differs
from its value in the previous cycle. The previous value is also loaded
during reset, so leaving reset never looks like a change. A change during
reset pulses like any other and meets units that are in reset.
``s_reg_resp_valid`` comes from a register and is low from the second reset
cycle on.

Registers
---------

The map is the one in the interface note. An access is accepted whenever
``rst`` is low and answered in the next cycle. We decided the points the
interface leaves open as follows:

* An event pulse is registered and counted in the next cycle, because the
  return stack drop arrives late in its cycle and a 64-bit increment does not
  fit behind it.
* Reads return the value before any update in the cycle of the access, so a
  counter read in the cycle of an event or in the cycle after it returns the
  old count.
* A counter write in the cycle after an event loads the written value and the
  event is lost, because the write wins over the increment. An event in the
  same cycle as the write is counted on top of the written value.
* A write to a ``LEAD`` field above 32 stores 32. Nothing checks that the
  minimum is below the maximum. That is left to the prefetch engine.
* ``CTRL`` bit 1 (hint enable) reads as zero and ignores writes in variant F.
* Any address other than the ten in the map, including unaligned ones and
  0x18, answers with an error and zero data. A write to ``STATUS`` also
  answers with an error and changes nothing.

``STATUS`` shows the variant and ``pf_lead`` as they are in the cycle of the
read. The seven counters are instances of ``dmi_event_counter``.

=================  ============================================================
counter            counts a cycle with
=================  ============================================================
``DEMAND_MISS``    ``ic_demand_miss``
``MISS_STALL``     ``ic_miss_parked`` and ``dl_ibuf_empty`` both high
``PF_ISSUED``      ``pf_issued``
``PF_USED``        ``pf_used``
``PF_LATE``        ``pf_late``
``PF_UNUSED``      ``pf_unused``
``RAS_DROP``       ``bp_ras_drop``
=================  ============================================================

The register header ``sw/dmi_ifu_regs.h`` gives the offsets, field masks and
shifts, and the reset values.

Verification
------------

``fence_regs`` and ``fence_regs_b`` run one testbench on variant F and variant
B. A C program built with the host compiler prints every value of
``sw/dmi_ifu_regs.h``, and the testbench compares them with the map typed in
from the interface note and reads every kind of register in the first cycles
after reset. It then runs 20,000 cycles of random accesses (mapped, unmapped,
``STATUS`` writes, lead values above the limit), random events, fences and
``satp`` changes, with a reset of one to three cycles in about one cycle in a
hundred and an access in the first cycle after it. A model written from the
interface note gives every response and control output. Directed parts check
``MISS_STALL`` on all four input combinations and the wrap of every counter.
