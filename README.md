# Delmar IFU

Delmar is a decoupled instruction fetch unit for a 64-bit RISC-V out-of-order
core. A prediction pipeline writes one 32-byte fetch block per cycle into a
64-entry fetch target queue (FTQ). Fetch reads the FTQ in order, translates
through a 48-entry ITLB, reads a 64 KiB 4-way L1I with 16 MSHRs behind a
256-bit AXI4 read port, and hands each block to predecode, which feeds decode
with up to eight RV64GC instructions per cycle through a 48-entry buffer. The
RTL is Verilog-2005 (top module `dmi_ifu`), with SystemVerilog checkers and
testbenches. A prefetch engine walks the FTQ ahead of fetch and fills the L1I
(variant F) or a prefetch buffer beside it (variant B, `VARIANT=1`).

```
            redirect  commit  fence   CSR state        register port
               |        |       |         |                  |
               v        v       v         v                  v
   +-------------------------------+   +---------+    +-----------------+
   | prediction pipeline  P1 P2 P3 |   |  ITLB   |<-->| fence, counters |
   | micro BTB, BTB, TAGE, ITTAGE, |   | PMP PMA |    +-----------------+
   | history, RAS                  |   +---------+--> L2 TLB port
   +---------------+---------------+
                   | blocks
                   v                   +-------------------+    hint port
   +-------------------------------+   | prefetch engine   |--> (variant B)
   | FTQ (64 entries), redirect    |-->| walk, probe, lead |
   | arbitration, commit, training |   +---------+---------+
   +---------------+---------------+             | prefetch requests
                   |                             v
                   +------------------>+-------------------+
                   ^                   | L1I F0 F1 F2      |--> AXI4 read
                   |                   | 64 KiB, 16 MSHRs, |    (256-bit)
                   |                   | prefetch buffer B |
                   |                   +---------+---------+
                   | corrections                 | 32-byte packets
                   |                             v
                   |                   +-------------------+
                   +-------------------| predecode D1 D2,  |--> decode
                                       | RVC, 48-entry buf |    (8 lanes)
                                       +-------------------+
```

## Features

Working and tested in this release, in both variants unless a line says
otherwise:

- Prediction: 64-entry micro BTB with one taken branch per cycle (also for a
  block cut after its second branch), 4,096-entry 4-way main BTB with two
  branch slots per block, TAGE with an 8K-counter bimodal base and six tagged
  tables of 2K entries (history lengths 8 to 640), ITTAGE with five tagged
  tables of 512 entries and its P3 override (also for indirect jumps and
  calls whose target lies outside the main BTB's reach), a 1,024-bit global
  history with
  folded histories repaired from per-entry checkpoints, a 32-entry
  linked-list return stack with per-entry checkpoints and a committed stack,
  init sweep after reset, banked training with commit queues.
- FTQ of 64 entries with commit, fetch, prefetch and predict pointers,
  redirect arbitration (backend over predecode over P3 over P2), and the rule
  for a redirect from the youngest entry of a full queue. A P2 or P3 override
  changes only the prediction unit and the FTQ in its own cycle, and reaches
  fetch, the L1I, the prefetch engine and delivery one cycle later as a
  registered flush. A backend redirect transfers on valid and ready and
  names a live entry. In its own cycle it reaches only the L1I read (with
  the refill writes that yield to it), F0, the F1 and F2 valid bits, the FTQ
  and the prediction unit's restart, and F2's lookup and the miss unit's
  allocation, the ITLB walk, the prefetch engine and delivery take it from
  registers one cycle later.
- Fetch-directed prefetch engine: walks up to 32 blocks ahead of fetch,
  translates on its own ITLB port without walks, probes a copy of the L1I
  tags, merges duplicates through the MSHRs and a filter of recent lines,
  stops at pages that miss, fault or are not cacheable, and moves its lead
  from late and unused counts. The prefetch enable bit turns it off.
- L1I: 64 KiB, 4 ways, 64-byte lines, VIPT, two-cycle hit, blocks that cross a
  line or a page, tree PLRU, 16 MSHRs with victim ways held per MSHR, demand
  priority and a prefetch cap of 12, a beat buffer with RREADY backpressure,
  uncached fetch, fence.i with misses in flight (the valid bits clear in the
  fence's cycle, and the lookup, miss unit, move and prefetch acceptance take
  it from a register one cycle later with every write of that cycle counted
  as stale), a prefetched mark per line. A block reads only the lines and
  pages from its start to its predicted end (and the next ones when it starts
  in a line's last halfword), and is fetched again when an override moves its
  end past a packet that left F2 without its second line. A redirect target
  whose first line is present leaves F2 in cycle 2 without a missing second
  line, so that a P2 override into its first line costs nothing.
  A line that a fill makes valid between a block's read and its lookup is read
  again ahead of the refill writes, and a fill of any other line leaves the
  block's miss to allocate in its first lookup.
- Variant B: a 16-line fully associative prefetch buffer that takes every
  prefetch refill, is looked up in F2 beside the tags and moves a line into
  the L1I on its first demand use (both lines of a block). A used line that
  cannot move at once is kept in the buffer until it moves, and a prefetch
  refill that already held it is dropped. The L2 hint port carries lines
  beyond the lead.
- ITLB: 48 entries, Sv39 and Sv48, ASID and global pages, 4 KiB to 512 GiB
  pages, sfence.vma as the privileged specification defines, PMP (16 entries)
  and PMA (8 regions), two fetch lookups and a prefetch lookup, the L2 TLB
  port.
- Predecode of 16 parcels per cycle, RVC expansion, early correction of BTB
  misses and wrong direct targets, straddling instructions across blocks,
  lines and pages, per-line faults, a 48-entry instruction buffer and an
  8-lane decode port. D2 checks each block against an exit record read into
  its own registers from the FTQ at D1's pointer, and D1's packet ready comes
  from registers, with a skid entry for the cycle a stall needs. A packet
  that came without its second line is cut at its first line's end, and a
  block that D2 would extend past it is corrected to that end.
- Fence and monitor unit with the register port, control register and 64-bit
  counters for demand misses, miss stall cycles and prefetches issued, used,
  late and unused; the C register header `sw/dmi_ifu_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/dmi_ifu.f` for the block), the shared header `rtl/include/dmi_defs.vh` the flush age compare `rtl/include/dmi_ftq_age.vh`, which the L1I's pipeline, F2 and fetch buffer modules and D2 include in their bodies, and the block end compare `rtl/include/dmi_block_end.vh`, which the FTQ and the L1I's pipeline include |
| `dv/` | bound checkers, unit and top-level testbenches, the reference model, formal harnesses, Murphi models, test programs (`dv/tests/cases/`), the mutant table |
| `doc/` | specification (`interface.rst`), microarchitecture, unit notes, verification, formal, coverage, synthesis, design review |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Running

CI runs `bash .ci/run`, which installs the Debian packages it needs and runs
`make lint`, `make elab`, `make formal`, `make test`, `make coverage` and
`make mutants`. `make test` runs each test once on the coverage builds, and
`make coverage` checks the data of that run.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make elab` | Yosys reads the whole design; no latch, loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests on the test programs, reference-model tests, each run once with coverage |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage from the data of `make test` |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies), with the equivalence proofs of the survivors |
| `make mutant-proofs` | the equivalence proofs of the surviving mutants alone (`MUTANTS="M25"` selects rows) |
| `make model` | Murphi models of the miss protocol (needs `rumur`, outside CI) |
| `make synth` | ASAP7 synthesis and timing through the OpenROAD flow (outside CI); `SYNTH_VARIANT=1` builds variant B |
| `make target3` | target 3 over the whole trace of its program in both variants (CI stops it earlier) |
| `make top-full` | the top-level tests that CI runs shorter, at their full length, in both variants |
| `make top-seeds` | every top-level test of both variants at its CI length at each seed of `TOP_SEEDS` (1 to 4), `TOP_SEED_JOBS` runs at once (3), outside CI |
| `make pnr` | each unit laid out alone through the OpenROAD flow (outside CI); `PNR_DESIGN=<unit>` runs one, `make pnr-summary` prints the figures |
| `make gl-program`, `make gl-reset`, `make gl-reset SYNTH_VARIANT=1` | one top-level program on the synthesized netlist in Verilator, and reset from X in Icarus with every control output known (outside CI); `GL_NETLIST` names the netlist and `GL_VERILATOR` the Verilator, because 5.052 does not finish on the full netlist |
| `make gl-macros` | the simulation models of the RAM macros against the RTL's RAM model on one program |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
`gcc-riscv64-unknown-elf` and `qemu-system-riscv64`. The statement of work
asks for commit traces from Spike, which is not served as a package here, so
the traces come from QEMU's per-instruction execution log (Debian package
`qemu-system-misc`, the nearest served reference simulator).

## Measured results

Each figure names the make target that measured it, at seed 1, from the
`.ci/run` of commit c29f88e unless a line says otherwise. Later commits change
only documents.

| figure | result | target | measured by |
|---|---|---|---|
| target 1, redirect to first instruction at decode (hitting target) | worst 5 cycles over 598 qualified redirects to every halfword offset of a line and the last halfword of a page (both variants); a redirect qualifies when every line and page from the target to the block's predicted end hits | 5 cycles | `make test-top_redirect_latency test-top_b_redirect_latency` |
| target 1 for blocks that end in their first line | worst 5 cycles over 378 (F) and 379 (B) qualified redirects to a block whose jump ends it before an uncacheable line, and 386 and 383 before a page that is not in the ITLB, with no AR or walk for the next line or page once the jump is predicted | 5 cycles | `make test-top_redirect_exit_first_line test-top_redirect_exit_first_page` (and `top_b_`) |
| target 1 from predecode corrections | worst 5 cycles over 475 (F) and 475 (B) qualified corrections in `top_correct_long`, most in blocks of more than eight instructions | 5 cycles | `make test-top_correct_long test-top_b_correct_long` |
| target 1 under refill traffic, flushed prefetches and decode backpressure | worst 5 cycles in each test of both variants | 5 cycles | `make test-top_redirect_latency_traffic`, `test-top_redirect_flushed_prefetch`, `test-top_redirect_latency_backpressure` (and `top_b_`) |
| target 1 after a P2 override in cycle 2 into a present first line, second line missing | worst 5 cycles over 361 (F) and 348 (B) qualified redirects, and over 117 (both) before an uncacheable second line; the second line's lookup is undone with no AR for it | 5 cycles | `make test-top_p2_first_line test-top_p2_uncached_line` (and `top_b_`) |
| target 1 after a P2 override in cycle 2, second page not in the ITLB | worst 5 cycles over 144 qualified redirects in each variant, with no walk of the second page | 5 cycles | `make test-top_p2_first_page` (and `top_b_`) |
| target 1 for a 16-bit jump in a line's last halfword, next line missing | worst 5 cycles over 390 (F) and 378 (B) qualified redirects whose exit P2 moves there in cycle 2, with no AR for the next line | 5 cycles | `make test-top_p2_last_halfword` (and `top_b_`) |
| block that P2 ends in its first line after F0 took it | 99 checked passes in each variant through a block whose jump only the main BTB predicts, with no AR for the uncacheable next line and the first lane at most 3 cycles after the lane before | no AR or walk past the block's end | `make test-top_p2_after_f0` (and `top_b_`) |
| block that starts in a line's last halfword | 125 (F) and 127 (B) redirects to such a block that P1 ends at offset 0, where a 32-bit instruction starts; each waits for its second line and delivers the instruction in its own FTQ entry | every FTQ entry holds an instruction or a fault lane | `make test-top_redirect_last_halfword` (and `top_b_`) |
| target 2, micro BTB loop | 1.000 cycles per taken branch (both variants) | 1 | `make test-top_ubtb_loop test-top_b_ubtb_loop` |
| target 2, main BTB taken hit | 2.000 cycles per taken branch, one bubble (both variants) | exactly one bubble | `make test-top_mbtb_loop test-top_b_mbtb_loop` |
| loop through blocks cut after their second branch | 2.000 cycles per taken jump, no bubble (both variants) | no bubble | `make test-top_cut_loop test-top_b_cut_loop` |
| ITTAGE override | every override exactly two bubbles, 1,273 measured (F) and 1,277 (B) | exactly two bubbles | `make test-top_ittage_override test-top_b_ittage_override` |
| target 3, first 100,000 instructions | F: miss stall cycles 318,959 with prefetch off and 113,748 on, cut by 64.3%, 81.3% used before eviction (17,587 issued, 12,725 used, 1,439 late, 3,253 unused). B: 111,938 on, cut by 64.9%, 79.7% used (17,432 issued, 12,630 used, 1,216 late, 3,518 unused) | half the stall cycles, 70% used | `make test-top_target3 test-top_b_target3` |
| target 3, whole trace | not run on this RTL; on the RTL of commit 4404bda F cut 65.0% with 81.3% used and B cut 65.7% with 81.0% used | half the stall cycles, 70% used | `make target3` |
| target 4, demand miss to ARVALID | worst 2 cycles from F2 detection with random ARREADY (after the cycles behind a waiting AR, counted apart) and with ARREADY held high, both variants; a fill of another line in the block's set in the lookup window allocates in cycle 2 with ARVALID in cycle 3, and so does a missing line whose block waited in F1 for its walk while another line filled its set; in variant B a demand for the line of a refill that a buffer use made stale re-arms it with ARVALID 1 cycle after detection | 2 cycles | `make test-icache_unit test-icache_unit_b` |
| target 4 at the top level | worst 3 cycles from the redirect (detection is in cycle 2) over 214 redirects to missing lines (F) and 211 (B), 24 and 28 of them with every prefetch MSHR busy | 2 cycles from detection | `make test-top_t4_prefetch_busy test-top_b_t4_prefetch_busy` |
| target 4 after a fill in the target's set | worst 3 cycles from the redirect over 998 (F) and 963 (B) redirects to missing lines with an L1I valid-bit write in the target's sets in cycles 0 to 2 | 2 cycles from detection | `make test-top_t4_fill_set test-top_b_t4_fill_set` |
| target 4 for the second line of a redirect target handed over without it | ARVALID for the second line in cycle 3 on every one of 282 (F) and 277 (B) qualified redirects before an uncacheable second line, and 267 and 192 before a cacheable one that was evicted, with the first lane in cycle 5 | 2 cycles from detection in cycle 2 | `make test-top_short_target_ar test-top_short_target_fill` (and `top_b_`) |
| a used buffer line is not requested again | 0 lines requested again after a use with no other line of the set and no `fence.i`, checked in every variant B top-level test, for example 376 ARs in the 256-line `jal` chain | none | `make test-top_b_move_chain` and every `top_b_` test |
| fence.i window | 300 fences per run, 210 (F) and 174 (B) with a demand miss in F2 in the fence's cycle, 15 on an L1I refill's last beat in the fence's cycle and 15 in the cycle after (B), no AR from the lookups that the fence dropped, no stale byte delivered | no stale line | `make test-top_fence_i_window test-top_b_fence_i_window` |
| programs without divergence, with the prediction and L1I models in agreement | every top-level test of both variants | no divergence, bit for bit | `make test` |
| line and branch coverage of the RTL | 98.8% of lines (573 of 580), 98.6% of branches (1,346 of 1,365), 19 of 19 planned cover points | 90% | `make coverage` |
| proofs | 12 of 12 pass (the formal note gives each time and depth) | all proved | `make formal` |
| mutants | 55 rows: 49 killed, 5 proved equivalent, 1 waived (M44, reason in `dv/mutants/waivers.tsv`) | every mutant killed or proved, at most two waived | `make mutants` |
| Murphi models of the miss protocol | on the models of commit 4f456ff, with the re-arm of a refill that a buffer use made stale: 21 of 21 configurations give their expected result, the longest passing one 136 s (`miss_msg` variant B, 2,835,892 states) | each within five minutes | `make model` |
| synthesis, variant F, before placement | commit 2765a04 (the current RTL), 100 ps setup uncertainty: WC +150.4 ps (FTQ allocation pointer to the walk request valid; the redirect port's ready, port to port, +153.3 ps), BC +291.8 ps, no failing endpoint; worst WC arrival 2,270.8 ps, into the ITLB's walk request ASID; 637,685 cells, 126 macros | no negative slack, worst WC arrival 2,350 ps | `make synth` |
| synthesis, variant B, before placement | commit 2765a04, 100 ps setup uncertainty: WC +73.4 ps (the redirect port's ready, port to port), BC +249.7 ps, no failing endpoint; worst WC arrival 2,310.7 ps, into F2's fresh mask; 708,559 cells, 126 macros | no negative slack, worst WC arrival 2,350 ps | `make synth SYNTH_VARIANT=1` |
| reset from X at gate level | on the netlists of commit 2765a04, every control output low in both reset cycles and known for the 16 cycles after, with the boot AR in cycle 2, in both variants | every control output known | `make gl-reset`, `make gl-reset SYNTH_VARIANT=1` |
| CI | `.ci/run` on a clean clone of commit c29f88e with an empty `HOME`, not pinned to two cores: 905 s of targets in 15.1 minutes (lint 10 s, elab 10 s, formal 211 s, test 414 s with 148 tests, none failing, coverage 4 s, mutants 256 s) | 60 minutes on two cores | `bash .ci/run` |

`make top-seeds` and `make gl-program` were not run on this RTL. The
synthesis note gives the earlier figures and the gate-level details.

Target 3 runs the 512 KiB call-graph program (`callgraph512_long`, about
200,000 instructions over four passes of its 512 functions) with a fixed
24-cycle L2, once with the prefetch enable bit clear and once with it set.
The used share counts late prefetches as used:
(PF_USED + PF_LATE) / (PF_USED + PF_LATE + PF_UNUSED). CI stops both runs
after 100,000 instructions (the cold pass and one hot pass).

## Layout runs

`make pnr` lays out each unit as its own top level from one `syn/config.mk`
and one `syn/constraint.sdc`, with reduced parameters past about 40,000
cells, and the delivery and prediction units stage by stage (`make
pnr-<unit>`, figures from `make pnr-summary PNR_DESIGN=<unit>`). From the
clock tree step on, unit ports are timed against the clock's own arrival at
each corner, with 50 ps of setup and 20 ps of hold uncertainty and driven,
loaded ports (the synthesis note gives each margin and its reason). The
first two rows are on these constraints. The other three ran on the
constraints of commit eca6cb1, the same port timing without clock
uncertainty, port drive or load, and their units have not been laid out
again.

| run | commit, parameters | cells | WC setup / hold (ps) | BC setup / hold (ps) | unrouted, DRC | result |
|---|---|---|---|---|---|---|
| `make pnr-dmi_fence_mon` | 39cb9c6, full size, second attempt | 4,187 | +94.7 / +26.3 | +177.5 / +10.0 | 0, 0 | pass |
| `make pnr-dmi_itlb` | ea3e535, 16 entries, second attempt | 13,585 | +20.4 / +17.1 | +294.0 / +8.7 | 0, 0 | pass |
| `make pnr-dmi_ittage` | constraints of eca6cb1, full size, second attempt | 5,986 | +49.2 / +47.3 | +199.4 / -18.5 | 0, 0 | missed after two attempts (BC hold at a macro write data input) |
| `make pnr-dmi_prefetch` | constraints of eca6cb1, full size, variant B | 18,421 (synthesis) | -437.7 setup in global routing | not reached | not reached | failed, stopped: the FTQ record feeds the merge and advance across three edges |
| `make pnr-dmi_ubtb` | constraints of eca6cb1, full size | 36,664 (synthesis) | -82.0 setup in global routing | not reached | not reached | failed, stopped: the update's match and replacement into the entries in one cycle |

The FTQ, the L1I by its submodules, D1, the halves of D2, the instruction
buffer and the TAGE, history, training, P1, P3 and recovery stages have not
been laid out on these constraints. The return stack passed on the earlier
generic port delays.

## Known issues

The full list, one line each, is `dv/known_issues.txt`. The main ones:

- A block that starts in a line's last halfword looks up and may walk the
  next page whatever the length of its instruction.
- `make pnr` passes on the fence and monitor unit and the ITLB on the
  current constraints. ITTAGE missed BC hold by 18.5 ps after two attempts,
  and the prefetch engine and the micro BTB need RTL changes for same-cycle
  chains; those three ran without clock uncertainty, port drive or load.
- Two proofs are bounded: no stale line after `fence.i` is proved to 12
  cycles from reset in variant F and 10 in variant B, with four pages in two
  sets.
- The Murphi models fill the lowest free prefetch buffer line and fetch one
  line per block, so the buffer's victim order and a block whose two lines
  move one after the other are covered by the unit test, the reference model
  and the bound checkers only.
- ITTAGE keeps target bits 49:1, so a target whose bits 63:50 differ from its
  block's is never predicted, and it trains only its provider.
- The backend model resolves a conditional branch from the next pc of the
  commit trace, so a taken branch to the next instruction trains as not
  taken.
- The commit traces carry no register values, so the testbench sends every
  `sfence.vma` of a trace as a flush of all addresses and ASIDs, and an
  S-mode fetch fault that software fixes without `sfence.vma` keeps hitting
  the ITLB fault register.
- Mutant M44 is waived: its mutated loop reads bits past the end of its
  vectors, which Verilog leaves undefined.
