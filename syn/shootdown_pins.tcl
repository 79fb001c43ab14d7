# Engine pins of the restart marks, on the edge that faces the walker and
# the miss table
# The marks leave from the engine's state register through one decode that
# fans out to all 32 bits, and the split gives them until 340 ps, so the
# pins are kept together rather than around the die.
set_io_pin_constraint -pin_names {rs_valid rs_mask*} -region right:*
