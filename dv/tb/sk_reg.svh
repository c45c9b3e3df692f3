// ---------------------------------------------------------------------------
// sk_reg.svh : register map taken from the C header
// ---------------------------------------------------------------------------
import "DPI-C" function longint sk_regs_value(input string name);
import "DPI-C" function int unsigned sk_regs_config(
  input int unsigned op,
  input int unsigned wfmt,
  input int unsigned relu,
  input int unsigned irq_on_done
);
import "DPI-C" function int unsigned sk_regs_size_hw(
  input int unsigned h,
  input int unsigned w
);
import "DPI-C" function int unsigned sk_regs_size_ck(
  input int unsigned c,
  input int unsigned k
);
import "DPI-C" function int unsigned sk_regs_addr_hi(
  input int unsigned in_hi,
  input int unsigned out_hi,
  input int unsigned wt_hi,
  input int unsigned par_hi
);

class sk_reg;
  // offsets
  static int unsigned id;
  static int unsigned build;
  static int unsigned ctrl;
  static int unsigned status;
  static int unsigned ring_base_lo;
  static int unsigned ring_base_hi;
  static int unsigned ring_size;
  static int unsigned ring_head;
  static int unsigned ring_tail;
  static int unsigned irq_status;
  static int unsigned irq_enable;
  static int unsigned timeout;
  static int unsigned corr_count;
  static int unsigned suspect;
  static int unsigned err_addr_lo;
  static int unsigned err_addr_hi;
  static int unsigned job_cycles;
  static int unsigned busy_cycles;
  static int unsigned job_count;
  static int unsigned errlog_status;
  static int unsigned errlog_data0;
  static int unsigned errlog_data1;
  static int unsigned errlog_pop;

  // fields
  static int unsigned id_value;
  static int unsigned ctrl_run;
  static int unsigned ctrl_abort;
  static int unsigned ctrl_restart;
  static int unsigned status_halted;
  static int unsigned status_result_shift;
  static int unsigned status_result_mask;
  static int unsigned irq_done;
  static int unsigned irq_error;
  static int unsigned timeout_reset;

  // job results
  static int unsigned result_ok;
  static int unsigned result_bad_op;
  static int unsigned result_bad_format;
  static int unsigned result_bad_size;
  static int unsigned result_bad_align;
  static int unsigned result_bad_stride;
  static int unsigned result_unsupported;
  static int unsigned result_bad_weights;
  static int unsigned result_desc_bus_error;

  // descriptor
  static int unsigned desc_bytes;
  static int unsigned desc_config;
  static int unsigned desc_size_hw;
  static int unsigned desc_size_ck;
  static int unsigned desc_in_addr;
  static int unsigned desc_out_addr;
  static int unsigned desc_wt_addr;
  static int unsigned desc_par_addr;
  static int unsigned desc_addr_hi;
  static int unsigned desc_in_pix_stride;
  static int unsigned desc_in_row_stride;
  static int unsigned desc_out_pix_stride;
  static int unsigned desc_out_row_stride;
  static int unsigned wfmt_dense;
  static int unsigned wfmt_sparse;
  static int unsigned dense3_block_bytes;
  static int unsigned dense1_block_bytes;
  static int unsigned param_bytes;

  static function int unsigned get(string name);
    longint value = sk_regs_value(name);
    if (value < 0) $fatal(1, "sk_regs.h has no %s", name);
    return int'(value);
  endfunction

  static function void load();
    id                    = get("SK_REG_ID");
    build                 = get("SK_REG_BUILD");
    ctrl                  = get("SK_REG_CTRL");
    status                = get("SK_REG_STATUS");
    ring_base_lo          = get("SK_REG_RING_BASE_LO");
    ring_base_hi          = get("SK_REG_RING_BASE_HI");
    ring_size             = get("SK_REG_RING_SIZE");
    ring_head             = get("SK_REG_RING_HEAD");
    ring_tail             = get("SK_REG_RING_TAIL");
    irq_status            = get("SK_REG_IRQ_STATUS");
    irq_enable            = get("SK_REG_IRQ_ENABLE");
    timeout               = get("SK_REG_TIMEOUT");
    corr_count            = get("SK_REG_CORR_COUNT");
    suspect               = get("SK_REG_SUSPECT");
    err_addr_lo           = get("SK_REG_ERR_ADDR_LO");
    err_addr_hi           = get("SK_REG_ERR_ADDR_HI");
    job_cycles            = get("SK_REG_JOB_CYCLES");
    busy_cycles           = get("SK_REG_BUSY_CYCLES");
    job_count             = get("SK_REG_JOB_COUNT");
    errlog_status         = get("SK_REG_ERRLOG_STATUS");
    errlog_data0          = get("SK_REG_ERRLOG_DATA0");
    errlog_data1          = get("SK_REG_ERRLOG_DATA1");
    errlog_pop            = get("SK_REG_ERRLOG_POP");

    id_value              = get("SK_ID_VALUE");
    ctrl_run              = get("SK_CTRL_RUN");
    ctrl_abort            = get("SK_CTRL_ABORT");
    ctrl_restart          = get("SK_CTRL_RESTART");
    status_halted         = get("SK_STATUS_HALTED");
    status_result_shift   = get("SK_STATUS_RESULT_SHIFT");
    status_result_mask    = get("SK_STATUS_RESULT_MASK");
    irq_done              = get("SK_IRQ_DONE");
    irq_error             = get("SK_IRQ_ERROR");
    timeout_reset         = get("SK_TIMEOUT_RESET");

    result_ok             = get("SK_RESULT_OK");
    result_bad_op         = get("SK_RESULT_BAD_OP");
    result_bad_format     = get("SK_RESULT_BAD_FORMAT");
    result_bad_size       = get("SK_RESULT_BAD_SIZE");
    result_bad_align      = get("SK_RESULT_BAD_ALIGN");
    result_bad_stride     = get("SK_RESULT_BAD_STRIDE");
    result_unsupported    = get("SK_RESULT_UNSUPPORTED");
    result_bad_weights    = get("SK_RESULT_BAD_WEIGHTS");
    result_desc_bus_error = get("SK_RESULT_DESC_BUS_ERROR");

    desc_bytes            = get("SK_DESC_BYTES");
    desc_config           = get("SK_DESC_CONFIG");
    desc_size_hw          = get("SK_DESC_SIZE_HW");
    desc_size_ck          = get("SK_DESC_SIZE_CK");
    desc_in_addr          = get("SK_DESC_IN_ADDR");
    desc_out_addr         = get("SK_DESC_OUT_ADDR");
    desc_wt_addr          = get("SK_DESC_WT_ADDR");
    desc_par_addr         = get("SK_DESC_PAR_ADDR");
    desc_addr_hi          = get("SK_DESC_ADDR_HI");
    desc_in_pix_stride    = get("SK_DESC_IN_PIX_STRIDE");
    desc_in_row_stride    = get("SK_DESC_IN_ROW_STRIDE");
    desc_out_pix_stride   = get("SK_DESC_OUT_PIX_STRIDE");
    desc_out_row_stride   = get("SK_DESC_OUT_ROW_STRIDE");
    wfmt_dense            = get("SK_WFMT_DENSE");
    wfmt_sparse           = get("SK_WFMT_SPARSE");
    dense3_block_bytes    = get("SK_DENSE3_BLOCK_BYTES");
    dense1_block_bytes    = get("SK_DENSE1_BLOCK_BYTES");
    param_bytes           = get("SK_PARAM_BYTES");
  endfunction

  static function int unsigned result_of(int unsigned status_word);
    return (status_word & status_result_mask) >> status_result_shift;
  endfunction
endclass
