/* Thuban-FTL register map, see doc/registers.rst */
#ifndef THB_REGS_H
#define THB_REGS_H

/* Identification */
#define THB_REG_ID                  0x000u
#define THB_REG_VERSION             0x004u
#define THB_ID_VALUE                0x54484231u /* "THB1" */
#define THB_VERSION_MAJOR_SHIFT     16u
#define THB_VERSION_MAJOR_MASK      0xffff0000u
#define THB_VERSION_MINOR_SHIFT     0u
#define THB_VERSION_MINOR_MASK      0x0000ffffu
#define THB_VERSION_VALUE           0x00010000u

/* Control and status */
#define THB_REG_CTRL                0x008u
#define THB_CTRL_ENABLE_SHIFT       0u
#define THB_CTRL_ENABLE_MASK        0x00000001u
#define THB_CTRL_CNT_CLEAR_SHIFT    1u
#define THB_CTRL_CNT_CLEAR_MASK     0x00000002u

#define THB_REG_STATUS              0x00Cu
#define THB_STATUS_ONLINE_SHIFT     0u
#define THB_STATUS_ONLINE_MASK      0x00000001u
#define THB_STATUS_FORMAT_BUSY_SHIFT 1u
#define THB_STATUS_FORMAT_BUSY_MASK 0x00000002u
#define THB_STATUS_HOST_STALL_SHIFT 2u
#define THB_STATUS_HOST_STALL_MASK  0x00000004u
#define THB_STATUS_CKPT_BUSY_SHIFT  3u
#define THB_STATUS_CKPT_BUSY_MASK   0x00000008u
#define THB_STATUS_RECOVER_BUSY_SHIFT 4u
#define THB_STATUS_RECOVER_BUSY_MASK 0x00000010u
#define THB_STATUS_FLUSH_BUSY_SHIFT 5u
#define THB_STATUS_FLUSH_BUSY_MASK  0x00000020u
#define THB_STATUS_GC_BUSY_SHIFT    6u
#define THB_STATUS_GC_BUSY_MASK     0x00000040u
#define THB_STATUS_SCRUB_BUSY_SHIFT 7u
#define THB_STATUS_SCRUB_BUSY_MASK  0x00000080u
#define THB_STATUS_DRIVE_FULL_SHIFT 8u
#define THB_STATUS_DRIVE_FULL_MASK  0x00000100u
#define THB_STATUS_CFG_ERR_SHIFT    9u
#define THB_STATUS_CFG_ERR_MASK     0x00000200u
#define THB_STATUS_WB_STALL_SHIFT   10u
#define THB_STATUS_WB_STALL_MASK    0x00000400u
#define THB_STATUS_WRITE_BUSY_SHIFT 11u
#define THB_STATUS_WRITE_BUSY_MASK  0x00000800u
#define THB_STATUS_COUNTS_LOST_SHIFT 12u
#define THB_STATUS_COUNTS_LOST_MASK 0x00001000u
#define THB_STATUS_ALL_MASK         0x00001fffu

/* Commands, write-only, one bit per write. FORMAT and RECOVER need
 * CTRL.ENABLE = 0 and GC_BUSY, SCRUB_BUSY and WRITE_BUSY at 0, and no command
 * is taken while format, checkpoint, recovery or flush is busy. */
#define THB_REG_CMD                 0x018u
#define THB_CMD_FORMAT_SHIFT        0u
#define THB_CMD_FORMAT_MASK         0x00000001u
#define THB_CMD_CHECKPOINT_SHIFT    1u
#define THB_CMD_CHECKPOINT_MASK     0x00000002u
#define THB_CMD_RECOVER_SHIFT       2u
#define THB_CMD_RECOVER_MASK        0x00000004u
#define THB_CMD_FLUSH_SHIFT         3u
#define THB_CMD_FLUSH_MASK          0x00000008u
#define THB_CMD_ALL_MASK            0x0000000fu

/* Interrupts, same bits in both registers */
#define THB_REG_IRQ_STATUS          0x010u
#define THB_REG_IRQ_ENABLE          0x014u
#define THB_IRQ_REQ_ERR_SHIFT       0u
#define THB_IRQ_REQ_ERR_MASK        0x00000001u
#define THB_IRQ_DESC_ERR_SHIFT      1u
#define THB_IRQ_DESC_ERR_MASK       0x00000002u
#define THB_IRQ_MEM_ERR_SHIFT       2u
#define THB_IRQ_MEM_ERR_MASK        0x00000004u
#define THB_IRQ_DIRTY_LOSS_SHIFT    3u
#define THB_IRQ_DIRTY_LOSS_MASK     0x00000008u
#define THB_IRQ_ECC_CORR_SHIFT      4u
#define THB_IRQ_ECC_CORR_MASK       0x00000010u
#define THB_IRQ_HEAP_ERR_SHIFT      5u
#define THB_IRQ_HEAP_ERR_MASK       0x00000020u
#define THB_IRQ_FLASH_ERR_SHIFT     6u
#define THB_IRQ_FLASH_ERR_MASK      0x00000040u
#define THB_IRQ_RESERVE_SHIFT       7u
#define THB_IRQ_RESERVE_MASK        0x00000080u
#define THB_IRQ_FORMAT_DONE_SHIFT   8u
#define THB_IRQ_FORMAT_DONE_MASK    0x00000100u
#define THB_IRQ_CKPT_DONE_SHIFT     9u
#define THB_IRQ_CKPT_DONE_MASK      0x00000200u
#define THB_IRQ_CKPT_FAIL_SHIFT     10u
#define THB_IRQ_CKPT_FAIL_MASK      0x00000400u
#define THB_IRQ_RECOVER_DONE_SHIFT  11u
#define THB_IRQ_RECOVER_DONE_MASK   0x00000800u
#define THB_IRQ_RECOVER_FAIL_SHIFT  12u
#define THB_IRQ_RECOVER_FAIL_MASK   0x00001000u
#define THB_IRQ_READ_UNCORR_SHIFT   13u
#define THB_IRQ_READ_UNCORR_MASK    0x00002000u
#define THB_IRQ_DRIVE_FULL_SHIFT    14u
#define THB_IRQ_DRIVE_FULL_MASK     0x00004000u
#define THB_IRQ_CFG_ERR_SHIFT       15u
#define THB_IRQ_CFG_ERR_MASK        0x00008000u
#define THB_IRQ_WB_STALL_SHIFT      16u
#define THB_IRQ_WB_STALL_MASK       0x00010000u
#define THB_IRQ_COUNTS_LOST_SHIFT   17u
#define THB_IRQ_COUNTS_LOST_MASK    0x00020000u
#define THB_IRQ_ALL_MASK            0x0003ffffu

/* Configuration, writable only while CTRL.ENABLE is 0 */
#define THB_REG_DIR_BASE_LO         0x040u
#define THB_REG_DIR_BASE_HI         0x044u
#define THB_REG_HEAP_BASE_LO        0x048u
#define THB_REG_HEAP_BASE_HI        0x04Cu
#define THB_REG_HEAP_SIZE_LO        0x050u
#define THB_REG_HEAP_SIZE_HI        0x054u
#define THB_REG_BLOCK_BASE_LO       0x058u
#define THB_REG_BLOCK_BASE_HI       0x05Cu
#define THB_REG_CKPT_BASE_LO        0x060u
#define THB_REG_CKPT_BASE_HI        0x064u
#define THB_REG_LB_COUNT            0x068u
#define THB_REG_PB_COUNT            0x06Cu
#define THB_REG_HEAP_META_BASE_LO   0x070u
#define THB_REG_HEAP_META_BASE_HI   0x074u
#define THB_REG_GC_THRESHOLD        0x078u
#define THB_REG_RESERVE             0x07Cu
#define THB_REG_BATCH_TIMEOUT       0x080u
#define THB_REG_TS_PRESCALE         0x084u
#define THB_ADDR_HI_SHIFT           0u
#define THB_ADDR_HI_MASK            0x000000ffu
#define THB_LB_COUNT_SHIFT          0u
#define THB_LB_COUNT_MASK           0x3fffffffu
#define THB_PB_COUNT_SHIFT          0u
#define THB_PB_COUNT_MASK           0x3fffffffu
#define THB_GC_THRESHOLD_SHIFT      0u
#define THB_GC_THRESHOLD_MASK       0x3fffffffu
#define THB_RESERVE_SHIFT           0u
#define THB_RESERVE_MASK            0x3fffffffu
#define THB_BATCH_TIMEOUT_SHIFT     0u
#define THB_BATCH_TIMEOUT_MASK      0x0000ffffu
#define THB_BATCH_TIMEOUT_RESET     0x00000100u
#define THB_TS_PRESCALE_SHIFT       0u
#define THB_TS_PRESCALE_MASK        0x0000ffffu

/* Free pool */
#define THB_REG_FREE_PBS            0x088u
#define THB_FREE_PBS_SHIFT          0u
#define THB_FREE_PBS_MASK           0x3fffffffu

/* Scrub and checkpoint configuration, writable only while CTRL.ENABLE is 0.
 * Periods and ages are in timestamp steps, and a period of 0 stops its timer. */
#define THB_REG_SCRUB_PERIOD        0x08Cu
#define THB_REG_SCRUB_AGE           0x090u
#define THB_REG_SCRUB_COUNT         0x094u
#define THB_REG_SCRUB_SCAN          0x098u
#define THB_REG_CKPT_PERIOD         0x09Cu
#define THB_REG_CKPT_ON             0x0A0u
#define THB_SCRUB_PERIOD_SHIFT      0u
#define THB_SCRUB_PERIOD_MASK       0x0fffffffu
#define THB_SCRUB_AGE_SHIFT         0u
#define THB_SCRUB_AGE_MASK          0x0fffffffu
#define THB_SCRUB_COUNT_SHIFT       0u
#define THB_SCRUB_COUNT_MASK        0x000007ffu
#define THB_SCRUB_SCAN_SHIFT        0u
#define THB_SCRUB_SCAN_MASK         0x000003ffu
#define THB_SCRUB_SCAN_RESET        0x00000010u
#define THB_CKPT_PERIOD_SHIFT       0u
#define THB_CKPT_PERIOD_MASK        0x0fffffffu
#define THB_CKPT_ON_SHIFT           0u
#define THB_CKPT_ON_MASK            0x00000001u

/* Newest committed or loaded checkpoint */
#define THB_REG_CKPT_GEN            0x0A4u

/* Event counters */
#define THB_REG_CYCLES              0x100u
#define THB_REG_LOOKUPS             0x104u
#define THB_REG_ERR_RSP             0x108u
#define THB_REG_BAD_SIZE            0x10Cu
#define THB_REG_BAD_RELEASE         0x110u
#define THB_REG_DESC_ERR            0x114u
#define THB_REG_MEM_ERR             0x118u
#define THB_REG_CACHE_HIT           0x11Cu
#define THB_REG_CACHE_MISS          0x120u
#define THB_REG_ECC_CORR            0x124u
#define THB_REG_ECC_UNCORR          0x128u
#define THB_REG_AXI_ERR             0x12Cu
#define THB_REG_DIRTY_LOSS          0x130u
#define THB_REG_WRITES              0x134u
#define THB_REG_HEAP_EXHAUSTED      0x138u
#define THB_REG_BAD_BLOCKS          0x13Cu
#define THB_REG_UNKNOWN_CPL         0x140u
#define THB_REG_RESERVE_STALLS      0x144u
#define THB_REG_FORMATS             0x148u
#define THB_REG_GC_VICTIMS          0x14Cu
#define THB_REG_GC_RELOCATED        0x150u
#define THB_REG_READ_UNCORR         0x154u
#define THB_REG_SCRUB_LBS           0x158u
#define THB_REG_SCRUB_DROPPED       0x15Cu
#define THB_REG_CKPTS               0x160u
#define THB_REG_CKPT_FAILS          0x164u
#define THB_REG_RECOVERIES          0x168u
#define THB_REG_RECOVER_FAILS       0x16Cu
#define THB_REG_DRIVE_FULLS         0x170u

/* Activity counters, one per clock enable */
#define THB_REG_ACTIVE_BASE         0x180u
#define THB_REG_ACTIVE(unit)        (THB_REG_ACTIVE_BASE + 4u * (unit))
#define THB_ACTIVE_FE               0u
#define THB_ACTIVE_LOOKUP           1u
#define THB_ACTIVE_CACHE            2u
#define THB_ACTIVE_AXI              3u
#define THB_ACTIVE_UPDATE           4u
#define THB_ACTIVE_HEAP             5u
#define THB_ACTIVE_PACKER           6u
#define THB_ACTIVE_BLOCK            7u
#define THB_ACTIVE_GC               8u
#define THB_ACTIVE_SCRUB            9u
#define THB_ACTIVE_CKPT             10u
#define THB_ACTIVE_FLASH            11u
#define THB_NUM_ACTIVE              12u

/* Access types */
#define THB_ACCESS_RO               0u /* read-only */
#define THB_ACCESS_RW               1u /* read and write */
#define THB_ACCESS_RW_L             2u /* writable only while CTRL.ENABLE is 0 */
#define THB_ACCESS_W1C              3u /* write one to clear */
#define THB_ACCESS_RO_WC            4u /* counter, a write restarts it */
#define THB_ACCESS_WO               5u /* command, reads 0 */

/* Every register as X(name, offset, access, reset value, value bits) */
#define THB_REG_MAP(X)                                                          \
  X(ID, THB_REG_ID, THB_ACCESS_RO, THB_ID_VALUE, 0xffffffffu)                   \
  X(VERSION, THB_REG_VERSION, THB_ACCESS_RO, THB_VERSION_VALUE, 0xffffffffu)    \
  X(CTRL, THB_REG_CTRL, THB_ACCESS_RW, 0u, THB_CTRL_ENABLE_MASK)                \
  X(STATUS, THB_REG_STATUS, THB_ACCESS_RO, 0u, THB_STATUS_ALL_MASK)             \
  X(IRQ_STATUS, THB_REG_IRQ_STATUS, THB_ACCESS_W1C, 0u, THB_IRQ_ALL_MASK)       \
  X(IRQ_ENABLE, THB_REG_IRQ_ENABLE, THB_ACCESS_RW, 0u, THB_IRQ_ALL_MASK)        \
  X(CMD, THB_REG_CMD, THB_ACCESS_WO, 0u, 0u)                                    \
  X(DIR_BASE_LO, THB_REG_DIR_BASE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu)         \
  X(DIR_BASE_HI, THB_REG_DIR_BASE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK)    \
  X(HEAP_BASE_LO, THB_REG_HEAP_BASE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu)       \
  X(HEAP_BASE_HI, THB_REG_HEAP_BASE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK)  \
  X(HEAP_SIZE_LO, THB_REG_HEAP_SIZE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu)       \
  X(HEAP_SIZE_HI, THB_REG_HEAP_SIZE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK)  \
  X(BLOCK_BASE_LO, THB_REG_BLOCK_BASE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu)     \
  X(BLOCK_BASE_HI, THB_REG_BLOCK_BASE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK) \
  X(CKPT_BASE_LO, THB_REG_CKPT_BASE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu)       \
  X(CKPT_BASE_HI, THB_REG_CKPT_BASE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK)  \
  X(LB_COUNT, THB_REG_LB_COUNT, THB_ACCESS_RW_L, 0u, THB_LB_COUNT_MASK)         \
  X(PB_COUNT, THB_REG_PB_COUNT, THB_ACCESS_RW_L, 0u, THB_PB_COUNT_MASK)         \
  X(HEAP_META_BASE_LO, THB_REG_HEAP_META_BASE_LO, THB_ACCESS_RW_L, 0u, 0xffffffffu) \
  X(HEAP_META_BASE_HI, THB_REG_HEAP_META_BASE_HI, THB_ACCESS_RW_L, 0u, THB_ADDR_HI_MASK) \
  X(GC_THRESHOLD, THB_REG_GC_THRESHOLD, THB_ACCESS_RW_L, 0u, THB_GC_THRESHOLD_MASK) \
  X(RESERVE, THB_REG_RESERVE, THB_ACCESS_RW_L, 0u, THB_RESERVE_MASK)            \
  X(BATCH_TIMEOUT, THB_REG_BATCH_TIMEOUT, THB_ACCESS_RW_L, THB_BATCH_TIMEOUT_RESET, \
    THB_BATCH_TIMEOUT_MASK)                                                     \
  X(TS_PRESCALE, THB_REG_TS_PRESCALE, THB_ACCESS_RW_L, 0u, THB_TS_PRESCALE_MASK) \
  X(FREE_PBS, THB_REG_FREE_PBS, THB_ACCESS_RO, 0u, THB_FREE_PBS_MASK)           \
  X(SCRUB_PERIOD, THB_REG_SCRUB_PERIOD, THB_ACCESS_RW_L, 0u, THB_SCRUB_PERIOD_MASK) \
  X(SCRUB_AGE, THB_REG_SCRUB_AGE, THB_ACCESS_RW_L, 0u, THB_SCRUB_AGE_MASK)      \
  X(SCRUB_COUNT, THB_REG_SCRUB_COUNT, THB_ACCESS_RW_L, 0u, THB_SCRUB_COUNT_MASK) \
  X(SCRUB_SCAN, THB_REG_SCRUB_SCAN, THB_ACCESS_RW_L, THB_SCRUB_SCAN_RESET,      \
    THB_SCRUB_SCAN_MASK)                                                        \
  X(CKPT_PERIOD, THB_REG_CKPT_PERIOD, THB_ACCESS_RW_L, 0u, THB_CKPT_PERIOD_MASK) \
  X(CKPT_ON, THB_REG_CKPT_ON, THB_ACCESS_RW_L, 0u, THB_CKPT_ON_MASK) \
  X(CKPT_GEN, THB_REG_CKPT_GEN, THB_ACCESS_RO, 0u, 0xffffffffu)                 \
  X(CYCLES, THB_REG_CYCLES, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                  \
  X(LOOKUPS, THB_REG_LOOKUPS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                \
  X(ERR_RSP, THB_REG_ERR_RSP, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                \
  X(BAD_SIZE, THB_REG_BAD_SIZE, THB_ACCESS_RO_WC, 0u, 0xffffffffu)              \
  X(BAD_RELEASE, THB_REG_BAD_RELEASE, THB_ACCESS_RO_WC, 0u, 0xffffffffu)        \
  X(DESC_ERR, THB_REG_DESC_ERR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)              \
  X(MEM_ERR, THB_REG_MEM_ERR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                \
  X(CACHE_HIT, THB_REG_CACHE_HIT, THB_ACCESS_RO_WC, 0u, 0xffffffffu)            \
  X(CACHE_MISS, THB_REG_CACHE_MISS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(ECC_CORR, THB_REG_ECC_CORR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)              \
  X(ECC_UNCORR, THB_REG_ECC_UNCORR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(AXI_ERR, THB_REG_AXI_ERR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                \
  X(DIRTY_LOSS, THB_REG_DIRTY_LOSS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(WRITES, THB_REG_WRITES, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                  \
  X(HEAP_EXHAUSTED, THB_REG_HEAP_EXHAUSTED, THB_ACCESS_RO_WC, 0u, 0xffffffffu)  \
  X(BAD_BLOCKS, THB_REG_BAD_BLOCKS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(UNKNOWN_CPL, THB_REG_UNKNOWN_CPL, THB_ACCESS_RO_WC, 0u, 0xffffffffu)        \
  X(RESERVE_STALLS, THB_REG_RESERVE_STALLS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)  \
  X(FORMATS, THB_REG_FORMATS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                \
  X(GC_VICTIMS, THB_REG_GC_VICTIMS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(GC_RELOCATED, THB_REG_GC_RELOCATED, THB_ACCESS_RO_WC, 0u, 0xffffffffu)      \
  X(READ_UNCORR, THB_REG_READ_UNCORR, THB_ACCESS_RO_WC, 0u, 0xffffffffu)        \
  X(SCRUB_LBS, THB_REG_SCRUB_LBS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)            \
  X(SCRUB_DROPPED, THB_REG_SCRUB_DROPPED, THB_ACCESS_RO_WC, 0u, 0xffffffffu)    \
  X(CKPTS, THB_REG_CKPTS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)                    \
  X(CKPT_FAILS, THB_REG_CKPT_FAILS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(RECOVERIES, THB_REG_RECOVERIES, THB_ACCESS_RO_WC, 0u, 0xffffffffu)          \
  X(RECOVER_FAILS, THB_REG_RECOVER_FAILS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)    \
  X(DRIVE_FULLS, THB_REG_DRIVE_FULLS, THB_ACCESS_RO_WC, 0u, 0xffffffffu)        \
  X(ACTIVE_FE, THB_REG_ACTIVE(THB_ACTIVE_FE), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_LOOKUP, THB_REG_ACTIVE(THB_ACTIVE_LOOKUP), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_CACHE, THB_REG_ACTIVE(THB_ACTIVE_CACHE), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_AXI, THB_REG_ACTIVE(THB_ACTIVE_AXI), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_UPDATE, THB_REG_ACTIVE(THB_ACTIVE_UPDATE), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_HEAP, THB_REG_ACTIVE(THB_ACTIVE_HEAP), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_PACKER, THB_REG_ACTIVE(THB_ACTIVE_PACKER), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_BLOCK, THB_REG_ACTIVE(THB_ACTIVE_BLOCK), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_GC, THB_REG_ACTIVE(THB_ACTIVE_GC), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_SCRUB, THB_REG_ACTIVE(THB_ACTIVE_SCRUB), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_CKPT, THB_REG_ACTIVE(THB_ACTIVE_CKPT), THB_ACCESS_RO_WC, 0u, 0xffffffffu) \
  X(ACTIVE_FLASH, THB_REG_ACTIVE(THB_ACTIVE_FLASH), THB_ACCESS_RO_WC, 0u, 0xffffffffu)

#endif /* THB_REGS_H */
