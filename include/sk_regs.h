/* ------------------------------------------------------------------------
 * sk_regs.h : Skoll-CNN register map and descriptor layout
 * ------------------------------------------------------------------------ */
#ifndef SK_REGS_H
#define SK_REGS_H

/* ---------------------------------------------------------------- */
/* Register offsets                                                 */
/* ---------------------------------------------------------------- */
#define SK_REG_ID             0x000u
#define SK_REG_BUILD          0x004u
#define SK_REG_CTRL           0x008u
#define SK_REG_STATUS         0x00Cu
#define SK_REG_RING_BASE_LO   0x010u
#define SK_REG_RING_BASE_HI   0x014u
#define SK_REG_RING_SIZE      0x018u
#define SK_REG_RING_HEAD      0x01Cu
#define SK_REG_RING_TAIL      0x020u
#define SK_REG_IRQ_STATUS     0x024u
#define SK_REG_IRQ_ENABLE     0x028u
#define SK_REG_TIMEOUT        0x02Cu
#define SK_REG_CORR_COUNT     0x030u
#define SK_REG_SUSPECT        0x034u
#define SK_REG_ERR_ADDR_LO    0x038u
#define SK_REG_ERR_ADDR_HI    0x03Cu
#define SK_REG_JOB_CYCLES     0x040u
#define SK_REG_BUSY_CYCLES    0x044u
#define SK_REG_JOB_COUNT      0x048u
#define SK_REG_ERRLOG_STATUS  0x050u
#define SK_REG_ERRLOG_DATA0   0x054u
#define SK_REG_ERRLOG_DATA1   0x058u
#define SK_REG_ERRLOG_POP     0x05Cu

/* ---------------------------------------------------------------- */
/* Register fields                                                  */
/* ---------------------------------------------------------------- */
#define SK_ID_VALUE                0x534B0100u

#define SK_CTRL_RUN                (1u << 0)
#define SK_CTRL_ABORT              (1u << 1)
#define SK_CTRL_RESTART            (1u << 2)

#define SK_STATUS_BUSY             (1u << 0)
#define SK_STATUS_HALTED           (1u << 1)
#define SK_STATUS_BUS_BUSY         (1u << 2)
#define SK_STATUS_RESULT_SHIFT     8
#define SK_STATUS_RESULT_MASK      (0xFFu << SK_STATUS_RESULT_SHIFT)

#define SK_IRQ_DONE                (1u << 0)
#define SK_IRQ_ERROR               (1u << 1)

#define SK_SUSPECT_SOURCE_MASK     0x1Fu
#define SK_SUSPECT_VALID           (1u << 31)

#define SK_ERRLOG_COUNT_MASK       0xFFu
#define SK_ERRLOG_OVERFLOW         (1u << 8)

#define SK_ERRLOG_TILE_X(d0)       ((d0) & 0xFFFu)
#define SK_ERRLOG_TILE_Y(d0)       (((d0) >> 12) & 0xFFFu)
#define SK_ERRLOG_SOURCE(d0)       (((d0) >> 24) & 0x1Fu)
#define SK_ERRLOG_KIND(d0)         (((d0) >> 29) & 0x7u)

#define SK_BUILD_FORMATS(b)        ((b) & 0xFu)
#define SK_BUILD_OPS(b)            (((b) >> 4) & 0xFu)
#define SK_BUILD_ACT_LOG2(b)       (((b) >> 8) & 0xFFu)
#define SK_BUILD_WT_LOG2(b)        (((b) >> 16) & 0xFFu)
#define SK_BUILD_ARRAYS(b)         (((b) >> 24) & 0xFFu)

#define SK_TIMEOUT_RESET           0x00010000u

/* ---------------------------------------------------------------- */
/* Job status codes                                                 */
/* ---------------------------------------------------------------- */
#define SK_RESULT_OK               0x00u
#define SK_RESULT_BAD_OP           0x01u
#define SK_RESULT_BAD_FORMAT       0x02u
#define SK_RESULT_BAD_SIZE         0x03u
#define SK_RESULT_BAD_ALIGN        0x04u
#define SK_RESULT_BAD_STRIDE       0x05u
#define SK_RESULT_UNSUPPORTED      0x06u
#define SK_RESULT_BAD_WEIGHTS      0x07u
#define SK_RESULT_DESC_BUS_ERROR   0x10u
#define SK_RESULT_BUS_SLVERR       0x11u
#define SK_RESULT_BUS_DECERR       0x12u
#define SK_RESULT_TIMEOUT          0x13u
#define SK_RESULT_ABORTED          0x14u
#define SK_RESULT_FAULT            0x20u

/* ---------------------------------------------------------------- */
/* Descriptor                                                       */
/* ---------------------------------------------------------------- */
#define SK_DESC_BYTES              64u
#define SK_DESC_WORDS              16u

#define SK_DESC_CONFIG             0u
#define SK_DESC_SIZE_HW            1u
#define SK_DESC_SIZE_CK            2u
#define SK_DESC_IN_ADDR            3u
#define SK_DESC_OUT_ADDR           4u
#define SK_DESC_WT_ADDR            5u
#define SK_DESC_PAR_ADDR           6u
#define SK_DESC_ADDR_HI            7u
#define SK_DESC_IN_PIX_STRIDE      8u
#define SK_DESC_IN_ROW_STRIDE      9u
#define SK_DESC_OUT_PIX_STRIDE     10u
#define SK_DESC_OUT_ROW_STRIDE     11u

#define SK_OP_CONV3_PAD0           0u
#define SK_OP_CONV3_PAD1           1u
#define SK_OP_CONV1                2u

#define SK_WFMT_DENSE              0u
#define SK_WFMT_SPARSE             1u

#define SK_CONFIG_OP(op)           ((uint32_t)(op) & 0x3u)
#define SK_CONFIG_WFMT(f)          (((uint32_t)(f) & 0x3u) << 4)
#define SK_CONFIG_RELU             (1u << 8)
#define SK_CONFIG_IRQ_ON_DONE      (1u << 9)

#define SK_SIZE_HW(h, w)           (((uint32_t)(h) & 0x1FFFu) | (((uint32_t)(w) & 0x1FFFu) << 16))
#define SK_SIZE_CK(c, k)           (((uint32_t)(c) & 0xFFFu) | (((uint32_t)(k) & 0x1FFFu) << 16))
#define SK_ADDR_HI(in, out, wt, par) \
  (((uint32_t)(in) & 0xFFu) | (((uint32_t)(out) & 0xFFu) << 8) | \
   (((uint32_t)(wt) & 0xFFu) << 16) | (((uint32_t)(par) & 0xFFu) << 24))

/* ---------------------------------------------------------------- */
/* DRAM formats                                                     */
/* ---------------------------------------------------------------- */
#define SK_DENSE3_BLOCK_BYTES      576u
#define SK_DENSE1_BLOCK_BYTES      64u
#define SK_PARAM_BYTES             16u

#endif
