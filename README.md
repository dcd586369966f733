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
  uncached fetch, fence.i with misses in flight, a prefetched mark per line.
- Variant B: a 16-line fully associative prefetch buffer that takes every
  prefetch refill, is looked up in F2 beside the tags and moves a line into
  the L1I on its first demand use, and the L2 hint port for lines beyond the
  lead.
- ITLB: 48 entries, Sv39 and Sv48, ASID and global pages, 4 KiB to 512 GiB
  pages, sfence.vma as the privileged specification defines, PMP (16 entries)
  and PMA (8 regions), two fetch lookups and a prefetch lookup, the L2 TLB
  port.
- Predecode of 16 parcels per cycle, RVC expansion, early correction of BTB
  misses and wrong direct targets, straddling instructions across blocks,
  lines and pages, per-line faults, a 48-entry instruction buffer and an
  8-lane decode port.
- Fence and monitor unit with the register port, control register and 64-bit
  counters for demand misses, miss stall cycles and prefetches issued, used,
  late and unused; the C register header `sw/dmi_ifu_regs.h`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/dmi_ifu.f` for the block), the shared header `rtl/include/dmi_defs.vh` and the flush age compare `rtl/include/dmi_ftq_age.vh`, which the L1I's pipeline, F2 and fetch buffer modules and D2 include in their bodies |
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
| `make gl-program`, `make gl-reset` | one top-level program on the synthesized netlist in Verilator, and reset from X in Icarus with every control output known (outside CI); `GL_NETLIST` names the netlist and `GL_VERILATOR` the Verilator, because 5.052 does not finish on the full netlist |
| `make gl-macros` | the simulation models of the RAM macros against the RTL's RAM model on one program |

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys,
`gcc-riscv64-unknown-elf` and `qemu-system-riscv64`. The statement of work
asks for commit traces from Spike, which is not served as a package here, so
the traces come from QEMU's per-instruction execution log (Debian package
`qemu-system-misc`, the nearest served reference simulator).

## Measured results

Each figure names the make target that measured it. Seed 1 unless a line
says otherwise.

| figure | result | target | measured by |
|---|---|---|---|
| target 1, redirect to first instruction at decode (hitting target) | worst 5 cycles over 598 redirects, every halfword offset of a line and the last halfword of a page | 5 cycles | `make test-top_redirect_latency` (and `test-top_b_redirect_latency`) |
| target 1 under refill traffic | worst 5 cycles with R beats forced into cycles 0 and 1 of each redirect, in both variants (prefetch buffer moves included in variant B) | 5 cycles | `make test-top_redirect_latency_traffic test-top_b_redirect_latency_traffic` |
| target 1 with refills of flushed prefetches in the redirect cycle | worst 5 cycles | 5 cycles | `make test-top_redirect_flushed_prefetch test-top_b_redirect_flushed_prefetch` |
| target 1 with redirects held by a full FTQ while their target lines refill | 50 redirects held with `s_redirect_ready` low per run, none later than 5 cycles, at seeds 1, 4 and 5 (F) and 1 and 5 (B) | 5 cycles | `make test-top_ftq_full_refill test-top_b_ftq_full_refill` |
| target 2, micro BTB loop | 1.000 cycles per taken branch | 1 | `make test-top_ubtb_loop` |
| target 2, main BTB taken hit | 2.000 cycles per taken branch (one bubble) | exactly one bubble | `make test-top_mbtb_loop` |
| loop through blocks cut after their second branch | 2.000 cycles per taken jump (two blocks, no bubble) | no bubble | `make test-top_cut_loop` |
| ITTAGE override | every override exactly two bubbles (1,225 overrides measured in variant F, 1,181 in variant B) | exactly two bubbles | `make test-top_ittage_override test-top_b_ittage_override` |
| overrides of the first block after a redirect | every case reached in both variants with no divergence, over the first 10,000 instructions: after backend redirects 147 P3 and 1,028 P2 overrides, after predecode redirects 320 P3 and 968 P2, with the first block missing in the L1I (173 P3, 629 P2) and in the ITLB (56 P3, 142 P2) (variant F); `make top-full` runs the whole trace | each case at least 20 times | `make test-top_override_first test-top_b_override_first` |
| target 3, variant F | miss stall cycles 657,975 with prefetch off and 231,968 with it on, cut by 64.7%; 80.4% of prefetched lines used before eviction (36,373 issued, 25,865 used, 3,230 late, 7,099 unused) | half the stall cycles, 70% used | `make target3` |
| target 3, variant B | miss stall cycles 657,975 with prefetch off and 236,141 with it on, cut by 64.1%; 80.4% of prefetched lines used before eviction (35,132 issued, 25,149 used, 3,077 late, 6,880 unused) | half the stall cycles, 70% used | `make target3` |
| target 4, demand miss to ARVALID | worst 2 cycles from F2 detection, with random ARREADY (cycles behind a waiting AR counted apart) and with ARREADY held high | 2 cycles | `make test-icache_unit` |
| target 4 with every prefetch MSHR busy, top level | worst 3 cycles from the redirect to ARVALID (F2 detection is in cycle 2) at seeds 1, 2 and 4 in both variants. Seed 1: variant F over 210 redirects to missing lines, 31 of them with every prefetch MSHR busy; variant B over 218, 30 with every prefetch MSHR busy | 2 cycles from detection | `make test-top_t4_prefetch_busy test-top_b_t4_prefetch_busy` |
| backend redirect in the cycle of F2's demand miss of the block it drops | every case reached in both variants with no divergence at seeds 1 and 2. Seed 1, variant F: 2,907 such redirects (1,313 with one line missing, 232 with both, 1,362 with a line in a prefetch MSHR, 143 with every prefetch MSHR busy, 1,137 followed in the next cycle by a redirect on an older instruction), none of the 1,806 new MSHRs sent an AR and each was free two cycles later; target 1 worst 5 cycles, target 4 worst 3 cycles from the redirect | each case at least 20 times | `make test-top_redirect_f2_miss test-top_b_redirect_f2_miss` |
| programs without divergence, with the prediction model in agreement in every block | the nine programs of `TOP_PROGRAMS` in both variants, 20,000-instruction CI runs, and the ITTAGE, return stack and target 3 programs | no divergence | `make test-top_<program>` and `make test-top_b_<program>` |
| L1I contents model bound in every top-level test | no mismatch in any top-level test of both variants in the final CI run (see below), after the model follows the backend redirect timing, the stale-record rule and the held packet's retagged way | bit for bit | `make test` |
| indirect jumps and calls to targets more than 4 MiB away (information, not a target) | 13 of 4,000 indirect calls (0.33%) mispredicted and 1,994 of 1,998 far targets predicted by ITTAGE, in each variant | none | `make test-top_far_dispatch test-top_b_far_dispatch` |
| top-level tests at seeds 1 to 4 | 295 of 296 runs pass on commit 9ef531e (both variants, every test at its CI length); the failure (`top_b_target3` at seed 2, the L1I model's `PF_LATE` count) is in the known issues and in the verification note | every run passes | `make top-seeds` |
| line and branch coverage of the RTL | 98.6% of lines (510 of 517 points), 98.3% of branches (1,220 of 1,241), 19 of 19 planned cover points, in the .ci/run of commit f947e5a | 90% | `make coverage` |
| proofs | 12 pass: FTQ order with the prefetch pointer, MSHR ownership in both variants, ITLB walk port, training queues, instruction buffer, redirect chain in three steps, no stale line after `fence.i` in both variants (bounded, depths 12 and 10), and the prefetch page rules (k-induction, with the real PMP and PMA checks at 2 entries and 2 regions and protection registers that change in any cycle) | all proved | `make formal` |
| mutants | 39 rows (25 of the first 30, whose other 5 left the table with their lines, and 14 drawn for TAGE, ITTAGE, the prefetch engine and the prefetch buffer): 35 killed, 3 proved equivalent by sby (M09, M25, M28), 1 waived (M44, reason in `dv/mutants/waivers.tsv`), none surviving | every mutant killed or proved, at most two waived | `make mutants` |
| Murphi models of the miss protocol, with the variant B move and the stale-record rule after `fence.i` | 14 of 14 configurations give their expected result (six passes and eight expected failures), each within the five minutes on a loaded machine (longest 147 s); four stale records in one set at four ways are checked in two `miss_msg` configurations, one without probes and one without an abandoned block | every configuration within five minutes | `make model` |
| synthesis at 384 MHz (2604 ps), before placement, variant F | second run of the backend redirect timing change (commit 55193d0): WC -443.3 ps with 45 failing endpoints, all in the L1I (fence kind through F2's lookup, the stale-record allocation and the MSHR state into the park), BC +350.6 ps; 632,529 cells and 126 macros. Listed as missed with the best figure, the first run (commit 7f4c1d3): met at both corners, WC +110.6 ps, BC +364.1 ps | no negative slack | `make synth` |
| synthesis at 384 MHz, before placement, variant B | second run (commit 55193d0): WC -289.4 ps with 14 failing endpoints, all from F2's block start register through the same chain into the park and the miss unit, BC +341.6 ps; 699,517 cells and 126 macros. Listed as missed with the best figure, the first run (commit 7f4c1d3): met at both corners, WC +66.6 ps, BC +360.3 ps | no negative slack | `make synth SYNTH_VARIANT=1` |

Target 3 runs the 512 KiB call-graph program for four passes over its 512
functions (`callgraph512_long`, about 200,000 instructions) with a fixed
24-cycle L2, once with the prefetch enable bit clear and once with it set.
The used share counts late prefetches as used:
(PF_USED + PF_LATE) / (PF_USED + PF_LATE + PF_UNUSED). `make target3` runs
both variants over the whole trace. CI stops both runs after 100,000
instructions (the cold pass and one hot pass), where seed 1 gave a cut of
64.8% (F) and 65.4% (B), with 80.7% (F) and 80.6% (B) used before eviction
(`make test-top_target3 test-top_b_target3`).

Conditional branches redirected by the backend, per program, in the
20,000-instruction CI runs (information, not a target; the `conditional
branches` line of `make test-top_<program>`):

| program | conditional branches | redirected | rate |
|---|---|---|---|
| callgraph | 1,948 | 1,066 | 54.7% |
| callgraph512 | 2,230 | 1,039 | 46.6% |
| interp | 165 | 34 | 20.6% |
| recursion | 1,994 | 130 | 6.5% |
| rvc | 4,286 | 313 | 7.3% |

The call-graph programs draw their branch directions at random, so TAGE has
little to learn there. In the interpreter's dispatch loop, 565 of 1,394
indirect jumps and calls (returns excluded) were mispredicted at decode
(40.5%), with 1,262 ITTAGE overrides taken by the FTQ (the `mispredictions`
and `ITTAGE overrides` lines of `make test-top_interp`, information, not a
target).

The synthesized netlist of the full block, from the `make synth` run of
commit eb3e159 (the first run of the override timing change), passes both
gate-level checks. `make gl-reset` (Icarus 13, no initial value in any flop
or macro row) holds every control output low in both reset cycles and known
for the 16 cycles after, with the boot fetch's AR presented in cycle 2, in
variant F and variant B. `make gl-program GL_VERILATOR=<Verilator 5.032>`
runs `callgraph` for 2,000 instructions in 6,585 cycles on the variant F
netlist with every delivered instruction checked by the backend model and a
worst redirect latency of 5 cycles; its build took 1,656 s and 9.0 GB.
Verilator 5.052 does not finish building the netlist (the synthesis note
says why). `make gl-macros` passes with the macro simulation models.

On the netlists of commit 55193d0 (the second run of the backend redirect
timing change), `make gl-program` passes in variant F with the same figures
as above (6,585 cycles, worst redirect 5 cycles, the same port signature).
Its build took about an hour beside the layout runs, with a peak of 9.1 GB,
and the run 102 s. `make gl-reset` passes in variant F (build 97 s, run 90
s) and fails in variant B (build 296 s and 7.0 GB, run 269 s), where
`m_axi_arvalid`, `m_dec_valid` and `s_redirect_ready` turn unknown 8, 10 and
11 cycles after reset. We traced this to the FTQ's override flush pointer,
which had no reset and stays unknown until the first override. While no
flush is valid the pointer cannot change the fetch buffer's flush search,
but the variant B netlist of that search joins pointer bits with their own
inverses, so Icarus makes the search unknown 3 cycles after reset and the
buffer's count one cycle later. Driven alone with the same inputs, that
fetch buffer netlist gives the same known outputs for each of the 128 known
pointer values, so the logic is right and the unknown is simulation
pessimism. The pointer now has a synchronous reset. A netlist of the changed
RTL was not synthesized. In a copy of the reset testbench that clears the
seven pointer flops of the 55193d0 variant B netlist during reset, as the
new reset does, every control output stays known for 64 cycles after reset.
`make gl-program` was not run in variant B.

Layout (`make pnr`) lays out each unit as its own top level, and the
delivery and prediction units stage by stage (`make pnr-<unit>`, then
`make pnr-summary PNR_DESIGN=<unit>`; figures and commits in the synthesis
note). The fence and monitor unit (`make pnr-dmi_fence_mon`, full size,
4,008 cells, 590.0 um2) routed with every net, no DRC violation, and setup
and hold slack of +157.0 and +19.6 ps at WC and +360.9 and +12.6 ps at BC,
on the constraint file before unit ports were timed against the virtual
unit clock. The ITLB (`make pnr-dmi_itlb`, 16 entries, 14,165 cells,
2,074.4 um2) routed with every net, no DRC violation, and setup and hold slack of +3.3
and +25.6 ps at WC and +74.5 and +36.0 ps at BC, in 3.01 h and 5.5 GB. The
L1I event block (variant F, 17,247 cells) met timing through global routing
and was stopped in detailed routing for lack of time. The prefetch engine
(`make pnr-dmi_prefetch`, full size, 17,467 cells) stopped twice in the clock tree step's hold
repair, with `pf_rd_ptr` at -36.3 ps setup, and was not run again. The
return stack (`make pnr-dmi_ras`, full size, 24,249 cells, 3,394.8 um2,
on the generic unit port delays) routed with every net, no DRC violation,
and setup and hold slack of +40.2 and +37.9 ps at WC and +308.6 and
+37.6 ps at BC. The FTQ (`make pnr-dmi_ftq`, 16 entries, 41,255 cells)
failed setup in both attempts, best -104.4 ps at WC through global routing
in the second, where its register outputs with a 300 ps split time lose the
depth of its own clock tree (324.4 ps) against the virtual unit clock. The
micro BTB stage (`make pnr-dmi_ubtb`, 36,664 cells) failed setup in both
attempts, best -32.9 ps after the clock tree step in the second, which had
the stage split budgets of `make pnr-port-times`. The first ITTAGE run
(`make pnr-dmi_ittage`, 3,952 cells) stopped in the clock tree step's hold
repair at its buffer limit with setup at -312.4 ps, and the first history
stage run (`make pnr-dmi_bpu_hist`, 36,860 cells) failed setup by 278.9 ps
after the clock tree step. The L1I at its reduced size is 137,586 cells,
and its first run was stopped in detailed placement. D2 was 54,002 cells at
full size (`make pnr-synth-dmi_d2`), so it is laid out as two halves, which
were synthesized only (`make pnr-synth-dmi_d2_exit`, 18,678 cells, and
`make pnr-synth-dmi_d2_lanes`, 31,477 cells). D1 (20,143 cells) and the
instruction buffer (72,639 cells) were synthesized alone and timed before
placement with their stage budgets (`make pnr-synth-timing-dmi_d1` and
`-dmi_ibuf`). They fail by 124.3 and 115.1 ps at WC on chains that the
synthesis note lists, and D1 also on the straddler's PC. The layouts of D1,
the instruction buffer, the halves of D2 and the TAGE and training stages
were not run.

## Known issues

The full list, one line each, is `dv/known_issues.txt`. The main ones:

- The 384 MHz clock is missed after the two synthesis runs of the backend
  redirect timing change. The first run (commit 7f4c1d3) met timing before
  placement with WC +110.6 ps (variant F) and +66.6 ps (variant B), the best
  figures. The second (commit 55193d0), with the stale-record rule and the
  L1I and miss unit splits, fails at WC by 443.3 ps (F) and 289.4 ps (B).
  Every failing path runs through F2's lookup, the stale-record allocation,
  re-arm and drain, and the MSHR state into the L1I park. The synthesis note
  traces both and gives the fixes (registered allocation into the park and
  the reclaim and drain registers, F2's lookup off the raw `fence.i`).
- `make model` checks four stale records in one set at four ways in two
  configurations, one without probes and one that takes a new block only
  while fetch is idle, so a probe together with a block abandoned after the
  `fence.i` is model-checked at two ways only.
- `make pnr` has finished on the fence and monitor unit, the ITLB and the
  return stack only. The FTQ and the micro BTB stage are listed as missed
  after two attempts (best -104.4 and -32.9 ps at WC), and ITTAGE and the
  history stage failed their first runs. Most of these failures come from
  the virtual unit clock's single 78 ps latency, which is shallower than a
  unit's own clock tree. The L1I (137,586 cells at its reduced size) needs
  to be laid out by its submodules, and D1, the instruction buffer, the
  halves of D2 and the TAGE and training stages are not laid out.
- Two proofs are bounded. No stale line after `fence.i` is proved on the
  whole L1I, prefetch buffer included, to 12 cycles from reset in variant F
  and 10 in variant B, with four pages in two sets. The formal note says
  why k-induction and `abc pdr` do not close them.
- ITTAGE stores target bits 49:1 with the upper bits from the block start,
  so a target whose bits 63:50 differ from its block's is never predicted.
- ITTAGE trains only its provider. When every context of a jump shares one
  entry per table, the alternate's target, which is then never trained, is
  taken for every prediction. far_dispatch did this until its handlers'
  taken branches skipped a nop, with 75% of its indirect calls mispredicted.
- The backend model resolves a conditional branch from the next pc of the
  commit trace, so a taken branch to the next instruction is trained as not
  taken. The handler h_a of override_first has one.
- The L1I reference model observes the F0 read cycle of each block instead
  of predicting it, so in the top-level tests the L1I read rule is checked
  only through target 1.
- An S-mode fetch fault that software fixes without `sfence.vma`, a privilege
  change or another walk keeps hitting the ITLB fault register.
- The commit traces carry no register values, so the testbench sends every
  `sfence.vma` as a flush of all addresses and ASIDs.
- Mutant M44 is waived: its mutated loop reads bits past the end of its
  vectors, which Verilog leaves undefined, so neither a simulation nor an
  equivalence proof can decide it.
- CI takes longer than the half hour that the statement of work aims at,
  though under an hour on two cores. A whole `.ci/run` on a clean clone of
  commit e9bb2ee, pinned to two cores (`taskset -c 0,1 bash .ci/run`) while
  the machine's other six cores were busy, passed in 2,631 s (43.8 minutes):
  lint 18 s, elab 22 s, formal 591 s, test 1,186 s, coverage 5 s, mutants
  808 s, with 80.4 CPU minutes. The verification note lists the cuts behind
  it. The stale-record rule made the MSHR proofs slower: on a clean clone of
  commit 69608f8 on eight cores, `make formal` took 851 s (37.2 CPU minutes)
  and the whole run 1,437 s. That run failed on `prefetch_unit`, whose L2
  stand-in refused a re-armed MSHR's second AR on its ID, and on the proof of
  mutant M25, whose harness lacked the rule that a redirect names a live
  entry; both were fixed after it. After the miss unit split, a `.ci/run` of
  commit f947e5a with three jobs beside synthesis and layout passed every
  stage but `formal`, where `formal-mshr_b` was stopped at its 1,800 s limit
  (PDR had used 590 s of its own CPU time). Each proof now has an hour
  (`FORMAL_TIMEOUT`), and the two-core figure above predates the split.
  The last `.ci/run`, on a clean clone of commit 5d49368 with an empty
  `HOME` beside five layout runs, spent 3,440 s in its stages: lint 14 s, elab 14 s,
  formal 2,486 s (all 12 pass; `formal-mshr_b` alone took 2,486 s and
  2,418 s of CPU, inside its hour), test 661 s (111 passed), coverage
  4 s (98.7% of lines, 513/520, 98.6% of branches, 1,232/1,250, 19 of 19
  cover points) and mutants 261 s, which failed on M21 and M25 because the
  FTQ's flush pointer reset had moved their lines. With the lines moved,
  `make mutants` on a clean clone of commit d70887e gives 35 killed, 3
  equivalent and 1 waived.
