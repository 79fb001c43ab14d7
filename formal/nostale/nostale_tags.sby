# Life of a local tag in the no-stale harness, unbounded by 3-step
# induction: no valid way or superpage entry, queued fill, lookup in flight,
# walk or waiting miss has a FREE tag. The helper invariants follow the
# scrubber's sets and the flush drain. A one-entry miss buffer stands in for
# the miss table, as in the responses task of nostale.sby. The prove2 task
# repeats it with two cores and two slices, and the bmc task checks the same
# invariants from one reset, which gives a trace where induction fails.
[tasks]
prove : default
prove2 : default
bmc

[options]
prove: mode prove
prove: depth 3
prove2: mode prove
prove2: depth 3
bmc: mode bmc
bmc: depth 24

[engines]
prove: smtbmc yices
prove2: smtbmc yices
bmc: abc bmc3

[script]
prove: read_slang -F nostale_sizes.f -G MISS_TABLE=0 -G CHECK_WALKS=0 -G CHECK_ANSWERS=0 -G CHECK_RESPONSES=0 -G CHECK_LEMMAS=1 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
bmc: read_slang -F nostale_sizes.f -G ANY_RESET=0 -G MISS_TABLE=0 -G CHECK_WALKS=0 -G CHECK_ANSWERS=0 -G CHECK_RESPONSES=0 -G CHECK_LEMMAS=1 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
prove2: read_slang -F nostale_sizes2.f -G MISS_TABLE=0 -G CHECK_WALKS=0 -G CHECK_ANSWERS=0 -G CHECK_RESPONSES=0 -G CHECK_LEMMAS=1 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
prep -top nostale_formal
flatten
# RAM models to flops, so that the invariants can read every entry
memory_map
opt -fast
splitcells
opt_clean
opt -fast

[files]
abt_defs.vh rtl/abt_defs.vh
abt_rr_arbiter.v rtl/abt_rr_arbiter.v
abt_ltag_lru.v rtl/abt_ltag_lru.v
abt_ltag_map.v rtl/abt_ltag_map.v
abt_scrubber.v rtl/abt_scrubber.v
abt_shootdown.v rtl/abt_shootdown.v
abt_sram_1rw.v rtl/abt_sram_1rw.v
abt_slice_array.v rtl/abt_slice_array.v
abt_superpage.v rtl/abt_superpage.v
abt_slice.v rtl/abt_slice.v
abt_xbar.v rtl/abt_xbar.v
abt_core_port.v rtl/abt_core_port.v
abt_miss_age.v rtl/abt_miss_age.v
abt_miss_table.v rtl/abt_miss_table.v
nostale_sizes.f formal/nostale/nostale_sizes.f
nostale_sizes2.f formal/nostale/nostale_sizes2.f
nostale_formal.sv formal/nostale/nostale_formal.sv
