#ifndef KPF_PC_DECODER_REGS_H
#define KPF_PC_DECODER_REGS_H

/* Offsets are in bytes from the block's APB base. Registers not listed
   with a reset value reset to zero. Counters saturate at 0xFFFFFFFF and
   clear on read. */

/* IDENTIFICATION */
#define KPF_PCD_ID                        0x000u
#define KPF_PCD_ID_VALUE                  0x4B504344u
#define KPF_PCD_VERSION                   0x004u
#define KPF_PCD_VERSION_VALUE             0x00010000u
#define KPF_PCD_VERSION_MAJOR_SHIFT       16u
#define KPF_PCD_VERSION_MAJOR_MASK        (0xFFFFu << 16)
#define KPF_PCD_VERSION_MINOR_MASK        0x0000FFFFu

/* CONTROL AND STATUS */
#define KPF_PCD_CTRL                      0x008u
#define KPF_PCD_CTRL_EN                   (1u << 0)
#define KPF_PCD_STATUS                    0x00Cu
#define KPF_PCD_STATUS_RECEIVING          (1u << 0)
#define KPF_PCD_STATUS_BUSY               (1u << 1)

/* DECODING TABLES, m = 0 to 7 */
#define KPF_PCD_ALPHA                     0x010u
#define KPF_PCD_ALPHA_RESET               0x87654320u
#define KPF_PCD_BETA                      0x014u
#define KPF_PCD_BETA_RESET                0xFEDCA864u
#define KPF_PCD_TABLE_SHIFT(m)            (4u * (m))
#define KPF_PCD_TABLE_MASK(m)             (0xFu << (4u * (m)))
#define KPF_PCD_HALF_ITERATIONS           8u

/* CODE, which reads r (7 at the shipped size) */
#define KPF_PCD_CODE                      0x018u
#define KPF_PCD_CODE_R_MASK               0x0000000Fu

/* INTERRUPTS */
#define KPF_PCD_IRQ_STATUS                0x020u
#define KPF_PCD_IRQ_ENABLE                0x024u
#define KPF_PCD_IRQ_MASK                  0x00000003u
#define KPF_PCD_IRQ_UNCORR                (1u << 0)
#define KPF_PCD_IRQ_PROTO                 (1u << 1)

/* COUNTERS */
#define KPF_PCD_BLOCKS                    0x030u
#define KPF_PCD_UNCORR_BLOCKS             0x034u
#define KPF_PCD_CORRECTED_BITS            0x038u
#define KPF_PCD_PROTO_ERRORS              0x03Cu

#endif /* KPF_PC_DECODER_REGS_H */
