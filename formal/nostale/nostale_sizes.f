// Reduced sizes of the no-stale proof. One slice owns the even pages (the
// odd ones belong to a slice that is not built), with two sets of the full
// eight ways and two superpage entries. One core, two local tags, one walk
// context and two IDs. A probe spans at most two pages, so that no slice
// owns more than one page of it, as at full size.
-DABT_REDUCED_SIZES

// sizes
-DABT_NCORE=1
-DABT_CORE_W=1
-DABT_NSLICE=1
-DABT_SLICE_W=1
-DABT_NSET=2
-DABT_SET_W=1
-DABT_NWAY=8
-DABT_WAY_W=3
-DABT_NSP=2
-DABT_NCTX=1
-DABT_CTX_W=1
-DABT_NLTAG=2
-DABT_LTAG_W=1
-DABT_ID_W=1
-DABT_NID=2
-DABT_MAX_WALKS_PER_CORE=1

// address widths
-DABT_VA_W=64
-DABT_GPA_W=56
-DABT_PA_W=56
-DABT_VPN_W=4
-DABT_PPN_W=6
-DABT_GPPN_W=4
-DABT_ASID_W=1
-DABT_VMID_W=1
-DABT_TAG_W=2

// translation record
-DABT_XL_PPN_R=5:0
-DABT_XL_SIZE_R=8:6
-DABT_XL_VSPERM_R=15:9
-DABT_XL_GPERM_R=21:16
-DABT_XL_GPPN_R=25:22
-DABT_XL_W=26

// way entry
-DABT_ENT_TAG_R=1:0
-DABT_ENT_LTAG_R=2:2
-DABT_ENT_PPN_R=8:3
-DABT_ENT_VSPERM_R=15:9
-DABT_ENT_GPERM_R=21:16
-DABT_ENT_GPPN_R=25:22
-DABT_ENT_W=64

// context key
-DABT_KEY_VIRT=0
-DABT_KEY_VMID_R=1:1
-DABT_KEY_ASID_R=2:2
-DABT_KEY_SMODE=3
-DABT_KEY_SPPN_R=4:4
-DABT_KEY_GMODE=5
-DABT_KEY_GPPN_R=6:6
-DABT_KEY_W=7

// command fields
-DABT_CMD_ASID_R=5:5
-DABT_CMD_VMID_R=6:6
-DABT_CMD_VPN_R=10:7
-DABT_CMD_PAGES_R=13:11
-DABT_CMD_W=14
-DABT_PAGES_W=3
-DABT_PROBE_PAGES=2
