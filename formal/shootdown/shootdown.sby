# abt_shootdown at two cores, two slices and four tags, unbounded, with and
# without the link. The cover task reaches a probed fence, a VS command that
# retires a split tag, a remote flush-all and a start in a completion cycle.
[tasks]
prove : default
nolink : default
cover : default

[options]
prove: mode prove
nolink: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
nolink: abc pdr
cover: smtbmc boolector

[script]
read -formal -DABT_DEFS_VH -DABT_NCORE=2 -DABT_NSLICE=2 -DABT_NLTAG=4 -DABT_LTAG_W=2 -DABT_ASID_W=2 -DABT_VMID_W=2 -DABT_VPN_W=2 -DABT_GPPN_W=2 -DABT_PAGES_W=4 -DABT_PROBE_PAGES=8 -DABT_STAGE_W=2 -DABT_STAGE_HOST=2'd0 -DABT_STAGE_VS=2'd1 -DABT_STAGE_G=2'd2 -DABT_STAGE_ALL=2'd3 -DABT_CMD_STAGE_R=1:0 -DABT_CMD_ADDR_EN=2 -DABT_CMD_ASID_EN=3 -DABT_CMD_VMID_EN=4 -DABT_CMD_ASID_R=6:5 -DABT_CMD_VMID_R=8:7 -DABT_CMD_VPN_R=10:9 -DABT_CMD_PAGES_R=14:11 -DABT_CMD_W=15 abt_shootdown.v shootdown_formal.sv
nolink: chparam -set XLINK_EN 0 abt_shootdown
prep -top shootdown_formal

[files]
abt_defs.vh rtl/abt_defs.vh
abt_shootdown.v rtl/abt_shootdown.v
shootdown_formal.sv formal/shootdown/shootdown_formal.sv
