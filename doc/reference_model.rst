Reference model
===============

The reference model is a pair of SystemVerilog modules that are bound to the
prediction unit (``dmi_bpu``) and to the L1I (``dmi_icache``). They read only
the ports of those units, keep their own copy of the predictor and cache state
from the specification, and compare every result that the unit drives. Every
disagreement is an ``$error`` that names the transaction, the expected value
and the value seen. The models were written from the interface,
microarchitecture and prediction pipeline notes without reading the RTL.

A testbench adds ``dv/tlm/tlm.f`` to its Verilator build to get both models.
The bind statements attach them by module name, so a unit testbench and the
top-level testbench use the same files. At the end of a run each model prints
its comparison counts, and a model that compared nothing prints a ``FAIL``
line.

Prediction unit model
---------------------

``dmi_bpu_model`` follows the blocks by FTQ pointer and holds:

* the start and final exit of every live entry, and the next start that P1
  must produce after each write, override and recovery;
* the micro BTB (64 entries, tag, counter, offset, type and target) with its
  round-robin allocation pointer;
* the return stack exactly as the prediction pipeline note defines it: 32
  nodes with link and link-live bits, top, top-live bit, write pointer,
  bottom pointer and stack position, one checkpoint per FTQ entry, and the
  32-entry committed stack with its own position.

It is driven by the same transactions as the unit:

.. list-table::
   :header-rows: 1

   * - transaction
     - model action
   * - reset, then the first cycle out of reset
     - clear every table, expect the first block at ``csr_boot_addr``
   * - P1 write (``bp_p1_valid`` and ``ftq_alloc_ready``, no recovery or override)
     - compare pointer, start, sweep flag and exit with the micro BTB prediction
   * - P2 of the block written in the previous cycle
     - write its checkpoint, compare a return target with the stack, push or pop from its final exit
   * - ``bp_p2_valid``
     - must name the block in P2 and differ from its P1 exit
   * - ``ftq_rec_valid``
     - restore the checkpoint in the next cycle and apply the instruction's own effect
   * - commit (``ftq_cm_valid`` and ``bp_cm_ready``)
     - check the order, then in the next cycle move the bottom pointer, update the committed stack and train the micro BTB

The model also checks ``bp_ras_drop`` in every cycle, that blocks written in
the first 512 cycles after reset carry the sweep flag and a fall-through exit,
that no override fires during a recovery or for a sweep block, that P3 never
overrides before ITTAGE exists, and that the P1 valid and the commit ready are
low from the second cycle of a reset.

We read three points of the prediction pipeline note one way and would like
the note to confirm them. A dropped push still increments the stack position.
The bottom pointer and the committed stack change in the cycle after the
commit is accepted, when the metadata row has been read. A push in the
recovery's own effect is dropped and pulses ``bp_ras_drop`` like any other.

L1I model
---------

``dmi_icache_model`` holds the tags, valid bits, data and tree PLRU of the 256
sets of 4 ways, one record per AXI ID for the misses in flight, the
translations seen on the ITLB lookup port, and the data of the latest good
fill of every line since the last ``fence.i``.

* An AR allocates the record of its ID. Its fields must be a two-beat WRAP
  line request, its ID free and its line without another AR in flight. A
  cacheable AR picks its victim way with the PLRU, skipping ways that another
  miss holds, and touches the PLRU.
* R beats are collected in critical-half order. The first beat of a live fill
  clears the victim's valid bit, and the last one installs the line unless the
  miss went stale or a beat returned an error. Uncached data is kept for the
  block that waits for it.
* ``fn_fencei`` clears every valid bit and makes every miss in flight stale.
* Every delivered packet is split into the one or two lines of its window.
  Lines with a fault are skipped. Every other byte must equal the model's copy,
  and a line that the model does not hold is a mismatch.

The set of a fill comes from the virtual address, which the AR does not carry.
The model takes it from the latest lookup that translated to the line's page,
so two virtual pages that map to one physical page at the same time can
confuse it. Replacement can be left out at run time with
``+tlm_icache_replacement=0``. Bytes are then compared with the latest fill of
the line, whichever way holds it, and the hit or miss of each fetch is not
checked.

What the models leave out
-------------------------

* TAGE, ITTAGE and the histories, which are not built yet.
* The main BTB and the bimodal table. The model checks the P2 exit only for
  returns, and it does not predict a P2 override that it does not see.
* ``bp_cm_ready`` and the bank timing of the training queues.
* The prefetch engine, the prefetch buffer of variant B, PMP and PMA, and the
  timing of F0 to F2. The cache model sees a fetch only when its packet is
  delivered.

Self-test
---------

``tb_tlm_bpu`` runs ``dmi_bpu`` alone with an FTQ and backend that execute a
random program of one-halfword instructions. Blocks resolve 3 to 12 cycles
after they are written, the first wrong instruction is redirected, extra
``REFETCH`` and ``EXCEPT`` redirects are added, commits stall at random, and
the run is reset in mid-traffic. ``tb_tlm_icache`` runs ``dmi_icache`` alone
with a fixed translation that flips page bit 12, a cacheable and an uncached
PMA region, an AXI model with 4 to 23 cycles of latency, interleaved bursts,
``ARREADY`` and ``RREADY``-side stalls and SLVERR responses, random packet
backpressure, backend redirects, predecode corrections, overrides, ``fence.i``
and resets. It also checks every packet against its own memory image.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
   * - ``tlm_bpu_random``
     - 30,000 cycles, few calls, two resets
   * - ``tlm_bpu_ras``
     - 30,000 cycles, calls and returns dense enough to fill the 32 nodes
   * - ``tlm_icache_data``
     - 20,000 cycles over six regions whose lines share sets, replacement not checked
   * - ``tlm_icache_replace``
     - the same traffic with replacement checked
