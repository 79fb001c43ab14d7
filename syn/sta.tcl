# Slow-corner setup timing of the synthesized netlist
# Environment: ABT_NETLIST, ABT_LIBS, ABT_SDC, ABT_REPORT_DIR

# The PDK libraries carry timing groups on output pins, which are harmless
suppress_msg 1212

foreach lib $::env(ABT_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ABT_NETLIST)
link_design abt_top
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
  foreach {unit pattern} $::units {
    if {[string first $pattern $name] >= 0} {
      return $unit
    }
  }
  return top
}

# Endpoints: flop data pins, macro inputs and output ports
set macros [get_cells -hierarchical -filter "ref_name =~ fakeram*"]
set flops [all_registers -cells -edge_triggered]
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

# Counts
set cells [get_cells -hierarchical *]
set leaf 0
foreach cell $cells {
  if {![get_property $cell is_hierarchical]} {
    incr leaf
  }
}

set summary [open $report_dir/timing_summary.txt w]
proc say {text} {
  puts $text
  puts $::summary $text
}

say [format "Clock period      %.0f ps" [get_property [get_clocks core_clock] period]]
say "Cells             $leaf"
say "Flops             [llength $flops]"
say "Macros            [llength $macros]"
say ""
say [format "%-14s %10s  %s" unit "slack (ps)" "worst endpoint"]

set worst ""
set paths [open $report_dir/timing_paths.txt w]
foreach unit [lsort [dict keys $endpoints]] {
  set ends [dict get $endpoints $unit]
  set path [find_timing_paths -to $ends -path_delay max -group_path_count 1]
  if {[llength $path] == 0} {
    say [format "%-14s %10s" $unit unconstrained]
    continue
  }
  set slack [get_property $path slack]
  set end_pin [get_full_name [get_property $path endpoint]]
  say [format "%-14s %10.1f  %s" $unit $slack $end_pin]
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
  puts $paths "==== $unit"
  close $paths
  report_checks -to $ends -path_delay max -group_path_count 3 \
    -fields {fanout cap slew} -digits 1 >> $report_dir/timing_paths.txt
  set paths [open $report_dir/timing_paths.txt a]
}
close $paths

say ""
say [format "Worst setup slack %.1f ps" $worst]
close $summary

if {$worst < 0} {
  puts "synth: negative setup slack"
  exit 1
}
exit 0
