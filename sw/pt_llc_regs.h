/* Poteau-LLC registers */

#ifndef PT_LLC_REGS_H
#define PT_LLC_REGS_H

/* Register offsets from the APB base */
#define PT_LLC_ID                 0x000u
#define PT_LLC_VERSION            0x004u
#define PT_LLC_CTRL               0x008u
#define PT_LLC_STATUS             0x00Cu
#define PT_LLC_SC_CFG             0x010u
#define PT_LLC_IRQ_STATUS         0x014u
#define PT_LLC_IRQ_ENABLE         0x018u
#define PT_LLC_PART_MASK(n)       (0x020u + 4u * (n))
#define PT_LLC_CAR_CTRL           0x040u
#define PT_LLC_CAR_BASE_LO        0x044u
#define PT_LLC_CAR_BASE_HI        0x048u
#define PT_LLC_CAR_CMD            0x04Cu
#define PT_LLC_MAINT_CMD          0x060u
#define PT_LLC_MAINT_START_LO     0x064u
#define PT_LLC_MAINT_START_HI     0x068u
#define PT_LLC_MAINT_END_LO       0x06Cu
#define PT_LLC_MAINT_END_HI       0x070u
#define PT_LLC_MAINT_SEL          0x074u
#define PT_LLC_STASH_BASE_LO(r)   (0x080u + 16u * (r))
#define PT_LLC_STASH_BASE_HI(r)   (0x084u + 16u * (r))
#define PT_LLC_STASH_CFG(r)       (0x088u + 16u * (r))
#define PT_LLC_ERR_STATUS         0x100u
#define PT_LLC_ERR_LOC            0x104u
#define PT_LLC_ERR_ADDR_LO        0x108u
#define PT_LLC_ERR_ADDR_HI        0x10Cu
#define PT_LLC_ERR_COUNT          0x110u
#define PT_LLC_ERR_INJ            0x140u
#define PT_LLC_ERR_INJ_BITS       0x144u
#define PT_LLC_CNT_OCCUPANCY(p)   (0x200u + 16u * (p))
#define PT_LLC_CNT_MISSES(p)      (0x204u + 16u * (p))
#define PT_LLC_CNT_HITS(p)        (0x208u + 16u * (p))
#define PT_LLC_CNT_RET_INSERTS    0x280u
#define PT_LLC_CNT_RET_HITS       0x284u
#define PT_LLC_CNT_CLEAR          0x28Cu

/* Counts */
#define PT_LLC_NUM_PARTS          8u
#define PT_LLC_NUM_STASH          3u
#define PT_LLC_NUM_SLICES         4u
#define PT_LLC_NUM_WAYS           16u

/* Fixed values */
#define PT_LLC_ID_VALUE           0x50544C43u
#define PT_LLC_VERSION_VALUE      0x00010000u

/* Upper part of a 40-bit address in the _HI registers */
#define PT_LLC_ADDR_HI_MASK       0xFFu

/* CTRL fields */
#define PT_LLC_CTRL_ENABLE        (1u << 0)
#define PT_LLC_CTRL_SLICES_SHIFT  1u
#define PT_LLC_CTRL_SLICES_MASK   (3u << 1)
#define PT_LLC_CTRL_SLICES_1      (0u << 1)
#define PT_LLC_CTRL_SLICES_2      (1u << 1)
#define PT_LLC_CTRL_SLICES_4      (2u << 1)
#define PT_LLC_CTRL_POLICY_PLRU   (1u << 3)
#define PT_LLC_CTRL_RET_EN        (1u << 4)
#define PT_LLC_CTRL_PROBE_PAR     (1u << 5)
#define PT_LLC_CTRL_RESET         PT_LLC_CTRL_SLICES_4

/* STATUS fields */
#define PT_LLC_STATUS_INIT_DONE   (1u << 0)
#define PT_LLC_STATUS_MEM_READY   (1u << 1)
#define PT_LLC_STATUS_IDLE        (1u << 2)
#define PT_LLC_STATUS_EMPTY       (1u << 3)
#define PT_LLC_STATUS_CAR_LIVE    (1u << 4)
#define PT_LLC_STATUS_CAR_BUSY    (1u << 5)
#define PT_LLC_STATUS_MAINT_BUSY  (1u << 6)

/* SC_CFG fields */
#define PT_LLC_SC_CFG_ALPHA_SHIFT     0u
#define PT_LLC_SC_CFG_ALPHA_MASK      0x3Fu
#define PT_LLC_SC_CFG_SCT_LIMIT_SHIFT 8u
#define PT_LLC_SC_CFG_SCT_LIMIT_MASK  (7u << 8)
#define PT_LLC_SC_CFG_SCT_LIMIT_MAX   4u
#define PT_LLC_SC_CFG_RESET           (13u | (4u << 8))

/* IRQ_STATUS and IRQ_ENABLE fields */
#define PT_LLC_IRQ_ERR            (1u << 0)
#define PT_LLC_IRQ_MAINT_DONE     (1u << 1)

/* PART_MASKn */
#define PT_LLC_PART_MASK_MASK     0xFFFFu
#define PT_LLC_PART_MASK_RESET    0xFFFFu

/* CAR_CTRL and CAR_CMD fields */
#define PT_LLC_CAR_CTRL_WAYS_SHIFT 0u
#define PT_LLC_CAR_CTRL_WAYS_MASK  0x1Fu
#define PT_LLC_CAR_CTRL_EXIT_SHIFT 8u
#define PT_LLC_CAR_CTRL_EXIT_MASK  (3u << 8)
#define PT_LLC_CAR_CTRL_PART_SHIFT 12u
#define PT_LLC_CAR_CTRL_PART_MASK  (7u << 12)
#define PT_LLC_CAR_CTRL_RESET      1u
#define PT_LLC_CAR_EXIT_KEEP       0u
#define PT_LLC_CAR_EXIT_FLUSH      1u
#define PT_LLC_CAR_EXIT_DISCARD    2u
#define PT_LLC_CAR_CMD_ENTER       (1u << 0)
#define PT_LLC_CAR_CMD_EXIT        (1u << 1)

/* MAINT_CMD fields */
#define PT_LLC_MAINT_OP_SHIFT       0u
#define PT_LLC_MAINT_OP_MASK        3u
#define PT_LLC_MAINT_OP_CLEAN       1u
#define PT_LLC_MAINT_OP_INVAL       2u
#define PT_LLC_MAINT_OP_CLEAN_INVAL 3u
#define PT_LLC_MAINT_SCOPE_SHIFT    4u
#define PT_LLC_MAINT_SCOPE_MASK     (3u << 4)
#define PT_LLC_MAINT_SCOPE_RANGE    0u
#define PT_LLC_MAINT_SCOPE_PART     1u
#define PT_LLC_MAINT_SCOPE_SET_WAY  2u
#define PT_LLC_MAINT_SCOPE_ALL      3u
#define PT_LLC_MAINT_START          (1u << 8)
#define PT_LLC_MAINT_BUSY           (1u << 31)

/* MAINT_SEL fields */
#define PT_LLC_MAINT_SEL_PART_SHIFT  0u
#define PT_LLC_MAINT_SEL_PART_MASK   7u
#define PT_LLC_MAINT_SEL_SET_SHIFT   4u
#define PT_LLC_MAINT_SEL_SET_MASK    (0x1FFu << 4)
#define PT_LLC_MAINT_SEL_WAY_SHIFT   16u
#define PT_LLC_MAINT_SEL_WAY_MASK    (0xFu << 16)
#define PT_LLC_MAINT_SEL_SLICE_SHIFT 20u
#define PT_LLC_MAINT_SEL_SLICE_MASK  (3u << 20)

/* STASHr_CFG fields */
#define PT_LLC_STASH_BUF_SIZE_SHIFT  0u
#define PT_LLC_STASH_BUF_SIZE_MASK   0x3u
#define PT_LLC_STASH_BUF_2K          0u
#define PT_LLC_STASH_BUF_4K          1u
#define PT_LLC_STASH_BUF_8K          2u
#define PT_LLC_STASH_BUF_16K         3u
#define PT_LLC_STASH_HDR_LINES_SHIFT 4u
#define PT_LLC_STASH_HDR_LINES_MASK  (0xFu << 4)
#define PT_LLC_STASH_HDR_LINES_MAX   8u
#define PT_LLC_STASH_NUM_BUFS_SHIFT  16u
#define PT_LLC_STASH_NUM_BUFS_MASK   (0x7FFu << 16)
#define PT_LLC_STASH_PART_SHIFT      28u
#define PT_LLC_STASH_PART_MASK       (7u << 28)
#define PT_LLC_STASH_EN              (1u << 31)
#define PT_LLC_STASH_CFG_RESET       ((1u << 4) | (1u << 16))

/* ERR_STATUS fields */
#define PT_LLC_ERR_VALID            (1u << 0)
#define PT_LLC_ERR_OVERFLOW         (1u << 1)
#define PT_LLC_ERR_KIND_SHIFT       2u
#define PT_LLC_ERR_KIND_MASK        (7u << 2)
#define PT_LLC_ERR_KIND_DATA        0u
#define PT_LLC_ERR_KIND_TAG         1u
#define PT_LLC_ERR_KIND_MEM_READ    2u
#define PT_LLC_ERR_KIND_MEM_WRITE   3u

/* ERR_LOC fields */
#define PT_LLC_ERR_LOC_SLICE_SHIFT    0u
#define PT_LLC_ERR_LOC_SLICE_MASK     3u
#define PT_LLC_ERR_LOC_SET_SHIFT      4u
#define PT_LLC_ERR_LOC_SET_MASK       (0x1FFu << 4)
#define PT_LLC_ERR_LOC_WAY_SHIFT      16u
#define PT_LLC_ERR_LOC_WAY_MASK       (0xFu << 16)
#define PT_LLC_ERR_LOC_SYNDROME_SHIFT 24u
#define PT_LLC_ERR_LOC_SYNDROME_MASK  (0xFFu << 24)

/* ERR_COUNT fields */
#define PT_LLC_ERR_COUNT_CORRECTED_SHIFT     0u
#define PT_LLC_ERR_COUNT_CORRECTED_MASK      0xFFFFu
#define PT_LLC_ERR_COUNT_UNCORRECTABLE_SHIFT 16u
#define PT_LLC_ERR_COUNT_UNCORRECTABLE_MASK  (0xFFFFu << 16)

/* ERR_INJ and ERR_INJ_BITS fields */
#define PT_LLC_ERR_INJ_ARM          (1u << 0)
#define PT_LLC_ERR_INJ_TAG          (1u << 1)
#define PT_LLC_ERR_INJ_SLICE_SHIFT  2u
#define PT_LLC_ERR_INJ_SLICE_MASK   (3u << 2)
#define PT_LLC_ERR_INJ_DOUBLE       (1u << 4)
#define PT_LLC_ERR_INJ_BIT_A_SHIFT  0u
#define PT_LLC_ERR_INJ_BIT_A_MASK   0x1FFu
#define PT_LLC_ERR_INJ_BIT_B_SHIFT  16u
#define PT_LLC_ERR_INJ_BIT_B_MASK   (0x1FFu << 16)

/* Bit positions for ERR_INJ_BITS: a data row and a tag entry */
#define PT_LLC_ROW_DATA_BIT(w, b)   (64u * (w) + (b))
#define PT_LLC_ROW_CHECK_BIT(w, b)  (256u + 8u * (w) + (b))
#define PT_LLC_TAG_META_CODE_SHIFT  0u
#define PT_LLC_TAG_PART_SHIFT       6u
#define PT_LLC_TAG_SOURCE_SHIFT     9u
#define PT_LLC_TAG_RETAINED_BIT     18u
#define PT_LLC_TAG_VALID_BIT        19u
#define PT_LLC_TAG_PARITY_BIT       20u
#define PT_LLC_TAG_TAG_SHIFT        21u

/* CNT_CLEAR fields */
#define PT_LLC_CNT_CLEAR_ALL        (1u << 0)

/* AXI user encodings */
#define PT_LLC_AXUSER_PART(p)       ((p) & 7u)
#define PT_LLC_AWUSER_STASH         (1u << 3)
#define PT_LLC_M_AWUSER_POISON      (1u << 0)

#endif
