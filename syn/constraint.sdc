# Aberlour-TLB timing constraints, one 400 MHz clock (ASAP7 units are ps).
# The same file serves the whole block and each unit laid out alone.
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design abt_top
}
current_design $design

set clk_period 2500
set clk_uncertainty 50
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks core_clock]

# A unit is timed with its clock tree built, so the skew inside it is in the
# timing, and its hold uncertainty only covers the skew between unit trees,
# which the block's clock tree must keep within 20 ps.
if {$design != "abt_top"} {
  set_clock_uncertainty -hold 20 [get_clocks core_clock]
}

# A unit's ports are timed against the clock as it reaches the unit's own
# flops (the first register's clock pin), because the block's clock tree
# gives every unit the same insertion delay. The whole block is timed
# against the ideal clock.
set io_reference {}
if {$design != "abt_top"} {
  set io_reference [lindex [all_registers -clock_pins] 0]
}

# Set the budget of a group of ports. An input's max delay is the time the
# driving unit takes before the port, and an output's max delay is the time
# the receiving unit needs after it.
proc budget {ports dir max min} {
  global io_reference
  set ports [get_ports -quiet $ports]
  if {[llength $ports] == 0} {
    return
  }
  foreach {bound delay} [list -max $max -min $min] {
    if {$io_reference == "" && $dir == "in"} {
      set_input_delay $bound $delay -clock core_clock $ports
    } elseif {$io_reference == ""} {
      set_output_delay $bound $delay -clock core_clock $ports
    } elseif {$dir == "in"} {
      set_input_delay $bound $delay -clock core_clock -reference_pin $io_reference $ports
    } else {
      set_output_delay $bound $delay -clock core_clock -reference_pin $io_reference $ports
    }
  }
}

# Split the cycle at one time on a net between two units. The driving unit
# must deliver by then and the receiving unit has the rest, so that the two
# together never take more than the cycle. For hold, the driving unit's
# minimum of 30 ps plus the 20 ps hold uncertainty guarantees the 50 ps that
# the receiving unit assumes.
proc split_cycle {from from_ports to to_ports time} {
  global design clk_period clk_uncertainty
  if {$design == $from} {
    budget $from_ports out [expr {$clk_period - $clk_uncertainty - $time}] 30
  }
  if {$design == $to} {
    budget $to_ports in $time 50
  }
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set block_outputs {}

# Block ports. The core request ready is a same-cycle grant, so its
# input-to-output path gets what the two external budgets leave.
if {$design == "abt_top"} {
  budget $inputs in 600 50
  budget $outputs out 600 50
} else {
  # Unit ports meet at mid-cycle unless a split below says otherwise. Ports
  # that are block ports, and the reset, keep the block budget.
  budget $inputs in 1225 50
  budget $outputs out 1225 30
  budget rst_n in 600 50
}
if {$design == "abt_core_port"} {
  budget {s_req_*} in 600 50
  set block_outputs {s_req_ready m_rsp_valid m_rsp_id* m_rsp_kind* m_rsp_hit m_rsp_xlate*
    m_rsp_fault* m_rsp_implicit m_rsp_gpa*}
}
if {$design == "abt_pte_port"} {
  budget {m_axi_*} in 600 50
  set block_outputs {m_axi_*}
}
if {$design == "abt_cmd_regs"} {
  budget {s_axil_*} in 600 50
  set block_outputs {s_axil_* irq}
}
if {$design == "abt_xlink"} {
  budget {m_xlink_* s_xlink_*} in 600 50
  set block_outputs {m_xlink_* s_xlink_*}
}
if {$design == "abt_shootdown"} {
  set block_outputs {l1_inv_*}
}
budget $block_outputs out 600 50

# Reset exception. A unit output that another unit reads is gated by the
# reset, but it can change late only in the cycle that reset asserts, and
# every flop it reaches is reset in that same cycle (or holds data that a
# reset valid bit qualifies). Block outputs stay timed from the reset,
# because the link partner is not reset with the block.
if {$design != "abt_top"} {
  set unit_outputs [delete_from_list $outputs [get_ports -quiet $block_outputs]]
  if {[llength $unit_outputs] > 0} {
    set_false_path -from [get_ports rst_n] -to $unit_outputs
  }
}

# The splits below follow the worst path through each net in a timing run of
# the synthesized units stitched as in abt_top (before placement). Where a
# path crosses several units, each unit gets a share of the slack in
# proportion to its own delay on that path. The lookup request splits were
# then moved 30 ps toward the crossbar, which came out short in its first
# layout while the core port had that much to spare. After its second
# layout the grant split moved another 20 ps toward the crossbar, because
# the core port had 44 ps to spare on the grant, and the payload that the
# slice only registers got a split of its own (below).

# Lookup request path. The core port decodes the request (block input at
# 600 ps), the crossbar arbitrates per slice and selects the payload, and the
# slice drives the SRAM address, all in the accept cycle. A pending walk
# response also stalls the request through the miss table's restart cancel,
# which sets the port's share.
split_cycle abt_core_port {lk_valid lk_vpn* lk_ltag* lk_id*} abt_xbar {lk_valid* lk_vpn* lk_ltag* lk_id*} 1010
split_cycle abt_xbar {lk_grant*} abt_core_port {lk_grant} 1630

# Only the valid, the scrub grant and the set bits of the page number
# (bits 3 to 9) reach the SRAM address in the slice. The rest of the payload
# only loads the slice's cycle-1 registers, so it meets the slice late and
# leaves the crossbar's select the time it needs. The address group moved
# 20 ps toward the crossbar, because the placed slice had more than 250 ps
# to spare from these inputs to the macros.
set xbar_address {}
set xbar_payload {}
set slice_address {}
set slice_payload {}
for {set bit 0} {$bit < 38} {incr bit} {
  if {$bit >= 3 && $bit <= 9} {
    lappend slice_address "lk_vpn\[$bit\]"
  } else {
    lappend slice_payload "lk_vpn\[$bit\]"
  }
  for {set slice 0} {$slice < 8} {incr slice} {
    set port "sl_lk_vpn\[[expr {$slice * 38 + $bit}]\]"
    if {$bit >= 3 && $bit <= 9} {
      lappend xbar_address $port
    } else {
      lappend xbar_payload $port
    }
  }
}
split_cycle abt_xbar [concat sl_lk_valid* sl_scr_grant* $xbar_address] abt_slice [concat lk_valid scr_grant $slice_address] 1620
split_cycle abt_xbar [concat sl_lk_core* sl_lk_id* sl_lk_ltag* $xbar_payload] abt_slice [concat lk_core* lk_id* lk_ltag* $slice_payload] 2050
split_cycle abt_xbar {sl_mnt_grant*} abt_slice {mnt_grant} 800
split_cycle abt_slice {mnt_req} abt_xbar {mnt_req*} 500
split_cycle abt_scrubber {scr_req*} abt_xbar {scr_req*} 600
split_cycle abt_ltag_map {tag_wait} abt_scrubber {tag_wait} 300
split_cycle abt_scrubber {scr_urgent} abt_xbar {scr_urgent} 400

# Slice results go through the result routing in abt_top (a core match and
# an OR over the eight slices, about 450 ps before placement) to the core
# ports, and straight to the miss table.
split_cycle abt_slice {res_*} abt_miss_table {res_*} 400
if {$design == "abt_core_port"} {
  budget {res_valid res_hit res_xlate*} in 1100 50
}

# Restart marks cancel a waiting walk response in the same cycle, and the
# response stalls the core port's next accept.
split_cycle abt_shootdown {rs_valid rs_mask*} abt_miss_table {rs_valid rs_mask*} 340
split_cycle abt_shootdown {rs_valid rs_mask*} abt_walker {rs_valid rs_mask*} 340
split_cycle abt_miss_table {wr_valid*} abt_core_port {wr_valid} 830
split_cycle abt_core_port {wr_ack} abt_miss_table {wr_ack*} 1900

# Retirement. A mark from the engine reaches the map's active mask, which
# decides the walker's split report, which the engine turns into the
# retirement that the map sends to the slices, the core ports and the VS
# cache (through an OR in abt_top), all in one cycle.
split_cycle abt_shootdown {rt_mask*} abt_ltag_map {rt_mask*} 400
split_cycle abt_ltag_map {ltag_active*} abt_walker {ltag_active*} 540
split_cycle abt_ltag_map {ltag_active*} abt_slice {ltag_active*} 540
split_cycle abt_ltag_map {ltag_active*} abt_shootdown {ltag_active*} 540
split_cycle abt_walker {split_valid} abt_shootdown {split_valid} 1030
split_cycle abt_walker {split_valid} abt_ltag_map {split_valid} 1030
split_cycle abt_walker {split_ltag*} abt_shootdown {split_ltag*} 400
split_cycle abt_walker {split_ltag*} abt_ltag_map {split_ltag*} 400
split_cycle abt_ltag_map {ent_split*} abt_shootdown {ent_split*} 500
split_cycle abt_shootdown {rt_valid} abt_ltag_map {rt_valid} 1320
split_cycle abt_ltag_map {ret_mask*} abt_slice {ret_mask*} 1620
split_cycle abt_ltag_map {ret_mask*} abt_core_port {ret_mask*} 1620
split_cycle abt_shootdown {vsc_clr_mask*} abt_walk_cache_vs {clr_mask*} 1620
if {$design == "abt_walk_cache_vs"} {
  budget {clr_mask*} in 1720 50
}
split_cycle abt_walker {wd_valid wd_fill} abt_miss_table {wd_valid wd_fill} 1500

# Walk cache lookups are answered in the step cycle. The key comes from the
# walker's step registers (the G-stage page number through the step logic),
# the cache searches its 64 entries, and the walker's step logic uses the
# result.
split_cycle abt_walker {gc_lk_vmid* gc_lk_gpn*} abt_walk_cache_g {lk_vmid* lk_gpn*} 820
split_cycle abt_walk_cache_g {lk_hit lk_perm*} abt_walker {gc_lk_hit gc_lk_perm*} 1850
split_cycle abt_walk_cache_g {lk_size* lk_ppn*} abt_walker {gc_lk_size* gc_lk_ppn*} 1950
split_cycle abt_walker {vsc_lk_ltag* vsc_lk_vpn*} abt_walk_cache_vs {lk_ltag* lk_vpn*} 300
split_cycle abt_walk_cache_vs {lk_hit lk_level*} abt_walker {vsc_lk_hit vsc_lk_level*} 1500
split_cycle abt_walk_cache_vs {lk_ppn*} abt_walker {vsc_lk_ppn*} 1900

# Insertions come from walker flops, and the caches compare them with every
# entry before the write.
split_cycle abt_walker {vsc_ins_ltag* vsc_ins_level* vsc_ins_vpn* vsc_ins_ppn*} abt_walk_cache_vs {ins_ltag* ins_level* ins_vpn* ins_ppn*} 400
split_cycle abt_walker {gc_ins_vmid* gc_ins_gpn* gc_ins_size* gc_ins_ppn* gc_ins_perm*} abt_walk_cache_g {ins_vmid* ins_gpn* ins_size* ins_ppn* ins_perm*} 400

# Walk start and the tag map read pass through the walker to the map and back.
split_cycle abt_miss_table {ws_valid ws_ctx* ws_vpn* ws_ltag*} abt_walker {ws_valid ws_ctx* ws_vpn* ws_ltag*} 400
split_cycle abt_walker {mr_ltag*} abt_ltag_map {mr_ltag*} 500

# Fills and the slice's queue space
split_cycle abt_walker {fill_valid*} abt_slice {fill_valid} 1500
split_cycle abt_slice {fill_ready} abt_walker {fill_ready*} 400

# PTE returns pass from the AXI R channel (block input at 600 ps) through
# the port's ID decode to the walker's select stage.
split_cycle abt_pte_port {pr_valid pr_ctx*} abt_walker {pr_valid pr_ctx*} 1500
split_cycle abt_pte_port {pr_data* pr_err} abt_walker {pr_data* pr_err} 1900
split_cycle abt_walker {pr_ready} abt_pte_port {pr_ready} 1150

# Tag resolve. The map searches its 32 keys and answers the core port in the
# same cycle.
split_cycle abt_core_port {rv_key*} abt_ltag_map {rv_key*} 400
split_cycle abt_ltag_map {rv_ack*} abt_core_port {rv_ack} 2100
split_cycle abt_ltag_map {rv_ltag*} abt_core_port {rv_ltag*} 1770

# Command sources handshake with the engine in the same cycle. Remote
# commands come from the link input (block input at 600 ps) and the engine's
# ready goes back out to the link's ready (block output).
split_cycle abt_core_port {fn_valid} abt_shootdown {fn_valid*} 1060
split_cycle abt_shootdown {fn_ready*} abt_core_port {fn_ready} 1500
split_cycle abt_cmd_regs {gq_valid} abt_shootdown {gq_valid} 480
split_cycle abt_shootdown {gq_ready} abt_cmd_regs {gq_ready} 1480
split_cycle abt_xlink {lr_valid} abt_shootdown {lr_valid} 1070
split_cycle abt_shootdown {lr_ready} abt_xlink {lr_ready} 1470
split_cycle abt_shootdown {ls_valid} abt_xlink {ls_valid} 1900
split_cycle abt_xlink {ls_ready} abt_shootdown {ls_ready} 400
split_cycle abt_miss_table {prot_mask*} abt_shootdown {prot_mask*} 850

# Fault events are the core ports' responses, which are also block outputs
# (600 ps after the port), with the fault decode in abt_top on the valid.
# The G cache's clears pass an OR with the flush in abt_top.
if {$design == "abt_cmd_regs"} {
  budget {fe_fault* fe_implicit* fe_gpa*} in 1850 50
  budget {fe_valid*} in 1900 50
}
if {$design == "abt_walk_cache_g"} {
  budget {clr_valid clr_vmid_en clr_gpa_en} in 1300 50
}
