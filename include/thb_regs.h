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
#define THB_IRQ_ALL_MASK            0x0000001fu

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
#define THB_ADDR_HI_SHIFT           0u
#define THB_ADDR_HI_MASK            0x000000ffu
#define THB_LB_COUNT_SHIFT          0u
#define THB_LB_COUNT_MASK           0x3fffffffu
#define THB_PB_COUNT_SHIFT          0u
#define THB_PB_COUNT_MASK           0x3fffffffu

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

#endif /* THB_REGS_H */
