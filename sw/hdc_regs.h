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
#define HDC_REG_UNIT_SPACE         0x100u /* first offset kept for later units */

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

#endif /* HDC_REGS_H */
