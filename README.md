# Delmar IFU

Delmar is a decoupled instruction fetch unit for a 64-bit RISC-V out-of-order
core. A prediction pipeline writes one 32-byte fetch block per cycle into a
64-entry fetch target queue (FTQ). Fetch reads the FTQ in order, translates
through a 48-entry ITLB, reads a 64 KiB 4-way L1I with 16 MSHRs behind a
256-bit AXI4 read port, and hands each block to predecode, which feeds decode
with up to eight RV64GC instructions per cycle through a 48-entry buffer. The
RTL is Verilog-2005 (top module `dmi_ifu`), with SystemVerilog checkers and
testbenches.

```
            redirect  commit  fence   CSR state        register port
               |        |       |         |                  |
               v        v       v         v                  v
   +-------------------------------+   +---------+    +-----------------+
   | prediction pipeline  P1 P2 P3 |   |  ITLB   |<-->| fence, counters |
   | micro BTB, BTB, bimodal, RAS  |   | PMP PMA |    +-----------------+
   +---------------+---------------+   +----+----+
                   | blocks                 | L2 TLB port
                   v                        v
   +-------------------------------+   +-------------------+
   | FTQ (64 entries), redirect    |-->| L1I F0 F1 F2      |--> AXI4 read
   | arbitration, commit, training |   | 64 KiB, 16 MSHRs  |    (256-bit)
   +-------------------------------+   +---------+---------+
                   ^                             | 32-byte packets
                   | corrections                 v
                   |                   +-------------------+
                   +-------------------| predecode D1 D2,  |--> decode
                                       | RVC, 48-entry buf |    (8 lanes)
                                       +-------------------+
```

## Features

Working and tested in this release:

- Prediction: 64-entry micro BTB with one taken branch per cycle, 4,096-entry
  4-way main BTB with two branch slots per block, 8K-counter bimodal base,
  32-entry linked-list return stack with per-entry checkpoints and a committed
  stack, init sweep after reset, banked training with a commit queue.
- FTQ of 64 entries with commit, fetch and predict pointers, redirect
  arbitration (backend over predecode over P3 over P2), and the rule for a
  redirect from the youngest entry of a full queue.
- L1I: 64 KiB, 4 ways, 64-byte lines, VIPT, two-cycle hit, blocks that cross a
  line or a page, tree PLRU, 16 MSHRs with victim ways held per MSHR, demand
  priority and a prefetch cap, a beat buffer with RREADY backpressure,
  uncached fetch, fence.i with misses in flight.
- ITLB: 48 entries, Sv39 and Sv48, ASID and global pages, 4 KiB to 512 GiB
  pages, sfence.vma as the privileged specification defines, PMP (16 entries)
  and PMA (8 regions), the L2 TLB port.
- Predecode of 16 parcels per cycle, RVC expansion, early correction of BTB
  misses and wrong direct targets, straddling instructions across blocks,
  lines and pages, per-line faults, a 48-entry instruction buffer and an
  8-lane decode port.
- Fence and monitor unit with the register port, control register and 64-bit
  counters; the C register header `sw/dmi_ifu_regs.h`.

- Variant B: a 16-line fully associative prefetch buffer that takes prefetch
  refills, is looked up in F2 beside the tags, and moves a line into the L1I
  on its first demand use.

Not built yet (see the known issues): TAGE, ITTAGE and the folded histories,
the fetch-directed prefetch engine, the hint port of variant B, and the
prefetch counters, which read zero.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/dmi_ifu.f` for the block) and the shared header `rtl/include/dmi_defs.vh` |
| `dv/` | bound checkers, unit and top-level testbenches, the reference model, formal harnesses, Murphi models, test programs (`dv/tests/cases/`), the mutant table |
| `doc/` | specification (`interface.rst`), microarchitecture, unit notes, verification, formal, coverage, synthesis, design review |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Running

CI runs `bash .ci/run`, which installs the Debian packages it needs and runs
`make lint`, `make elab` and `make test`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make elab` | Yosys reads the whole design; no latch, loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests on the test programs, reference-model tests |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage of every test |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) |
| `make model` | Murphi models of the miss protocol (needs `rumur`, outside CI) |
| `make synth` | ASAP7 synthesis and timing through the OpenROAD flow (outside CI) |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
`gcc-riscv64-unknown-elf` and `qemu-system-riscv64`. The statement of work
asks for commit traces from Spike, which is not served as a package here, so
the traces come from QEMU's per-instruction execution log (Debian package
`qemu-system-misc`, the nearest served reference simulator).

## Measured results

| figure | result | target | measured by |
|---|---|---|---|
| target 1, redirect to first instruction at decode (hitting target) | worst 5 cycles over 598 redirects, every halfword offset of a line and the last halfword of a page | 5 cycles | `make test-top_redirect_latency` |
| target 1 under refill traffic | worst 5 cycles over 1,987 redirects with R beats in cycles 0 and 1 | 5 cycles | `make test-top_redirect_latency_traffic` |
| target 1 in variant B, under refill traffic with the prefetch buffer and moves | worst 5 cycles over 2,164 redirects | 5 cycles | `make test-top_b_redirect_latency_traffic` |
| target 2, micro BTB loop | 1.000 cycles per taken branch | 1 | `make test-top_ubtb_loop` |
| target 2, main BTB taken hit | 2.000 cycles per taken branch (one bubble) | exactly one bubble | `make test-top_mbtb_loop` |
| target 4, demand miss to ARVALID | worst 2 cycles from F2 detection, with random ARREADY (cycles behind a waiting AR counted apart) and with ARREADY held high | 2 cycles | `make test-icache_unit` |
| target 3, prefetch stall reduction and accuracy | not measured: the prefetch engine is not built | half the stall cycles, 70% used | none |
| programs without divergence | all nine programs, whole traces (up to 100,178 instructions) and 20,000-instruction CI runs | no divergence | `make test-top_<program>` (`TOP_INSTR=0` for whole traces) |
| line and branch coverage of the RTL | 99.7% of lines, 99.3% of branches, 19 of 19 cover points | 90% | `make coverage` |
| proofs | 8 of 8 pass (FTQ order, MSHR ownership, ITLB walk port, training queue, instruction buffer, redirect chain in three steps) | all proved | `make formal` |
| mutants | 30 drawn: 24 killed, 1 proved equivalent with eqy, 1 waived, 4 survivors listed below | every mutant killed or proved | `make mutants` |
| Murphi models of the miss protocol | both pass (about 328,000 and 368,000 states) | pass | `make model` |
| synthesis at 384 MHz (2604 ps), before placement | WC corner fails by 975.2 ps (19,007 failing endpoints); BC corner met (+336.6 ps); 685,219 cells | no negative slack | `make synth` |


The worst paths start at the redirect port and run through the FTQ's
liveness check into the L1I's abandon and MSHR conversion logic, the
instruction buffer's write enables and the return stack (doc/synthesis.rst
lists them with fixes). Layout (`make pnr`) and the gate-level reset check
have not been run.

## Known issues

- Target 3 is not met: the fetch-directed prefetch engine and the hint port
  of variant B are not built, and the prefetch counters read zero. Variant B
  has its prefetch buffer and moves, but without the engine no prefetch
  reaches the buffer in the top-level tests.
- TAGE, ITTAGE and the folded histories are not built, so P3 never overrides.
- Two proofs the statement of work lists are not written: no prefetch to a
  faulting or non-cacheable page (no prefetch engine), and no stale line
  delivered after `fence.i`, of which only the refill side is proved.
- Four mutants survive their tests and are argued, not proved, equivalent
  (M19, M20, M25, M28 in `dv/known_issues.txt`); one more (M09) is waived as
  equivalent.
- A block whose main BTB entry is cut after its second branch costs a P2
  bubble on every visit, because the micro BTB never holds a not-taken exit.
- A block that misses in a full BTB set and commits twice before its first
  update is written can be installed in two ways of the set.
- An S-mode fetch fault that software fixes without `sfence.vma`, a privilege
  change or another walk keeps hitting the ITLB fault register.
- The commit traces carry no register values, so the testbench sends every
  `sfence.vma` as a flush of all addresses and ASIDs.
- The L1I reference model observes the F0 read cycle of each block instead of
  predicting it from the unit note.
- `make synth` fails at the slow corner: best figure −975.2 ps of slack
  (first attempt). The failing paths and their fixes (register the L1I's
  abandon decision, a live bit per FTQ entry, a tail-only write enable in the
  instruction buffer, a late select in the return stack, registered counter
  events) are listed in the synthesis note.
- The 8 L1I tag-copy macros are removed by synthesis, because the probe port
  that reads them waits for the prefetch engine, so the macro check of
  `make synth` fails too.
