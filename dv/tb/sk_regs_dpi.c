/* ---------------------------------------------------------------------------
 * sk_regs_dpi.c : register header values exported to the testbench
 * --------------------------------------------------------------------------- */
#include <stdint.h>
#include <string.h>

#include "sk_regs.h"

#ifdef __cplusplus
#define SK_DPI extern "C"
#else
#define SK_DPI
#endif

typedef struct {
  const char *name;
  uint32_t value;
} sk_regs_entry_t;

#define SK_ENTRY(symbol) {#symbol, (uint32_t)(symbol)}

static const sk_regs_entry_t sk_regs_table[] = {
    /* Register offsets */
    SK_ENTRY(SK_REG_ID),
    SK_ENTRY(SK_REG_BUILD),
    SK_ENTRY(SK_REG_CTRL),
    SK_ENTRY(SK_REG_STATUS),
    SK_ENTRY(SK_REG_RING_BASE_LO),
    SK_ENTRY(SK_REG_RING_BASE_HI),
    SK_ENTRY(SK_REG_RING_SIZE),
    SK_ENTRY(SK_REG_RING_HEAD),
    SK_ENTRY(SK_REG_RING_TAIL),
    SK_ENTRY(SK_REG_IRQ_STATUS),
    SK_ENTRY(SK_REG_IRQ_ENABLE),
    SK_ENTRY(SK_REG_TIMEOUT),
    SK_ENTRY(SK_REG_CORR_COUNT),
    SK_ENTRY(SK_REG_SUSPECT),
    SK_ENTRY(SK_REG_ERR_ADDR_LO),
    SK_ENTRY(SK_REG_ERR_ADDR_HI),
    SK_ENTRY(SK_REG_JOB_CYCLES),
    SK_ENTRY(SK_REG_BUSY_CYCLES),
    SK_ENTRY(SK_REG_JOB_COUNT),
    SK_ENTRY(SK_REG_ERRLOG_STATUS),
    SK_ENTRY(SK_REG_ERRLOG_DATA0),
    SK_ENTRY(SK_REG_ERRLOG_DATA1),
    SK_ENTRY(SK_REG_ERRLOG_POP),

    /* Register fields */
    SK_ENTRY(SK_ID_VALUE),
    SK_ENTRY(SK_CTRL_RUN),
    SK_ENTRY(SK_CTRL_ABORT),
    SK_ENTRY(SK_CTRL_RESTART),
    SK_ENTRY(SK_STATUS_BUSY),
    SK_ENTRY(SK_STATUS_HALTED),
    SK_ENTRY(SK_STATUS_BUS_BUSY),
    SK_ENTRY(SK_STATUS_RESULT_SHIFT),
    SK_ENTRY(SK_STATUS_RESULT_MASK),
    SK_ENTRY(SK_IRQ_DONE),
    SK_ENTRY(SK_IRQ_ERROR),
    SK_ENTRY(SK_SUSPECT_SOURCE_MASK),
    SK_ENTRY(SK_SUSPECT_VALID),
    SK_ENTRY(SK_ERRLOG_COUNT_MASK),
    SK_ENTRY(SK_ERRLOG_OVERFLOW),
    SK_ENTRY(SK_TIMEOUT_RESET),

    /* Job status codes */
    SK_ENTRY(SK_RESULT_OK),
    SK_ENTRY(SK_RESULT_BAD_OP),
    SK_ENTRY(SK_RESULT_BAD_FORMAT),
    SK_ENTRY(SK_RESULT_BAD_SIZE),
    SK_ENTRY(SK_RESULT_BAD_ALIGN),
    SK_ENTRY(SK_RESULT_BAD_STRIDE),
    SK_ENTRY(SK_RESULT_UNSUPPORTED),
    SK_ENTRY(SK_RESULT_BAD_WEIGHTS),
    SK_ENTRY(SK_RESULT_DESC_BUS_ERROR),
    SK_ENTRY(SK_RESULT_BUS_SLVERR),
    SK_ENTRY(SK_RESULT_BUS_DECERR),
    SK_ENTRY(SK_RESULT_TIMEOUT),
    SK_ENTRY(SK_RESULT_ABORTED),
    SK_ENTRY(SK_RESULT_FAULT),

    /* Descriptor */
    SK_ENTRY(SK_DESC_BYTES),
    SK_ENTRY(SK_DESC_WORDS),
    SK_ENTRY(SK_DESC_CONFIG),
    SK_ENTRY(SK_DESC_SIZE_HW),
    SK_ENTRY(SK_DESC_SIZE_CK),
    SK_ENTRY(SK_DESC_IN_ADDR),
    SK_ENTRY(SK_DESC_OUT_ADDR),
    SK_ENTRY(SK_DESC_WT_ADDR),
    SK_ENTRY(SK_DESC_PAR_ADDR),
    SK_ENTRY(SK_DESC_ADDR_HI),
    SK_ENTRY(SK_DESC_IN_PIX_STRIDE),
    SK_ENTRY(SK_DESC_IN_ROW_STRIDE),
    SK_ENTRY(SK_DESC_OUT_PIX_STRIDE),
    SK_ENTRY(SK_DESC_OUT_ROW_STRIDE),
    SK_ENTRY(SK_OP_CONV3_PAD0),
    SK_ENTRY(SK_OP_CONV3_PAD1),
    SK_ENTRY(SK_OP_CONV1),
    SK_ENTRY(SK_WFMT_DENSE),
    SK_ENTRY(SK_WFMT_SPARSE),
    SK_ENTRY(SK_CONFIG_RELU),
    SK_ENTRY(SK_CONFIG_IRQ_ON_DONE),

    /* DRAM formats */
    SK_ENTRY(SK_DENSE3_BLOCK_BYTES),
    SK_ENTRY(SK_DENSE1_BLOCK_BYTES),
    SK_ENTRY(SK_PARAM_BYTES),
};

/* Value of a header symbol by name, -1 when the header lacks it */
SK_DPI long long sk_regs_value(const char *name) {
  size_t i;

  for (i = 0; i < sizeof(sk_regs_table) / sizeof(sk_regs_table[0]); i++) {
    if (strcmp(sk_regs_table[i].name, name) == 0) {
      return (long long)sk_regs_table[i].value;
    }
  }
  return -1;
}

/* Descriptor word packing */
SK_DPI uint32_t sk_regs_config(uint32_t op, uint32_t wfmt, uint32_t relu,
                               uint32_t irq_on_done) {
  return SK_CONFIG_OP(op) | SK_CONFIG_WFMT(wfmt) |
         (relu ? SK_CONFIG_RELU : 0u) |
         (irq_on_done ? SK_CONFIG_IRQ_ON_DONE : 0u);
}

SK_DPI uint32_t sk_regs_size_hw(uint32_t h, uint32_t w) {
  return SK_SIZE_HW(h, w);
}

SK_DPI uint32_t sk_regs_size_ck(uint32_t c, uint32_t k) {
  return SK_SIZE_CK(c, k);
}

SK_DPI uint32_t sk_regs_addr_hi(uint32_t in, uint32_t out, uint32_t wt,
                                uint32_t par) {
  return SK_ADDR_HI(in, out, wt, par);
}
