#ifndef HDC_REGS_H
#define HDC_REGS_H

/* Register offsets, fields and reset values of the Horntail device cache.
   Offsets are in bytes from the base of the block's APB window. */

/* OFFSETS */
#define HDC_REG_ID                 0x000u
#define HDC_REG_VERSION            0x004u
#define HDC_REG_BUILD              0x008u
#define HDC_REG_TRACKERS           0x00Cu
#define HDC_REG_CONTROL            0x010u
#define HDC_REG_STATUS             0x014u
#define HDC_REG_DEVMEM_BASE_LO     0x020u
#define HDC_REG_DEVMEM_BASE_HI     0x024u
#define HDC_REG_DEVMEM_SIZE_LO     0x028u
#define HDC_REG_DEVMEM_SIZE_HI     0x02Cu
#define HDC_REG_BIAS_TABLE_BASE_LO 0x030u
#define HDC_REG_BIAS_TABLE_BASE_HI 0x034u
#define HDC_REG_SCRUB_INTERVAL     0x038u
#define HDC_REG_MAINT_CMD          0x100u
#define HDC_REG_MAINT_STATUS       0x104u
#define HDC_REG_MAINT_BASE_LO      0x108u
#define HDC_REG_MAINT_BASE_HI      0x10Cu
#define HDC_REG_MAINT_SIZE_LO      0x110u
#define HDC_REG_MAINT_SIZE_HI      0x114u
#define HDC_REG_DONE_IRQ_ENABLE    0x120u
#define HDC_REG_FLIP_ADDR_LO       0x140u
#define HDC_REG_FLIP_ADDR_HI       0x144u
#define HDC_REG_FLIP_CMD           0x148u
#define HDC_REG_FLIP_STATUS        0x14Cu
#define HDC_REG_ERR_STATUS         0x180u
#define HDC_REG_ERR_IRQ_ENABLE     0x184u
#define HDC_REG_ERR_COUNT_CORR     0x188u
#define HDC_REG_ERR_COUNT_UNCORR   0x18Cu
#define HDC_REG_ERR_COUNT_FATAL    0x190u
#define HDC_REG_ERR_COUNT_POISON   0x194u
#define HDC_REG_ERR_FIRST_INFO     0x1A0u
#define HDC_REG_ERR_FIRST_ADDR_LO  0x1A4u
#define HDC_REG_ERR_FIRST_ADDR_HI  0x1A8u
#define HDC_REG_ERR_LAST_INFO      0x1B0u
#define HDC_REG_ERR_LAST_ADDR_LO   0x1B4u
#define HDC_REG_ERR_LAST_ADDR_HI   0x1B8u
#define HDC_REG_ERR_WINDOW         0x180u /* error log words, up to 0x1FC */

/* RESET VALUES */
#define HDC_ID_VALUE               0x48444348u
#define HDC_VERSION_VALUE          0x00010000u
#define HDC_CONTROL_RESET          0x00000000u
#define HDC_DEVMEM_BASE_LO_RESET   0x00000000u
#define HDC_DEVMEM_BASE_HI_RESET   0x00000000u
#define HDC_DEVMEM_SIZE_LO_RESET   0x00000000u
#define HDC_DEVMEM_SIZE_HI_RESET   0x00000000u
#define HDC_BIAS_TABLE_BASE_LO_RESET 0x00000000u
#define HDC_BIAS_TABLE_BASE_HI_RESET 0x00000000u
#define HDC_SCRUB_INTERVAL_RESET   0x00000000u
#define HDC_MAINT_CMD_RESET        0x00000000u
#define HDC_MAINT_STATUS_RESET     0x00000000u
#define HDC_MAINT_BASE_LO_RESET    0x00000000u
#define HDC_MAINT_BASE_HI_RESET    0x00000000u
#define HDC_MAINT_SIZE_LO_RESET    0x00000000u
#define HDC_MAINT_SIZE_HI_RESET    0x00000000u
#define HDC_DONE_IRQ_ENABLE_RESET  0x00000000u
#define HDC_FLIP_ADDR_LO_RESET     0x00000000u
#define HDC_FLIP_ADDR_HI_RESET     0x00000000u
#define HDC_FLIP_STATUS_RESET      0x00000000u
#define HDC_ERR_STATUS_RESET       0x00000000u
#define HDC_ERR_IRQ_ENABLE_RESET   0x00000000u
#define HDC_ERR_COUNT_RESET        0x00000000u
#define HDC_ERR_INFO_RESET         0x00000000u
#define HDC_ERR_ADDR_RESET         0x00000000u

/* BUILD */
#define HDC_BUILD_WAYS_SHIFT   0u
#define HDC_BUILD_WAYS_MASK    0x000000FFu
#define HDC_BUILD_BANKS_SHIFT  8u
#define HDC_BUILD_BANKS_MASK   0x00000F00u
#define HDC_BUILD_PORTS_SHIFT  12u
#define HDC_BUILD_PORTS_MASK   0x0000F000u
#define HDC_BUILD_SETS_SHIFT   16u
#define HDC_BUILD_SETS_MASK    0xFFFF0000u

/* TRACKERS */
#define HDC_TRACKERS_HOST_SHIFT 0u
#define HDC_TRACKERS_HOST_MASK  0x0000FFFFu
#define HDC_TRACKERS_BIAS_SHIFT 16u
#define HDC_TRACKERS_BIAS_MASK  0xFFFF0000u

/* CONTROL */
#define HDC_CONTROL_SCRUB_EN    0x00000001u

/* STATUS */
#define HDC_STATUS_INIT_DONE    0x00000001u
#define HDC_STATUS_FATAL        0x00000002u
#define HDC_STATUS_CONTAINMENT  0x00000004u

/* ADDRESS REGISTERS
   A 48-bit address is split into a LO register holding bits [31:0] and a HI
   register holding bits [47:32] in its bits [15:0]. Bits below the
   granularity read as zero and ignore writes. */
#define HDC_PAGE_LO_MASK        0xFFFFF000u /* DEVMEM_BASE_LO, DEVMEM_SIZE_LO */
#define HDC_LINE_LO_MASK        0xFFFFFFC0u /* BIAS_TABLE_BASE_LO */
#define HDC_ADDR_HI_MASK        0x0000FFFFu
/* MAINT_BASE_LO and MAINT_SIZE_LO take HDC_LINE_LO_MASK, FLIP_ADDR_LO takes
   HDC_PAGE_LO_MASK. */

/* MAINT_CMD */
#define HDC_MAINT_CMD_INVAL     0x00000001u
#define HDC_MAINT_CMD_WHOLE     0x00000002u
#define HDC_MAINT_CMD_MASK      0x00000003u

/* MAINT_STATUS */
#define HDC_MAINT_STATUS_BUSY   0x00000001u
#define HDC_MAINT_STATUS_DONE   0x00000002u /* write 1 to clear */

/* DONE_IRQ_ENABLE */
#define HDC_DONE_IRQ_MAINT      0x00000001u
#define HDC_DONE_IRQ_FLIP       0x00000002u
#define HDC_DONE_IRQ_MASK       0x00000003u

/* FLIP_CMD */
#define HDC_FLIP_CMD_TO_DEVICE  0x00000001u
#define HDC_FLIP_CMD_TO_HOST    0x00000000u

/* FLIP_STATUS */
#define HDC_FLIP_STATUS_LEVEL_SHIFT 0u
#define HDC_FLIP_STATUS_LEVEL_MASK  0x0000000Fu
#define HDC_FLIP_STATUS_FULL        0x00000010u
#define HDC_FLIP_STATUS_BUSY        0x00000020u
#define HDC_FLIP_STATUS_DONE        0x00000100u /* write 1 to clear */
#define HDC_FLIP_STATUS_COUNT_SHIFT 16u
#define HDC_FLIP_STATUS_COUNT_MASK  0xFFFF0000u
#define HDC_FLIP_QUEUE_DEPTH        8u

/* ERR_STATUS and ERR_IRQ_ENABLE; status bits are write 1 to clear */
#define HDC_ERR_CORR            0x00000001u
#define HDC_ERR_UNCORR          0x00000002u
#define HDC_ERR_FATAL           0x00000004u
#define HDC_ERR_POISON          0x00000008u
#define HDC_ERR_STATUS_MASK     0x0000000Fu

/* ERR_COUNT_*: a write of any value clears the counter */
#define HDC_ERR_COUNT_MASK      0x0000FFFFu
#define HDC_ERR_COUNT_MAX       0x0000FFFFu

/* ERR_FIRST_INFO and ERR_LAST_INFO */
#define HDC_ERR_INFO_SYNDROME_SHIFT 0u
#define HDC_ERR_INFO_SYNDROME_MASK  0x000000FFu
#define HDC_ERR_INFO_UNIT_SHIFT     8u
#define HDC_ERR_INFO_UNIT_MASK      0x00000F00u
#define HDC_ERR_INFO_SOURCE_SHIFT   16u
#define HDC_ERR_INFO_SOURCE_MASK    0x000F0000u
#define HDC_ERR_INFO_CLASS_SHIFT    24u
#define HDC_ERR_INFO_CLASS_MASK     0x03000000u
#define HDC_ERR_INFO_OVERFLOW       0x40000000u /* first record only */
#define HDC_ERR_INFO_VALID          0x80000000u /* write 1 to clear */

/* Error classes, as in the CLASS field */
#define HDC_ERR_CLASS_CORRECTABLE   0u
#define HDC_ERR_CLASS_UNCORRECTABLE 1u
#define HDC_ERR_CLASS_FATAL         2u
#define HDC_ERR_CLASS_POISON        3u

/* Error sources, as in the SOURCE field */
#define HDC_ERR_SOURCE_TAG          0u
#define HDC_ERR_SOURCE_DATA         1u
#define HDC_ERR_SOURCE_ROB          2u
#define HDC_ERR_SOURCE_WLB          3u
#define HDC_ERR_SOURCE_VICTIM       4u
#define HDC_ERR_SOURCE_RX_POOL      5u
#define HDC_ERR_SOURCE_BIAS         6u
#define HDC_ERR_SOURCE_HBM          7u
#define HDC_ERR_SOURCE_HOST         8u
#define HDC_ERR_SOURCE_SCRUB        9u /* reserved */
#define HDC_ERR_SOURCE_BIAS_HBM     10u
#define HDC_ERR_SOURCE_SNOOP        11u
#define HDC_ERR_SOURCE_HOSTMEM      12u
#define HDC_ERR_SOURCE_DMI          13u

/* ERR_FIRST_ADDR and ERR_LAST_ADDR hold a line address: LO bits [31:6] and
   HI bits [15:0] */

#endif /* HDC_REGS_H */
