# Tag map pins of the retirement mask, on the edge that faces the engine.
# rt_mask passes to ltag_active in the same cycle with 217 ps of the map's
# own, so each tag's two pins are placed side by side.
set pins {}
for {set tag 0} {$tag < 32} {incr tag} {
  lappend pins "rt_mask\[$tag\]" "ltag_active\[$tag\]"
}
set_io_pin_constraint -group -order -region right:* -pin_names $pins
