#ifndef KPF_TX_FRAMER_REGS_H
#define KPF_TX_FRAMER_REGS_H

/* Offsets are in bytes from the block's APB base. Registers not listed
   with a reset value reset to zero. */

/* GLOBAL */
#define KPF_TX_ID                      0x000u
#define KPF_TX_ID_VALUE                0x4B504654u
#define KPF_TX_VERSION                 0x004u
#define KPF_TX_VERSION_VALUE           0x00010000u
#define KPF_TX_VERSION_MAJOR_SHIFT     16u
#define KPF_TX_VERSION_MAJOR_MASK      (0xFFFFu << 16)
#define KPF_TX_VERSION_MINOR_MASK      0x0000FFFFu
#define KPF_TX_DRAINING                0x01Cu
#define KPF_TX_DRAINING_MASK           0x000000FFu
#define KPF_TX_DRAINING_RESET          0x000000FFu
#define KPF_TX_DRAIN_CYCLES            256u

/* INTERRUPTS */
#define KPF_TX_IRQ_STATUS              0x020u
#define KPF_TX_IRQ_ENABLE              0x024u
#define KPF_TX_IRQ_MASK                0x00FFFFFFu
#define KPF_TX_IRQ_UNDERRUN(s)         (1u << (s))
#define KPF_TX_IRQ_MISMATCH(g)         (1u << (8u + (g)))
#define KPF_TX_IRQ_SLIP(g)             (1u << (16u + (g)))

/* GROUPS, g = 0 to 7 */
#define KPF_TX_GRP_CFG(g)              (0x100u + 16u * (g))
#define KPF_TX_GRP_STATUS(g)           (0x104u + 16u * (g))
#define KPF_TX_GRP_MISMATCH_CNT(g)     (0x108u + 16u * (g))
#define KPF_TX_GRP_SLIP_CNT(g)         (0x10Cu + 16u * (g))

#define KPF_TX_GRP_CFG_EN              (1u << 0)
#define KPF_TX_GRP_CFG_KIND_SHIFT      1u
#define KPF_TX_GRP_CFG_KIND_MASK       (0x3u << 1)
#define KPF_TX_GRP_CFG_NPHY_SHIFT      4u
#define KPF_TX_GRP_CFG_NPHY_MASK       (0xFu << 4)
#define KPF_TX_GRP_CFG_BASE_SHIFT      8u
#define KPF_TX_GRP_CFG_BASE_MASK       (0x7u << 8)
#define KPF_TX_GRP_CFG_M_SHIFT         16u
#define KPF_TX_GRP_CFG_M_MASK          (0xFFu << 16)
#define KPF_TX_GRP_CFG_GID_SHIFT       24u
#define KPF_TX_GRP_CFG_GID_MASK        (0xFFu << 24)
#define KPF_TX_GRP_CFG_NPHY_MIN        1u
#define KPF_TX_GRP_CFG_NPHY_MAX        8u
#define KPF_TX_GRP_CFG_M_MIN           4u

#define KPF_TX_KIND_100G               0u
#define KPF_TX_KIND_200G               1u
#define KPF_TX_KIND_400G               2u
#define KPF_TX_KIND_800G               3u

#define KPF_TX_GRP_CFG_VALUE(kind, nphy, base, m, gid)                        \
  ((((kind) & 0x3u) << KPF_TX_GRP_CFG_KIND_SHIFT) |                          \
   (((nphy) & 0xFu) << KPF_TX_GRP_CFG_NPHY_SHIFT) |                          \
   (((base) & 0x7u) << KPF_TX_GRP_CFG_BASE_SHIFT) |                          \
   (((m) & 0xFFu) << KPF_TX_GRP_CFG_M_SHIFT) |                               \
   (((gid) & 0xFFu) << KPF_TX_GRP_CFG_GID_SHIFT))

#define KPF_TX_GRP_STATUS_RUNNING      (1u << 0)
#define KPF_TX_GRP_STATUS_SLIP         (1u << 1)

/* SLOTS, s = 0 to 7 */
#define KPF_TX_SLOT_STATUS(s)          (0x400u + 32u * (s))
#define KPF_TX_SLOT_MID(s)             (0x404u + 32u * (s))
#define KPF_TX_SLOT_DIAG(s)            (0x408u + 32u * (s))
#define KPF_TX_SLOT_BLK_CNT(s)         (0x40Cu + 32u * (s))
#define KPF_TX_SLOT_OH_CNT(s)          (0x410u + 32u * (s))
#define KPF_TX_SLOT_UNDERRUN_CNT(s)    (0x414u + 32u * (s))

#define KPF_TX_SLOT_STATUS_RUNNING     (1u << 0)
#define KPF_TX_SLOT_STATUS_OH_SENT     (1u << 1)
#define KPF_TX_SLOT_STATUS_LEVEL_SHIFT 4u
#define KPF_TX_SLOT_STATUS_LEVEL_MASK  (0x7u << 4)
#define KPF_TX_SLOT_STATUS_MFAS_SHIFT  8u
#define KPF_TX_SLOT_STATUS_MFAS_MASK   (0xFFu << 8)
#define KPF_TX_SLOT_MID_MASK           0xFFu
#define KPF_TX_SLOT_MID_OVERRIDE       (1u << 8)
#define KPF_TX_FIFO_DEPTH              4u

#endif /* KPF_TX_FRAMER_REGS_H */
