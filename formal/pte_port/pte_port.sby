# abt_pte_port, unbounded, at the full sixteen contexts and at four. The cover
# task reaches an error beat for the tracked read with two reads waiting.
[tasks]
small
full : default
cover : default

[options]
small: mode prove
full: mode prove
cover: mode cover
cover: depth 12

[engines]
small: abc pdr
full: abc pdr
cover: smtbmc boolector

[script]
small: read -formal -DABT_DEFS_VH -DABT_NCTX=4 -DABT_CTX_W=2 -DABT_AXI_ID_W=2 -DABT_PA_W=8 -DABT_AXI_DATA_W=128 -DABT_AXI_RESP_OKAY=2'b00 abt_pte_port.v pte_port_formal.sv
~small: read -formal abt_pte_port.v pte_port_formal.sv
prep -top pte_port_formal

[files]
abt_defs.vh rtl/abt_defs.vh
abt_pte_port.v rtl/abt_pte_port.v
pte_port_formal.sv formal/pte_port/pte_port_formal.sv
