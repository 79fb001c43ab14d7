# abt_miss_table with its ports free, unbounded by 3-step induction over the
# invariants in the checker, at two cores with two ids each and two walk
# contexts with a cap of one walk per core, or three contexts with a cap of
# two. The cover task reaches each case within 12 cycles.
[tasks]
prove : default
prove3 : default
cover : default

[options]
prove: mode prove
prove: depth 3
prove3: mode prove
prove3: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang -DABT_DEFS_VH -DABT_NCORE=2 -DABT_CORE_W=1 -DABT_NSLICE=2 -DABT_NLTAG=2 -DABT_LTAG_W=1 -DABT_VPN_W=1 -DABT_FAULT_W=2 -DABT_GPA_W=1 -DABT_XL_W=4 -DABT_NID=2 -DABT_ID_W=1 -DABT_NCTX=2 -DABT_CTX_W=1 -DABT_MAX_WALKS_PER_CORE=1 --top abt_miss_table abt_rr_arbiter.v abt_miss_age.v abt_miss_table.v miss_table_formal.sv
prove3: read_slang -DABT_DEFS_VH -DABT_NCORE=2 -DABT_CORE_W=1 -DABT_NSLICE=2 -DABT_NLTAG=2 -DABT_LTAG_W=1 -DABT_VPN_W=1 -DABT_FAULT_W=2 -DABT_GPA_W=1 -DABT_XL_W=4 -DABT_NID=2 -DABT_ID_W=1 -DABT_NCTX=3 -DABT_CTX_W=2 -DABT_MAX_WALKS_PER_CORE=2 --top abt_miss_table abt_rr_arbiter.v abt_miss_age.v abt_miss_table.v miss_table_formal.sv
cover: read_slang -DABT_DEFS_VH -DABT_NCORE=2 -DABT_CORE_W=1 -DABT_NSLICE=2 -DABT_NLTAG=2 -DABT_LTAG_W=1 -DABT_VPN_W=1 -DABT_FAULT_W=2 -DABT_GPA_W=1 -DABT_XL_W=4 -DABT_NID=2 -DABT_ID_W=1 -DABT_NCTX=2 -DABT_CTX_W=1 -DABT_MAX_WALKS_PER_CORE=1 --top abt_miss_table abt_rr_arbiter.v abt_miss_age.v abt_miss_table.v miss_table_formal.sv
prep -top abt_miss_table

[files]
abt_defs.vh rtl/abt_defs.vh
abt_rr_arbiter.v rtl/abt_rr_arbiter.v
abt_miss_age.v rtl/abt_miss_age.v
abt_miss_table.v rtl/abt_miss_table.v
miss_table_formal.sv formal/miss_table/miss_table_formal.sv
