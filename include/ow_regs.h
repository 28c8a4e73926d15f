/* ===========================================================================
 * ow_regs.h : Owerri-MBIST registers and instruction encodings
 * =========================================================================== */

#ifndef OW_REGS_H
#define OW_REGS_H

#include <stdint.h>

/* ===========================================================================
 * Register offsets
 * =========================================================================== */
#define OW_ID                 0x0000u
#define OW_CTRL               0x0004u
#define OW_MODE               0x0008u
#define OW_STATUS             0x000Cu
#define OW_IRQ_STATUS         0x0010u
#define OW_IRQ_ENABLE         0x0014u
#define OW_DIAG               0x0018u
#define OW_SEED_LO            0x0020u
#define OW_SEED_HI            0x0024u
#define OW_BG_WORD0           0x0028u
#define OW_BG_WORD1           0x002Cu
#define OW_BG_WORD2           0x0030u
#define OW_GEOM_ROW           0x0034u
#define OW_GEOM_BANK          0x0038u
#define OW_PORT_WEIGHT        0x00A0u
#define OW_SHARE              0x00A4u
#define OW_STORM              0x00A8u
#define OW_BITMAP_BASE        0x00ACu
#define OW_LOG_COUNT          0x00C0u
#define OW_LOG_DROPPED        0x00C4u
#define OW_SUPPRESSED         0x00C8u
#define OW_READ_ERR_COUNT     0x00CCu
#define OW_WRITE_ERR_COUNT    0x00D0u
#define OW_WERR_ADDR_LO       0x00D4u
#define OW_WERR_ADDR_HI       0x00D8u
#define OW_WERR_INFO          0x00DCu
#define OW_STRAY_COUNT        0x00E0u
#define OW_VIOL_COUNT         0x00E4u
#define OW_VIOL_ADDR_LO       0x00E8u
#define OW_VIOL_ADDR_HI       0x00ECu
#define OW_BITMAP_OVF         0x00F0u
#define OW_READ_COUNT         0x00F4u
#define OW_FAIL_COUNT         0x00F8u
#define OW_WINDOW_COMMIT      0x0140u
#define OW_WINDOW_STATUS      0x0144u

/* Indexed blocks */
#define OW_RANGES             4u
#define OW_RANGE_ROW_FIRST(r) (0x0040u + 16u * (r))
#define OW_RANGE_ROW_LAST(r)  (0x0044u + 16u * (r))
#define OW_RANGE_COL(r)       (0x0048u + 16u * (r))
#define OW_RANGE_BANK(r)      (0x004Cu + 16u * (r))

#define OW_MAP_WORDS          8u
#define OW_MAP(n)             (0x0080u + 4u * (n))

#define OW_WINDOWS            4u
#define OW_WINDOW_CTRL(w)     (0x0100u + 16u * (w))
#define OW_WINDOW_FIRST(w)    (0x0104u + 16u * (w))
#define OW_WINDOW_LAST(w)     (0x0108u + 16u * (w))

#define OW_DQ_LANES           72u
#define OW_DQ_COUNT(d)        (0x0200u + 4u * (d))
#define OW_COLUMNS            128u
#define OW_COL_COUNT(c)       (0x0400u + 4u * (c))
#define OW_ROW_ENTRIES        16u
#define OW_ROW_KEY(e)         (0x0600u + 8u * (e))
#define OW_ROW_FAILS(e)       (0x0604u + 8u * (e))

#define OW_PROG_DEPTH         64u
#define OW_PROG_LO(i)         (0x0800u + 8u * (i))
#define OW_PROG_HI(i)         (0x0804u + 8u * (i))

#define OW_LOG_DEPTH          256u
#define OW_LOG_WORDS          8u
#define OW_LOG(n, k)          (0x1000u + 32u * (n) + 4u * (k))

#define OW_BITMAP_WORDS       2048u
#define OW_BITMAP(j)          (0x4000u + 4u * (j))

/* ===========================================================================
 * Register fields
 * =========================================================================== */
#define OW_ID_VALUE                 0x4F574D42u

/* CTRL, write only */
#define OW_CTRL_START               (1u << 0)
#define OW_CTRL_ABORT               (1u << 1)
#define OW_CTRL_SOFT_RESET          (1u << 2)
#define OW_CTRL_CLASSIFY            (1u << 3)

/* MODE */
#define OW_MODE_SHIFT               0u
#define OW_MODE_MASK                0x00000003u
#define OW_MODE_OFFLINE             0u
#define OW_MODE_ONLINE              1u
#define OW_MODE_DIAGNOSTIC          2u

/* STATUS */
#define OW_STATUS_STATE_SHIFT       0u
#define OW_STATUS_STATE_MASK        0x0000000Fu
#define OW_STATUS_BUSY              (1u << 4)
#define OW_STATUS_SRST_BUSY         (1u << 5)
#define OW_STATUS_LOG_FULL          (1u << 6)
#define OW_STATUS_BITMAP_OVERFLOW   (1u << 7)
#define OW_STATUS_ERROR_SHIFT       8u
#define OW_STATUS_ERROR_MASK        0x00000F00u
#define OW_STATUS_ERROR_INDEX_SHIFT 16u
#define OW_STATUS_ERROR_INDEX_MASK  0x003F0000u
#define OW_STATUS_DRAIN_BUSY        (1u << 22)
#define OW_STATUS_CLASSIFY_BUSY     (1u << 23)

/* STATUS.STATE */
#define OW_STATE_IDLE               0u
#define OW_STATE_WAIT_DRAIN         1u
#define OW_STATE_RUNNING            2u
#define OW_STATE_ABORTING           3u
#define OW_STATE_DONE               4u
#define OW_STATE_ABORTED            5u
#define OW_STATE_PROG_ERROR         6u
#define OW_STATE_FATAL              7u
#define OW_STATE_STOPPING           8u

/* STATUS.ERROR */
#define OW_ERROR_NONE               0u
#define OW_ERROR_OPCODE             1u
#define OW_ERROR_EMPTY_ELEMENT      2u
#define OW_ERROR_LOOP               3u
#define OW_ERROR_RANGE              4u
#define OW_ERROR_WINDOW             5u
#define OW_ERROR_MAP                6u
#define OW_ERROR_STRAY              7u
#define OW_ERROR_OUTSIDE            8u
#define OW_ERROR_WINDOW_CHANGE      9u

/* IRQ_STATUS and IRQ_ENABLE */
#define OW_IRQ_DONE                 (1u << 0)
#define OW_IRQ_PROG_ERROR           (1u << 1)
#define OW_IRQ_FATAL                (1u << 2)
#define OW_IRQ_LOG_FULL             (1u << 3)
#define OW_IRQ_VIOLATION            (1u << 4)
#define OW_IRQ_MAP_ERROR            (1u << 5)
#define OW_IRQ_BITMAP_OVF           (1u << 6)
#define OW_IRQ_WRITE_ERROR          (1u << 7)
#define OW_IRQ_ALL                  0x000000FFu

/* DIAG */
#define OW_DIAG_INDEX_MASK          0x0000003Fu

/* BG_WORD2 holds background bits 71 to 64 */
#define OW_BG_WORD2_MASK            0x000000FFu

/* GEOM_ROW and GEOM_BANK */
#define OW_GEOM_ROW_MASK            0x0001FFFFu
#define OW_GEOM_COL_SHIFT           0u
#define OW_GEOM_COL_MASK            0x0000007Fu
#define OW_GEOM_BANK_SHIFT          8u
#define OW_GEOM_BANK_MASK           0x00000300u
#define OW_GEOM_BG_SHIFT            12u
#define OW_GEOM_BG_MASK             0x00003000u
#define OW_GEOM_RANK_SHIFT          16u
#define OW_GEOM_RANK_MASK           0x00030000u

/* RANGEr_ROW_FIRST, RANGEr_ROW_LAST */
#define OW_RANGE_ROW_MASK           0x0001FFFFu

/* RANGEr_COL */
#define OW_RANGE_COL_FIRST_SHIFT    0u
#define OW_RANGE_COL_FIRST_MASK     0x0000007Fu
#define OW_RANGE_COL_LAST_SHIFT     16u
#define OW_RANGE_COL_LAST_MASK      0x007F0000u

/* RANGEr_BANK */
#define OW_RANGE_FIRST_RANK_SHIFT   0u
#define OW_RANGE_FIRST_RANK_MASK    0x00000003u
#define OW_RANGE_FIRST_BG_SHIFT     4u
#define OW_RANGE_FIRST_BG_MASK      0x00000030u
#define OW_RANGE_FIRST_BANK_SHIFT   8u
#define OW_RANGE_FIRST_BANK_MASK    0x00000300u
#define OW_RANGE_LAST_RANK_SHIFT    16u
#define OW_RANGE_LAST_RANK_MASK     0x00030000u
#define OW_RANGE_LAST_BG_SHIFT      20u
#define OW_RANGE_LAST_BG_MASK       0x00300000u
#define OW_RANGE_LAST_BANK_SHIFT    24u
#define OW_RANGE_LAST_BANK_MASK     0x03000000u

/* MAPn, byte k selects the AXI bit of physical bit 4n+k */
#define OW_MAP_SEL_SHIFT(k)         (8u * (k))
#define OW_MAP_SEL_MASK(k)          (0x3Fu << (8u * (k)))
#define OW_MAP_SEL_MIN              6u
#define OW_MAP_SEL_MAX              39u
#define OW_MAP_SEL_WINDOW_MIN       12u

/* Physical address, section 5.1 of the specification */
#define OW_PHYS_COL_SHIFT           0u
#define OW_PHYS_COL_MASK            0x0000007Fu
#define OW_PHYS_ROW_SHIFT           7u
#define OW_PHYS_ROW_MASK            0x00FFFF80u
#define OW_PHYS_BANK_SHIFT          24u
#define OW_PHYS_BANK_MASK           0x03000000u
#define OW_PHYS_BG_SHIFT            26u
#define OW_PHYS_BG_MASK             0x0C000000u
#define OW_PHYS_RANK_SHIFT          28u
#define OW_PHYS_RANK_MASK           0x30000000u
#define OW_PHYS_BITS                30u

/* PORT_WEIGHT, each weight 1 to 4 */
#define OW_WEIGHT_TM_SHIFT          0u
#define OW_WEIGHT_TM_MASK           0x00000007u
#define OW_WEIGHT_CPU_SHIFT         8u
#define OW_WEIGHT_CPU_MASK          0x00000700u
#define OW_WEIGHT_MIN               1u
#define OW_WEIGHT_MAX               4u

/* SHARE, BIST share in 1/256 */
#define OW_SHARE_MASK               0x000000FFu

/* STORM, 0 disables a threshold */
#define OW_STORM_LANE_SHIFT         0u
#define OW_STORM_LANE_MASK          0x000000FFu
#define OW_STORM_ROW_SHIFT          8u
#define OW_STORM_ROW_MASK           0x0000FF00u
#define OW_STORM_COL_SHIFT          16u
#define OW_STORM_COL_MASK           0x00FF0000u

/* BITMAP_BASE */
#define OW_BITMAP_ROW_SHIFT         0u
#define OW_BITMAP_ROW_MASK          0x0001FFFFu
#define OW_BITMAP_RANK_SHIFT        24u
#define OW_BITMAP_RANK_MASK         0x03000000u

/* LOG_COUNT */
#define OW_LOG_COUNT_MASK           0x000001FFu

/* WERR_ADDR_HI, VIOL_ADDR_HI hold address bits 39 to 32 */
#define OW_ADDR_HI_MASK             0x000000FFu

/* WERR_INFO */
#define OW_WERR_ID_SHIFT            0u
#define OW_WERR_ID_MASK             0x0000007Fu
#define OW_WERR_RESP_SHIFT          8u
#define OW_WERR_RESP_MASK           0x00000300u
#define OW_WERR_VALID               (1u << 31)

/* WINDOWw_CTRL, WINDOWw_FIRST, WINDOWw_LAST */
#define OW_WINDOW_VALID             (1u << 0)
#define OW_WINDOW_RANK_SHIFT        4u
#define OW_WINDOW_RANK_MASK         0x00000030u
#define OW_WINDOW_ROW_MASK          0x0001FFFFu

/* WINDOW_STATUS */
#define OW_WINDOW_STATUS_ACTIVE_SHIFT 0u
#define OW_WINDOW_STATUS_ACTIVE_MASK  0x0000000Fu
#define OW_WINDOW_STATUS_CLOSED_SHIFT 4u
#define OW_WINDOW_STATUS_CLOSED_MASK  0x000000F0u
#define OW_WINDOW_STATUS_DRAIN_BUSY   (1u << 8)
#define OW_WINDOW_STATUS_PENDING      (1u << 9)

/* Counters of 16 bits */
#define OW_COUNTER16_MASK           0x0000FFFFu

/* ROW_KEYe */
#define OW_ROW_KEY_MASK             0x007FFFFFu
#define OW_ROW_KEY_VALID            (1u << 31)

/* ===========================================================================
 * Log record, 256 bits in eight words
 * =========================================================================== */
/* Word 0 */
#define OW_REC_TYPE_SHIFT           0u
#define OW_REC_TYPE_MASK            0x00000003u
#define OW_REC_TYPE_DATA_FAIL       0u
#define OW_REC_TYPE_READ_ERROR      1u
#define OW_REC_RESP_SHIFT           2u
#define OW_REC_RESP_MASK            0x0000000Cu
#define OW_REC_ROW_STORM            (1u << 4)
#define OW_REC_COL_STORM            (1u << 5)
#define OW_REC_ELEMENT_SHIFT        6u
#define OW_REC_ELEMENT_MASK         0x00000FC0u
#define OW_REC_OP_SHIFT             12u
#define OW_REC_OP_MASK              0x00007000u
#define OW_REC_ITERATION_SHIFT      15u
#define OW_REC_ITERATION_MASK       0x03FF8000u
#define OW_REC_CLASS_SHIFT          26u
#define OW_REC_CLASS_MASK           0x1C000000u

/* Word 1 holds the physical address in bits 29 to 0, word 2 the beat mask
 * in bits 7 to 0 and DQ mask bits 23 to 0 in bits 31 to 8. */
#define OW_REC_ADDRESS_MASK         0x3FFFFFFFu
#define OW_REC_BEAT_MASK_MASK       0x000000FFu

#define OW_CLASS_NONE               0u
#define OW_CLASS_CELL               1u
#define OW_CLASS_ROW                2u
#define OW_CLASS_COLUMN             3u
#define OW_CLASS_DQ                 4u
#define OW_CLASS_BANK               5u

/* ===========================================================================
 * Instructions, opcode in bits 63 to 60
 * =========================================================================== */
#define OW_OPC_SHIFT                60u
#define OW_OPC_END                  0u
#define OW_OPC_ELEMENT              1u
#define OW_OPC_LOOP                 2u
#define OW_OPC_HAMMER               3u
#define OW_OPC_PAUSE                4u

/* ELEMENT */
#define OW_ELEM_RANGE_SHIFT         0u
#define OW_ELEM_RANGE_MASK          0x3ull
#define OW_ELEM_DOWN                (1ull << 2)
#define OW_ELEM_FAST_SHIFT          3u
#define OW_ELEM_FAST_MASK           0x3ull
#define OW_ELEM_BG_SHIFT            5u
#define OW_ELEM_BG_MASK             0x7ull
#define OW_ELEM_OPS_SHIFT           8u
#define OW_ELEM_OPS_MASK            0x7ull
#define OW_ELEM_OP_WRITE(k)         (1ull << (11u + 2u * (k)))
#define OW_ELEM_OP_INVERT(k)        (1ull << (12u + 2u * (k)))
#define OW_ELEM_MAX_OPS             6u

#define OW_FAST_COLUMN              0u
#define OW_FAST_ROW                 1u
#define OW_FAST_BANK_GROUP          2u

#define OW_BG_SOLID                 0u
#define OW_BG_CHECKERBOARD          1u
#define OW_BG_ROW_STRIPE            2u
#define OW_BG_COLUMN_STRIPE         3u
#define OW_BG_KEYED                 4u

/* LOOP */
#define OW_LOOP_LAST_SHIFT          0u
#define OW_LOOP_LAST_MASK           0x3Full
#define OW_LOOP_COUNT_SHIFT         16u
#define OW_LOOP_COUNT_MASK          0xFFFFull
#define OW_LOOP_MAX_DEPTH           4u

/* HAMMER */
#define OW_HAMMER_ROW_A_SHIFT       0u
#define OW_HAMMER_ROW_B_SHIFT       17u
#define OW_HAMMER_ROW_MASK          0x1FFFFull
#define OW_HAMMER_BANK_SHIFT        34u
#define OW_HAMMER_BG_SHIFT          36u
#define OW_HAMMER_RANK_SHIFT        38u
#define OW_HAMMER_FIELD2_MASK       0x3ull
#define OW_HAMMER_PAIRS_SHIFT       40u
#define OW_HAMMER_PAIRS_MASK        0xFFFFFull

/* PAUSE */
#define OW_PAUSE_CYCLES_SHIFT       0u
#define OW_PAUSE_CYCLES_MASK        0xFFFFFFFFull

/* ===========================================================================
 * Instruction builders
 * =========================================================================== */
static inline uint64_t ow_instr_end(void)
{
    return (uint64_t)OW_OPC_END << OW_OPC_SHIFT;
}

/* ops: bit 2k is op k write, bit 2k+1 op k invert */
static inline uint64_t ow_instr_element(unsigned range, int down, unsigned fast,
                                        unsigned background, unsigned op_count,
                                        unsigned ops)
{
    return ((uint64_t)OW_OPC_ELEMENT << OW_OPC_SHIFT)
         | ((uint64_t)(ops & 0xFFFu) << 11)
         | (((uint64_t)op_count & OW_ELEM_OPS_MASK) << OW_ELEM_OPS_SHIFT)
         | (((uint64_t)background & OW_ELEM_BG_MASK) << OW_ELEM_BG_SHIFT)
         | (((uint64_t)fast & OW_ELEM_FAST_MASK) << OW_ELEM_FAST_SHIFT)
         | (down ? OW_ELEM_DOWN : 0u)
         | ((uint64_t)range & OW_ELEM_RANGE_MASK);
}

static inline uint64_t ow_instr_loop(unsigned last, unsigned count)
{
    return ((uint64_t)OW_OPC_LOOP << OW_OPC_SHIFT)
         | (((uint64_t)count & OW_LOOP_COUNT_MASK) << OW_LOOP_COUNT_SHIFT)
         | ((uint64_t)last & OW_LOOP_LAST_MASK);
}

static inline uint64_t ow_instr_hammer(unsigned row_a, unsigned row_b, unsigned bank,
                                       unsigned bank_group, unsigned rank,
                                       unsigned pairs)
{
    return ((uint64_t)OW_OPC_HAMMER << OW_OPC_SHIFT)
         | (((uint64_t)pairs & OW_HAMMER_PAIRS_MASK) << OW_HAMMER_PAIRS_SHIFT)
         | (((uint64_t)rank & OW_HAMMER_FIELD2_MASK) << OW_HAMMER_RANK_SHIFT)
         | (((uint64_t)bank_group & OW_HAMMER_FIELD2_MASK) << OW_HAMMER_BG_SHIFT)
         | (((uint64_t)bank & OW_HAMMER_FIELD2_MASK) << OW_HAMMER_BANK_SHIFT)
         | (((uint64_t)row_b & OW_HAMMER_ROW_MASK) << OW_HAMMER_ROW_B_SHIFT)
         | ((uint64_t)row_a & OW_HAMMER_ROW_MASK);
}

static inline uint64_t ow_instr_pause(uint32_t cycles)
{
    return ((uint64_t)OW_OPC_PAUSE << OW_OPC_SHIFT) | cycles;
}

#endif /* OW_REGS_H */
