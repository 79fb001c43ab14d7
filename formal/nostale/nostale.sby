# No stale translation after a shootdown, across core port, crossbar, slice,
# miss table, tag map, scrubber and engine at the sizes of nostale_sizes.f,
# with a walker stand-in. The walks task proves the walk property alone,
# unbounded. The bmc task checks all three properties to a bound from one
# reset (the verification plan gives the depth and what it covers). The
# answers and responses tasks try the other two unbounded and have not
# closed: answers with the miss table, responses with a one-entry miss
# buffer in its place and the helper invariants of the harness. The walks2,
# bmc2 and cover2 tasks repeat walks, bmc and cover with two cores and two
# slices (nostale_sizes2.f). They take longer than a CI run affords, so they
# are run by hand.
[tasks]
walks : default
bmc : default
cover : default
answers
responses
walks2
bmc2
cover2

[options]
walks: mode prove
answers: mode prove
responses: mode prove
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 20
walks2: mode prove
bmc2: mode bmc
bmc2: depth 22
cover2: mode cover
cover2: depth 24

[engines]
walks: abc pdr
answers: abc pdr
responses: abc pdr
bmc: abc bmc3
cover: smtbmc boolector
walks2: abc pdr
bmc2: abc bmc3
cover2: smtbmc boolector

[script]
walks: read_slang -F nostale_sizes.f -G CHECK_ANSWERS=0 -G CHECK_RESPONSES=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
answers: read_slang -F nostale_sizes.f -G CHECK_RESPONSES=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
responses: read_slang -F nostale_sizes.f -G MISS_TABLE=0 -G CHECK_ANSWERS=0 -G CHECK_LEMMAS=2 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
bmc: read_slang -F nostale_sizes.f -G ANY_RESET=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
cover: read_slang -F nostale_sizes.f -G ANY_RESET=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
walks2: read_slang -F nostale_sizes2.f -G CHECK_ANSWERS=0 -G CHECK_RESPONSES=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
bmc2: read_slang -F nostale_sizes2.f -G ANY_RESET=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
cover2: read_slang -F nostale_sizes2.f -G ANY_RESET=0 --top nostale_formal abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v abt_scrubber.v abt_shootdown.v abt_sram_1rw.v abt_slice_array.v abt_superpage.v abt_slice.v abt_xbar.v abt_core_port.v abt_miss_age.v abt_miss_table.v nostale_formal.sv
prep -top nostale_formal
flatten
# Map the RAM models to flops and split wide cells, so that the unread entry
# fields drop out of the model.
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
