/* Aberlour-TLB command and fault registers (AXI4-Lite, 32-bit, 4 KiB) */
#ifndef ABT_REGS_H
#define ABT_REGS_H

/* Global registers */
#define ABT_ID                 0x000u
#define ABT_CAP                0x004u
#define ABT_CMD_OP             0x010u
#define ABT_CMD_ASID           0x014u
#define ABT_CMD_VMID           0x018u
#define ABT_CMD_ADDR_LO        0x01Cu
#define ABT_CMD_ADDR_HI        0x020u
#define ABT_CMD_PAGES          0x024u
#define ABT_CMD_PUSH           0x028u
#define ABT_QUEUE_STATUS       0x030u
#define ABT_PUSH_COUNT         0x034u
#define ABT_DEQ_COUNT          0x038u
#define ABT_DONE_COUNT         0x03Cu
#define ABT_IRQ_STATUS         0x040u
#define ABT_IRQ_ENABLE         0x044u
#define ABT_LINK_STATUS        0x048u
#define ABT_TAG_STATUS         0x04Cu
#define ABT_AXI_ERR_ADDR_LO    0x050u
#define ABT_AXI_ERR_ADDR_HI    0x054u
#define ABT_AXI_ERR_RESP       0x058u
#define ABT_CTXW_STATUS        0x05Cu

/* Per-core registers, core c = 0 to 7 */
#define ABT_CORE_BASE(c)       (0x100u + 0x40u * (unsigned)(c))
#define ABT_SATP_LO(c)         (ABT_CORE_BASE(c) + 0x00u)
#define ABT_SATP_HI(c)         (ABT_CORE_BASE(c) + 0x04u)
#define ABT_VSATP_LO(c)        (ABT_CORE_BASE(c) + 0x08u)
#define ABT_VSATP_HI(c)        (ABT_CORE_BASE(c) + 0x0Cu)
#define ABT_HGATP_LO(c)        (ABT_CORE_BASE(c) + 0x10u)
#define ABT_HGATP_HI(c)        (ABT_CORE_BASE(c) + 0x14u)
#define ABT_FAULT_INFO(c)      (ABT_CORE_BASE(c) + 0x18u)
#define ABT_FAULT_COUNT(c)     (ABT_CORE_BASE(c) + 0x1Cu)
#define ABT_FAULT_VA_LO(c)     (ABT_CORE_BASE(c) + 0x20u)
#define ABT_FAULT_VA_HI(c)     (ABT_CORE_BASE(c) + 0x24u)
#define ABT_FAULT_GPA_LO(c)    (ABT_CORE_BASE(c) + 0x28u)
#define ABT_FAULT_GPA_HI(c)    (ABT_CORE_BASE(c) + 0x2Cu)

#define ABT_ID_VALUE           0x41425401u

/* CAP */
#define ABT_CAP_GSTAGE_SHIFT   0
#define ABT_CAP_GSTAGE_MASK    0x00000001u
#define ABT_CAP_XLINK_SHIFT    1
#define ABT_CAP_XLINK_MASK     0x00000002u
#define ABT_CAP_CORES_SHIFT    8
#define ABT_CAP_CORES_MASK     0x00000F00u
#define ABT_CAP_CONTEXTS_SHIFT 16
#define ABT_CAP_CONTEXTS_MASK  0x001F0000u
#define ABT_CAP_LTAGS_SHIFT    24
#define ABT_CAP_LTAGS_MASK     0xFF000000u

/* CMD_OP */
#define ABT_CMD_OP_STAGE_SHIFT   0
#define ABT_CMD_OP_STAGE_MASK    0x00000003u
#define ABT_CMD_OP_ADDR_EN_SHIFT 2
#define ABT_CMD_OP_ADDR_EN_MASK  0x00000004u
#define ABT_CMD_OP_ASID_EN_SHIFT 3
#define ABT_CMD_OP_ASID_EN_MASK  0x00000008u
#define ABT_CMD_OP_VMID_EN_SHIFT 4
#define ABT_CMD_OP_VMID_EN_MASK  0x00000010u

/* CMD_OP stage values */
#define ABT_STAGE_HOST         0u
#define ABT_STAGE_VS           1u
#define ABT_STAGE_G            2u
#define ABT_STAGE_ALL          3u

/* CMD_ASID, CMD_VMID, CMD_PAGES */
#define ABT_CMD_ASID_SHIFT     0
#define ABT_CMD_ASID_MASK      0x0000FFFFu
#define ABT_CMD_VMID_SHIFT     0
#define ABT_CMD_VMID_MASK      0x00003FFFu
#define ABT_CMD_PAGES_SHIFT    0
#define ABT_CMD_PAGES_MASK     0x0000FFFFu

/* CMD_ADDR_LO holds address bits 31:12, CMD_ADDR_HI bits 49:32 */
#define ABT_CMD_ADDR_LO_SHIFT  12
#define ABT_CMD_ADDR_LO_MASK   0xFFFFF000u
#define ABT_CMD_ADDR_HI_SHIFT  0
#define ABT_CMD_ADDR_HI_MASK   0x0003FFFFu

/* QUEUE_STATUS */
#define ABT_QUEUE_DEPTH_SHIFT  0
#define ABT_QUEUE_DEPTH_MASK   0x0000000Fu
#define ABT_QUEUE_ENTRIES      8u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define ABT_IRQ_DONE           0x00000001u
#define ABT_IRQ_FAULT          0x00000002u
#define ABT_IRQ_AXI_ERR        0x00000004u
#define ABT_IRQ_OVERFLOW       0x00000008u
#define ABT_IRQ_CTXW           0x00000010u
#define ABT_IRQ_ALL            0x0000001Fu

/* LINK_STATUS */
#define ABT_LINK_SYNCED_SHIFT  0
#define ABT_LINK_SYNCED_MASK   0x00000001u
#define ABT_LINK_TX_OUT_SHIFT  1
#define ABT_LINK_TX_OUT_MASK   0x0000000Eu

/* TAG_STATUS */
#define ABT_TAG_FREE_SHIFT     0
#define ABT_TAG_FREE_MASK      0x0000003Fu
#define ABT_TAG_BUSY_CTX_SHIFT 16
#define ABT_TAG_BUSY_CTX_MASK  0x003F0000u

/* AXI_ERR_ADDR_HI holds address bits 55:32 */
#define ABT_AXI_ERR_ADDR_HI_SHIFT 0
#define ABT_AXI_ERR_ADDR_HI_MASK  0x00FFFFFFu

/* AXI_ERR_RESP */
#define ABT_AXI_ERR_RESP_SHIFT 0
#define ABT_AXI_ERR_RESP_MASK  0x00000003u
#define ABT_AXI_ERR_VALID_SHIFT 31
#define ABT_AXI_ERR_VALID_MASK 0x80000000u

/* CTXW_STATUS: one sticky bit per core, write one to clear */
#define ABT_CTXW_BAD_SHIFT     0
#define ABT_CTXW_BAD_MASK      0x000000FFu
#define ABT_CTXW_BAD(c)        (1u << (unsigned)(c))

/* FAULT_INFO */
#define ABT_FAULT_KIND_SHIFT     0
#define ABT_FAULT_KIND_MASK      0x00000003u
#define ABT_FAULT_IMPLICIT_SHIFT 4
#define ABT_FAULT_IMPLICIT_MASK  0x00000010u
#define ABT_FAULT_VALID_SHIFT    8
#define ABT_FAULT_VALID_MASK     0x00000100u

/* FAULT_INFO kind values */
#define ABT_FAULT_NONE         0u
#define ABT_FAULT_PAGE         1u
#define ABT_FAULT_GUEST        2u
#define ABT_FAULT_ACCESS       3u

/* FAULT_VA_LO holds VA bits 31:12, FAULT_VA_HI bits 49:32 */
#define ABT_FAULT_VA_LO_SHIFT  12
#define ABT_FAULT_VA_LO_MASK   0xFFFFF000u
#define ABT_FAULT_VA_HI_SHIFT  0
#define ABT_FAULT_VA_HI_MASK   0x0003FFFFu

/* FAULT_GPA_HI holds GPA bits 55:32 */
#define ABT_FAULT_GPA_HI_SHIFT 0
#define ABT_FAULT_GPA_HI_MASK  0x00FFFFFFu

#endif /* ABT_REGS_H */
