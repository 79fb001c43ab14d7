# Two abt_xlink instances back to back at full size, unbounded, with the
# drain counter cut (see xlink_formal.sv). The both task lets either side
# reset at any time. The progress task resets only side 1 after the start
# and proves the same properties in about half the time, and the safety task
# leaves out the bounds. The full task is the progress task with the real
# 1,024-cycle drain and takes far longer. The reset task takes one instance
# of each build with free inputs.
[tasks]
both : default
reset : default
safety
progress
full
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 80

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
safety: read_slang -DABSTRACT_DRAIN -DONE_RESET --top xlink_formal abt_xlink.v xlink_formal.sv
progress: read_slang -DABSTRACT_DRAIN -DONE_RESET -DPROGRESS --top xlink_formal abt_xlink.v xlink_formal.sv
both: read_slang -DABSTRACT_DRAIN -DPROGRESS --top xlink_formal abt_xlink.v xlink_formal.sv
cover: read_slang -DABSTRACT_DRAIN -DONE_RESET -DCOVER --top xlink_formal abt_xlink.v xlink_formal.sv
full: read_slang -DONE_RESET -DPROGRESS --top xlink_formal abt_xlink.v xlink_formal.sv
reset: read_slang --top xlink_reset_formal abt_xlink.v xlink_reset_formal.sv
reset: prep -top xlink_reset_formal
~reset: prep -top xlink_formal
~reset: flatten
safety: cutpoint w:*drain_count_reg
progress: cutpoint w:*drain_count_reg
both: cutpoint w:*drain_count_reg
cover: cutpoint w:*drain_count_reg

[files]
abt_defs.vh rtl/abt_defs.vh
abt_xlink.v rtl/abt_xlink.v
xlink_formal.sv formal/xlink/xlink_formal.sv
xlink_reset_formal.sv formal/xlink/xlink_reset_formal.sv
