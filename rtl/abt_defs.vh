// Aberlour-TLB shared widths, fields and encodings
`ifndef ABT_DEFS_VH
`define ABT_DEFS_VH

// A reduced build for the proofs defines ABT_REDUCED_SIZES and gives every
// size, width and field range in the guarded groups itself.

// Sizes
`ifndef ABT_REDUCED_SIZES
`define ABT_NCORE 8
`define ABT_CORE_W 3
`define ABT_NSLICE 8
`define ABT_SLICE_W 3
`define ABT_NSET 128
`define ABT_SET_W 7
`define ABT_NWAY 8
`define ABT_WAY_W 3
`ifndef ABT_NSP
`define ABT_NSP 32
`endif
`ifndef ABT_NCTX
`define ABT_NCTX 16
`endif
`ifndef ABT_CTX_W
`define ABT_CTX_W 4
`endif
`define ABT_NLTAG 32
`define ABT_LTAG_W 5
`ifndef ABT_ID_W
`define ABT_ID_W 3
`endif
`ifndef ABT_NID
`define ABT_NID 8
`endif
`define ABT_MAX_WALKS_PER_CORE 6
`endif

// Address widths
`ifndef ABT_REDUCED_SIZES
`define ABT_VA_W 64
`define ABT_GPA_W 56
`define ABT_PA_W 56
`define ABT_VPN_W 38
`define ABT_PPN_W 44
`define ABT_GPPN_W 38
`define ABT_ASID_W 16
`define ABT_VMID_W 14
`define ABT_TAG_W 28
`endif

// Request opcodes
`define ABT_OP_W 2
`define ABT_OP_LOOKUP 2'd0
`define ABT_OP_FENCE 2'd1
`define ABT_OP_CTXW 2'd2

// Fence kinds (request kind field when op is FENCE)
`define ABT_KIND_W 2
`define ABT_FENCE_SFENCE_VMA 2'd0
`define ABT_FENCE_HFENCE_VVMA 2'd1
`define ABT_FENCE_HFENCE_GVMA 2'd2

// Context registers (request kind field when op is CTXW)
`define ABT_CSR_SATP 2'd0
`define ABT_CSR_VSATP 2'd1
`define ABT_CSR_HGATP 2'd2

// satp, vsatp and hgatp fields
`define ABT_ATP_MODE_R 63:60
`define ABT_ATP_ASID_R 59:44
`define ABT_ATP_VMID_R 57:44
`define ABT_ATP_PPN_R 43:0
`define ABT_MODE_BARE 4'd0
`define ABT_MODE_SV48 4'd9

// Response kinds
`define ABT_RSP_XLATE 2'd0
`define ABT_RSP_FAULT 2'd1
`define ABT_RSP_FENCE 2'd2

// Fault kinds
`define ABT_FAULT_W 2
`define ABT_FAULT_NONE 2'd0
`define ABT_FAULT_PAGE 2'd1
`define ABT_FAULT_GUEST 2'd2
`define ABT_FAULT_ACCESS 2'd3

// Page sizes
`define ABT_SIZE_W 3
`define ABT_SIZE_4K 3'd0
`define ABT_SIZE_64K 3'd1
`define ABT_SIZE_2M 3'd2
`define ABT_SIZE_1G 3'd3
`define ABT_SIZE_512G 3'd4

// PTE fields
`define ABT_PTE_V 0
`define ABT_PTE_R 1
`define ABT_PTE_W 2
`define ABT_PTE_X 3
`define ABT_PTE_U 4
`define ABT_PTE_G 5
`define ABT_PTE_A 6
`define ABT_PTE_D 7
`define ABT_PTE_PPN_R 53:10
`define ABT_PTE_RSVD_R 60:54
`define ABT_PTE_PBMT_R 62:61
`define ABT_PTE_N 63

// VS-stage permissions, PTE bits 7:1 (R W X U G A D from bit 0)
`define ABT_VSPERM_W 7
// G-stage permissions (R W X U A D from bit 0)
`define ABT_GPERM_W 6

// Translation record: what a hit or a walk returns and a fill writes.
// The PPN and guest PPN name the 4 KiB page that holds the lookup address.
`ifndef ABT_REDUCED_SIZES
`define ABT_XL_PPN_R 43:0
`define ABT_XL_SIZE_R 46:44
`define ABT_XL_VSPERM_R 53:47
`define ABT_XL_GPERM_R 59:54
`define ABT_XL_GPPN_R 97:60
`define ABT_XL_W 98
`endif

// Way entry in the SRAM macros (valid bit lives in flops)
`ifndef ABT_REDUCED_SIZES
`define ABT_ENT_TAG_R 27:0
`define ABT_ENT_LTAG_R 32:28
`define ABT_ENT_PPN_R 76:33
`define ABT_ENT_VSPERM_R 83:77
`define ABT_ENT_GPERM_R 89:84
`define ABT_ENT_GPPN_R 127:90
`define ABT_ENT_W 128
`endif

// Context key of a local tag
`ifndef ABT_REDUCED_SIZES
`define ABT_KEY_VIRT 0
`define ABT_KEY_VMID_R 14:1
`define ABT_KEY_ASID_R 30:15
`define ABT_KEY_SMODE 31
`define ABT_KEY_SPPN_R 75:32
`define ABT_KEY_GMODE 76
`define ABT_KEY_GPPN_R 120:77
`define ABT_KEY_W 121
`endif

// Invalidation command, common to fences, global commands and link commands
`define ABT_STAGE_W 2
`define ABT_STAGE_HOST 2'd0
`define ABT_STAGE_VS 2'd1
`define ABT_STAGE_G 2'd2
`define ABT_STAGE_ALL 2'd3
`define ABT_CMD_STAGE_R 1:0
`define ABT_CMD_ADDR_EN 2
`define ABT_CMD_ASID_EN 3
`define ABT_CMD_VMID_EN 4
`ifndef ABT_REDUCED_SIZES
`define ABT_CMD_ASID_R 20:5
`define ABT_CMD_VMID_R 34:21
`define ABT_CMD_VPN_R 72:35
`define ABT_CMD_PAGES_R 88:73
`define ABT_CMD_W 89
`define ABT_PAGES_W 16
`define ABT_PROBE_PAGES 8
`endif

// Cross-cluster link flits
`define ABT_FLIT_TYPE_R 63:61
`define ABT_FLIT_CMD_HDR 3'd1
`define ABT_FLIT_CMD_ADDR 3'd2
`define ABT_FLIT_SYNC 3'd3
`define ABT_FLIT_SYNC_ACK 3'd4
`define ABT_FLIT_TAG_R 60:59
`define ABT_FLIT_STAGE_R 58:57
`define ABT_FLIT_ADDR_EN 56
`define ABT_FLIT_ASID_EN 55
`define ABT_FLIT_VMID_EN 54
`define ABT_FLIT_ASID_R 53:38
`define ABT_FLIT_VMID_R 37:24
`define ABT_FLIT_PAGES_R 23:8
`define ABT_FLIT_VPN_R 37:0
`define ABT_LINK_TAG_W 2
`define ABT_LINK_MAX_OUT 4

// AXI4 read master
`define ABT_AXI_ID_W 4
`define ABT_AXI_DATA_W 128
`define ABT_AXI_RESP_OKAY 2'b00
`define ABT_AXI_RESP_EXOKAY 2'b01
`define ABT_AXI_RESP_SLVERR 2'b10
`define ABT_AXI_RESP_DECERR 2'b11

// AXI4-Lite register slave
`define ABT_REG_ADDR_W 12
`define ABT_REG_DATA_W 32

`endif
