# Aberlour-TLB timing constraints, one 400 MHz clock (ASAP7 units are ps).
# The same file serves the whole block and each unit laid out alone.
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design abt_top
}
current_design $design

set clk_period 2500
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Set the budget of a group of ports. An input's max delay is the time the
# driving unit takes before the port, and an output's max delay is the time
# the receiving unit needs after it.
proc budget {ports dir max min} {
  set ports [get_ports -quiet $ports]
  if {[llength $ports] == 0} {
    return
  }
  if {$dir == "in"} {
    set_input_delay -max $max -clock core_clock $ports
    set_input_delay -min $min -clock core_clock $ports
  } else {
    set_output_delay -max $max -clock core_clock $ports
    set_output_delay -min $min -clock core_clock $ports
  }
}

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]

if {$design == "abt_top"} {
  # Block ports. The core request ready is a same-cycle grant, so its
  # input-to-output path gets what the two external budgets leave.
  budget $inputs in 600 50
  budget $outputs out 600 50
} else {
  # Unit ports. A port driven by a flop of the other unit sees its
  # clock-to-output and the wire across the block, and a port that feeds a
  # flop there leaves it the same (the reset comes from the block's reset
  # flop). Ports with logic on the other side get the
  # share of the cycle that the other unit leaves, set below per unit.
  budget $inputs in 400 40
  budget $outputs out 400 0
}

if {$design == "abt_slice"} {
  # The granted lookup comes through the core port's stall logic and the
  # crossbar's arbiter, and drives the SRAM address in the same cycle.
  budget {lk_valid lk_core* lk_id* lk_vpn* lk_ltag* mnt_grant scr_grant} in 1500 50
  # The maintenance request goes round the crossbar and returns as
  # mnt_grant, which the crossbar answers within 550 ps.
  budget mnt_req out 1500 0
  # Retirement masks and the flush come from the shootdown engine's scope
  # step in the same cycle.
  budget {ret_mask* flush_all ltag_active*} in 1000 40
  # Results go to the core port's response merge and the miss table's
  # write, the hold mask to the tag map's free check.
  budget {res_*} out 1200 0
  budget {hold_mask* fill_ready prb_ready} out 1200 0
}
