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
set hold_uncertainty $clk_uncertainty
if {$design != "abt_top"} {
  set hold_uncertainty 20
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]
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
# driving unit takes before the port, and its min delay the earliest time the
# signal can change. An output's max delay is the time the receiving unit
# needs after the port, and min gives how long the output must hold after the
# clock, hold uncertainty included. SDC wants the output's min delay negated
# for that, because the hold requirement at an output port is the hold
# uncertainty minus its min delay.
proc budget {ports dir max min} {
  global io_reference hold_uncertainty
  set ports [get_ports -quiet $ports]
  if {[llength $ports] == 0} {
    return
  }
  if {$dir == "out"} {
    set min [expr {$hold_uncertainty - $min}]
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

# Wire between units, from the floorplan in the implementation document
# (Floorplan and Wire between units). A buffered route at the slow corner
# takes 75 ps per 100 um on M3 and less above it. The block must keep these
# nets off M2, where the router would otherwise put them at 94 ps.
set wire_delay 75

# Split the cycle on a net between two units that sit length um apart. The
# driving unit must deliver by the split time and the receiving unit gets the
# signal after the wire, so the two units and the wire together never take
# more than the cycle. For hold, the driving unit holds its output until
# 50 ps after its clock, which is what the receiving unit assumes of its
# input, and the wire only adds to it. Both sides count the 20 ps skew
# between unit trees in their hold uncertainty.
proc split_cycle {from from_ports to to_ports time {length 0}} {
  global design clk_period clk_uncertainty wire_delay
  if {$design == $from} {
    budget $from_ports out [expr {$clk_period - $clk_uncertainty - $time}] 50
  }
  if {$design == $to} {
    budget $to_ports in [expr {$time + round($length * $wire_delay / 100.0)}] 50
  }
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
set block_outputs {}

# Block ports. The core request ready is a same-cycle grant, so its
# input-to-output path gets what the two external budgets leave. Outputs
# hold for the same 50 ps that the block assumes of its inputs.
if {$design == "abt_top"} {
  budget $inputs in 600 50
  budget $outputs out 600 50
} else {
  # Unit ports split the cycle evenly around the longest wire that no split
  # below names (560 um, from the walker to the far slices), so the driving
  # unit delivers by 1,015 ps and the receiving unit has 1,015 ps. Ports
  # that are block ports, and the reset, keep the block budget.
  budget $inputs in 1435 50
  budget $outputs out 1435 50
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

# Reset exception. A unit output that another unit reads depends on the
# reset. In the cycle that reset asserts it can change late, but every flop
# it reaches is reset in that same cycle (or holds data that a reset valid
# bit qualifies). In the cycle that reset is released every flop still holds
# its reset value, so such an output either stays as it was or rises with no
# flop of another unit reading it, with one exception. The core port's
# fn_valid passes the core's fence request in that cycle, which is the
# first in which the block takes requests, and the engine's pick registers
# take it, so it stays timed from the reset, as do the block outputs,
# because the link partner is not reset with the block.
set reset_timed {}
if {$design == "abt_core_port"} {
  set reset_timed {fn_valid}
}
if {$design != "abt_top"} {
  set unit_outputs [delete_from_list $outputs [get_ports -quiet [concat $block_outputs $reset_timed]]]
  if {[llength $unit_outputs] > 0} {
    set_false_path -from [get_ports rst_n] -to $unit_outputs
  }
}

# Each split below gives the time at which the driving unit delivers and the
# length of the wire to the farthest receiving unit (pin edge to pin edge in
# the floorplan). The times follow the worst path through each net in the
# synthesized units before placement. A path that crosses several units in
# one cycle shares what the wires leave in proportion to each unit's delay
# on it, with a third added for placement.

# Lookup request. The core port decodes the request (block input at 600 ps)
# and the crossbar grants it in the same cycle, so the crossbar sits inside
# the core port cluster (90 um). The slice only registers what the crossbar
# sends, and the crossbar's select has until 1,730 ps, because the far slice
# is 760 um away. The slices' maintenance requests cross the same distance.
split_cycle abt_core_port {lk_valid lk_vpn* lk_ltag* lk_id*} abt_xbar {lk_valid* lk_vpn* lk_ltag* lk_id*} 980 90
split_cycle abt_xbar {lk_grant*} abt_core_port {lk_grant} 1650 90
split_cycle abt_xbar {sl_lk_* sl_mnt_grant* sl_scr_grant*} abt_slice {lk_* mnt_grant scr_grant} 1730 760
split_cycle abt_xbar {sl_scr_grant*} abt_scrubber {scr_grant*} 1730 40
split_cycle abt_slice {mnt_req} abt_xbar {mnt_req*} 420 760
split_cycle abt_scrubber {scr_req* scr_urgent} abt_xbar {scr_req* scr_urgent} 500 40
split_cycle abt_ltag_map {tag_wait} abt_scrubber {tag_wait} 300 90

# The scrubber sits beside the crossbar, 730 um from the far slices. Both
# ends of its set and mask are flops, and the slices' done pulses pass its
# sweep check on to the map in the same cycle.
split_cycle abt_scrubber {scr_set* scr_mask*} abt_slice {scr_set* scr_mask*} 300 730
split_cycle abt_slice {scr_done} abt_scrubber {scr_done*} 200 730
split_cycle abt_scrubber {sweep_done} abt_ltag_map {sweep_done} 1150 90

# A sweep starts from the map's sweep_need, which passes the engine's
# flush_swept and the scrubber's sweep_mask through the map in the same
# cycle. Both come from flops behind the reset gate, so they are due early,
# and the map delivers sweep_need in time for the scrubber's start.
split_cycle abt_shootdown {flush_swept} abt_ltag_map {flush_swept} 800 30
split_cycle abt_scrubber {sweep_mask*} abt_ltag_map {sweep_mask*} 800 90
split_cycle abt_ltag_map {sweep_need*} abt_scrubber {sweep_need*} 1100 90

# Slice results leave the slice from the cycle-2 compare and pass the
# result merge in abt_top (a core match and an OR over the eight slices,
# about 450 ps before placement, 490 um from the far slice and 110 um from
# the core ports) to the core ports' response registers. The split moved
# from 1,150 ps to 1,030 ps when the slice registered its compare key and
# the valid bits of the read set in cycle 1, which brought the compare to
# 820 ps before placement. The core port keeps the 400 ps it was laid out
# with, and the slice and the merge share the rest in proportion to their
# delays, about a quarter over each.
set result_split 1030
set result_merge 570
if {$design == "abt_slice"} {
  budget {res_*} out [expr {$clk_period - $clk_uncertainty - $result_split}] 50
}
if {$design == "abt_core_port"} {
  budget {res_valid res_hit res_xlate*} in [expr {$result_split + $result_merge +
    round(600 * $wire_delay / 100.0)}] 50
}

# Misses are registered in abt_top, and only make synth times the slice
# side of those flops. The miss table gets them as flop outputs after up to
# 590 um of wire, because the flops also feed the slices' hold masks and
# may sit at either end.
if {$design == "abt_miss_table"} {
  budget {res_*} in [expr {100 + round(590 * $wire_delay / 100.0)}] 50
}
split_cycle abt_slice {fill_done*} abt_miss_table {fd_*} 300 590

# Walk responses. A restart mark withdraws a waiting response in the same
# cycle, and the core port acknowledges it from its own flops and wr_valid,
# which the miss table's response registers take back in that cycle. The
# engine's mark, 480 um of wire and the three unit shares split the cycle
# in proportion to the units' delays before placement (miss table 382 ps
# to wr_valid, core port 184 ps, miss table 321 ps from wr_ack). The core
# port's stall reads wr_pending, which comes from a flop.
split_cycle abt_shootdown {rs_valid rs_mask*} abt_miss_table {rs_valid rs_mask*} 340 20
split_cycle abt_shootdown {rs_valid rs_mask*} abt_walker {rs_valid rs_mask*} 340 120
split_cycle abt_miss_table {wr_valid*} abt_core_port {wr_valid} 1050 320
split_cycle abt_core_port {wr_ack} abt_miss_table {wr_ack*} 1620 320
split_cycle abt_miss_table {wr_pending*} abt_core_port {wr_pending} 200 320

# Retirement. The engine's mark reaches the map's active mask, which the
# walker's split report follows into the engine's registered retire
# decision. The retirement itself starts from that register, and the map
# sends the retire mask to the slices, the core ports and the VS cache
# (through an OR with the engine's own clear in abt_top). The engine's mark
# leaves from a flop, 152 ps after the clock before placement, so it is due
# at 300 ps. After the wire that leaves the map 217 ps to pass it on to
# ltag_active, which took 131 ps with the port buffers after global routing.
split_cycle abt_shootdown {rt_mask*} abt_ltag_map {rt_mask*} 300 30
split_cycle abt_ltag_map {ltag_active*} abt_walker {ltag_active*} 540 290
split_cycle abt_ltag_map {ltag_active*} abt_slice {ltag_active*} 540 460
split_cycle abt_ltag_map {ltag_active*} abt_shootdown {ltag_active*} 540 30
split_cycle abt_walker {split_valid split_ltag*} abt_shootdown {split_valid split_ltag*} 1330 120
split_cycle abt_walker {split_valid split_ltag*} abt_ltag_map {split_valid split_ltag*} 1330 290
split_cycle abt_ltag_map {ent_split*} abt_shootdown {ent_split*} 500 30
split_cycle abt_shootdown {rt_valid} abt_ltag_map {rt_valid} 300 30
split_cycle abt_ltag_map {ret_mask*} abt_slice {ret_mask*} 900 460
split_cycle abt_ltag_map {ret_mask*} abt_core_port {ret_mask*} 900 200
split_cycle abt_shootdown {vsc_clr_mask*} abt_walk_cache_vs {clr_mask*} 900 20
if {$design == "abt_walk_cache_vs"} {
  budget {clr_mask*} in [expr {900 + 100 + round(180 * $wire_delay / 100.0)}] 50
}
split_cycle abt_walker {wd_valid wd_fill} abt_miss_table {wd_valid wd_fill} 1500 70

# Walk cache lookups are answered in the step cycle. The key comes from the
# walker's step registers (the G-stage page number through the step logic),
# the cache searches its 64 entries, and the walker's step logic uses the
# result. Both caches abut the walker. The walker builds every G-cache
# outcome from its step registers and lets the answer only select one, so
# the G cache's hit and permissions are due at 1,880 ps rather than 1,850.
split_cycle abt_walker {gc_lk_vmid* gc_lk_gpn*} abt_walk_cache_g {lk_vmid* lk_gpn*} 820 10
split_cycle abt_walk_cache_g {lk_hit lk_perm*} abt_walker {gc_lk_hit gc_lk_perm*} 1880 10
split_cycle abt_walk_cache_g {lk_size* lk_ppn*} abt_walker {gc_lk_size* gc_lk_ppn*} 1950 10
split_cycle abt_walker {vsc_lk_ltag* vsc_lk_vpn*} abt_walk_cache_vs {lk_ltag* lk_vpn*} 300 10
split_cycle abt_walk_cache_vs {lk_hit lk_level*} abt_walker {vsc_lk_hit vsc_lk_level*} 1500 10
split_cycle abt_walk_cache_vs {lk_ppn*} abt_walker {vsc_lk_ppn*} 1900 10

# Insertions come from walker flops, and the caches compare them with every
# entry before the write. The insert valid is dropped for a tag that is not
# active, so it follows the active mask.
split_cycle abt_walker {vsc_ins_valid} abt_walk_cache_vs {ins_valid} 1200 10
split_cycle abt_walker {gc_ins_valid} abt_walk_cache_g {ins_valid} 1200 10
split_cycle abt_walker {vsc_ins_ltag* vsc_ins_level* vsc_ins_vpn* vsc_ins_ppn*} abt_walk_cache_vs {ins_ltag* ins_level* ins_vpn* ins_ppn*} 400 10
split_cycle abt_walker {gc_ins_vmid* gc_ins_gpn* gc_ins_size* gc_ins_ppn* gc_ins_perm*} abt_walk_cache_g {ins_vmid* ins_gpn* ins_size* ins_ppn* ins_perm*} 400 10

# Walk start and the tag map read pass through the walker to the map and back.
split_cycle abt_miss_table {ws_valid ws_ctx* ws_vpn* ws_ltag*} abt_walker {ws_valid ws_ctx* ws_vpn* ws_ltag*} 400 70
split_cycle abt_walker {mr_ltag*} abt_ltag_map {mr_ltag*} 520 290
split_cycle abt_ltag_map {mr_key*} abt_walker {mr_key*} 1400 290

# Fills and the slices' queue space
split_cycle abt_slice {fill_ready} abt_walker {fill_ready*} 280 560
split_cycle abt_walker {fill_valid*} abt_slice {fill_valid} 1380 560

# PTE returns pass from the AXI R channel (block input at 600 ps) through
# the port's ID decode to the walker's select stage.
split_cycle abt_pte_port {pr_valid pr_ctx*} abt_walker {pr_valid pr_ctx*} 1400 160
split_cycle abt_pte_port {pr_data* pr_err} abt_walker {pr_data* pr_err} 1800 160
split_cycle abt_walker {pr_ready} abt_pte_port {pr_ready} 1100 160

# Tag resolve. The map searches its 32 keys and answers the core port in the
# same cycle.
split_cycle abt_core_port {rv_key*} abt_ltag_map {rv_key*} 400 200
split_cycle abt_ltag_map {rv_ack*} abt_core_port {rv_ack} 2000 200
split_cycle abt_ltag_map {rv_ltag*} abt_core_port {rv_ltag*} 1700 200

# Command sources handshake with the engine in the same cycle. Fences come
# from the core ports (block input at 600 ps, ready back out as a block
# output). Remote commands come from the link's inbound register behind the
# reset gate, so they are due shortly after the reset input, and their ready
# only reaches flops in the link.
split_cycle abt_core_port {fn_valid} abt_shootdown {fn_valid*} 800 230
split_cycle abt_shootdown {fn_ready*} abt_core_port {fn_ready} 1400 230
split_cycle abt_cmd_regs {gq_valid} abt_shootdown {gq_valid} 350 220
split_cycle abt_shootdown {gq_ready} abt_cmd_regs {gq_ready} 1400 220
split_cycle abt_xlink {lr_valid} abt_shootdown {lr_valid} 700 160
split_cycle abt_shootdown {lr_ready} abt_xlink {lr_ready} 1800 160
split_cycle abt_shootdown {ls_valid} abt_xlink {ls_valid} 1800 160
split_cycle abt_xlink {ls_ready} abt_shootdown {ls_ready} 400 160
split_cycle abt_miss_table {prot_mask*} abt_shootdown {prot_mask*} 850 20

# Fault events are the core ports' responses, which come from the response
# registers, so the core port delivers them by 800 ps although the core's
# budget would allow later. The fault decode in abt_top adds to the valid.
# The G cache's clears pass an OR with the flush in abt_top.
if {$design == "abt_core_port"} {
  budget {m_rsp_*} out 1650 50
}
if {$design == "abt_cmd_regs"} {
  budget {fe_fault* fe_implicit* fe_gpa* fe_vpn*} in [expr {800 + round(500 * $wire_delay / 100.0)}] 50
  budget {fe_valid*} in [expr {850 + round(500 * $wire_delay / 100.0)}] 50
}
if {$design == "abt_walk_cache_g"} {
  budget {clr_valid clr_vmid_en clr_gpa_en} in [expr {1015 + 50 + round(240 * $wire_delay / 100.0)}] 50
}
