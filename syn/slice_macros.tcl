# Slice macros in four columns of four, pins facing two logic channels
# Ways 0 to 3 face the left channel and ways 4 to 7 the right one, with the
# two halves of a way above each other in one column. The outer columns sit
# 8 um in from the die edge and the inner pair is 8 um apart, so IO pins and
# the wires between the channels have room on every side.
set columns {{8.0 MY} {54.22 R0} {79.06 MY} {125.28 R0}}
set row_pitch 24.0
set bottom 28.2

for {set way 0} {$way < 8} {incr way} {
  for {set half 0} {$half < 2} {incr half} {
    set name [format {u_array.g_way\[%d\].g_half\[%d\].u_sram.g_macro.g_column\[0\].u_macro} $way $half]
    lassign [lindex $columns [expr {$way / 2}]] x orientation
    set y [expr {$bottom + $row_pitch * (2 * ($way % 2) + $half)}]
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  }
}
