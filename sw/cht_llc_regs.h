#ifndef CHT_LLC_REGS_H
#define CHT_LLC_REGS_H

/* byte offsets from the register block base */
#define CHT_LLC_ID                  0x000u
#define CHT_LLC_CONFIG              0x004u
#define CHT_LLC_STATUS              0x008u
#define CHT_LLC_CMD                 0x00Cu
#define CHT_LLC_IRQ_STATUS          0x010u
#define CHT_LLC_IRQ_ENABLE          0x014u
#define CHT_LLC_WB_ERR_ADDR_LO      0x018u
#define CHT_LLC_WB_ERR_ADDR_HI      0x01Cu

/* per-domain registers */
#define CHT_LLC_DOMAIN_BASE         0x100u
#define CHT_LLC_DOMAIN_STRIDE       0x020u
#define CHT_LLC_DOMAIN(d)           (CHT_LLC_DOMAIN_BASE + CHT_LLC_DOMAIN_STRIDE * (unsigned)(d))
#define CHT_LLC_WAY_MASK            0x00u
#define CHT_LLC_OCC_CAP             0x04u
#define CHT_LLC_MSHR_QUOTA          0x08u
#define CHT_LLC_WEIGHT              0x0Cu
#define CHT_LLC_OCCUPANCY           0x10u
#define CHT_LLC_HIT_COUNT           0x14u
#define CHT_LLC_MISS_COUNT          0x18u
#define CHT_LLC_MSHR_IN_USE         0x1Cu

/* ID */
#define CHT_LLC_ID_VALUE            0x43484C01u

/* CONFIG */
#define CHT_LLC_CONFIG_LOG2_R_SHIFT      0u
#define CHT_LLC_CONFIG_LOG2_R_MASK       0x0000000Fu
#define CHT_LLC_CONFIG_WAYS_SHIFT        4u
#define CHT_LLC_CONFIG_WAYS_MASK         0x000001F0u
#define CHT_LLC_CONFIG_MSHRS_SHIFT       9u
#define CHT_LLC_CONFIG_MSHRS_MASK        0x0000FE00u
#define CHT_LLC_CONFIG_DOMAINS_SHIFT     16u
#define CHT_LLC_CONFIG_DOMAINS_MASK      0x000F0000u
#define CHT_LLC_CONFIG_INDEX_SHIFT       20u
#define CHT_LLC_CONFIG_INDEX_MASK        0x00F00000u
#define CHT_LLC_CONFIG_INDEX_OFFSET      6u
#define CHT_LLC_CONFIG_CAPACITY_SHIFT    24u
#define CHT_LLC_CONFIG_CAPACITY_MASK     0xFF000000u
#define CHT_LLC_CONFIG_CAPACITY_UNIT     0x10000u

/* STATUS */
#define CHT_LLC_STATUS_INIT_DONE    0x00000001u
#define CHT_LLC_STATUS_REKEY_BUSY   0x00000002u
#define CHT_LLC_STATUS_WALKING      0x00000004u
#define CHT_LLC_STATUS_EPOCH        0x00000008u

/* CMD */
#define CHT_LLC_CMD_REKEY           0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define CHT_LLC_IRQ_REKEY_DONE      0x00000001u
#define CHT_LLC_IRQ_WB_ERROR        0x00000002u

/* WB_ERR_ADDR_HI holds byte address bits 47:32 */
#define CHT_LLC_WB_ERR_ADDR_HI_MASK 0x0000FFFFu

/*
 * Field widths below are those of the 16-way, 32-MSHR, 2 MiB build. WAY_MASK has one bit per way,
 * OCC_CAP and OCCUPANCY hold a line count up to the capacity in lines, and MSHR_QUOTA and MSHR_IN_USE
 * hold a count up to MSHRS, so smaller builds use fewer bits.
 */
#define CHT_LLC_WAY_MASK_MASK       0x0000FFFFu
#define CHT_LLC_OCC_CAP_MASK        0x0000FFFFu
#define CHT_LLC_MSHR_QUOTA_MASK     0x0000003Fu
#define CHT_LLC_WEIGHT_MASK         0x0000000Fu
#define CHT_LLC_OCCUPANCY_MASK      0x0000FFFFu
#define CHT_LLC_MSHR_IN_USE_MASK    0x0000003Fu

#endif
