+incdir+rtl
rtl/abt_sram_1rw.v
rtl/abt_fifo.v
rtl/abt_rr_arbiter.v
rtl/abt_core_port.v
rtl/abt_xbar.v
rtl/abt_slice_array.v
rtl/abt_superpage.v
rtl/abt_slice.v
rtl/abt_miss_age.v
rtl/abt_miss_table.v
rtl/abt_pte_check.v
rtl/abt_walker_step.v
rtl/abt_walker.v
rtl/abt_walk_cache_vs.v
rtl/abt_walk_cache_g.v
rtl/abt_pte_port.v
rtl/abt_ltag_lru.v
rtl/abt_ltag_map.v
rtl/abt_scrubber.v
rtl/abt_shootdown.v
rtl/abt_xlink.v
rtl/abt_cmd_regs.v
rtl/abt_top.v
