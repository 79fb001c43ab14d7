# Tag map pins of the two masks that pass through the map in the same cycle,
# each tag's input and output side by side. rt_mask reaches ltag_active with
# 217 ps of the map's own, on the edge that faces the engine. sweep_mask
# reaches sweep_need with 232 ps, on the right half of the bottom edge, which
# is nearest the scrubber and the engine, with flush_swept in the middle of
# its group.
set pins {}
for {set tag 0} {$tag < 32} {incr tag} {
  lappend pins "rt_mask\[$tag\]" "ltag_active\[$tag\]"
}
set_io_pin_constraint -group -order -region right:* -pin_names $pins

set width [ord::dbu_to_microns [[[ord::get_db_block] getDieArea] dx]]
set pins {}
for {set tag 0} {$tag < 32} {incr tag} {
  if {$tag == 16} {
    lappend pins flush_swept
  }
  lappend pins "sweep_mask\[$tag\]" "sweep_need\[$tag\]"
}
set_io_pin_constraint -group -order -region bottom:[expr {$width / 2}]-$width -pin_names $pins
