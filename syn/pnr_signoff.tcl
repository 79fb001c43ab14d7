# Sign-off figures of a unit layout, read by syn/pnr_check.py
# The flow's own reports give the worst slack over both corners only, so we
# list each corner apart.
set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $signoff "$check $corner none"
    } else {
      puts $signoff [format "%s %s %.1f" $check $corner [get_property [lindex $paths 0] slack]]
    }
  }
}

# Signal nets with two or more terminals and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "unrouted $unrouted"

# Logic cells and macros, without fillers, taps and end caps
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ni {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    incr cells
  }
}
puts $signoff "cells $cells"
close $signoff
