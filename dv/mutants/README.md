# Mutants

The mutants are deliberate test bugs. Each row of `mutants.tsv` is a one-line fault in the RTL that is
applied to a copy of the tree, never to the product, and run against the tests in its row to show that the
testbench notices it.

## The table

| Column | Content |
| --- | --- |
| `id` | Row name, M01 upwards |
| `file`, `line` | Source file and the line the fault was drawn from |
| `class` | `control` when the line names a handshake, state, count, pointer or restart signal, `data` otherwise |
| `old`, `new` | The line without its indent, before and after the fault |
| `tests` | Make targets run in order until one fails |
| `kill` | The test that kills the row in the least run time, the only one that CI runs |
| `status`, `reason` | Empty for a row that a test must kill, otherwise `equivalent` or `waived` with the reason |

`draw.sh` lists every line of the given files that holds one of its operators (`==`, `!=`, `&&`, `||`,
`1'b0`, `1'b1`, `+ 1`, `- 1`, `& ~`, `&`, `|`), shuffles the list with shuf from a seed, takes lines until
half of the count is control and half data, and picks each line's operator from the list with a second
shuffle. M01 to M30 were drawn with seed 20261220 on the RTL of that time, and M31 to M34 (two control
and two data) were drawn later on commit cb3f4f3 with

```
FIRST=31 SKIP=dv/mutants/mutants.tsv dv/mutants/draw.sh 4 20261221 rtl/abt_*.v
```

M08 left the table when its line, the fixed-priority context release of the miss table, was replaced
by a round-robin arbiter. The table holds 33 rows, 16 control and 17 data. `SKIP` passes over lines whose text the table already holds and `FIRST` numbers the new rows. A row leaves
the table only if its mutant does not build or its line is gone, and later draws only add rows.

## Running

`make mutants` runs every row against its `tests` in order, and `make mutants-ci` runs every row against its
`kill` test only, which is what CI does, beside the formal proofs in its `formal-mutants` step. A row
without a `kill` test runs all of its tests in CI as well.
`MUTANT_FILTER` (a regular expression on the file column) picks rows, `MUTANT_JOBS` sets how many rows
run at once (`NPROC`, or all CPUs, by default), and the rows named in `MUTANT_FIRST` start ahead of the others. Results go to `mutants/results.tsv` in the build folder, one line a row
with its verdict, the test that decided it, the row's time, and the CPU time of that test's run and of its build, in
seconds. The run also prints how many compiles the compiler cache served.

`run.sh` finds a row by its text, at the matching line nearest the recorded one, so lines that moved still
count, and it prints each row whose text has moved with its file, recorded line and found line, so that the
`line` column can be set right. A row whose text no longer appears is reported as `gone`. Every test that the selected rows name must
first pass on the unmutated tree, because a test that already fails proves nothing about a mutant. CI takes
these verdicts from its coverage pass, and a run outside CI runs the tests first. Then each row gets its own
copy of the tree with the fault applied.

A mutant is killed when a test prints `TEST FAIL` or a design assertion fires. The testbench's cycle
watchdog is a `TEST FAIL`. A build error, a time-out or a run without a verdict is no kill and fails the
target. The build and the run of a row have separate time limits (`MUTANT_BUILD_TIMEOUT`, 1,800 s, and
`MUTANT_TIMEOUT`, 1,200 s). Rows marked `equivalent` are proved again with eqy from `<id>.eqy` instead of
running tests, and rows marked `waived` are not run.

A mutant is built exactly like the coverage pass, with the RTL instrumented and assertions on, and its copy
keeps the build folder at the same place in its tree. Verilator writes one C++ file per split of the RTL
(`--output-groups 24` joins only the small testbench class files), and ccache (`OBJCACHE=ccache`, cache under the build folder, with the `pch_defines` and `time_macros`
sloppiness that it needs to store Verilator's precompiled header) then serves every
compile that the mutant leaves unchanged from the coverage pass's own builds, so a top-level mutant only
runs Verilator and compiles the few splits that hold its line. A mutant that changes a generated header
(M22 does, and in the last whole run no other row did) also changes the precompiled header that every model file includes, so none
of those compiles is served. `run.sh` names the coverage build to the copy's make (`VL_CACHE_FROM`), and a top-level model whose
headers differ from that build's is compiled at `-Og`, which takes about a fifth less CPU than `-O1` and
gives the same results. Without ccache on the path the runs still work, at full build time.

## Results

Of the 33 rows, 29 are killed, M02 and M24 are proved equivalent and M13 and M34 are waived. The tests of a row are
listed from the shortest run to the longest (as measured in the coverage pass), and `make mutants` stops at
the first test that kills the row, which became its `kill` test. M14 and M23 are killed only late in that
first test (by a model error in `tb-random_single` and by the cycle watchdog), so the other tests of these
two rows were also run, and the quickest kill was taken. The table gives the CPU time of the kill run alone,
from the `make mutants-ci` pass of a whole `bash .ci/run` on six CPUs.

| Row | File | Class | Status | Kill test | CPU (s) |
| --- | --- | --- | --- | --- | --- |
| M01 | `abt_shootdown.v` | data | killed | `tb-l1_broadcast_fields` | 0.9 |
| M02 | `abt_top.v` | data | equivalent | `eqy` | - |
| M03 | `abt_miss_table.v` | control | killed | `tb-coalesce_same_page` | 0.3 |
| M04 | `abt_miss_table.v` | control | killed | `tb-fill_compare_backlog` | 0.6 |
| M05 | `abt_slice_array.v` | data | killed | `test-slice` | 0.1 |
| M06 | `abt_walk_cache_g.v` | control | killed | `test-walker` | 0.9 |
| M07 | `abt_ltag_map.v` | control | killed | `test-ltag_map` | 0.1 |
| M09 | `abt_cmd_regs.v` | data | killed | `tb-reg_reset_values` | 0.6 |
| M10 | `abt_walk_cache_vs.v` | data | killed | `test-walker` | 5.8 |
| M11 | `abt_walk_cache_vs.v` | control | killed | `test-walker` | 0.3 |
| M12 | `abt_miss_table.v` | data | killed | `tb-coalesce_same_page` | 0.6 |
| M13 | `abt_miss_table.v` | control | waived | - | - |
| M14 | `abt_core_port.v` | data | killed | `tb-random_single` | 27.6 |
| M15 | `abt_walker.v` | data | killed | `test-walker` | 6.4 |
| M16 | `abt_miss_table.v` | data | killed | `tb-walk_slot_starvation` | 0.4 |
| M17 | `abt_miss_table.v` | data | killed | `tb-fill_compare_backlog` | 0.8 |
| M18 | `abt_cmd_regs.v` | data | killed | `tb-global_queue_full` | 0.9 |
| M19 | `abt_slice.v` | data | killed | `test-slice` | 0.1 |
| M20 | `abt_walker.v` | control | killed | `test-walker` | 0.0 |
| M21 | `abt_miss_table.v` | control | killed | `tb-coalesce_same_page` | 0.3 |
| M22 | `abt_miss_table.v` | data | killed | `tb-walk_slot_starvation` | 0.5 |
| M23 | `abt_cmd_regs.v` | control | killed | `tb-reg_access_rules` | 129.8 |
| M24 | `abt_fifo.v` | control | equivalent | `eqy` | - |
| M25 | `abt_slice_array.v` | data | killed | `test-slice` | 0.1 |
| M26 | `abt_miss_table.v` | data | killed | `tb-coalesce_same_page` | 0.5 |
| M27 | `abt_cmd_regs.v` | control | killed | `tb-reg_w1c_irq` | 0.9 |
| M28 | `abt_miss_table.v` | control | killed | `tb-coalesce_same_page` | 0.3 |
| M29 | `abt_ltag_map.v` | control | killed | `test-ltag_map` | 0.1 |
| M30 | `abt_cmd_regs.v` | control | killed | `tb-reg_reset_values` | 0.8 |
| M31 | `abt_pte_port.v` | control | killed | `tb-cold_nested_reads` | 0.3 |
| M32 | `abt_superpage.v` | data | killed | `test-slice` | 0.9 |
| M33 | `abt_miss_table.v` | data | killed | `tb-coalesce_same_page` | 0.3 |
| M34 | `abt_ltag_map.v` | control | waived | - | - |

A row's build is much longer than its kill run. Verilator takes about 40 s of CPU time on the instrumented
top level, and ccache serves all but the few splits that hold the mutated line (M03 changes 2 of the 205 C++
files), so a top-level row costs one to two minutes of CPU time in all. The unit rows build their small
testbenches in 7 to 36 s of CPU.

## Survivors

Full runs have left eight survivors so far.

| Row | Fault | Outcome |
| --- | --- | --- |
| M01 | The L1 broadcast of a VS-stage command by address carries `pages` all ones | `tb-l1_broadcast_fields` checks that such a broadcast has `addr_en`, `vpn` and `pages` zero, as the interface specification requires. The reference model ignores `vpn` and `pages` when `addr_en` is 0, so no other test saw it. |
| M04 | A context frees before the misses that arrived ahead of its fill are compared | `tb-fill_compare_backlog` keeps seven misses to one page behind a compare backlog while its walk fills. The mutant frees the context too early and the miss table assertion `a_fill_settled` fires. |
| M17 | A walk result invalidated with no miss attached is not marked stale | The odd rounds of `tb-fill_compare_backlog` remap and fence that page while its context lingers, then look it up again. The mutant answers from the old result and `a_response_fresh` fires. The test uses fresh pages in every round and resolves every core's tag first, because tag resolution after a flush spread the backlog out and hid this fault. |
| M02 | The G-stage PPN tie-off of the build without the G stage drives all ones | The line is elaborated only with `GSTAGE_EN` = 0, where no walk is two-stage, so the walker never reads the G-cache hit or PPN. `M02.eqy` proves the mutant equivalent on that build, with every unit but the walker as a black box. |
| M24 | The FIFO count resets to a zero constant two bits narrower | The constant is still zero. `M24.eqy` proves the FIFO equivalent at the command queue size. |
| M13 | The pending masks of the walk contexts reset to all ones | Waived. The mask is cleared when a context is allocated and is read only in ANSWER, which a context reaches only after an allocation. |
| M34 | The tag map resolve stage resets to valid | Waived. The stage acts only for the port in `sel_port_reg`, which resets to zero, and the register is rewritten in the first cycle after reset. `test-ltag_map` does not kill it either. |
| M07 | Every requesting port gets a claim bit in a cycle without an eviction | Killed by `tb-tag_exhaustion` until freed tags went to the claiming ports first. Since then it passes every top-level test of its row, and the tag map unit test kills it (a port waits past its bound for a tag), so `test-ltag_map` now leads the row. |

An eqy proof of M34 was tried on the whole tag map but splits into about 14,000 partitions, and M13 sits in
the much larger miss table, so both stay waived. A sequential proof from reset would need its own miter.
