# Aberlour-TLB

Aberlour-TLB is the shared second-level TLB and nested page-table walker of an 8-core RV64H cluster. Eight address-interleaved slices hold 8,192 entries and answer every hit three cycles after the lookup is accepted. Sixteen walk contexts run Sv48 and Sv48-over-Sv48x4 walks through two walk caches and an AXI4 read port. A shootdown agent retires local address-space tags, restarts walks in flight and exchanges invalidations with remote clusters over a 64-bit link.

## Block diagram

```
  8 x core request/response            AXI4-Lite            link in/out
          |                                 |                    |
  +-------v--------+               +--------v-------+   +--------v-------+
  | core ports x8  |<--fence------>|   shootdown    |<->|  cross-cluster |
  | (tags, shadows)|   done        |  engine + map  |   |      link      |
  +-------+--------+               +---+---+----+---+   +----------------+
          | lookups                    |   |    | retire, probes, restarts
  +-------v--------+     probes/fills  |   |    |
  |    crossbar    |<------------------+   |    |       +----------------+
  +-------+--------+                       |    +------>|  command and   |
          |                                |            |   fault unit   |
  +-------v--------+  misses  +------------v---+        +----------------+
  |  slices x8     |--------->|  miss table    |
  | 128x8 + 32 SP  |<--fills--|  + walker x16  |<--> VS cache, G cache
  +----------------+          +-------+--------+
                                      | AXI4 read (PTE fetch)
```

## Features

- 8,192 4 KiB entries in eight slices of 128 sets x 8 ways (SRAM macros), plus a 32-entry superpage array per slice for 64 KiB NAPOT, 2 MiB, 1 GiB and 512 GiB pages.
- Three-cycle hit from every core port under any walk or shootdown load.
- Sixteen concurrent walks, Sv48 for V=0 and Sv48 over Sv48x4 for V=1, with Bare combinations, coalescing of misses to the same page and tag, and a cap of six walks per core.
- VS-stage non-leaf walk cache and G-stage walk cache, 64 entries each.
- Local address-space tags (32) that retire in one cycle on ASID, VMID and stage-wide invalidations, with a background scrubber.
- Local fences, global commands over AXI4-Lite and remote commands over the cross-cluster link, with fixed acknowledge bounds.
- Build options GSTAGE_EN and XLINK_EN, both 1 by default.

## Using it

| Command | What it does |
| --- | --- |
| `make ci` | The test command: lint, elab, test, the QEMU cross-check, formal, coverage and the CI share of the mutants |
| `make lint` | Verilator -Wall and slang on the four shipped builds |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests with assertions on |
| `make qemu` | QEMU cross-check of the reference model's translations |
| `make model` | Murphi models of the shootdown handshake (rumur, outside CI) |
| `make formal` | SymbiYosys proofs, the default tasks of every job |
| `make coverage` | Line, branch and cover-point coverage of every test |
| `make mutants` | All 30 mutant rows, each on its own copy of the tree |
| `make synth` | OpenROAD flow synthesis for ASAP7 and a timing report at 400 MHz |
| `make pnr` | Place and route unit by unit with the OpenROAD flow (outside CI), each unit from `syn/config.mk` and `syn/constraint.sdc`, checked by `syn/pnr_check.py` |
| `make gate-reset` | Reset from X in Icarus on the `make synth` netlist, failing on any unknown control output |
| `make gate-test` | One top-level test (`tb-smoke` by default) in Verilator on the `make synth` netlist |

CI runs `bash .ci/run`, which installs what it needs and calls `make ci`. Spike is not served by the package registries that this project can reach, so the cross-check uses QEMU's riscv64 system emulator with the hypervisor extension, the nearest served simulator.

The register header for software is `sw/include/abt_regs.h`. The specification is in `doc/`.

## Measured results

Figures from the top-level testbench against the memory model with 150-cycle latency, default build, with all eight cores issuing lookups. Each names the make target that measured it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, every hit (1,915 measured under walk and shootdown load) | exactly 3 cycles | 3 cycles | `make tb-hit_latency` |
| Warm nested miss, accept to response | 166 cycles | 162 cycles | `make tb-warm_nested_miss` |
| Reads of a cold two-stage walk | 24 | 24 | `make tb-cold_nested_reads` |
| Local fence acknowledge, worst, full load | 40 cycles | 10 cycles | `make tb-shootdown_bound_full_load` |
| Global command local completion, worst, full load | 40 cycles | 12 cycles | `make tb-shootdown_bound_full_load` |
| Remote command acknowledge, worst, full load | 40 cycles | 9 cycles | `make tb-shootdown_bound_full_load` |
| Flush-all acknowledge, worst | 200 cycles | 6 cycles | `make tb-shootdown_bound_full_load` |
| Walk contexts busy at once, reads in flight | 16 | 16 | `make tb-shootdown_bound_full_load` |
| Scrubber sweep with no lookup load, start to done | about 128 cycles | 130 cycles; a lookup waiting on a retired tag is accepted 128 to 138 cycles after the fence | `make tb-scrub_sweep_idle` |
| Urgent scrubber sweep, all eight cores issuing lookups, start to done | about 256 cycles | 258 cycles; the waiting lookup is accepted 264 to 266 cycles after the fence | `make tb-scrub_sweep_urgent` |
| Local tag wait, all eight cores switching contexts while the scrubber is behind | 600 cycles (interface specification) | 355 cycles, 397 claim pairs served in claim order, none out of order | `make tb-tag_exhaustion` |
| Local tag wait in the tag-map unit bench, under churn | 2 sweeps plus 84 cycles (216 in that bench) | 137 cycles | `make test-ltag_map` |
| No-stale proof, walks in flight at the scope cycle (core port, crossbar, slice, miss table, tag map, scrubber and engine at reduced sizes) | unbounded | proved, abc pdr, 26 s CPU | `make formal` |
| No-stale proof, no covered translation reaches a core after completion (hit or walk answer) | unbounded where it closes | bounded, depth 24 from reset, abc bmc3, 53 s CPU | `make formal` |
| Mutants killed, proved equivalent or waived (30 rows) | all 30, at most two waived | 27 killed, 1 equivalent (eqy), 2 waived | `make mutants` |
| Mutants of the slice, superpage and walker rows, killed | all | 6 of 6 | `make mutants-ci` |
| RTL line coverage, all tests | 90% | 100.0% (1,747 of 1,747) | `make coverage` |
| RTL branch coverage, all tests | 90% | 99.7% (792 of 794) | `make coverage` |
| Test plan cover points hit | all | 154 of 154, one excluded as unreachable | `make coverage` |

The full-size default build is synthesized with `make synth`. The OpenROAD flow's Yosys step (slang front end, hierarchical, `-noabc`) maps it to ASAP7 with the 4 KiB ways on fakeram7_128x64 macros, and OpenSTA times the netlist against `syn/constraint.sdc` at 2,500 ps, with separate minimum and maximum delays on every port. The timing is taken before placement, with an ideal clock and without the reset net, which the flow buffers at placement. A run takes 35 to 60 minutes on a shared machine, three quarters of it in ABC.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cells, standard cells and macros | | 739,093 | `make synth` |
| Flops | | 98,952 | `make synth` |
| fakeram7_128x64 macros, 16 per slice | 128 | 128 | `make synth` |
| Worst setup slack, slow corner, 400 MHz | 0 ps or more | +109 ps, walker step to the VS-cache insertion register | `make synth` |
| Worst hold slack, fast corner, ideal clock | | -30.6 ps, flop to macro write data | `make synth` |

Most cells sit in flop arrays that the plan keeps out of SRAM. The eight 32-entry superpage arrays take 31% of them, the valid and PLRU bits of the slices 18% and the miss table 14%, while the 8,192 way entries themselves are in the 128 macros.

## Known issues

| Kind | Item | Reason |
| --- | --- | --- |
| open item | CI time | A whole `bash .ci/run` took 58 minutes on an 8-CPU machine before this round added the `nostale` formal job and two sweep tests, and has not been measured since. About 40 of those minutes are in `make coverage`, which rebuilds the four top-level builds with coverage and runs every test again, so CI runs longer than the half-hour aim and would pass the 120-minute limit on a 2-CPU machine. A scheme that takes each test's verdict and coverage from one instrumented run is being built. |
| open item | `synth` | The synthesis figures are from the tree before this round's scrubber and tag-map changes, and `make synth` has not been run since. They are also from before placement. The walker step path (context select, G-cache lookup, insertion and read-queue enables) keeps only +109 ps, which wires will take from. Hold fails by at most 30.6 ps at direct flop-to-flop and flop-to-macro endpoints, all short only by the 50 ps clock uncertainty (with none, every path meets hold), and the flow pads them after clock tree synthesis. |
| open item | mutants in CI | CI runs the six rows of the units with their own testbench (slice, superpage, walker). The other 24 rows each need a top-level build and take about half an hour together, so they run in `make mutants` outside CI. |
| open item | model broadcast check | The reference model compares the VPN and page count of an L1 broadcast only when `addr_en` is set, so it would not see nonzero fields on a VS-stage broadcast. `tb-l1_broadcast_fields` checks those fields directly. |
| open item | formal | The cap of six walks per core is proved only at reduced sizes (caps 1 and 2), and the local tag map only to depth 10 at full size. The link proofs cut the 1,024-cycle drain counter and prove its length in a separate task, and their acknowledge bound assumes a peer engine that starts a command within 3 cycles and finishes it within 6. |
| not built | `make pnr`, `make gate-reset`, `make gate-test` | The unit layouts, the gate-level test and the reset-from-X check are set up but none has passed yet. The units are laid out one by one (`abt_slice`, `abt_miss_table` at a reduced ID and context count set in the flow config, `abt_walker`, `abt_cmd_regs`, `abt_shootdown`, `abt_ltag_map`, both walk caches, `abt_xlink`, `abt_core_port`, `abt_pte_port`, `abt_xbar`, `abt_scrubber`), because the block is far past what one layout can route here. A first layout of `abt_slice` at full size (51,694 cells after synthesis, 16 macros), with a first port budget that did not yet take port delays against the clock at the unit's own flops, showed -18.5 ps worst setup slack after global routing and input hold violations. The gate-level targets need the `make synth` netlist of the current tree, which has not been built. |
| open item | no-stale proof depth | The `nostale` job proves the walk property unbounded. The full property (no response at a core port with covered data from the cycle after the command's completion) is checked only to depth 24 from reset. The shortest stale cases found by planted faults lie at step 17 (a tag never retired) and step 21 (a probe that never clears), so depth 24 covers a command's scope, probe and drain, the three-cycle lookup and the fill with three cycles to spare. A retired tag that is swept and allocated again lies deeper and is left to the concurrent twin `abt_nostale_sva`, which runs in every top-level test. The unbounded attempts at the full property did not close (verification plan, formal table). |
| open item | tag wait bound | The 600-cycle wait holds when a retired tag has no holder but the waiting ports at the end of its sweep. A tag retired while a walk holds it comes back only when that walk answers, and a command that retires a tag in the cycle it is handed out makes the core claim again, which can add a sweep. The top-level tests never come near the bound (worst 355 cycles). |
| open item | `$past` in generate loops | Verilator 5.052 gave wrong values for `$past()` of a net declared inside a generate loop for every index but 0. The scrubber checker uses registers instead. Other checkers that use `$past()` inside generate loops may be affected and have not been reviewed for it. |
