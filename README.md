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

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |

## Known issues

| Kind | Item | Reason |
| --- | --- | --- |
| failing test | `qemu-order` | The block answers a guest-page fault on the final address without the VS leaf permissions, so the L1 cannot order its own VS-stage checks before the G-stage fault as the privileged specification requires. |
