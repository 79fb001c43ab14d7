# Two abt_xlink instances back to back at full size, unbounded. The default
# task resets side 1 at any time and side 0 only at the start, which covers
# a restart of the sender and of the receiver because the sides are alike.
# The both task lets both sides reset at any time and takes about twice as
# long. The progress task adds the acknowledge and restart bounds, and its
# proof has not converged yet. The reset task checks that no valid output is
# high in a reset cycle, which the current RTL does not meet.
[tasks]
safety : default
progress
both
reset

[options]
mode prove

[engines]
abc pdr

[script]
safety: read -formal -DONE_RESET abt_xlink.v xlink_formal.sv
progress: read -formal -DONE_RESET -DPROGRESS abt_xlink.v xlink_formal.sv
both: read -formal abt_xlink.v xlink_formal.sv
reset: read -formal -DONE_RESET -DRESET_QUIET abt_xlink.v xlink_formal.sv
prep -top xlink_formal

[files]
abt_defs.vh rtl/abt_defs.vh
abt_xlink.v rtl/abt_xlink.v
xlink_formal.sv formal/xlink/xlink_formal.sv
