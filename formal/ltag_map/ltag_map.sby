# Tag life cycle and claim order of abt_ltag_map. The proofs run at four tags
# with two ports and at eight tags with four ports; the full size is checked
# to a bound. The claim-order checker is bound in, which needs read_slang.
[tasks]
prove : default
prove8 : default
bmc

[options]
prove: mode prove
prove8: mode prove
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
prove8: abc pdr
bmc: smtbmc boolector

[script]
prove: read_slang -DABT_DEFS_VH -DABT_NCORE=2 -DABT_NSLICE=2 -DABT_NLTAG=4 -DABT_LTAG_W=2 -DABT_KEY_W=3 -DABT_KEY_VIRT=0 -DABT_KEY_VMID_R=1:1 -DABT_KEY_ASID_R=2:2 -DABT_VMID_W=1 -DABT_ASID_W=1 abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v ltag_map_formal.sv ltag_map_order.sv --top ltag_map_formal
prove8: read_slang -DABT_DEFS_VH -DABT_NCORE=4 -DABT_NSLICE=2 -DABT_NLTAG=8 -DABT_LTAG_W=3 -DABT_KEY_W=4 -DABT_KEY_VIRT=0 -DABT_KEY_VMID_R=1:1 -DABT_KEY_ASID_R=3:2 -DABT_VMID_W=1 -DABT_ASID_W=2 abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v ltag_map_formal.sv ltag_map_order.sv --top ltag_map_formal
bmc: read_slang abt_rr_arbiter.v abt_ltag_lru.v abt_ltag_map.v ltag_map_formal.sv ltag_map_order.sv --top ltag_map_formal
prep -top ltag_map_formal

[files]
abt_defs.vh rtl/abt_defs.vh
abt_rr_arbiter.v rtl/abt_rr_arbiter.v
abt_ltag_lru.v rtl/abt_ltag_lru.v
abt_ltag_map.v rtl/abt_ltag_map.v
ltag_map_formal.sv formal/ltag_map/ltag_map_formal.sv
ltag_map_order.sv formal/ltag_map/ltag_map_order.sv
