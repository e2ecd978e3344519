/* Ribadeo-HTM registers */

#ifndef RBH_REGS_H
#define RBH_REGS_H

/* Global registers */
#define RBH_ID                      0x000u
#define RBH_CTRL                    0x004u
#define RBH_STATUS                  0x008u
#define RBH_ERR                     0x00Cu
#define RBH_SEED0                   0x010u
#define RBH_SEED1                   0x014u

/* Per-hart registers */
#define RBH_HART_BASE               0x040u
#define RBH_HART_STRIDE             0x020u
#define RBH_HART(h)                 (RBH_HART_BASE + RBH_HART_STRIDE * (unsigned)(h))
#define RBH_ABORT_CAUSE(h)          (RBH_HART(h) + 0x00u)
#define RBH_ABORT_ADDR_LO(h)        (RBH_HART(h) + 0x04u)
#define RBH_ABORT_ADDR_HI(h)        (RBH_HART(h) + 0x08u)
#define RBH_ABORT_COUNT(h)          (RBH_HART(h) + 0x0Cu)
#define RBH_COMMIT_COUNT(h)         (RBH_HART(h) + 0x10u)

/* ID */
#define RBH_ID_MAGIC_SHIFT          8u
#define RBH_ID_MAGIC_MASK           0xFFFFFF00u
#define RBH_ID_MAGIC                0x524248u
#define RBH_ID_VERSION_SHIFT        4u
#define RBH_ID_VERSION_MASK         0x000000F0u
#define RBH_ID_VERSION              1u
#define RBH_ID_HARTS_SHIFT          0u
#define RBH_ID_HARTS_MASK           0x0000000Fu
#define RBH_ID_RESET_ST             0x52424811u
#define RBH_ID_RESET_SMT2           0x52424812u

/* CTRL */
#define RBH_CTRL_TM_EN(h)           (1u << (unsigned)(h))
#define RBH_CTRL_TM_EN_MASK         0x00000003u
#define RBH_CTRL_IRQ_EN_SHIFT       8u
#define RBH_CTRL_IRQ_EN             (1u << RBH_CTRL_IRQ_EN_SHIFT)
#define RBH_CTRL_RESET_ST           0x00000001u
#define RBH_CTRL_RESET_SMT2         0x00000003u

/* STATUS */
#define RBH_STATUS_ACTIVE(h)        (1u << (unsigned)(h))
#define RBH_STATUS_ABORTED_SHIFT    4u
#define RBH_STATUS_ABORTED(h)       (1u << (RBH_STATUS_ABORTED_SHIFT + (unsigned)(h)))
#define RBH_STATUS_RESET            0x00000000u

/* ERR, write 1 to clear */
#define RBH_ERR_DAT_IN              (1u << 0)
#define RBH_ERR_RSP_IN              (1u << 1)
#define RBH_ERR_SNP_COMPACK         (1u << 2)
#define RBH_ERR_MASK                0x00000007u
#define RBH_ERR_RESET               0x00000000u

/* SEED0, SEED1 */
#define RBH_SEED0_RESET             0x9E3779B9u
#define RBH_SEED1_RESET             0x7F4A7C15u

/* ABORT_CAUSE */
#define RBH_ABORT_CAUSE_SHIFT       0u
#define RBH_ABORT_CAUSE_MASK        0x00000007u
#define RBH_ABORT_CODE_SHIFT        8u
#define RBH_ABORT_CODE_MASK         0x0000FF00u

/* ABORT_ADDR_LO holds byte address bits 31:0, ABORT_ADDR_HI bits 43:32 */
#define RBH_ABORT_ADDR_LO_MASK      0xFFFFFFC0u
#define RBH_ABORT_ADDR_HI_MASK      0x00000FFFu

/* Abort causes */
#define RBH_CAUSE_NONE              0u
#define RBH_CAUSE_CONFLICT          1u
#define RBH_CAUSE_CAPACITY          2u
#define RBH_CAUSE_UNCACHE           3u
#define RBH_CAUSE_INTERRUPT         4u
#define RBH_CAUSE_NESTING           5u
#define RBH_CAUSE_EXPLICIT          6u

/* Per-hart registers reset to zero */
#define RBH_HART_REG_RESET          0x00000000u

#endif /* RBH_REGS_H */
