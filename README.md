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
| `make ci` | The test command: lint and elab of the four builds side by side, one pass of every unit and top-level test on coverage builds (each test's verdict and coverage come from the same run), the coverage report with its targets, the QEMU cross-check, the default formal tasks and all 33 mutant rows |
| `make lint` | Verilator -Wall and slang on the four shipped builds |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests with assertions on, without coverage (same verdicts as the CI pass) |
| `make qemu` | QEMU cross-check of the reference model's translations |
| `make model` | Murphi models of the shootdown handshake (rumur, outside CI) |
| `make formal` | SymbiYosys proofs, the default tasks of every job |
| `make coverage` | The coverage pass and report of `make ci`, on its own |
| `make mutants` | All 33 mutant rows, each on its own copy of the tree against every test listed for it (`make mutants-ci` runs each row against the test that kills it fastest, as CI does) |
| `make synth` | OpenROAD flow synthesis of the whole block for ASAP7 and a timing report at 400 MHz |
| `make pnr` | Place and route unit by unit with the OpenROAD flow (outside CI), each unit from `syn/config.mk` and `syn/constraint.sdc`, checked by `syn/pnr_check.py` (`make pnr-<unit>` for one unit, `make pnr-check` for the table) |
| `make gate-reset` | Reset from X in Icarus on the `make synth` netlist, failing on any unknown control output |
| `make gate-test` | One top-level test (`tb-smoke` by default) in Verilator on the `make synth` netlist, each unit module compiled as a library of its own |
| `make gate-units` | The same test with the unit netlists in `GATE_UNIT_NETLISTS` in place of their RTL (a slice netlist stands in for the slice that `GATE_SLICE_ID` names) |

CI runs `bash .ci/run`, which installs what it needs and calls `make ci`. Each step of `make ci` runs under its own time limit and under a budget of 115 minutes that counts from the start of `.ci/run`, and prints its wall and CPU time. Spike is not served by the package registries that this project can reach, so the cross-check uses QEMU's riscv64 system emulator with the hypervisor extension, the nearest served simulator.

The register header for software is `sw/include/abt_regs.h`. The specification is in `doc/`, and the Aberlour-TLB implementation document describes the unit layouts, their port budgets and the gate-level checks.

## Measured results

Top-level figures come from the default build against the memory model with 150-cycle latency, with all eight cores issuing lookups unless the row says otherwise. Limits are those of the Aberlour-TLB interface specification. Every figure below comes from one CI run (`bash .ci/run`) of commit 8c5a763, whose RTL and tests are this tree's, by the make target in its row, unless the row names a target run outside CI or another commit.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Hit latency, every hit under walk and shootdown load | exactly 3 cycles | 3 cycles (1,848 hits) | `make tb-hit_latency` |
| Warm nested miss, accept to response | 166 cycles | 163 cycles | `make tb-warm_nested_miss` |
| Reads of a cold two-stage walk | 24 | 24 | `make tb-cold_nested_reads` |
| Local fence acknowledge, worst, full load | 40 cycles | 10 cycles | `make tb-shootdown_bound_full_load` |
| Global command local completion, worst, full load | 40 cycles | 8 cycles | `make tb-shootdown_bound_full_load` |
| Remote command acknowledge, worst, full load | 40 cycles | 9 cycles | `make tb-shootdown_bound_full_load` |
| Flush-all acknowledge, worst, full load | 200 cycles | 6 cycles | `make tb-shootdown_bound_full_load` |
| Acknowledge of commands accepted with all sixteen walks in flight, worst | 40 cycles | 10 cycles over 438 commands | `make tb-shootdown_bound_full_load` |
| Reads in flight at the peak of that load | 16 | 16 | `make tb-shootdown_bound_full_load` |
| Walk start to answer or restart, worst over all tests | 24 x (L + 32) cycles, L the measured memory latency | 4,442 cycles, against 5,496 with L = 197, and 10,014 cycles, against 60,768 with L = 2,500 | `make tb-random_remote_resets`, `make tb-tag_wait_slow_memory` |
| Scrubber sweep with no lookup load, start to done | 130 cycles | 130 cycles | `make tb-scrub_sweep_idle` |
| Urgent scrubber sweep, every slice taking a lookup each cycle | 258 cycles | 258 cycles | `make tb-scrub_sweep_urgent` |
| Wait of a lookup for a freed tag, presented to accepted | | 128 to 138 cycles idle, 264 to 266 urgent | `make tb-scrub_sweep_idle`, `make tb-scrub_sweep_urgent` |
| Hits of a covered page around an engine start, lookup accepted from 3 cycles before to 3 after | none answered after the acknowledge | hits accepted from -3 to +2 cycles after commands that probe (VA fence, global commands by VA and by VA ranges of 4 and 8 pages, remote commands by VA, HFENCE.VVMA) and -3 to +1 after commands that retire (ASID fence, global commands by a 16-page VA range, ASID or VMID, remote commands by ASID, VMID or GPA, HFENCE.GVMA). A flush-all, global or fence, gives hits accepted from -3 to -1, and lookups accepted at 0 and +1 miss. All hits answered no later than the acknowledge (for a remote command, its L1 broadcast), none after it | `make tb-hit_at_engine_start`, `make tb-hit_at_engine_start_remote`, `make tb-hit_at_engine_start_stage`, `make tb-hit_at_engine_start_global` |
| Local tag wait, all eight cores switching contexts while the scrubber is behind | 600 cycles | 355 cycles, 402 claim pairs served in claim order, none out of order | `make tb-tag_exhaustion` |
| Local tag wait in the tag-map unit bench, under churn and with tags held past their sweep | 216 cycles in that bench | 139 cycles over 7,390 answers | `make test-ltag_map` |
| Local tag wait with every tag held by a miss and a 2,500-cycle memory, default and `min` builds | the holder's answer plus 600 cycles | 9,639 cycles, 5 cycles after the first holding miss was answered (bound 20,344) | `make tb-tag_wait_slow_memory`, `make tb-tag_wait_slow_memory_min` |
| Unit and top-level tests, four builds | all pass | 96 of 96 | `make ci` (`test-cov` step) |
| QEMU cases that agree with the reference model | 5 of 5 | 5 of 5 | `make qemu` |
| RTL line coverage, all tests | 90% | 100.0% (1,922 of 1,922) | `make coverage` |
| RTL branch coverage, all tests | 90% | 99.7% (873 of 876) | `make coverage` |
| Test plan cover points hit | all | 195 of 195, 11 excluded as unreachable | `make coverage` |
| SymbiYosys default tasks of every job | all pass | all pass (`xlink.both` the longest, 434 s with eight CPUs) | `make formal`, `make formal-xlink.both` |
| No-stale proof, walks in flight at the scope cycle (core port, crossbar, slice, miss table, tag map, scrubber and engine at reduced sizes, one core and one slice) | unbounded | proved, abc pdr | `make formal` |
| No-stale proof, no covered translation reaches a core after completion | unbounded where it closes | bounded, depth 26 from reset, abc bmc3, 45 s | `make formal-nostale.bmc` |
| No-stale tag life, no entry, fill or holder keeps a FREE tag (one core and one slice, and two of each) | unbounded | proved, 4 s and 8 s | `make formal-nostale_tags.prove`, `make formal-nostale_tags.prove2` |
| Tag-life invariants at full size in simulation, with the tag-map and start-window twins of the engine proof (`abt_tag_life_sva`) | none fire | none fired in any top-level test of the four builds. Each of the 30 twins fired on a deliberate test bug in a copy of commit 4118c94 (Aberlour-TLB verification plan, Formal properties) | `make ci` (`test-cov` step) |
| No-stale proof with two cores and two slices, the same property | | not run on this tree (non-default task `bmc2`, outside CI). On commit 5debb45, before the lookup input register, it was bounded at depth 22 in 459 s of CPU | `make formal-nostale.bmc2` |
| Murphi models, link and pipeline, on two threads | 5 minutes | 189 s (pipeline 336,240 states in 26 s, link 2,473,022 states in 140 s), outside CI | `make model` |
| Mutants killed, proved equivalent or waived (33 rows) | all 33, at most two waived | 29 killed, 2 equivalent (eqy), 2 waived, all 33 in CI | `make mutants-ci` |
| Whole `bash .ci/run`, clean clone, empty `HOME`, 2 CPUs | half an hour, at most 120 minutes | 2,438 s (41 minutes), 4,831 s of CPU, every step passing, on commit bcc9650 (the CI content of 8c5a763) pinned to two CPUs of an otherwise idle 8-CPU machine: install 2 s, `lint-elab` 50 s (100 s CPU), `test-cov` 1,398 s (2,781 s CPU, 96 of 96 tests), `coverage-ci` 1 s, `qemu-ci` 12 s, `formal-mutants` 975 s (1,936 s CPU, `xlink.both` 811 s, 2,933 of 3,120 mutant compiles served by the cache). On eight CPUs the run of 8c5a763 took 865 s | `bash .ci/run` |

The full-size default build is synthesized with `make synth` (outside CI). The OpenROAD flow's Yosys step (slang front end, hierarchical, `-noabc`) maps it to ASAP7 with the 4 KiB ways on fakeram7_128x64 macros, and OpenSTA times the netlist against `syn/constraint.sdc` at 2,500 ps, with separate minimum and maximum delays on every port. The timing is taken before placement, with an ideal clock and without the reset net. The figures below come from the run of commit 7484cab, whose RTL is this tree's. It took 30 minutes (24 minutes of user CPU) with a peak of 3.4 GB in the timing step, on a machine that was also running unit layouts.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Cells, standard cells and macros | | 743,862 | `make synth` |
| Flops | | 100,997 | `make synth` |
| fakeram7_128x64 macros, 16 per slice | 128 | 128 | `make synth` |
| Worst setup slack, slow corner, 400 MHz | 0 ps or more | +440.0 ps, at the block output `s_core_req_ready[3]` | `make synth` |
| Worst hold slack, fast corner, ideal clock | | -30.6 ps, flop to macro write data, and -6.8 ps at the block output `s_core_req_ready` against its 50 ps hold | `make synth` |
| Reset from X in Icarus, every control output known | all | pass on the netlist of commit 7484cab, 46 outputs over 4 reset and 16 idle cycles (1.9 minutes, 7.6 GB) | `make gate-reset` |
| `tb-smoke` in Verilator on the netlist | pass | pass on the netlist of commit 7484cab, 48 responses (25 hits, 23 misses), 193 reads, with each of the 24 unit modules verilated and compiled as a library of its own, three at a time, in 7 minutes (18 minutes of user CPU, 3.7 GB) | `make gate-test` |
| `tb-smoke` with unit netlists from the flow's `synth` step of each unit alone in place of their RTL | pass | pass on commit db93658 with `abt_walker`, `abt_walk_cache_g`, `abt_miss_table` at full size, `abt_core_port`, `abt_ltag_map`, `abt_shootdown` and `abt_xbar`, and with each of the eight full-size slice netlists (`abt_slice` synthesized with its own `SLICE_ID`) in place of its own slice, in 12 runs of 5 to 22 minutes, at most 3.9 GB. `abt_xlink`, `abt_scrubber`, `abt_pte_port`, `abt_cmd_regs` and `abt_walk_cache_vs` passed on d065142. Of these netlists only the core port's, the crossbar's, the scrubber's, the PTE port's, the command unit's and the VS cache's are of this tree's RTL; the slice, the link, the walker, the G cache, the miss table, the tag map and the engine have changed since. Copies of the core port and slice netlists with one planted fault each fail the test | `make gate-units` |

Most cells sit in flop arrays that the architecture keeps out of SRAM. The eight 32-entry superpage arrays take about a third of them, while the 8,192 way entries themselves are in the 128 macros.

The block is laid out unit by unit (`make pnr`), each unit alone with the constraints of `syn/constraint.sdc`, which give every net between two units a share of the cycle and an allowance for its wire in a floorplan of `abt_top`, and which make every unit output hold until 50 ps after the clock, as every unit input assumes. Two units are laid out at reduced sizes, because their full-size layouts do not fit the build machine's memory: the slice with 8 superpage entries instead of 32, and the miss table with four IDs per core and eight walk contexts. `make pnr` lays out the thirteen units one after another, each in an empty folder, and fails if any of them misses. On an 8-core machine the whole run takes about 11 hours, and the largest units need up to 18 GB in detailed routing, so nothing else large should run beside it. Every unit passes with this tree's RTL, constraints and flow settings for it, with no unrouted net and no router DRC violation. The least setup slack at the slow corner is the tag map's +4.4 ps, and the least hold slack at the fast corner the reduced miss table's +3.5 ps (`make pnr-abt_ltag_map`, `make pnr-abt_miss_table`). The tag map, the G cache and the core port were laid out after the last change that touches them. The other ten units were last laid out on earlier commits whose RTL, constraints and flow settings for them are this tree's, and the Aberlour-TLB implementation document (Results) gives each unit's figures and the commit of its run. The glue logic of `abt_top` itself (the result merge from the slices to the core ports, the miss registers, the hold decode and a few ORs) belongs to no unit, so it is in no layout and is timed only by `make synth` (Known issues).

## Known issues

None of the items below is a known data corruption or hang of the block.

| Kind | Item | Reason |
| --- | --- | --- |
| open item | glue logic of `abt_top` | The result merge (a core match and an OR over the eight slices for each core port), the miss registers between the slices and the miss table, the hold decode of those registers and the clear and fault ORs belong to no unit, so `make pnr` lays none of them out. `make synth` times them before placement with an ideal clock (the worst of them +1,681.0 ps setup at a miss register, +2.4 ps hold). The constraints leave the result merge 570 ps between the slice's result split and the core port's response register, of which it takes about 450 ps before placement, so its wire and placement are checked only by budget until a block-level layout exists. |
| open item | unit nets off M2 | Every split in `syn/constraint.sdc` allows 75 ps per 100 um for the wire between two units, the delay of a buffered route on M3 and above at the slow corner. The flow's own global routing put a measured unit-to-unit route on M2, where it took 94 ps per 100 um, so the allowance holds only if the block assembly keeps these nets off M2, and no block assembly exists yet. At 94 ps each split loses 19 ps per 100 um of its wire from the units' placement margin, 144 ps on the crossbar-to-slice payload (760 um), while the walk response handshake keeps 602 ps. |
| open item | slice result to the core port | The slice registers its compare key and the valid bits of the read set in cycle 1, so `res_xlate` leaves it at 820 ps before placement (`make sta-abt_slice`, +210.0 ps against the slice/core-port split at 1,030 ps). With the core port's 122 ps and the result merge's 569 ps, the path from the slice through the merge to the core port's response register has 451 ps left for placement, 29% of the units' delay, a little short of the third that the other budgets allow. The slice's layout meets the split with +34.3 ps at the slow corner (`make pnr-abt_slice`, 8 superpage entries). |
| open item | `make synth` | The whole block is timed only before placement, with an ideal clock, because it is laid out unit by unit. Its setup passes (+440.0 ps), and hold fails at two kinds of path that the unit layouts repair after clock tree synthesis: direct flop-to-macro write data in the slices (-30.6 ps, short by the 50 ps clock uncertainty) and the block output `s_core_req_ready` (-6.8 ps against the 50 ps that every output holds), which the core port's layout meets (+7.0 ps hold at the fast corner, `make pnr-abt_core_port`). |
| open item | CI time | A whole run takes 81 CPU-minutes on an otherwise idle machine (`test-cov` 46, `formal-mutants` 32), so on two CPUs it takes 41 minutes, inside the 120-minute limit but over the half hour aimed at. The CPU time depends on what else the machine runs: with unit layouts on its other six CPUs the same run of commit 8cc9ddd took 168 CPU-minutes and 86 minutes. The 96 tests and their coverage builds take most of it, and `xlink.both` alone takes 14 minutes of one CPU. |
| open item | mutant build cost | A mutant row rebuilds its test's model through ccache, and most rows change one or two of its C++ files, so a top-level row costs Verilator's 42 s of CPU and those few compiles. In the CI run of commit 8c5a763 the cache served 2,933 of 3,120 mutant compiles. M22's mutant changes a generated header, so the cache serves none of its model's compiles, which are made at `-Og` to keep that row short. |
| verification limit | formal sizes | The cap of six walks per core is proved only at reduced sizes (caps 1 and 2), and the local tag map only to depth 10 at full size, on commit 4118c94 (not run on this tree). The link proofs in CI cut the 1,024-cycle drain counter and prove its length in a separate task (the full drain is proved by `make formal-xlink.full`, outside CI), and their acknowledge bound assumes a peer engine that starts a command within 3 cycles and finishes it within 6. |
| verification limit | no-stale proof | The `nostale` job proves the walk property unbounded with one core and one slice. The full property (no response at a core port with covered data after the command's completion) is checked to depth 26 from reset, which holds two of the three planted faults of the verification plan: a tag never retired fails at step 17 and a probe that never clears at step 23. A sweep that never clears shows only at step 29, after the tag is freed and handed out again. That path is closed by the tag-life job `nostale_tags`, which proves unbounded that no entry, fill or holder keeps a FREE tag, and which fails on that fault (induction, and its `bmc` task at step 21). The other two faults leave it passing, because they do not change the life of a tag. The tag-life proof stands a one-entry buffer in for the miss table and runs at reduced sizes, so the miss table's holds and the full sizes are checked only in simulation, by the checker `abt_tag_life_sva` in every top-level test. The two-core, two-slice tasks run by hand (`bmc2` to depth 22 in 459 s CPU, `cover2`), and the walk property at that size (`walks2`) did not close in 30 CPU-minutes. Those figures are from commit 5debb45, before the lookup pipeline's input register, and the tasks were not run on this tree. |
| verification limit | link inbound command | `abt_xlink` takes an inbound command into a one-command register, and the engine starts it from there, so no link input reaches the engine's start decision. Every link proof passes with the register, each task run on its own with its make target: `make formal-xlink.both` (abc pdr, 811 s in the two-CPU CI run), `make formal-xlink.reset` (2 s), `make formal-xlink.progress` (465 s), `make formal-xlink.full` with the real 1,024-cycle drain (1,575 s CPU, 3.9 GB peak), `make formal-xlink.safety` (272 s) and `make formal-xlink.cover` (smtbmc, all five points, 46 s). The pdr time of `xlink.both` varies from run to run. The Murphi link model holds a received command until its engine starts it, but never holds it back for the fence livelock rule, so an acknowledge that reaches the peer after its drain (interface specification, Restart) is not explored there. `make pnr-abt_xlink` passes with it (+74.9 ps setup at the slow corner). |
| verification limit | engine start window | The engine adds, in its start cycle, every ACTIVE tag that matches the command, so a tag handed out in the cycle before the start is in the scope (the checker assertion `a_scope_start_window`, and `tb-alloc_at_fence_start`, which fails on an engine without that rule). The shootdown proof checks those tags as well (in simulation `a_scope_fresh`), and it assumes of the tag map only what the `ltag_map` proof shows (in simulation `a_entry_kept`, `a_leave_free_active` and `a_split_reported`): an entry changes only while its tag is FREE or leaves FREE, a tag that leaves FREE is ACTIVE unless it is retired in that cycle, and a split flag rises only after a report for its tag. A tag handed out in the start cycle itself stays out of the scope. That is safe because nothing holds a FREE tag (`nostale_tags`, and `abt_tag_life_sva` in simulation), so nothing under it has data older than the scope cycle, but the step joins two proofs by reasoning and is not proved as one property. The proof still assumes of the walker that it reports no split for a tag marked in the same cycle. |
| verification limit | tag wait bound | The 600-cycle wait holds when the retired tags that a port counts on have no holder at the end of their sweep. A tag retired while a miss holds it comes back only when that miss is answered, so with slow memory the wait follows the holder's walk (9,639 cycles with a 2,500-cycle memory and every tag held by a miss, `make tb-tag_wait_slow_memory`). The checker `a_tag_wait_limit` leaves out the cycles in which held tags leave the port short and adds a sweep for each tag retired in the cycle it is handed out. A steady stream of commands that retire a tag in each of its hand-out cycles would starve that core's lookups for as long as it lasts. That is not a hang, because the wait ends when the commands stop. |
| verification limit | context release order | The miss table frees one ready walk context per cycle, round-robin, so a ready context is freed within 15 cycles of waiting (`a_free_in_time`, worst wait 14 cycles in `make tb-release_under_quick_walks`). With a lowest-index release, that test fails only through this assertion: its own check of the capped core's seventh miss passes with such a release too, because it never holds all six of that core's contexts at once there. The formal miss table proof runs at two and three contexts, where both releases meet the bound. |
| verification limit | walk bound checker | `abt_walk_bound_sva` measures the memory latency L as the specification defines it, up to the R handshake, so a block that never takes an R beat widens L and the checker would not fire. The model's miss bound of 480 x (L + 64) cycles still catches it. |
| verification limit | engine start cycle | A lookup to a covered page is presented from another core in every cycle from three before the start of a command to three after it. `tb-hit_at_engine_start` sweeps a VA fence, an ASID fence and a global command by VA on a host page, `tb-hit_at_engine_start_remote` five remote commands (host VA and ASID, host ASID, VMID at the VS stage, guest VA with ASID and VMID, GPA with VMID), `tb-hit_at_engine_start_stage` an HFENCE.VVMA by guest VA and an HFENCE.GVMA by GPA on a guest page, and `tb-hit_at_engine_start_global` global commands by host VA ranges with ASID (4 pages, 8 pages ending at the page, 16 pages), by host ASID, by VMID at the VS and at the G stage, and flush-all, and a flush-all fence (kind 3). Every such lookup accepted up to the second cycle after the start of a command that probes, or the first after one that retires (the ASID fence, the global commands by a 16-page range, ASID and VMID, the remote commands by ASID, VMID and GPA, and the HFENCE.GVMA), hit and answered no later than the acknowledge, or for a remote command no later than its L1 broadcast. After a flush-all the lookup hits only when accepted before the start and misses when accepted in the start cycle or the next. A lookup presented later is held with ready low and misses, so the cover points `c_start_hit_after_3`, `c_start_vs_hit_after_3`, `c_start_g_hit_after_2`, `c_start_g_hit_after_3`, `c_start_remote_hit_after_3`, `c_start_range_hit_after_3`, `c_start_context_hit_after_2`, `c_start_context_hit_after_3`, `c_start_all_hit_after_2` and `c_start_all_hit_after_3` are excluded. Global commands by guest VA or GPA, ranges at the VS and G stages, and remote ranges and flush-alls are not swept this way. |
| verification limit | pipeline model cuts | To finish within five minutes, the Murphi pipeline model starts the engine in the cycle after the page-table edit and lets ASID fences name only the context with the split page (Aberlour-TLB formal models, Pipeline model). `tb-inval_on_leaf_return`, `tb-hit_at_engine_start`, `tb-resolve_during_retire` and `tb-waiting_miss_after_asid_fence` cover what the cuts leave out. `make model` took 189 s on two threads, 140 s of it in the link model, so a busier machine than the one it was measured on may bring it near the limit. |
| verification limit | core request ready check | The core request monitor checks the ready rule of the interface specification (Core requests) from the ports only. It cannot see slot grants, maintenance or local tags, so it never flags a lookup that waits for a slice. A planted core port fault that holds lookups off with only one slot in flight owned passed eight top-level tests, and one that holds context writes off in the same stall fails `tb-ctxw_ordering`. |
| testbench | model broadcast check | The reference model compares the VPN and page count of an L1 broadcast only when `addr_en` is set, so it would not see nonzero fields on a VS-stage broadcast. `tb-l1_broadcast_fields` checks those fields directly. |
| testbench | Verilator 5.052 | `$past()`, `$stable()` and `$rose()` of a net declared inside a generate loop give wrong values for every index but 0, and a property of the form `a ##1 b \|-> x \|\| y` is never checked. Every checker was read for both, and four assertions compare against registered copies (among them `abt_xbar_sva` `a_scr_urgent`). A local variable set after `fork ... join_none` is not seen by the forked loops, so the testbench uses static members there. |
| design | over-invalidation of free tags | A FREE tag has zeroed fields, so a host-stage command without an ASID, or with ASID 0, also covers it. The candidate's early cover can then retire a tag handed out to an unrelated context in the cycle before the start. That costs a refill, never correctness. |
| design | gate-level payloads after reset | Fifteen payload outputs (core response fields other than the valid, `m_axi_arid`, `m_axi_araddr`, link data and acknowledge tag) are X after reset until their first transfer, because their valid qualifies them (`make gate-reset`). |
