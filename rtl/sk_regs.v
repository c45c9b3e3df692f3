// ---------------------------------------------------------------------------
// sk_regs.v : registers, descriptor ring, job hand-off and error log
// ---------------------------------------------------------------------------
module sk_regs (
    clk,
    rst,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    desc_rsp_valid,
    desc_rsp_data,
    desc_rsp_err,
    timeout_cycles,
    bus_busy,
    job_valid,
    job_ready,
    job_desc,
    job_abort,
    done_valid,
    done_status,
    done_err_addr,
    done_suspect_valid,
    done_suspect_src,
    log_valid,
    log_tile_y,
    log_tile_x,
    log_src,
    log_kind,
    log_syndrome,
    busy_pulse,
    corr_inc
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SPARSE = 0;

  localparam integer WORD_AW = SK_AXIL_AW - 2;
  localparam integer STRB_W = SK_AXIL_DW / 8;
  localparam integer LOG_DEPTH = 16;
  localparam integer LOG_PW = 4;
  localparam integer LOG_W = 2 * SK_TILE_W + SK_SRC_W + SK_KIND_W + 32;

  input wire clk;
  input wire rst;

  // AXI4-Lite subordinate
  input wire [SK_AXIL_AW-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [SK_AXIL_DW-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [SK_AXIL_AW-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [SK_AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire irq;

  // Descriptor fetch
  output wire desc_req_valid;
  input wire desc_req_ready;
  output wire [SK_ADDR_W-1:0] desc_req_addr;
  input wire desc_rsp_valid;
  input wire [SK_DESC_W-1:0] desc_rsp_data;
  input wire desc_rsp_err;
  output wire [31:0] timeout_cycles;
  input wire bus_busy;

  // Sequencer
  output wire job_valid;
  input wire job_ready;
  output wire [SK_DESC_W-1:0] job_desc;
  output wire job_abort;
  input wire done_valid;
  input wire [7:0] done_status;
  input wire [SK_ADDR_W-1:0] done_err_addr;
  input wire done_suspect_valid;
  input wire [SK_SRC_W-1:0] done_suspect_src;
  input wire log_valid;
  input wire [SK_TILE_W-1:0] log_tile_y;
  input wire [SK_TILE_W-1:0] log_tile_x;
  input wire [SK_SRC_W-1:0] log_src;
  input wire [SK_KIND_W-1:0] log_kind;
  input wire [31:0] log_syndrome;
  input wire busy_pulse;
  input wire [4:0] corr_inc;

  // =========================================================================
  // Register offsets (word address)
  // =========================================================================
  localparam [WORD_AW-1:0] REG_ID = 10'h000;
  localparam [WORD_AW-1:0] REG_BUILD = 10'h001;
  localparam [WORD_AW-1:0] REG_CTRL = 10'h002;
  localparam [WORD_AW-1:0] REG_STATUS = 10'h003;
  localparam [WORD_AW-1:0] REG_RING_BASE_LO = 10'h004;
  localparam [WORD_AW-1:0] REG_RING_BASE_HI = 10'h005;
  localparam [WORD_AW-1:0] REG_RING_SIZE = 10'h006;
  localparam [WORD_AW-1:0] REG_RING_HEAD = 10'h007;
  localparam [WORD_AW-1:0] REG_RING_TAIL = 10'h008;
  localparam [WORD_AW-1:0] REG_IRQ_STATUS = 10'h009;
  localparam [WORD_AW-1:0] REG_IRQ_ENABLE = 10'h00A;
  localparam [WORD_AW-1:0] REG_TIMEOUT = 10'h00B;
  localparam [WORD_AW-1:0] REG_CORR_COUNT = 10'h00C;
  localparam [WORD_AW-1:0] REG_SUSPECT = 10'h00D;
  localparam [WORD_AW-1:0] REG_ERR_ADDR_LO = 10'h00E;
  localparam [WORD_AW-1:0] REG_ERR_ADDR_HI = 10'h00F;
  localparam [WORD_AW-1:0] REG_JOB_CYCLES = 10'h010;
  localparam [WORD_AW-1:0] REG_BUSY_CYCLES = 10'h011;
  localparam [WORD_AW-1:0] REG_JOB_COUNT = 10'h012;
  localparam [WORD_AW-1:0] REG_ERRLOG_STATUS = 10'h014;
  localparam [WORD_AW-1:0] REG_ERRLOG_DATA0 = 10'h015;
  localparam [WORD_AW-1:0] REG_ERRLOG_DATA1 = 10'h016;
  localparam [WORD_AW-1:0] REG_ERRLOG_POP = 10'h017;

  localparam [31:0] ID_VALUE = 32'h534B_0100;
  localparam [31:0] TIMEOUT_RESET = 32'h0001_0000;
  localparam [3:0] BUILD_FORMATS = (SPARSE != 0) ? 4'b0011 : 4'b0001;
  localparam [3:0] BUILD_OPS = 4'b0111;
  localparam [7:0] BUILD_ACT_LOG2 = SK_ACT_AW[7:0];
  localparam [7:0] BUILD_WT_LOG2 = SK_WT_AW[7:0];
  localparam [7:0] BUILD_ARRAYS = SK_NARR[7:0];
  localparam [31:0] BUILD_VALUE = {
    BUILD_ARRAYS, BUILD_WT_LOG2, BUILD_ACT_LOG2, BUILD_OPS, BUILD_FORMATS
  };

  // =========================================================================
  // Job states
  // =========================================================================
  localparam [2:0] ST_IDLE = 3'd0;  // queue stopped or empty
  localparam [2:0] ST_FETCH = 3'd1;  // descriptor request offered
  localparam [2:0] ST_WAIT = 3'd2;  // descriptor read in flight
  localparam [2:0] ST_CHECK = 3'd3;  // descriptor checks
  localparam [2:0] ST_HAND = 3'd4;  // job offered to the sequencer
  localparam [2:0] ST_RUN = 3'd5;  // sequencer owns the job

  // =========================================================================
  // AXI4-Lite
  // =========================================================================
  wire                  wr_valid;
  wire [   WORD_AW-1:0] wr_addr;
  wire [SK_AXIL_DW-1:0] wr_data;
  wire [    STRB_W-1:0] wr_strb;
  wire [   WORD_AW-1:0] rd_addr;
  reg  [SK_AXIL_DW-1:0] rd_data;

  sk_regs_axil u_axil (
      .clk           (clk),
      .rst           (rst),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data)
  );

  // Byte lanes of the write
  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] wr_bits = wr_data & wr_mask;

  wire        wr_ctrl = wr_valid & (wr_addr == REG_CTRL);
  wire        wr_base_lo = wr_valid & (wr_addr == REG_RING_BASE_LO);
  wire        wr_base_hi = wr_valid & (wr_addr == REG_RING_BASE_HI);
  wire        wr_size = wr_valid & (wr_addr == REG_RING_SIZE);
  wire        wr_tail = wr_valid & (wr_addr == REG_RING_TAIL);
  wire        wr_irq_status = wr_valid & (wr_addr == REG_IRQ_STATUS);
  wire        wr_irq_enable = wr_valid & (wr_addr == REG_IRQ_ENABLE);
  wire        wr_timeout = wr_valid & (wr_addr == REG_TIMEOUT);
  wire        wr_corr = wr_valid & (wr_addr == REG_CORR_COUNT) & (|wr_strb);
  wire        wr_log_status = wr_valid & (wr_addr == REG_ERRLOG_STATUS);
  wire        wr_log_pop = wr_valid & (wr_addr == REG_ERRLOG_POP) & (|wr_strb);

  wire        ctrl_abort = wr_ctrl & wr_bits[1];
  wire        ctrl_restart = wr_ctrl & wr_bits[2];

  // =========================================================================
  // Software registers
  // =========================================================================
  reg         run_reg;
  reg  [39:6] ring_base_reg;
  reg  [31:0] ring_size_reg;
  reg  [31:0] ring_tail_reg;
  reg  [ 1:0] irq_enable_reg;
  reg  [31:0] timeout_reg;

  always @(posedge clk) begin
    if (rst) begin
      run_reg        <= 1'b0;
      ring_base_reg  <= 34'd0;
      ring_size_reg  <= 32'd0;
      ring_tail_reg  <= 32'd0;
      irq_enable_reg <= 2'd0;
      timeout_reg    <= TIMEOUT_RESET;
    end else begin
      if (wr_ctrl & wr_strb[0]) run_reg <= wr_data[0];
      if (wr_base_lo) ring_base_reg[31:6] <= (ring_base_reg[31:6] & ~wr_mask[31:6]) | wr_bits[31:6];
      if (wr_base_hi & wr_strb[0]) ring_base_reg[39:32] <= wr_data[7:0];
      if (wr_size) ring_size_reg <= (ring_size_reg & ~wr_mask) | wr_bits;
      if (wr_tail) ring_tail_reg <= (ring_tail_reg & ~wr_mask) | wr_bits;
      if (wr_irq_enable & wr_strb[0]) irq_enable_reg <= wr_data[1:0];
      if (wr_timeout) timeout_reg <= (timeout_reg & ~wr_mask) | wr_bits;
    end
  end

  // =========================================================================
  // Job control
  // =========================================================================
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [31:0] head_reg;
  reg [31:0] head_inc_reg;
  reg halted_reg;
  reg [7:0] last_result_reg;
  reg [SK_ADDR_W-1:0] desc_addr_reg;
  reg [SK_DESC_W-1:0] desc_reg;
  reg check_start_reg;
  reg abort_pend_reg;
  reg abort_sent_reg;
  reg job_abort_reg;

  wire check_done;
  wire [7:0] check_status;

  wire busy = (state_reg != ST_IDLE);
  wire abort_now = abort_pend_reg | (ctrl_abort & busy);
  wire can_start = run_reg & ~halted_reg & ~bus_busy & (head_reg != ring_tail_reg) &
      (ring_size_reg > 32'd1);
  wire fetch_take = (state_reg == ST_FETCH) & desc_req_ready;
  wire rsp_take = (state_reg == ST_WAIT) & desc_rsp_valid;
  wire check_end = (state_reg == ST_CHECK) & check_done;
  // The sequencer answers only a job it has taken, so its end is taken in
  // any busy state. A flipped state then still meets the end of its job.
  wire job_end = busy & done_valid;

  // A job ends before the hand-off on a bus error, an abort, or a failed
  // check, in that order of precedence. The DMA answers a descriptor fetch
  // cut off by a timeout with an error while bus_busy is already high.
  wire early_end = (rsp_take & (desc_rsp_err | abort_now)) |
      (check_end & (abort_now | (check_status != SK_RES_OK)));
  wire end_valid = early_end | job_end;

  reg [7:0] end_status;

  always @* begin
    end_status = check_status;
    if (job_end) end_status = done_status;
    else if (rsp_take & desc_rsp_err & bus_busy) end_status = SK_RES_TIMEOUT;
    else if (rsp_take & desc_rsp_err) end_status = SK_RES_DESC_BUS;
    else if (abort_now) end_status = SK_RES_ABORTED;
  end

  wire end_failed = (end_status != SK_RES_OK);
  wire end_bus_addr = (end_status == SK_RES_DESC_BUS);
  wire end_bus_data = (end_status == SK_RES_SLVERR) | (end_status == SK_RES_DECERR);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (can_start) state_next = ST_FETCH;
      ST_FETCH: if (desc_req_ready) state_next = ST_WAIT;
      ST_WAIT:  if (desc_rsp_valid) state_next = early_end ? ST_IDLE : ST_CHECK;
      ST_CHECK: if (check_done) state_next = early_end ? ST_IDLE : ST_HAND;
      ST_HAND:  if (job_ready) state_next = ST_RUN;
      ST_RUN:   if (done_valid) state_next = ST_IDLE;
      default:  state_next = ST_IDLE;
    endcase
    if (job_end) state_next = ST_IDLE;
  end

  always @(posedge clk) begin
    if (rst) state_reg <= ST_IDLE;
    else state_reg <= state_next;
  end

  // Head advance uses a registered head + 1, which has settled long before
  // the job ends.
  always @(posedge clk) begin
    if (rst) begin
      head_reg <= 32'd0;
      head_inc_reg <= 32'd1;
    end else begin
      if (end_valid) head_reg <= (head_inc_reg >= ring_size_reg) ? 32'd0 : head_inc_reg;
      head_inc_reg <= head_reg + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      halted_reg <= 1'b0;
      last_result_reg <= SK_RES_OK;
    end else begin
      if (end_valid & end_failed) halted_reg <= 1'b1;
      else if (ctrl_restart) halted_reg <= 1'b0;
      if (end_valid) last_result_reg <= end_status;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) & can_start)
      desc_addr_reg <= {ring_base_reg, 6'd0} + {2'd0, head_reg, 6'd0};
    if (rsp_take) desc_reg <= desc_rsp_data;
  end

  // Abort: held until the sequencer owns the job, then one pulse
  always @(posedge clk) begin
    if (rst) begin
      abort_pend_reg <= 1'b0;
      abort_sent_reg <= 1'b0;
      job_abort_reg  <= 1'b0;
    end else begin
      job_abort_reg <= 1'b0;
      if (state_reg == ST_IDLE) begin
        abort_pend_reg <= 1'b0;
        abort_sent_reg <= 1'b0;
      end else if (state_reg == ST_RUN) begin
        if (abort_now & ~abort_sent_reg & ~done_valid) begin
          job_abort_reg  <= 1'b1;
          abort_sent_reg <= 1'b1;
        end
        abort_pend_reg <= 1'b0;
      end else if (ctrl_abort) begin
        abort_pend_reg <= 1'b1;
      end
    end
  end

  // Checks run on the registered descriptor
  always @(posedge clk) begin
    if (rst) check_start_reg <= 1'b0;
    else check_start_reg <= rsp_take & ~early_end;
  end

  sk_regs_check #(
      .SPARSE(SPARSE)
  ) u_check (
      .clk   (clk),
      .rst   (rst),
      .start (check_start_reg),
      .desc  (desc_reg),
      .done  (check_done),
      .status(check_status)
  );

  assign desc_req_valid = (state_reg == ST_FETCH);
  assign desc_req_addr  = desc_addr_reg;
  assign job_valid      = (state_reg == ST_HAND);
  assign job_desc       = desc_reg;
  assign job_abort      = job_abort_reg;
  assign timeout_cycles = timeout_reg;

  // =========================================================================
  // Job results
  // =========================================================================
  reg [1:0] irq_status_reg;
  reg [SK_ADDR_W-1:0] err_addr_reg;
  reg suspect_valid_reg;
  reg [SK_SRC_W-1:0] suspect_src_reg;
  reg [31:0] job_count_reg;
  reg [31:0] job_cycles_reg;
  reg [31:0] busy_cycles_reg;
  reg irq_reg;

  wire [1:0] irq_set = {end_valid & end_failed, end_valid & ~end_failed & desc_reg[SK_DF_IRQ]};
  wire [1:0] irq_clear = (wr_irq_status & wr_strb[0]) ? wr_data[1:0] : 2'd0;
  wire job_counting = (state_reg == ST_WAIT) | (state_reg == ST_CHECK) |
      (state_reg == ST_HAND) | (state_reg == ST_RUN);

  // A status set in the cycle of a clearing write stays set
  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= 2'd0;
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_addr_reg <= {SK_ADDR_W{1'b0}};
      suspect_valid_reg <= 1'b0;
      suspect_src_reg <= {SK_SRC_W{1'b0}};
      job_count_reg <= 32'd0;
    end else if (end_valid) begin
      if (end_bus_addr) err_addr_reg <= desc_addr_reg;
      else if (end_bus_data) err_addr_reg <= done_err_addr;
      if (job_end & done_suspect_valid) begin
        suspect_valid_reg <= 1'b1;
        suspect_src_reg   <= done_suspect_src;
      end
      job_count_reg <= job_count_reg + 32'd1;
    end
  end

  // Cycle counters saturate
  always @(posedge clk) begin
    if (rst) begin
      job_cycles_reg  <= 32'd0;
      busy_cycles_reg <= 32'd0;
    end else if (fetch_take) begin
      job_cycles_reg  <= 32'd0;
      busy_cycles_reg <= 32'd0;
    end else begin
      if (job_counting & (job_cycles_reg != 32'hFFFF_FFFF))
        job_cycles_reg <= job_cycles_reg + 32'd1;
      if ((state_reg == ST_RUN) & busy_pulse & (busy_cycles_reg != 32'hFFFF_FFFF))
        busy_cycles_reg <= busy_cycles_reg + 32'd1;
    end
  end

  assign irq = irq_reg;

  // =========================================================================
  // Corrected error count
  // =========================================================================
  // A clearing write drops the count before that cycle's corrections are
  // added, so none is lost.
  reg  [31:0] corr_count_reg;
  wire [32:0] corr_sum = {1'b0, wr_corr ? 32'd0 : corr_count_reg} + {28'd0, corr_inc};

  always @(posedge clk) begin
    if (rst) corr_count_reg <= 32'd0;
    else corr_count_reg <= corr_sum[32] ? 32'hFFFF_FFFF : corr_sum[31:0];
  end

  // =========================================================================
  // Error log
  // =========================================================================
  reg [LOG_PW-1:0] log_rd_ptr_reg;
  reg [LOG_PW-1:0] log_wr_ptr_reg;
  reg [LOG_PW:0] log_count_reg;
  reg log_overflow_reg;

  wire log_pop = wr_log_pop & (log_count_reg != {(LOG_PW + 1) {1'b0}});
  wire log_full = (log_count_reg == LOG_DEPTH[LOG_PW:0]) & ~log_pop;
  wire log_push = log_valid & ~log_full;
  wire log_overflow_clear = wr_log_status & wr_strb[1] & wr_data[8];

  wire [LOG_W-1:0] log_entry = {log_syndrome, log_kind, log_src, log_tile_y, log_tile_x};

  reg [LOG_DEPTH*LOG_W-1:0] log_mem_reg;

  genvar entry;
  generate
    for (entry = 0; entry < LOG_DEPTH; entry = entry + 1) begin : g_log
      always @(posedge clk) begin
        if (log_push & (log_wr_ptr_reg == entry)) log_mem_reg[entry*LOG_W+:LOG_W] <= log_entry;
      end
    end
  endgenerate

  wire log_empty = (log_count_reg == {(LOG_PW + 1) {1'b0}});
  wire [LOG_W-1:0] log_head = log_empty ? {LOG_W{1'b0}} : log_mem_reg[log_rd_ptr_reg*LOG_W+:LOG_W];

  // A pop in the cycle of a push to a full log makes room for it
  always @(posedge clk) begin
    if (rst) begin
      log_rd_ptr_reg   <= {LOG_PW{1'b0}};
      log_wr_ptr_reg   <= {LOG_PW{1'b0}};
      log_count_reg    <= {(LOG_PW + 1) {1'b0}};
      log_overflow_reg <= 1'b0;
    end else begin
      if (log_pop) log_rd_ptr_reg <= log_rd_ptr_reg + 1'b1;
      if (log_push) log_wr_ptr_reg <= log_wr_ptr_reg + 1'b1;
      if (log_push & ~log_pop) log_count_reg <= log_count_reg + 1'b1;
      else if (log_pop & ~log_push) log_count_reg <= log_count_reg - 1'b1;
      if (log_valid & log_full) log_overflow_reg <= 1'b1;
      else if (log_overflow_clear) log_overflow_reg <= 1'b0;
    end
  end

  // =========================================================================
  // Read data
  // =========================================================================
  always @* begin
    rd_data = 32'd0;
    case (rd_addr)
      REG_ID: rd_data = ID_VALUE;
      REG_BUILD: rd_data = BUILD_VALUE;
      REG_CTRL: rd_data = {31'd0, run_reg};
      REG_STATUS: rd_data = {16'd0, last_result_reg, 5'd0, bus_busy, halted_reg, busy};
      REG_RING_BASE_LO: rd_data = {ring_base_reg[31:6], 6'd0};
      REG_RING_BASE_HI: rd_data = {24'd0, ring_base_reg[39:32]};
      REG_RING_SIZE: rd_data = ring_size_reg;
      REG_RING_HEAD: rd_data = head_reg;
      REG_RING_TAIL: rd_data = ring_tail_reg;
      REG_IRQ_STATUS: rd_data = {30'd0, irq_status_reg};
      REG_IRQ_ENABLE: rd_data = {30'd0, irq_enable_reg};
      REG_TIMEOUT: rd_data = timeout_reg;
      REG_CORR_COUNT: rd_data = corr_count_reg;
      REG_SUSPECT: rd_data = {suspect_valid_reg, 26'd0, suspect_src_reg};
      REG_ERR_ADDR_LO: rd_data = err_addr_reg[31:0];
      REG_ERR_ADDR_HI: rd_data = {24'd0, err_addr_reg[39:32]};
      REG_JOB_CYCLES: rd_data = job_cycles_reg;
      REG_BUSY_CYCLES: rd_data = busy_cycles_reg;
      REG_JOB_COUNT: rd_data = job_count_reg;
      REG_ERRLOG_STATUS: rd_data = {23'd0, log_overflow_reg, 3'd0, log_count_reg};
      REG_ERRLOG_DATA0: rd_data = log_head[31:0];
      REG_ERRLOG_DATA1: rd_data = log_head[LOG_W-1:32];
      default: rd_data = 32'd0;
    endcase
  end

endmodule
