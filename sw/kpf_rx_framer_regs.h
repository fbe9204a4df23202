/* Register map of the kpf_rx_framer receive group framer. */
#ifndef KPF_RX_FRAMER_REGS_H
#define KPF_RX_FRAMER_REGS_H

/* Offsets are in bytes from the block's APB base. */

/* GLOBAL */
#define KPF_ID                      0x000u
#define KPF_ID_VALUE                0x4B504652u
#define KPF_VERSION                 0x004u
#define KPF_VERSION_VALUE           0x00010000u
#define KPF_MARKER_ERR_MAX          0x010u
#define KPF_MARKER_ERR_MAX_MASK     0x0000007Fu
#define KPF_MARKER_ERR_MAX_RESET    3u
#define KPF_MARKER_ERR_MAX_LIMIT    120u
#define KPF_UNLOCK_MISSES           0x014u
#define KPF_UNLOCK_MISSES_MASK      0x0000000Fu
#define KPF_UNLOCK_MISSES_RESET     4u
#define KPF_DEC_LATENCY             0x018u
#define KPF_DEC_LATENCY_MASK        0x000000FFu
#define KPF_DEC_LATENCY_RESET       16u
#define KPF_DEC_LATENCY_MIN         1u
#define KPF_DEC_LATENCY_MAX         128u
#define KPF_DRAINING                0x01Cu
#define KPF_DRAINING_RESET          0x000000FFu
#define KPF_DRAIN_CYCLES            256u

/* INTERRUPTS */
#define KPF_IRQ_STATUS0             0x020u
#define KPF_IRQ_ENABLE0             0x024u
#define KPF_IRQ_STATUS1             0x028u
#define KPF_IRQ_ENABLE1             0x02Cu
#define KPF_IRQ_STATUS2             0x030u
#define KPF_IRQ_ENABLE2             0x034u
#define KPF_IRQ0_LANE_SKEW(g)       (1u << (g))
#define KPF_IRQ0_ALIGN(g)           (1u << (8u + (g)))
#define KPF_IRQ0_MAP_ERR(g)         (1u << (16u + (g)))
#define KPF_IRQ0_MEMBER_ERR(g)      (1u << (24u + (g)))
#define KPF_IRQ1_INST_SKEW(g)       (1u << (g))
#define KPF_IRQ1_DEC_ERR(g)         (1u << (8u + (g)))
#define KPF_IRQ1_LOF(s)             (1u << (16u + (s)))
#define KPF_IRQ1_LOM(s)             (1u << (24u + (s)))
#define KPF_IRQ2_LOCK_LOSS(l)       (1u << (l))

/* GROUPS, g = 0 to 7 */
#define KPF_GRP_CFG(g)              (0x100u + 16u * (g))
#define KPF_GRP_STATUS(g)           (0x104u + 16u * (g))
#define KPF_GRP_SKEW_CNT(g)         (0x108u + 16u * (g))
#define KPF_GRP_DEC_ERR_CNT(g)      (0x10Cu + 16u * (g))

#define KPF_GRP_CFG_EN              (1u << 0)
#define KPF_GRP_CFG_KIND_SHIFT      1u
#define KPF_GRP_CFG_KIND_MASK       (0x3u << 1)
#define KPF_GRP_CFG_NPHY_SHIFT      4u
#define KPF_GRP_CFG_NPHY_MASK       (0xFu << 4)
#define KPF_GRP_CFG_BASE_SHIFT      8u
#define KPF_GRP_CFG_BASE_MASK       (0x7u << 8)
#define KPF_GRP_CFG_M_SHIFT         16u
#define KPF_GRP_CFG_M_MASK          (0xFFu << 16)
#define KPF_GRP_CFG_GID_SHIFT       24u
#define KPF_GRP_CFG_GID_MASK        (0xFFu << 24)

#define KPF_KIND_100G               0u
#define KPF_KIND_200G               1u
#define KPF_KIND_400G               2u
#define KPF_KIND_800G               3u

#define KPF_GRP_CFG_VALUE(kind, nphy, base, m, gid)                           \
  ((((kind) & 0x3u) << KPF_GRP_CFG_KIND_SHIFT) |                             \
   (((nphy) & 0xFu) << KPF_GRP_CFG_NPHY_SHIFT) |                             \
   (((base) & 0x7u) << KPF_GRP_CFG_BASE_SHIFT) |                             \
   (((m) & 0xFFu) << KPF_GRP_CFG_M_SHIFT) |                                  \
   (((gid) & 0xFFu) << KPF_GRP_CFG_GID_SHIFT))

#define KPF_GRP_STATUS_STATE_MASK   0x3u
#define KPF_GRP_STATE_WAIT          0u
#define KPF_GRP_STATE_ARM           1u
#define KPF_GRP_STATE_FILL          2u
#define KPF_GRP_STATE_RUN           3u
#define KPF_GRP_STATUS_ALL_LOCKED   (1u << 4)
#define KPF_GRP_STATUS_COMMITTED    (1u << 5)
#define KPF_GRP_STATUS_MAP_ERR      (1u << 6)
#define KPF_GRP_STATUS_MEMBER_ERR   (1u << 7)
#define KPF_GRP_STATUS_ARMED_SHIFT  8u
#define KPF_GRP_STATUS_ARMED_MASK   (0xFFu << 8)
#define KPF_GRP_STATUS_RELEASED_SHIFT 16u
#define KPF_GRP_STATUS_RELEASED_MASK (0xFFu << 16)

/* LANES, l = 0 to 31 */
#define KPF_LANE_STATUS(l)          (0x200u + 4u * (l))
#define KPF_LANE_BITERR_CNT(l)      (0x280u + 4u * (l))
#define KPF_LANE_LOSS_CNT(l)        (0x300u + 4u * (l))

#define KPF_LANE_STATUS_LOCKED      (1u << 0)
#define KPF_LANE_STATUS_LANE_SHIFT  8u
#define KPF_LANE_STATUS_LANE_MASK   (0x1Fu << 8)
#define KPF_LANE_STATUS_PHASE_SHIFT 16u
#define KPF_LANE_STATUS_PHASE_MASK  (0xFu << 16)
#define KPF_LANE_STATUS_COUNT_SHIFT 24u
#define KPF_LANE_STATUS_COUNT_MASK  (0xFFu << 24)

/* SLOTS AND PORTS, s = 0 to 7 */
#define KPF_SLOT_STATUS(s)          (0x400u + 32u * (s))
#define KPF_SLOT_OH(s)              (0x404u + 32u * (s))
#define KPF_SLOT_RSVD(s)            (0x408u + 32u * (s))
#define KPF_SLOT_CRC_ERR_CNT(s)     (0x40Cu + 32u * (s))
#define KPF_PORT_ERR_BLK_CNT(s)     (0x410u + 32u * (s))
#define KPF_PORT_BLK_CNT(s)         (0x414u + 32u * (s))

#define KPF_SLOT_STATUS_IF          (1u << 0)
#define KPF_SLOT_STATUS_IM          (1u << 1)
#define KPF_SLOT_STATUS_LOF         (1u << 2)
#define KPF_SLOT_STATUS_LOM         (1u << 3)
#define KPF_SLOT_STATUS_MFAS_SHIFT  8u
#define KPF_SLOT_STATUS_MFAS_MASK   (0xFFu << 8)
#define KPF_SLOT_OH_MFAS_MASK       0xFFu
#define KPF_SLOT_OH_GID_SHIFT       8u
#define KPF_SLOT_OH_GID_MASK        (0xFFu << 8)
#define KPF_SLOT_OH_MID_SHIFT       16u
#define KPF_SLOT_OH_MID_MASK        (0xFFu << 16)
#define KPF_SLOT_OH_VALID           (1u << 31)

#endif /* KPF_RX_FRAMER_REGS_H */
