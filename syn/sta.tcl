# Setup at the slow corner and hold at the fast corner of the synthesized netlist
# Environment: ABT_NETLIST, ABT_WC_LIBS, ABT_BC_LIBS, ABT_SDC, ABT_REPORT_DIR,
# and DESIGN_NAME for a unit synthesized alone

# The PDK libraries carry timing groups on output pins, which are harmless.
# The fast-corner SIMPLE library is a later release whose XOR arcs do not pair
# up with the slow one (1111), and one fakeram view serves both corners (1140).
suppress_msg 1212 1111 1140

define_corners WC BC
foreach lib $::env(ABT_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(ABT_BC_LIBS) {
  read_liberty -corner BC $lib
}
set design abt_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
read_verilog $::env(ABT_NETLIST)
link_design $design
read_sdc $::env(ABT_SDC)

# The synthesized reset net has no buffer tree yet, so its single driver sees
# thousands of loads. The flow buffers it at placement, where it is timed
# with everything else. Until then we time the data paths only.
set_false_path -from [get_ports rst_n]

set report_dir $::env(ABT_REPORT_DIR)
file mkdir $report_dir

# Units by instance name. Anything that matches no unit is top-level glue.
set units {
  core_port    u_core_port
  xbar         u_xbar
  slice_array  u_array
  superpage    u_superpage
  slice        u_slice
  miss_table   u_miss_table
  walker       u_walker
  walk_cache_vs u_walk_cache_vs
  walk_cache_g u_walk_cache_g
  pte_port     u_pte_port
  ltag_map     u_ltag_map
  scrubber     u_scrubber
  shootdown    u_shootdown
  xlink        u_xlink
  cmd_regs     u_cmd_regs
}

proc unit_of {name} {
  if {$::design != "abt_top"} {
    return [string range $::design 4 end]
  }
  foreach {unit pattern} $::units {
    if {[string first $pattern $name] >= 0} {
      return $unit
    }
  }
  return top
}

# Endpoints: flop data pins, macro inputs and output ports
set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
set endpoints [dict create]

foreach pin [all_registers -data_pins -edge_triggered] {
  dict lappend endpoints [unit_of [get_full_name $pin]] $pin
}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] ne "clk"} {
      dict lappend endpoints [unit_of [get_full_name $pin]] $pin
    }
  }
}
dict set endpoints outputs [all_outputs]

# Counts. The macros are clocked, so all_registers lists them too.
set leaf 0
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr leaf
  }
}
set flops [expr {[llength [all_registers -cells -edge_triggered]] - [llength $macros]}]

set summary [open $report_dir/timing_summary.txt w]
proc say {text} {
  puts $text
  puts $::summary $text
}

say [format "Clock period      %.0f ps" [get_property [get_clocks core_clock] period]]
say "Cells             $leaf"
say "Flops             $flops"
say "Macros            [llength $macros]"
say ""
say [format "%-14s %10s %10s  %s" unit "setup WC" "hold BC" "worst setup endpoint"]

proc worst {ends kind corner} {
  set path [find_timing_paths -to $ends -path_delay $kind -corner $corner -group_path_count 1]
  if {[llength $path] == 0} {
    return {}
  }
  return [list [get_property $path slack] [get_full_name [get_property $path endpoint]]]
}

set worst_setup ""
set worst_hold ""
set setup_end ""
set hold_end ""
file delete $report_dir/timing_paths.txt $report_dir/hold_paths.txt
foreach unit [lsort [dict keys $endpoints]] {
  set ends [dict get $endpoints $unit]
  set setup [worst $ends max WC]
  set hold [worst $ends min BC]
  if {[llength $setup] == 0} {
    say [format "%-14s %10s" $unit unconstrained]
    continue
  }
  lassign $setup setup_slack end_pin
  lassign $hold hold_slack hold_pin
  say [format "%-14s %10.1f %10.1f  %s" $unit $setup_slack $hold_slack $end_pin]
  if {$worst_setup eq "" || $setup_slack < $worst_setup} {
    set worst_setup $setup_slack
    set setup_end $end_pin
  }
  if {$hold ne "" && ($worst_hold eq "" || $hold_slack < $worst_hold)} {
    set worst_hold $hold_slack
    set hold_end $hold_pin
  }

  set paths [open $report_dir/timing_paths.txt a]
  puts $paths "==== $unit"
  close $paths
  report_checks -to $ends -path_delay max -corner WC -group_path_count 3 \
    -fields {fanout cap slew} -digits 1 >> $report_dir/timing_paths.txt
  set paths [open $report_dir/hold_paths.txt a]
  puts $paths "==== $unit"
  close $paths
  report_checks -to $ends -path_delay min -corner BC -group_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report_dir/hold_paths.txt
}

# Every failing endpoint, for the designers
report_checks -path_delay max -corner WC -slack_max 0 -group_path_count 10000 \
  -endpoint_path_count 1 -format end > $report_dir/failing_endpoints.txt

say ""
say [format "Worst setup slack %.1f ps at WC (%s)" $worst_setup $setup_end]
say [format "Worst hold slack  %.1f ps at BC (%s)" $worst_hold $hold_end]
close $summary

# Hold is reported only. With an ideal clock it has no skew to meet, and the
# flow repairs hold after clock tree synthesis.
if {$worst_setup < 0} {
  puts "synth: negative setup slack"
  exit 1
}
exit 0
