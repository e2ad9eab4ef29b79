/* Gavotte-CC register map as seen over APB (32-bit registers, byte offsets) */
#ifndef GV_CC_REGS_H
#define GV_CC_REGS_H

/* Identification */
#define GV_ID                    0x000u
#define GV_ID_VALUE              0x47564343u

#define GV_BUILD                 0x004u
#define GV_BUILD_QPN_WIDTH_SHIFT 0u
#define GV_BUILD_QPN_WIDTH_MASK  0x0000001Fu
#define GV_BUILD_LARGE_SHIFT     8u
#define GV_BUILD_LARGE_MASK      0x00000100u
#define GV_BUILD_LINE_BITS_SHIFT 16u
#define GV_BUILD_LINE_BITS_MASK  0x00FF0000u

/* Control and status */
#define GV_CTRL                  0x008u
#define GV_CTRL_ENABLE_SHIFT     0u
#define GV_CTRL_ENABLE_MASK      0x00000001u
#define GV_CTRL_RESET            0x00000000u

#define GV_STATUS                0x00Cu
#define GV_STATUS_INIT_BUSY_SHIFT    0u
#define GV_STATUS_INIT_BUSY_MASK     0x00000001u
#define GV_STATUS_FATAL_SHIFT        1u
#define GV_STATUS_FATAL_MASK         0x00000002u
#define GV_STATUS_CMD_BUSY_SHIFT     2u
#define GV_STATUS_CMD_BUSY_MASK      0x00000004u
#define GV_STATUS_QP_VALID_ANY_SHIFT 3u
#define GV_STATUS_QP_VALID_ANY_MASK  0x00000008u
#define GV_STATUS_SCRUB_BUSY_SHIFT   4u
#define GV_STATUS_SCRUB_BUSY_MASK    0x00000010u
#define GV_STATUS_SWEEP_LATE_SHIFT   5u
#define GV_STATUS_SWEEP_LATE_MASK    0x00000020u

/* Interrupts (IRQ_STATUS is write-one-to-clear) */
#define GV_IRQ_STATUS            0x010u
#define GV_IRQ_ENABLE            0x014u
#define GV_IRQ_FATAL_SHIFT       0u
#define GV_IRQ_FATAL_MASK        0x00000001u
#define GV_IRQ_CMD_DONE_SHIFT    1u
#define GV_IRQ_CMD_DONE_MASK     0x00000002u
#define GV_IRQ_SWEEP_LATE_SHIFT  2u
#define GV_IRQ_SWEEP_LATE_MASK   0x00000004u
#define GV_IRQ_STATUS_RESET      0x00000000u
#define GV_IRQ_ENABLE_RESET      0x00000000u

/* Fatal error capture */
#define GV_ERR_ADDR_LO           0x018u
#define GV_ERR_ADDR_HI           0x01Cu
#define GV_ERR_ADDR_HI_MASK      0x000000FFu
#define GV_ERR_INFO              0x020u
#define GV_ERR_INFO_QPN_SHIFT    0u
#define GV_ERR_INFO_QPN_MASK     0x0003FFFFu
#define GV_ERR_INFO_WRITE_SHIFT  24u
#define GV_ERR_INFO_WRITE_MASK   0x01000000u
#define GV_ERR_INFO_RESP_SHIFT   25u
#define GV_ERR_INFO_RESP_MASK    0x06000000u

/* Static configuration: writes fail while a QP is valid or a command is busy */
#define GV_TB_SHIFT              0x040u
#define GV_TB_SHIFT_MASK         0x0000000Fu
#define GV_TB_SHIFT_RESET        4u
#define GV_TB_SHIFT_MAX          10u

#define GV_TIMER                 0x044u
#define GV_TIMER_MASK            0x0000FFFFu
#define GV_TIMER_RESET           64u

#define GV_ALPHA_GAIN            0x048u
#define GV_ALPHA_GAIN_MASK       0x0000000Fu
#define GV_ALPHA_GAIN_RESET      4u
#define GV_ALPHA_GAIN_MAX        10u

#define GV_STAGE_F               0x04Cu
#define GV_STAGE_F_MASK          0x000003FFu
#define GV_STAGE_F_RESET         5u

#define GV_RATE_AI               0x050u
#define GV_RATE_AI_RESET         0x00400u
#define GV_RATE_HAI              0x054u
#define GV_RATE_HAI_RESET        0x01000u
#define GV_RATE_MIN              0x058u
#define GV_RATE_MIN_RESET        0x00100u
#define GV_RATE_MAX              0x05Cu
#define GV_RATE_MAX_RESET        0xFFFFFu
#define GV_RATE_MASK             0x000FFFFFu

#define GV_QP_COUNT              0x060u
#define GV_QP_COUNT_MASK         0x0007FFFFu
#define GV_QP_COUNT_RESET_LARGE  0x40000u
#define GV_QP_COUNT_RESET_SMALL  0x04000u

#define GV_CTX_BASE_LO           0x064u
#define GV_CTX_BASE_LO_MASK      0xFFFFFFE0u
#define GV_CTX_BASE_HI           0x068u
#define GV_CTX_BASE_HI_MASK      0x000000FFu
#define GV_CTX_BASE_RESET        0x00000000u
#define GV_CTX_SLOT_BYTES        32u

/* Dynamic configuration */
#define GV_NP_INTERVAL           0x080u
#define GV_NP_INTERVAL_MASK      0x0000FFFFu
#define GV_NP_INTERVAL_RESET     32u
#define GV_NP_INTERVAL_MAX       4096u

#define GV_HOLDOFF               0x084u
#define GV_HOLDOFF_MASK          0x0000FFFFu
#define GV_HOLDOFF_RESET         16u

#define GV_RATE_INIT             0x088u
#define GV_RATE_INIT_RESET       0xFFFFFu

#define GV_ALPHA_INIT            0x08Cu
#define GV_ALPHA_INIT_MASK       0x000003FFu
#define GV_ALPHA_INIT_RESET      1023u

#define GV_BYTE_THRESH           0x090u
#define GV_BYTE_THRESH_MASK      0x00FFFFFFu
#define GV_BYTE_THRESH_RESET     0x100000u

#define GV_TPB                   0x094u
#define GV_TPB_RESET_LARGE       12583u
#define GV_TPB_RESET_SMALL       50332u

#define GV_SLACK                 0x098u
#define GV_SLACK_MASK            0x0000FFFFu
#define GV_SLACK_RESET           0u
#define GV_SLACK_LIMIT           4096u

#define GV_GRANT_BYTES           0x09Cu
#define GV_GRANT_BYTES_MASK      0x0000FFFFu
#define GV_GRANT_BYTES_RESET     4096u

#define GV_ALLOW_MIN             0x0A0u
#define GV_ALLOW_MIN_MASK        0x0000FFFFu
#define GV_ALLOW_MIN_RESET       64u

#define GV_CNP_TC                0x0A4u
#define GV_CNP_TC_MASK           0x00000007u
#define GV_CNP_TC_RESET          7u

#define GV_SWEEP_INTERVAL        0x0A8u
#define GV_SWEEP_INTERVAL_MASK   0x00FFFFFFu
#define GV_SWEEP_INTERVAL_RESET  96u
#define GV_SWEEP_INTERVAL_MIN    96u

/* Per traffic class, tc 0 to 7 */
#define GV_TC_COUNT              8u
#define GV_QUANTUM(tc)           (0x0C0u + 4u * (unsigned)(tc))
#define GV_QUANTUM_MASK          0x0000FFFFu
#define GV_QUANTUM_RESET         4096u
#define GV_NODE_QUOTA(tc)        (0x0E0u + 4u * (unsigned)(tc))
#define GV_NODE_QUOTA_MASK       0x00001FFFu
#define GV_NODE_QUOTA_RESET_LARGE 4096u
#define GV_NODE_QUOTA_RESET_SMALL 1024u

/* Event counters: read-only, 32-bit, wrapping, cleared by reset */
#define GV_CE_RX                 0x100u
#define GV_CNP_SENT              0x104u
#define GV_CE_SUPP_INTERVAL      0x108u
#define GV_CE_SUPP_FULL          0x10Cu
#define GV_CE_SUPP_INVALID       0x110u
#define GV_CNP_RX                0x114u
#define GV_CNP_HANDLED           0x118u
#define GV_CNP_IGN_INVALID       0x11Cu
#define GV_CNP_IGN_HOLDOFF       0x120u
#define GV_RX_RANGE_DROP         0x124u
#define GV_RX_OTHER              0x128u
#define GV_DOORBELLS             0x12Cu
#define GV_DB_MERGED             0x130u
#define GV_DB_RETURNED           0x134u
#define GV_DB_INVALID            0x138u
#define GV_GRANTS                0x13Cu
#define GV_COMPLETIONS           0x140u
#define GV_CPL_STRAY             0x144u
#define GV_CACHE_HITS            0x148u
#define GV_CACHE_MISSES          0x14Cu
#define GV_EVICTIONS             0x150u
#define GV_SWEEP_VISITS          0x154u
#define GV_COUNTER_COUNT         22u

/* Commands */
#define GV_CMD_QPN               0x200u
#define GV_CMD_QPN_MASK          0x0003FFFFu

#define GV_CMD_ARG               0x204u
#define GV_CMD_ARG_TC_SHIFT      0u
#define GV_CMD_ARG_TC_MASK       0x00000007u
#define GV_CMD_ARG_SET_TC_SHIFT  8u
#define GV_CMD_ARG_SET_TC_MASK   0x00000100u
#define GV_CMD_ARG_SET_RATE_SHIFT 9u
#define GV_CMD_ARG_SET_RATE_MASK 0x00000200u

#define GV_CMD_RATE              0x208u
#define GV_CMD_RATE_MASK         0x000FFFFFu

#define GV_CMD                   0x20Cu
#define GV_CMD_OP_MASK           0x00000007u
#define GV_CMD_OP_CREATE         1u
#define GV_CMD_OP_MODIFY         2u
#define GV_CMD_OP_DESTROY        3u
#define GV_CMD_OP_READ           4u
#define GV_CMD_OP_SCRUB          5u

#define GV_CMD_STATUS            0x210u
#define GV_CMD_STATUS_BUSY_SHIFT 0u
#define GV_CMD_STATUS_BUSY_MASK  0x00000001u
#define GV_CMD_STATUS_DONE_SHIFT 1u
#define GV_CMD_STATUS_DONE_MASK  0x00000002u
#define GV_CMD_STATUS_ERR_SHIFT  4u
#define GV_CMD_STATUS_ERR_MASK   0x000000F0u

#define GV_CMD_ERR_OK            0u
#define GV_CMD_ERR_RANGE         1u
#define GV_CMD_ERR_INVAL         2u
#define GV_CMD_ERR_EXISTS        3u
#define GV_CMD_ERR_ARG           4u
#define GV_CMD_ERR_STATE         5u
#define GV_CMD_ERR_FATAL         6u

/* Context of the last read, bits 31:0 in CMD_DATA0 up to 158:128 in CMD_DATA4 */
#define GV_CMD_DATA(n)           (0x220u + 4u * (unsigned)(n))
#define GV_CMD_DATA_COUNT        5u

#define GV_CMD_STAMP             0x234u
#define GV_CMD_STAMP_TICK_SHIFT  16u
#define GV_CMD_STAMP_TICK_MASK   0xFFFF0000u
#define GV_CMD_STAMP_FRAC_MASK   0x0000FFFFu

#endif /* GV_CC_REGS_H */
