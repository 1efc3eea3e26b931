#ifndef MV_REGS_H
#define MV_REGS_H

/* build values, chosen by MV_BUILD_LARGE, MV_BUILD_SMALL or MV_BUILD_FORMAL */
#if defined(MV_BUILD_LARGE)
#define MV_NUM_PORTS        32u
#define MV_SLOT_CYCLES      4u
#define MV_CELLS_PER_INPUT  2048u
#define MV_NUM_GROUPS       4096u
#define MV_EGRESS_CELLS     64u
#define MV_NUM_ENGINES      5u
#elif defined(MV_BUILD_SMALL)
#define MV_NUM_PORTS        8u
#define MV_SLOT_CYCLES      8u
#define MV_CELLS_PER_INPUT  1024u
#define MV_NUM_GROUPS       1024u
#define MV_EGRESS_CELLS     64u
#define MV_NUM_ENGINES      3u
#elif defined(MV_BUILD_FORMAL)
#define MV_NUM_PORTS        4u
#define MV_SLOT_CYCLES      8u
#define MV_CELLS_PER_INPUT  16u
#define MV_NUM_GROUPS       16u
#define MV_EGRESS_CELLS     8u
#define MV_NUM_ENGINES      3u
#else
#error "define MV_BUILD_LARGE, MV_BUILD_SMALL or MV_BUILD_FORMAL"
#endif

#define MV_NUM_CLASSES      8u
#define MV_PORT_MASK        ((MV_NUM_PORTS == 32u) ? 0xFFFFFFFFu : ((1u << MV_NUM_PORTS) - 1u))

/* register addresses, byte offsets */
#define MV_ID_ADDR              0x000u
#define MV_BUILD_ADDR           0x004u
#define MV_BUILD2_ADDR          0x008u
#define MV_CTRL_ADDR            0x010u
#define MV_STATUS_ADDR          0x014u
#define MV_INT_STATUS_ADDR      0x018u
#define MV_INT_ENABLE_ADDR      0x01Cu
#define MV_OUT_ENABLE_ADDR      0x020u
#define MV_CLASS_TIER_ADDR      0x024u
#define MV_LOSSLESS_ADDR        0x028u
#define MV_RATE_CFG_ADDR        0x02Cu
#define MV_AGE_LIMIT_ADDR       0x030u
#define MV_XON_HYST_ADDR        0x034u
#define MV_ALPHA_ADDR           0x038u
#define MV_RESERVED_MIN_ADDR(c) (0x040u + 4u * (c))
#define MV_DRR_QUANTUM_ADDR(c)  (0x060u + 4u * (c))
#define MV_GROUP_INDEX_ADDR     0x080u
#define MV_GROUP_DATA_ADDR      0x084u
#define MV_FENCED_ADDR          0x090u
#define MV_ECC_FIRST_ADDR       0x094u
#define MV_ECC_CORRECTED_ADDR   0x098u
#define MV_ERR_INJECT_ADDR      0x09Cu
#define MV_HEADROOM_ADDR(c)     (0x0A0u + 4u * (c))
#define MV_OUT_ACTIVE_ADDR      0x0C0u
#define MV_FLUSH_BUSY_ADDR      0x0C4u
#define MV_STAT_SELECT_ADDR     0x0D0u
#define MV_STAT_LOW_ADDR        0x0D4u
#define MV_STAT_HIGH_ADDR       0x0D8u
#define MV_MARK_ENABLE_ADDR     0x0E0u
#define MV_EGRESS_MARK_ADDR     0x0E4u
#define MV_BUF_USED_ADDR(i)     (0x100u + 4u * (i))
#define MV_MARK_CFG_ADDR(c)     (0x180u + 4u * (c))

/* ID */
#define MV_ID_RESET             0x4D565130u

/* BUILD */
#define MV_BUILD_N_SHIFT        0u
#define MV_BUILD_N_MASK         0x000000FFu
#define MV_BUILD_S_SHIFT        8u
#define MV_BUILD_S_MASK         0x0000FF00u
#define MV_BUILD_C_SHIFT        16u
#define MV_BUILD_C_MASK         0xFFFF0000u
#define MV_BUILD_RESET \
  ((MV_NUM_PORTS << MV_BUILD_N_SHIFT) | (MV_SLOT_CYCLES << MV_BUILD_S_SHIFT) | \
   (MV_CELLS_PER_INPUT << MV_BUILD_C_SHIFT))

/* BUILD2 */
#define MV_BUILD2_G_SHIFT       0u
#define MV_BUILD2_G_MASK        0x0000FFFFu
#define MV_BUILD2_E_SHIFT       16u
#define MV_BUILD2_E_MASK        0x00FF0000u
#define MV_BUILD2_L_SHIFT       24u
#define MV_BUILD2_L_MASK        0x0F000000u
#define MV_BUILD2_RESET \
  ((MV_NUM_GROUPS << MV_BUILD2_G_SHIFT) | (MV_EGRESS_CELLS << MV_BUILD2_E_SHIFT) | \
   (MV_NUM_ENGINES << MV_BUILD2_L_SHIFT))

/* CTRL */
#define MV_CTRL_APPLY_SHIFT     0u
#define MV_CTRL_APPLY_MASK      0x00000001u
#define MV_CTRL_STAT_CLEAR_SHIFT 1u
#define MV_CTRL_STAT_CLEAR_MASK 0x00000002u
#define MV_CTRL_RESET           0x00000000u

/* STATUS */
#define MV_STATUS_SWEEP_DONE_SHIFT     0u
#define MV_STATUS_SWEEP_DONE_MASK      0x00000001u
#define MV_STATUS_APPLY_PENDING_SHIFT  1u
#define MV_STATUS_APPLY_PENDING_MASK   0x00000002u
#define MV_STATUS_FLUSH_SHIFT          2u
#define MV_STATUS_FLUSH_MASK           0x00000004u
#define MV_STATUS_STAT_CLEAR_SHIFT     3u
#define MV_STATUS_STAT_CLEAR_MASK      0x00000008u
#define MV_STATUS_RESET                0x00000000u

/* INT_STATUS and INT_ENABLE */
#define MV_INT_UNCORRECTABLE_SHIFT  0u
#define MV_INT_UNCORRECTABLE_MASK   0x00000001u
#define MV_INT_CORRECTED_SHIFT      1u
#define MV_INT_CORRECTED_MASK       0x00000002u
#define MV_INT_MALFORMED_SHIFT      2u
#define MV_INT_MALFORMED_MASK       0x00000004u
#define MV_INT_LOSSLESS_DROP_SHIFT  3u
#define MV_INT_LOSSLESS_DROP_MASK   0x00000008u
#define MV_INT_FLUSH_DONE_SHIFT     4u
#define MV_INT_FLUSH_DONE_MASK      0x00000010u
#define MV_INT_MASK                 0x0000001Fu
#define MV_INT_STATUS_RESET         0x00000000u
#define MV_INT_ENABLE_RESET         0x00000000u

/* OUT_ENABLE */
#define MV_OUT_ENABLE_MASK      MV_PORT_MASK
#define MV_OUT_ENABLE_RESET     MV_PORT_MASK

/* CLASS_TIER */
#define MV_CLASS_TIER_SHIFT(c)  (3u * (c))
#define MV_CLASS_TIER_MASK(c)   (0x7u << MV_CLASS_TIER_SHIFT(c))
#define MV_CLASS_TIER_RESET     0x00FAC688u

/* LOSSLESS */
#define MV_LOSSLESS_MASK        0x000000FFu
#define MV_LOSSLESS_RESET       0x00000000u

/* RATE_CFG */
#define MV_RATE_CFG_SHIFT_SHIFT 0u
#define MV_RATE_CFG_SHIFT_MASK  0x0000000Fu
#define MV_RATE_CFG_CEILING_SHIFT 4u
#define MV_RATE_CFG_CEILING_MASK 0x000001F0u
#define MV_RATE_CFG_FLOOR_SHIFT 16u
#define MV_RATE_CFG_FLOOR_MASK  0xFFFF0000u
#define MV_RATE_CFG_RESET       0x0040008Cu

/* AGE_LIMIT */
#define MV_AGE_LIMIT_MASK       0x0000FFFFu
#define MV_AGE_LIMIT_RESET      512u

/* XON_HYST */
#define MV_XON_HYST_MASK        0x00000FFFu
#define MV_XON_HYST_RESET       8u

/* ALPHA, dynamic-threshold factor 2^(ALPHA[c] - 6) */
#define MV_ALPHA_SHIFT(c)       (4u * (c))
#define MV_ALPHA_MASK(c)        (0xFu << MV_ALPHA_SHIFT(c))
#define MV_ALPHA_RESET          0x66666666u

/* RESERVED_MIN[c] */
#define MV_RESERVED_MIN_MASK    0x00000FFFu
#define MV_RESERVED_MIN_RESET   (MV_CELLS_PER_INPUT / 64u)

/* DRR_QUANTUM[c], a write of 0 is refused */
#define MV_DRR_QUANTUM_MASK     0x00000FFFu
#define MV_DRR_QUANTUM_RESET    256u

/* GROUP_INDEX and GROUP_DATA */
#define MV_GROUP_INDEX_MASK     0x00000FFFu
#define MV_GROUP_INDEX_RESET    0x00000000u
#define MV_GROUP_DATA_MASK      MV_PORT_MASK

/* FENCED */
#define MV_FENCED_MASK          MV_PORT_MASK
#define MV_FENCED_RESET         0x00000000u

/* ECC_FIRST */
#define MV_ECC_FIRST_VALID_SHIFT   31u
#define MV_ECC_FIRST_VALID_MASK    0x80000000u
#define MV_ECC_FIRST_MEM_SHIFT     28u
#define MV_ECC_FIRST_MEM_MASK      0x30000000u
#define MV_ECC_FIRST_INPUT_SHIFT   20u
#define MV_ECC_FIRST_INPUT_MASK    0x01F00000u
#define MV_ECC_FIRST_ADDR_SHIFT    0u
#define MV_ECC_FIRST_ADDR_MASK     0x0000FFFFu
#define MV_ECC_FIRST_RESET         0x00000000u

/* ECC_CORRECTED */
#define MV_ECC_CORRECTED_RESET  0x00000000u

/* ERR_INJECT */
#define MV_ERR_INJECT_DOUBLE_SHIFT 0u
#define MV_ERR_INJECT_DOUBLE_MASK  0x00000001u
#define MV_ERR_INJECT_MEM_SHIFT    8u
#define MV_ERR_INJECT_MEM_MASK     0x00000300u
#define MV_ERR_INJECT_INPUT_SHIFT  16u
#define MV_ERR_INJECT_INPUT_MASK   0x001F0000u
#define MV_ERR_INJECT_RESET        0x00000000u

/* HEADROOM[c] */
#define MV_HEADROOM_MASK        0x00000FFFu
#define MV_HEADROOM_RESET       (MV_CELLS_PER_INPUT / 64u)

/* OUT_ACTIVE and FLUSH_BUSY */
#define MV_OUT_ACTIVE_MASK      MV_PORT_MASK
#define MV_OUT_ACTIVE_RESET     MV_PORT_MASK
#define MV_FLUSH_BUSY_MASK      MV_PORT_MASK
#define MV_FLUSH_BUSY_RESET     0x00000000u

/* STAT_SELECT */
#define MV_STAT_SELECT_SET_SHIFT   0u
#define MV_STAT_SELECT_SET_MASK    0x0000000Fu
#define MV_STAT_SELECT_PORT_SHIFT  8u
#define MV_STAT_SELECT_PORT_MASK   0x00001F00u
#define MV_STAT_SELECT_SUB_SHIFT   16u
#define MV_STAT_SELECT_SUB_MASK    0x00070000u
#define MV_STAT_SELECT_RESET       0x00000000u
#define MV_STAT_SELECT(set, port, sub) \
  (((set) << MV_STAT_SELECT_SET_SHIFT) | ((port) << MV_STAT_SELECT_PORT_SHIFT) | \
   ((sub) << MV_STAT_SELECT_SUB_SHIFT))

/* STAT_LOW and STAT_HIGH, a STAT_LOW read latches bits 47:32 into STAT_HIGH */
#define MV_STAT_LOW_RESET       0x00000000u
#define MV_STAT_HIGH_MASK       0x0000FFFFu
#define MV_STAT_HIGH_RESET      0x00000000u

/* counter sets */
#define MV_STAT_ACCEPTED        0u
#define MV_STAT_DROPPED         1u
#define MV_STAT_FLUSHED         2u
#define MV_STAT_MALFORMED       3u
#define MV_STAT_SERVED          4u
#define MV_STAT_DISCARDED       5u
#define MV_STAT_CORRECTED       6u
#define MV_STAT_UNCORRECTABLE   7u
#define MV_STAT_MARKED          8u
#define MV_STAT_COUNTER_BITS    48u

/* memory numbers in ECC_FIRST, ERR_INJECT and counter sets 6 and 7 */
#define MV_MEM_FREE_LIST        0u
#define MV_MEM_REF_COUNT        1u
#define MV_MEM_NEXT_PTR         2u

/* BUF_USED[i] */
#define MV_BUF_USED_MASK        0x0000FFFFu
#define MV_BUF_USED_RESET       0x00000000u

/* MARK_ENABLE, input-side mark per class */
#define MV_MARK_ENABLE_MASK     0x000000FFu
#define MV_MARK_ENABLE_RESET    0x00000000u

/* EGRESS_MARK, held cells of the copy's tier or above, 0 off */
#define MV_EGRESS_MARK_MASK     0x0000007Fu
#define MV_EGRESS_MARK_RESET    0x00000000u

/* MARK_CFG[c], MIN above 2C - 1 takes effect as 2C - 1, SPAN above 12 as 12 */
#define MV_MARK_CFG_MIN_SHIFT   0u
#define MV_MARK_CFG_MIN_MASK    0x00000FFFu
#define MV_MARK_CFG_SPAN_SHIFT  16u
#define MV_MARK_CFG_SPAN_MASK   0x000F0000u
#define MV_MARK_CFG_PEXP_SHIFT  24u
#define MV_MARK_CFG_PEXP_MASK   0x0F000000u
#define MV_MARK_CFG_SPAN_MAX    12u
#define MV_MARK_CFG_RESET       0x00040010u

#endif
