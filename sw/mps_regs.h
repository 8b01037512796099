/* ============================================================================
 * mps_regs.h : Mariposite-IQS register offsets and fields
 * ============================================================================ */

#ifndef MPS_REGS_H
#define MPS_REGS_H

/* ----------------------------------------------------------------------------
 * Offsets
 * ------------------------------------------------------------------------- */
#define MPS_ID_OFFSET                0x0000u
#define MPS_BUILD_OFFSET             0x0004u
#define MPS_CONTROL_OFFSET           0x0008u
#define MPS_WEIGHT_MODE_OFFSET       0x000Cu
#define MPS_CLASS_WEIGHT_OFFSET      0x0010u
#define MPS_AGE_THRESHOLD_OFFSET     0x0014u
#define MPS_AGE_BOOST_OFFSET         0x0018u
#define MPS_MC_AGE_THRESHOLD_OFFSET  0x001Cu
#define MPS_PACK_TIMEOUT_OFFSET      0x0020u
#define MPS_RND_SEED_OFFSET          0x0024u
#define MPS_SEARCH_SEED_OFFSET       0x0028u
#define MPS_INT_STATUS_OFFSET        0x0030u
#define MPS_INT_ENABLE_OFFSET        0x0034u
#define MPS_INPUT_ENABLE_LO_OFFSET   0x0040u
#define MPS_INPUT_ENABLE_HI_OFFSET   0x0044u
#define MPS_OUTPUT_ENABLE_LO_OFFSET  0x0048u
#define MPS_OUTPUT_ENABLE_HI_OFFSET  0x004Cu
#define MPS_INPUT_ACTIVE_LO_OFFSET   0x0050u
#define MPS_INPUT_ACTIVE_HI_OFFSET   0x0054u
#define MPS_OUTPUT_ACTIVE_LO_OFFSET  0x0058u
#define MPS_OUTPUT_ACTIVE_HI_OFFSET  0x005Cu
#define MPS_INPUT_DONE_LO_OFFSET     0x0060u
#define MPS_INPUT_DONE_HI_OFFSET     0x0064u
#define MPS_OUTPUT_DONE_LO_OFFSET    0x0068u
#define MPS_OUTPUT_DONE_HI_OFFSET    0x006Cu
#define MPS_PAUSE_ENABLE_LO_OFFSET   0x0070u
#define MPS_PAUSE_ENABLE_HI_OFFSET   0x0074u
#define MPS_CLASS_LIMIT_OFFSET       0x0078u
#define MPS_WATCHDOG_SLOTS_OFFSET    0x007Cu
#define MPS_XOFF_THRESHOLD_OFFSET(c) (0x0080u + 0x8u * (unsigned)(c))
#define MPS_XON_THRESHOLD_OFFSET(c)  (0x0084u + 0x8u * (unsigned)(c))

/* Congestion marking, four registers per class c; 0x00A8 to 0x00BC are
 * unmapped */
#define MPS_MARK_ENABLE_OFFSET       0x00A0u
#define MPS_MARK_SEED_OFFSET         0x00A4u
#define MPS_MARK_QUEUE_LIMITS_OFFSET(c) (0x00C0u + 0x10u * (unsigned)(c))
#define MPS_MARK_QUEUE_SLOPE_OFFSET(c)  (0x00C4u + 0x10u * (unsigned)(c))
#define MPS_MARK_CLASS_LIMITS_OFFSET(c) (0x00C8u + 0x10u * (unsigned)(c))
#define MPS_MARK_CLASS_SLOPE_OFFSET(c)  (0x00CCu + 0x10u * (unsigned)(c))

/* Flow control status, one word for each group of eight ports; words at and
 * above MPS_PFC_STATUS_WORDS(n) are unmapped in a build of n ports */
#define MPS_PFC_STATUS_WORDS(n)      (((unsigned)(n) + 7u) / 8u)
#define MPS_PAUSE_STATUS_OFFSET(w)   (0x0600u + 0x4u * (unsigned)(w))
#define MPS_XOFF_STATUS_OFFSET(w)    (0x0620u + 0x4u * (unsigned)(w))
#define MPS_WATCHDOG_STATUS_OFFSET(w) (0x0640u + 0x4u * (unsigned)(w))

/* Per-port statistics, 16 bytes per port; offsets at and above
 * MPS_STATS_END(n) are unmapped in a build of n ports */
#define MPS_STATS_BASE               0x0100u
#define MPS_STATS_STRIDE             0x0010u
#define MPS_STATS_END(n)             (MPS_STATS_BASE + MPS_STATS_STRIDE * (unsigned)(n))
#define MPS_RX_PACKETS_OFFSET(p)     (MPS_STATS_BASE + MPS_STATS_STRIDE * (unsigned)(p) + 0x0u)
#define MPS_RX_DROPS_OFFSET(p)       (MPS_STATS_BASE + MPS_STATS_STRIDE * (unsigned)(p) + 0x4u)
#define MPS_TX_PACKETS_OFFSET(p)     (MPS_STATS_BASE + MPS_STATS_STRIDE * (unsigned)(p) + 0x8u)
#define MPS_TX_ERRORS_OFFSET(p)      (MPS_STATS_BASE + MPS_STATS_STRIDE * (unsigned)(p) + 0xCu)

/* Multicast group table, 64 groups in both builds */
#define MPS_GROUP_COUNT              64u
#define MPS_GROUP_BASE               0x0800u
#define MPS_GROUP_STRIDE             0x0008u
#define MPS_GROUP_LO_OFFSET(g)       (MPS_GROUP_BASE + MPS_GROUP_STRIDE * (unsigned)(g) + 0x0u)
#define MPS_GROUP_HI_OFFSET(g)       (MPS_GROUP_BASE + MPS_GROUP_STRIDE * (unsigned)(g) + 0x4u)

/* Extended per-port statistics, 64 bytes per port; offsets at and above
 * MPS_XSTATS_END(n) are unmapped in a build of n ports */
#define MPS_XSTATS_BASE              0x1000u
#define MPS_XSTATS_STRIDE            0x0040u
#define MPS_XSTATS_END(n)            (MPS_XSTATS_BASE + MPS_XSTATS_STRIDE * (unsigned)(n))
#define MPS_XSTATS_OFFSET(p, w)      (MPS_XSTATS_BASE + MPS_XSTATS_STRIDE * (unsigned)(p) + (w))

#define MPS_RX_BYTES_LO              0x00u
#define MPS_RX_BYTES_HI              0x04u
#define MPS_RX_MCAST_PACKETS         0x08u
#define MPS_RX_DROP_DEST             0x0Cu
#define MPS_RX_DROP_FORMAT           0x10u
#define MPS_RX_DROP_DISABLED         0x14u
#define MPS_RX_DROP_GROUP            0x18u
#define MPS_RX_CELLS                 0x1Cu
#define MPS_BUF_CELLS                0x20u
#define MPS_BUF_HWM                  0x24u
#define MPS_TX_BYTES_LO              0x28u
#define MPS_TX_BYTES_HI              0x2Cu
#define MPS_TX_MCAST_PACKETS         0x30u
#define MPS_EGR_FIFO_HWM             0x34u
#define MPS_TX_NO_CREDIT_SLOTS       0x38u
#define MPS_TX_NULL_CELLS            0x3Cu

#define MPS_RX_BYTES_LO_OFFSET(p)        MPS_XSTATS_OFFSET(p, MPS_RX_BYTES_LO)
#define MPS_RX_BYTES_HI_OFFSET(p)        MPS_XSTATS_OFFSET(p, MPS_RX_BYTES_HI)
#define MPS_RX_MCAST_PACKETS_OFFSET(p)   MPS_XSTATS_OFFSET(p, MPS_RX_MCAST_PACKETS)
#define MPS_RX_DROP_DEST_OFFSET(p)       MPS_XSTATS_OFFSET(p, MPS_RX_DROP_DEST)
#define MPS_RX_DROP_FORMAT_OFFSET(p)     MPS_XSTATS_OFFSET(p, MPS_RX_DROP_FORMAT)
#define MPS_RX_DROP_DISABLED_OFFSET(p)   MPS_XSTATS_OFFSET(p, MPS_RX_DROP_DISABLED)
#define MPS_RX_DROP_GROUP_OFFSET(p)      MPS_XSTATS_OFFSET(p, MPS_RX_DROP_GROUP)
#define MPS_RX_CELLS_OFFSET(p)           MPS_XSTATS_OFFSET(p, MPS_RX_CELLS)
#define MPS_BUF_CELLS_OFFSET(p)          MPS_XSTATS_OFFSET(p, MPS_BUF_CELLS)
#define MPS_BUF_HWM_OFFSET(p)            MPS_XSTATS_OFFSET(p, MPS_BUF_HWM)
#define MPS_TX_BYTES_LO_OFFSET(p)        MPS_XSTATS_OFFSET(p, MPS_TX_BYTES_LO)
#define MPS_TX_BYTES_HI_OFFSET(p)        MPS_XSTATS_OFFSET(p, MPS_TX_BYTES_HI)
#define MPS_TX_MCAST_PACKETS_OFFSET(p)   MPS_XSTATS_OFFSET(p, MPS_TX_MCAST_PACKETS)
#define MPS_EGR_FIFO_HWM_OFFSET(p)       MPS_XSTATS_OFFSET(p, MPS_EGR_FIFO_HWM)
#define MPS_TX_NO_CREDIT_SLOTS_OFFSET(p) MPS_XSTATS_OFFSET(p, MPS_TX_NO_CREDIT_SLOTS)
#define MPS_TX_NULL_CELLS_OFFSET(p)      MPS_XSTATS_OFFSET(p, MPS_TX_NULL_CELLS)

/* Flow control statistics, 8 bytes per port; offsets at and above
 * MPS_PFC_STATS_END(n) are unmapped in a build of n ports */
#define MPS_PFC_STATS_BASE           0x2000u
#define MPS_PFC_STATS_STRIDE         0x0008u
#define MPS_PFC_STATS_END(n)         (MPS_PFC_STATS_BASE + MPS_PFC_STATS_STRIDE * (unsigned)(n))
#define MPS_TX_PAUSED_SLOTS_OFFSET(p) (MPS_PFC_STATS_BASE + MPS_PFC_STATS_STRIDE * (unsigned)(p) + 0x0u)
#define MPS_RX_XOFF_SLOTS_OFFSET(p)  (MPS_PFC_STATS_BASE + MPS_PFC_STATS_STRIDE * (unsigned)(p) + 0x4u)

/* Marking statistics, 8 bytes per port; offsets from MPS_PFC_STATS_END(n) to
 * 0x23FC and at and above MPS_MARK_STATS_END(n) are unmapped in a build of n
 * ports */
#define MPS_MARK_STATS_BASE          0x2400u
#define MPS_MARK_STATS_STRIDE        0x0008u
#define MPS_MARK_STATS_END(n)        (MPS_MARK_STATS_BASE + MPS_MARK_STATS_STRIDE * (unsigned)(n))
#define MPS_RX_MARKED_CELLS_OFFSET(p)   (MPS_MARK_STATS_BASE + MPS_MARK_STATS_STRIDE * (unsigned)(p) + 0x0u)
#define MPS_TX_MARKED_PACKETS_OFFSET(p) (MPS_MARK_STATS_BASE + MPS_MARK_STATS_STRIDE * (unsigned)(p) + 0x4u)

/* ----------------------------------------------------------------------------
 * Reset values (small build where they depend on the build)
 * ------------------------------------------------------------------------- */
#define MPS_ID_RESET                 0x4D505331u
#define MPS_BUILD_RESET_SMALL        0x02000410u
#define MPS_BUILD_RESET_LARGE        0x04000840u
#define MPS_CONTROL_RESET            0x00000000u
#define MPS_WEIGHT_MODE_RESET        0x00000000u
#define MPS_CLASS_WEIGHT_RESET       0x00001111u
#define MPS_AGE_THRESHOLD_RESET      0x00000400u
#define MPS_AGE_BOOST_RESET          0x00000040u
#define MPS_MC_AGE_THRESHOLD_RESET   0x00000400u
#define MPS_PACK_TIMEOUT_RESET       0x00000040u
#define MPS_RND_SEED_RESET           0x2545F491u
#define MPS_SEARCH_SEED_RESET        0x9E3779B9u
#define MPS_INT_STATUS_RESET         0x00000000u
#define MPS_INT_ENABLE_RESET         0x00000000u
#define MPS_STATS_RESET              0x00000000u
#define MPS_GROUP_RESET              0x00000000u
#define MPS_XSTATS_RESET             0x00000000u
#define MPS_PAUSE_ENABLE_RESET       0x00000000u
#define MPS_CLASS_LIMIT_RESET        0x00000010u
#define MPS_WATCHDOG_SLOTS_RESET     0x00000000u
#define MPS_XOFF_THRESHOLD_RESET_SMALL 0x00000040u
#define MPS_XOFF_THRESHOLD_RESET_LARGE 0x00000080u
#define MPS_XON_THRESHOLD_RESET_SMALL  0x00000020u
#define MPS_XON_THRESHOLD_RESET_LARGE  0x00000040u
#define MPS_PFC_STATUS_RESET         0x00000000u
#define MPS_PFC_STATS_RESET          0x00000000u
#define MPS_MARK_ENABLE_RESET        0x00000000u
#define MPS_MARK_SEED_RESET          0x0000ACE1u
#define MPS_MARK_QUEUE_LIMITS_RESET  0x00400010u
#define MPS_MARK_QUEUE_SLOPE_RESET   0x00000555u
#define MPS_MARK_CLASS_LIMITS_RESET  0x01000040u
#define MPS_MARK_CLASS_SLOPE_RESET   0x00000155u
#define MPS_MARK_STATS_RESET         0x00000000u

/* Enable and ACTIVE bits of existing ports reset to one, the others read
 * zero. DONE bits reset to zero. */
#define MPS_DONE_RESET               0x00000000u
#define MPS_ENABLE_LO_RESET(n)       ((n) >= 32 ? 0xFFFFFFFFu : ((1u << (n)) - 1u))
#define MPS_ENABLE_HI_RESET(n)       ((n) >= 64 ? 0xFFFFFFFFu : (n) <= 32 ? 0u : ((1u << ((n) - 32)) - 1u))

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define MPS_BUILD_PORTS_SHIFT        0u
#define MPS_BUILD_PORTS_MASK         0x000000FFu
#define MPS_BUILD_SEARCHERS_SHIFT    8u
#define MPS_BUILD_SEARCHERS_MASK     0x0000FF00u
#define MPS_BUILD_CELLS_SHIFT        16u
#define MPS_BUILD_CELLS_MASK         0xFFFF0000u

#define MPS_CONTROL_SEED_LOAD_SHIFT  0u
#define MPS_CONTROL_SEED_LOAD_MASK   0x00000001u

#define MPS_WEIGHT_MODE_SHIFT        0u
#define MPS_WEIGHT_MODE_MASK         0x00000001u
#define MPS_WEIGHT_MODE_QUEUE_LENGTH 0u
#define MPS_WEIGHT_MODE_AGE          1u

/* Class c weight at bits 4c+3:4c, a weight of 0 acts as 1 */
#define MPS_CLASS_WEIGHT_SHIFT(c)    (4u * (unsigned)(c))
#define MPS_CLASS_WEIGHT_MASK(c)     (0xFu << MPS_CLASS_WEIGHT_SHIFT(c))

#define MPS_AGE_THRESHOLD_SHIFT      0u
#define MPS_AGE_THRESHOLD_MASK       0x0000FFFFu
#define MPS_AGE_BOOST_SHIFT          0u
#define MPS_AGE_BOOST_MASK           0x000000FFu
#define MPS_MC_AGE_THRESHOLD_SHIFT   0u
#define MPS_MC_AGE_THRESHOLD_MASK    0x0000FFFFu
#define MPS_PACK_TIMEOUT_SHIFT       0u
#define MPS_PACK_TIMEOUT_MASK        0x0000FFFFu

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define MPS_INT_DEST_SHIFT           0u
#define MPS_INT_DEST_MASK            0x00000001u
#define MPS_INT_FORMAT_SHIFT         1u
#define MPS_INT_FORMAT_MASK          0x00000002u
#define MPS_INT_GROUP_SHIFT          2u
#define MPS_INT_GROUP_MASK           0x00000004u
#define MPS_INT_DISABLED_SHIFT       3u
#define MPS_INT_DISABLED_MASK        0x00000008u
#define MPS_INT_INPUT_DONE_SHIFT     4u
#define MPS_INT_INPUT_DONE_MASK      0x00000010u
#define MPS_INT_OUTPUT_DONE_SHIFT    5u
#define MPS_INT_OUTPUT_DONE_MASK     0x00000020u
#define MPS_INT_WATCHDOG_SHIFT       6u
#define MPS_INT_WATCHDOG_MASK        0x00000040u
#define MPS_INT_ALL_MASK             0x0000007Fu

/* Port p enable, ACTIVE and DONE bits in the LO register for p < 32, else in
 * the HI register. A cleared enable deactivates the port in the next cycle. A
 * set enable of an inactive port takes effect once its DONE bit is 1, and a
 * second clear before then cancels it. */
#define MPS_ENABLE_OFFSET(lo, p)     ((lo) + ((unsigned)(p) >= 32u ? 4u : 0u))
#define MPS_ENABLE_SHIFT(p)          ((unsigned)(p) % 32u)
#define MPS_ENABLE_MASK(p)           (1u << MPS_ENABLE_SHIFT(p))

/* Output j of a group in the LO register for j < 32, else in the HI register */
#define MPS_GROUP_OFFSET(g, j)       (MPS_GROUP_BASE + MPS_GROUP_STRIDE * (unsigned)(g) + \
                                      ((unsigned)(j) >= 32u ? 4u : 0u))
#define MPS_GROUP_SHIFT(j)           ((unsigned)(j) % 32u)
#define MPS_GROUP_MASK(j)            (1u << MPS_GROUP_SHIFT(j))

/* Pause enable of output p: MPS_ENABLE_OFFSET(MPS_PAUSE_ENABLE_LO_OFFSET, p),
 * MPS_ENABLE_MASK(p). Reset 0, so pause is ignored until enabled. */

/* CLASS_LIMIT in cells, from bits [6:0] of a write. A value above
 * MPS_CLASS_LIMIT_MAX stores the maximum and 0 stores MPS_CLASS_LIMIT_MIN. */
#define MPS_CLASS_LIMIT_SHIFT        0u
#define MPS_CLASS_LIMIT_MASK         0x0000007Fu
#define MPS_CLASS_LIMIT_MIN          1u
#define MPS_CLASS_LIMIT_MAX          16u

/* WATCHDOG_SLOTS in slots, 0 turns the watchdog off */
#define MPS_WATCHDOG_SLOTS_SHIFT     0u
#define MPS_WATCHDOG_SLOTS_MASK      0x0000FFFFu

/* XOFF_THRESHOLD and XON_THRESHOLD in cells of the class at the input. They
 * reset to an eighth and a sixteenth of the cells per input. An
 * XOFF_THRESHOLD of 0 keeps XOFF of the class low. */
#define MPS_THRESHOLD_SHIFT          0u
#define MPS_THRESHOLD_MASK           0x000007FFu

/* Class c of port p in the flow control status words: PAUSE_STATUS (output
 * p paused, pause AND enable), XOFF_STATUS (XOFF of input p) and
 * WATCHDOG_STATUS (sticky, write 1 to clear). Every firing of a watchdog
 * sets INT_STATUS.WATCHDOG, also for a status bit that is set already. */
#define MPS_PFC_STATUS_WORD(p)       ((unsigned)(p) / 8u)
#define MPS_PFC_STATUS_SHIFT(p, c)   (4u * ((unsigned)(p) % 8u) + (unsigned)(c))
#define MPS_PFC_STATUS_MASK(p, c)    (1u << MPS_PFC_STATUS_SHIFT(p, c))

/* Marking of class c in MARK_ENABLE, reset 0, so nothing is marked until a
 * class is enabled. A decision in phase 7 of a slot takes the registers as
 * they are then, so clear the class enable before changing MIN, MAX and S of
 * the class in several writes. */
#define MPS_MARK_ENABLE_SHIFT(c)     ((unsigned)(c))
#define MPS_MARK_ENABLE_MASK(c)      (1u << MPS_MARK_ENABLE_SHIFT(c))
#define MPS_MARK_SEED_SHIFT          0u
#define MPS_MARK_SEED_MASK           0x0000FFFFu

/* MIN and MAX in cells of the queue depth (QUEUE_LIMITS) or of the class
 * depth at the input (CLASS_LIMITS), read back as written with no clamp. A
 * depth triggers at MAX and above, and from MIN with probability
 * (depth - MIN) x S / 65536. */
#define MPS_MARK_MIN_SHIFT           0u
#define MPS_MARK_MIN_MASK            0x000007FFu
#define MPS_MARK_MAX_SHIFT           16u
#define MPS_MARK_MAX_MASK            0x07FF0000u
#define MPS_MARK_SLOPE_SHIFT         0u
#define MPS_MARK_SLOPE_MASK          0x0000FFFFu

/* Level registers: BUF_CELLS and BUF_HWM hold up to the cells per input,
 * EGR_FIFO_HWM up to the 64 cells of the egress FIFO */
#define MPS_BUF_CELLS_MASK           0x000007FFu
#define MPS_EGR_FIFO_HWM_MASK        0x0000007Fu

/* RX_BYTES and TX_BYTES are 64 bits. Read LO first: it loads HI into the
 * counter's holding register, and HI then returns that register. A write of
 * either word clears all 64 bits. */

#endif /* MPS_REGS_H */
