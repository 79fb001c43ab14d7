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
shuffle. The first 30 rows were drawn with seed 20261220 on the RTL of that time. Four of them left the table
when their lines changed (M02 in `abt_top`, M06 in `abt_walk_cache_g`, M10 and M11 in `abt_walk_cache_vs`).
The replacements, two control and two data, were drawn on commit cb3f4f3 with

```
FIRST=31 SKIP=dv/mutants/mutants.tsv dv/mutants/draw.sh 4 20261221 rtl/abt_*.v
```

`SKIP` passes over lines whose text the table already holds and `FIRST` numbers the new rows. A row leaves
the table only if its mutant does not build or its line is gone, and later draws only add rows.

## Running

`make mutants` runs every row against its `tests` in order, and `make mutants-ci` runs every row against its
`kill` test only, which is what CI does. `MUTANT_MODE=survey` runs every test of each row and writes each
verdict and the CPU time of its run to `survey.tsv`, and the `kill` column was chosen from such a survey.
`MUTANT_FILTER` (a regular expression on the file column) picks rows, and `MUTANT_JOBS` sets how many rows
run at once (all CPUs by default). Results go to `mutants/results.tsv` in the build folder.

`run.sh` finds a row by its text, at the matching line nearest the recorded one, so lines that moved still
count. A row whose text no longer appears is reported as `gone`. Every test that the selected rows name must
first pass on the unmutated tree, because a test that already fails proves nothing about a mutant. CI takes
these verdicts from its coverage pass, and a run outside CI runs the tests first. Then each row gets its own
copy of the tree with the fault applied.

A mutant is killed when a test prints `TEST FAIL` or a design assertion fires. The testbench's cycle
watchdog is a `TEST FAIL`. A build error, a time-out or a run without a verdict is no kill and fails the
target. The build and the run of a row have separate time limits (`MUTANT_BUILD_TIMEOUT`, 1,800 s, and
`MUTANT_TIMEOUT`, 1,200 s). Rows marked `equivalent` are proved again with eqy from `<id>.eqy` instead of
running tests, and rows marked `waived` are not run.

A mutant is built exactly like the coverage pass, with the RTL instrumented and assertions on, and its copy
keeps the build folder at the same place in its tree. Verilator writes one C++ file per split
(`--output-groups 0`), and ccache (`OBJCACHE=ccache`, cache under the build folder) then serves every
compile that the mutant leaves unchanged from the coverage pass's own builds, so a top-level mutant only
runs Verilator and compiles the few splits that hold its line. Without ccache on the path the runs still
work, at full build time.

## Results

Of the 30 rows, 27 are killed, M24 is proved equivalent and M13 and M34 are waived. The table below is
from a full run of all rows (two rows at a time, three build threads each, on a shared 8-CPU machine under
a load of 7 to 12), with M01, M04, M17, M24 and M34 taken from a second run after their new tests and
status were added. A row's time includes its build.

| Row | File | Class | Status | By | Time (s) |
| --- | --- | --- | --- | --- | --- |
| M01 | `abt_shootdown.v` | data | killed | `tb-l1_broadcast_fields` | 60 |
| M03 | `abt_miss_table.v` | control | killed | `tb-random_single` | 38 |
| M04 | `abt_miss_table.v` | control | killed | `tb-fill_compare_backlog` | 53 |
| M05 | `abt_slice_array.v` | data | killed | `test-slice` | 9 |
| M07 | `abt_ltag_map.v` | control | killed | `tb-tag_exhaustion` | 156 |
| M08 | `abt_miss_table.v` | control | killed | `tb-random_single` | 187 |
| M09 | `abt_cmd_regs.v` | data | killed | `tb-reg_reset_values` | 63 |
| M12 | `abt_miss_table.v` | data | killed | `tb-random_single` | 157 |
| M13 | `abt_miss_table.v` | control | waived | - | - |
| M14 | `abt_core_port.v` | data | killed | `tb-reset_in_traffic` | 141 |
| M15 | `abt_walker.v` | data | killed | `test-walker` | 19 |
| M16 | `abt_miss_table.v` | data | killed | `tb-random_single` | 191 |
| M17 | `abt_miss_table.v` | data | killed | `tb-fill_compare_backlog` | 53 |
| M18 | `abt_cmd_regs.v` | data | killed | `tb-reg_w1c_irq` | 38 |
| M19 | `abt_slice.v` | data | killed | `test-slice` | 9 |
| M20 | `abt_walker.v` | control | killed | `test-walker` | 17 |
| M21 | `abt_miss_table.v` | control | killed | `tb-random_single` | 41 |
| M22 | `abt_miss_table.v` | data | killed | `tb-random_single` | 163 |
| M23 | `abt_cmd_regs.v` | control | killed | `tb-reg_w1c_irq` | 123 |
| M24 | `abt_fifo.v` | control | equivalent | `eqy` | 14 |
| M25 | `abt_slice_array.v` | data | killed | `test-slice` | 9 |
| M26 | `abt_miss_table.v` | data | killed | `tb-random_single` | 46 |
| M27 | `abt_cmd_regs.v` | control | killed | `tb-reg_w1c_irq` | 44 |
| M28 | `abt_miss_table.v` | control | killed | `tb-random_single` | 43 |
| M29 | `abt_ltag_map.v` | control | killed | `tb-random_single` | 40 |
| M30 | `abt_cmd_regs.v` | control | killed | `tb-reg_reset_values` | 48 |
| M31 | `abt_pte_port.v` | control | killed | `tb-random_single` | 43 |
| M32 | `abt_superpage.v` | data | killed | `test-slice` | 9 |
| M33 | `abt_miss_table.v` | data | killed | `tb-random_single` | 187 |
| M34 | `abt_ltag_map.v` | control | waived | - | - |

The full run took 1,869 s. The baseline (a cold testbench build, the two unit testbenches and every named
test on the unmutated tree) took 681 s and the rows 1,188 s, or 2,353 s of row time. Rows killed by a
short test take 40 to 60 s, and rows killed by the cycle watchdog or late in `tb-random_single` take up to
190 s. The rows of the slice and walker (M05, M15, M19, M20, M25, M32) take under 20 s each after the
baseline has built both unit testbenches. `make mutants-ci` runs only these six and took 161 s, 111 s of
it the baseline. All 30 rows take about half an hour, which does not fit the CI budget next to coverage, so
`make mutants` runs them outside CI.

## Survivors

The first full run left six survivors.

| Row | Fault | Outcome |
| --- | --- | --- |
| M01 | The L1 broadcast of a VS-stage command by address carries `pages` all ones | `tb-l1_broadcast_fields` checks that such a broadcast has `addr_en`, `vpn` and `pages` zero, as the interface specification requires. The reference model ignores `vpn` and `pages` when `addr_en` is 0, so no other test saw it. |
| M04 | A context frees before the misses that arrived ahead of its fill are compared | `tb-fill_compare_backlog` keeps seven misses to one page behind a compare backlog while its walk fills. The mutant frees the context too early and the miss table assertion `a_fill_settled` fires. |
| M17 | A walk result invalidated with no miss attached is not marked stale | The odd rounds of `tb-fill_compare_backlog` remap and fence that page while its context lingers, then look it up again. The mutant answers from the old result and `a_response_fresh` fires. The test uses fresh pages in every round and resolves every core's tag first, because tag resolution after a flush spread the backlog out and hid this fault. |
| M24 | The FIFO count resets to a zero constant two bits narrower | The constant is still zero. `M24.eqy` proves the FIFO equivalent at the command queue size. |
| M13 | The pending masks of the walk contexts reset to all ones | Waived. The mask is cleared when a context is allocated and is read only in ANSWER, which a context reaches only after an allocation. |
| M34 | The tag map resolve stage resets to valid | Waived. The stage acts only for the port in `sel_port_reg`, which resets to zero, and the register is rewritten in the first cycle after reset. |

An eqy proof of M34 was tried on the whole tag map but splits into about 14,000 partitions, and M13 sits in
the much larger miss table, so both stay waived. A sequential proof from reset would need its own miter.
