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
| `make ci` | The test command: lint, elab, test and the QEMU cross-check, as CI runs them |
| `make lint` | Verilator -Wall and slang on the four shipped builds |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests with assertions on |
| `make qemu` | QEMU cross-check of the reference model's translations |
| `make model` | Murphi models of the shootdown handshake (rumur, outside CI) |
| `make synth` | OpenROAD flow synthesis for ASAP7 and a timing report at 400 MHz |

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
| Mutants of the slice and walker rows killed | all | 8 of 8 (three of those rows later left the table when their lines changed) | `make mutants-ci` |

The full-size synthesis and 400 MHz timing (`make synth`) did not finish in this round, so no cell count, macro count or slack is reported here. An earlier synthesis of one slice alone with its fakeram macros showed about 57,000 cells and +1.08 ns worst setup slack at the slow corner, before placement. Coverage (`make coverage`) did not finish in this round either.

## Known issues

| Kind | Item | Reason |
| --- | --- | --- |
| missed target | `coverage` | Line, branch and cover-point coverage against the 90% target was not measured to completion before landing. |
| missed target | `synth` | Full-size synthesis and the 400 MHz timing report did not finish. A flat run spent over 40 minutes in ABC and a hierarchical run stopped with an ABC failure on the slice array module. |
| open item | mutant table | Four rows left the table when their lines changed (one in abt_top, three in the walk caches), so it holds 26 rows. A new draw to bring it back to 30, and runs of the rows outside the slice and walker, are still to be done. |
| open item | formal | The cap of six walks per core is proved only at reduced sizes (caps 1 and 2), and the local tag map only to depth 10 at full size. The link proofs cut the 1,024-cycle drain counter and prove its length in a separate task. |
| open item | scrubber speed | The slice reports a scrub read two cycles after its grant, so a sweep takes 3 cycles a set when idle and 4 when urgent (384 to 512 cycles) instead of about 256. |
