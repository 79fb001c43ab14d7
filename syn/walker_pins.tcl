# Walker pins on the retirement path, together on the edge that faces the
# VS cache, the engine and the tag map in the floorplan
# The active mask, the restart marks and the slices' fill ready reach the
# split report in the same cycle, and the engine and the tag map read it
# back, so these pins face those units rather than lying where the placer
# leaves them.
set_io_pin_constraint -pin_names {ltag_active* rs_valid rs_mask* fill_ready* split_valid split_ltag*} -region left:*
