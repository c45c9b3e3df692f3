// ---------------------------------------------------------------------------
// sk_dma.v : DMA, AXI4 manager with read and write clients
// ---------------------------------------------------------------------------
module sk_dma (
    clk,
    rst,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    timeout_cycles,
    bus_busy,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    desc_rsp_valid,
    desc_rsp_data,
    desc_rsp_err,
    cfg_conv1,
    cfg_c,
    cfg_k,
    cfg_cb,
    cfg_h,
    cfg_w,
    cfg_ho,
    cfg_wo,
    cfg_bank_cols,
    cfg_in_addr,
    cfg_out_addr,
    cfg_wt_addr,
    cfg_par_addr,
    cfg_in_ps,
    cfg_in_rs,
    cfg_out_ps,
    cfg_out_rs,
    af_valid,
    af_ready,
    af_half,
    af_iy0,
    af_ix0,
    af_rows,
    af_cols,
    af_ly0,
    af_lx0,
    af_done,
    wf_valid,
    wf_ready,
    wf_half,
    wf_kb0,
    wf_nkb,
    wf_cb0,
    wf_ncb,
    wf_rows,
    wf_par,
    wf_row0,
    wf_done,
    sd_rd_valid,
    sd_rd_ready,
    sd_rd_addr,
    sd_rd_beats,
    sd_beat_valid,
    sd_beat_ready,
    sd_beat_data,
    wo_valid,
    wo_ready,
    wo_stg_half,
    wo_ntiles,
    wo_tile_y,
    wo_tile_x,
    wo_kb0,
    wo_nkb,
    wo_read_done,
    wo_retired,
    dma_stop,
    unit_clear,
    dma_idle,
    bus_wait,
    bus_err_valid,
    bus_err_resp,
    bus_err_addr,
    bus_timeout,
    act_wr_en,
    act_wr_half,
    act_wr_addr,
    act_wr_data,
    wt_wr_en,
    wt_wr_half,
    wt_wr_row,
    wt_wr_data,
    par_wr_en,
    par_wr_half,
    par_wr_addr,
    par_wr_data,
    stg_rd_en,
    stg_rd_half,
    stg_rd_addr,
    stg_rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PIECE_W = SK_NKB_MAX * SK_NCOL * SK_D_W;
  localparam integer PSTRB_W = 3 * SK_AXI_SW;

  input wire clk;
  input wire rst;
  output wire [SK_ADDR_W-1:0] m_axi_awaddr;
  output wire [SK_AXI_LENW-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [SK_AXI_DW-1:0] m_axi_wdata;
  output wire [SK_AXI_SW-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [SK_ADDR_W-1:0] m_axi_araddr;
  output wire [SK_AXI_LENW-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [SK_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [31:0] timeout_cycles;
  output wire bus_busy;
  input wire desc_req_valid;
  output wire desc_req_ready;
  input wire [SK_ADDR_W-1:0] desc_req_addr;
  output wire desc_rsp_valid;
  output wire [SK_DESC_W-1:0] desc_rsp_data;
  output wire desc_rsp_err;
  input wire cfg_conv1;
  input wire [SK_CH_W-1:0] cfg_c;
  input wire [SK_K_W-1:0] cfg_k;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [SK_DIM_W-1:0] cfg_h;
  input wire [SK_DIM_W-1:0] cfg_w;
  input wire [SK_DIM_W-1:0] cfg_ho;
  input wire [SK_DIM_W-1:0] cfg_wo;
  input wire [SK_BCOL_W-1:0] cfg_bank_cols;
  input wire [SK_ADDR_W-1:0] cfg_in_addr;
  input wire [SK_ADDR_W-1:0] cfg_out_addr;
  input wire [SK_ADDR_W-1:0] cfg_wt_addr;
  input wire [SK_ADDR_W-1:0] cfg_par_addr;
  input wire [SK_STRIDE_W-1:0] cfg_in_ps;
  input wire [SK_STRIDE_W-1:0] cfg_in_rs;
  input wire [SK_STRIDE_W-1:0] cfg_out_ps;
  input wire [SK_STRIDE_W-1:0] cfg_out_rs;
  input wire af_valid;
  output wire af_ready;
  input wire af_half;
  input wire [SK_COORD_W-1:0] af_iy0;
  input wire [SK_COORD_W-1:0] af_ix0;
  input wire [SK_PATCH_W-1:0] af_rows;
  input wire [SK_PATCH_W-1:0] af_cols;
  input wire [SK_PATCH_W-1:0] af_ly0;
  input wire [SK_PATCH_W-1:0] af_lx0;
  output wire af_done;
  input wire wf_valid;
  output wire wf_ready;
  input wire wf_half;
  input wire [SK_KB_W-1:0] wf_kb0;
  input wire [SK_NKB_W-1:0] wf_nkb;
  input wire [SK_CB_W-1:0] wf_cb0;
  input wire [SK_NCB_W-1:0] wf_ncb;
  input wire wf_rows;
  input wire wf_par;
  input wire [SK_WT_AW-1:0] wf_row0;
  output wire wf_done;
  input wire sd_rd_valid;
  output wire sd_rd_ready;
  input wire [SK_ADDR_W-1:0] sd_rd_addr;
  input wire [15:0] sd_rd_beats;
  output wire sd_beat_valid;
  input wire sd_beat_ready;
  output wire [SK_AXI_DW-1:0] sd_beat_data;
  input wire wo_valid;
  output wire wo_ready;
  input wire wo_stg_half;
  input wire [3:0] wo_ntiles;
  input wire [SK_SLOTS*SK_TILE_W-1:0] wo_tile_y;
  input wire [SK_SLOTS*SK_TILE_W-1:0] wo_tile_x;
  input wire [SK_KB_W-1:0] wo_kb0;
  input wire [SK_NKB_W-1:0] wo_nkb;
  output wire wo_read_done;
  output wire wo_retired;
  input wire dma_stop;
  input wire unit_clear;
  output wire dma_idle;
  output wire bus_wait;
  output wire bus_err_valid;
  output wire [1:0] bus_err_resp;
  output wire [SK_ADDR_W-1:0] bus_err_addr;
  output wire bus_timeout;
  output wire [SK_ACT_BANKS-1:0] act_wr_en;
  output wire act_wr_half;
  output wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
  output wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
  output wire wt_wr_en;
  output wire wt_wr_half;
  output wire [SK_WT_AW-1:0] wt_wr_row;
  output wire [SK_WT_DW-1:0] wt_wr_data;
  output wire par_wr_en;
  output wire par_wr_half;
  output wire [SK_PAR_AW-1:0] par_wr_addr;
  output wire [SK_PAR_DW-1:0] par_wr_data;
  output wire stg_rd_en;
  output wire stg_rd_half;
  output wire [SK_STG_AW-1:0] stg_rd_addr;
  input wire [SK_STG_DW-1:0] stg_rd_data;

  // =========================================================================
  // Interconnect
  // =========================================================================
  wire arvalid;
  wire rready;
  wire awvalid;
  wire wvalid;
  wire bready;

  wire act_req_valid;
  wire act_req_ready;
  wire [SK_ADDR_W-1:0] act_req_addr;
  wire [3:0] act_req_len;
  wire act_beat_valid;
  wire act_beat_ready;
  wire [SK_AXI_DW-1:0] act_beat_data;
  wire act_drop;
  wire act_idle;

  wire wt_req_valid;
  wire wt_req_ready;
  wire [SK_ADDR_W-1:0] wt_req_addr;
  wire [3:0] wt_req_len;
  wire wt_beat_valid;
  wire wt_beat_ready;
  wire [SK_AXI_DW-1:0] wt_beat_data;
  wire wt_drop;
  wire wt_idle;

  wire sd_req_valid;
  wire sd_req_ready;
  wire [SK_ADDR_W-1:0] sd_req_addr;
  wire [3:0] sd_req_len;
  wire sd_drop;
  wire sd_seg_free;

  wire piece_valid;
  wire piece_ready;
  wire [SK_ADDR_W-1:0] piece_addr;
  wire [PIECE_W-1:0] piece_data;
  wire [PSTRB_W-1:0] piece_strb;
  wire [1:0] piece_beats;
  wire [1:0] piece_first;
  wire piece_split;
  wire piece_last;
  wire wr_idle;
  wire bus_idle;

  wire rd_err_valid;
  wire [1:0] rd_err_resp;
  wire [SK_ADDR_W-1:0] rd_err_addr;
  wire wr_err_valid;
  wire [1:0] wr_err_resp;
  wire [SK_ADDR_W-1:0] wr_err_addr;
  wire rd_job_busy;
  wire rd_idle;

  // =========================================================================
  // Timeout and job end
  // =========================================================================
  reg [4:0] rd_out_reg;
  reg [3:0] wr_out_reg;
  reg [31:0] stall_reg;
  reg timed_out_reg;
  reg timeout_reg;
  reg ended_reg;

  wire ar_hs = arvalid && m_axi_arready;
  wire r_hs = m_axi_rvalid && rready;
  wire aw_hs = awvalid && m_axi_awready;
  wire w_hs = wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && bready;
  wire progress = ar_hs || r_hs || aw_hs || w_hs || b_hs;
  wire active = rd_out_reg != 5'd0 || wr_out_reg != 4'd0 || arvalid || awvalid || wvalid;

  // stall_reg counts the cycles of the present stall, this one included, and
  // is compared with TIMEOUT of this cycle, so a new value acts at once.
  // Starting the count at 1 makes a TIMEOUT of 0 act as 1.
  wire expire = active && !progress && !timed_out_reg && stall_reg >= timeout_cycles;

  // Answers still owed by a job that the units' clear has ended. Descriptor
  // reads are left out, because they belong to the next job. bus_busy takes
  // the clear without a register, because the registers can start the next
  // descriptor fetch in its first cycle.
  wire job_owed = rd_job_busy || wr_out_reg != 4'd0 || awvalid || wvalid;
  wire ended = ended_reg || (unit_clear && job_owed);

  // A timeout or the end of the job abandons every client in the same
  // cycle, so nothing new is issued for it
  wire abandon_all = timed_out_reg || expire;
  wire abandon_job = abandon_all || unit_clear || ended_reg;
  wire abandon_rd = dma_stop || abandon_job;
  wire abandon_wr = abandon_job;

  always @(posedge clk) begin
    if (rst) begin
      rd_out_reg    <= 5'd0;
      wr_out_reg    <= 4'd0;
      timed_out_reg <= 1'b0;
      timeout_reg   <= 1'b0;
      ended_reg     <= 1'b0;
    end else begin
      rd_out_reg <= rd_out_reg + {4'd0, ar_hs} - {4'd0, r_hs && m_axi_rlast && rd_out_reg != 5'd0};
      wr_out_reg <= wr_out_reg + {3'd0, aw_hs} - {3'd0, b_hs && wr_out_reg != 4'd0};
      timed_out_reg <= expire || (timed_out_reg && active);
      timeout_reg <= expire;
      ended_reg <= ended && job_owed;
    end
  end

  always @(posedge clk) begin
    if (rst || !active || progress) stall_reg <= 32'd1;
    else if (stall_reg != 32'hffff_ffff) stall_reg <= stall_reg + 32'd1;
  end

  // =========================================================================
  // Read engine and clients
  // =========================================================================
  sk_dma_rd u_rd (
      .clk           (clk),
      .rst           (rst),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (rready),
      .abandon       (abandon_rd),
      .abandon_desc  (abandon_all),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data (desc_rsp_data),
      .desc_rsp_err  (desc_rsp_err),
      .act_req_valid (act_req_valid),
      .act_req_ready (act_req_ready),
      .act_req_addr  (act_req_addr),
      .act_req_len   (act_req_len),
      .act_beat_valid(act_beat_valid),
      .act_beat_ready(act_beat_ready),
      .act_beat_data (act_beat_data),
      .act_drop      (act_drop),
      .wt_req_valid  (wt_req_valid),
      .wt_req_ready  (wt_req_ready),
      .wt_req_addr   (wt_req_addr),
      .wt_req_len    (wt_req_len),
      .wt_beat_valid (wt_beat_valid),
      .wt_beat_ready (wt_beat_ready),
      .wt_beat_data  (wt_beat_data),
      .wt_drop       (wt_drop),
      .sd_req_valid  (sd_req_valid),
      .sd_req_ready  (sd_req_ready),
      .sd_req_addr   (sd_req_addr),
      .sd_req_len    (sd_req_len),
      .sd_beat_valid (sd_beat_valid),
      .sd_beat_ready (sd_beat_ready),
      .sd_beat_data  (sd_beat_data),
      .sd_drop       (sd_drop),
      .rd_err_valid  (rd_err_valid),
      .rd_err_resp   (rd_err_resp),
      .rd_err_addr   (rd_err_addr),
      .rd_job_busy   (rd_job_busy),
      .rd_idle       (rd_idle)
  );

  sk_dma_act u_act (
      .clk          (clk),
      .rst          (rst),
      .flush        (abandon_rd),
      .drop         (act_drop),
      .cfg_c        (cfg_c),
      .cfg_cb       (cfg_cb),
      .cfg_h        (cfg_h),
      .cfg_w        (cfg_w),
      .cfg_bank_cols(cfg_bank_cols),
      .cfg_in_addr  (cfg_in_addr),
      .cfg_in_ps    (cfg_in_ps),
      .cfg_in_rs    (cfg_in_rs),
      .af_valid     (af_valid),
      .af_ready     (af_ready),
      .af_half      (af_half),
      .af_iy0       (af_iy0),
      .af_ix0       (af_ix0),
      .af_rows      (af_rows),
      .af_cols      (af_cols),
      .af_ly0       (af_ly0),
      .af_lx0       (af_lx0),
      .af_done      (af_done),
      .req_valid    (act_req_valid),
      .req_ready    (act_req_ready),
      .req_addr     (act_req_addr),
      .req_len      (act_req_len),
      .beat_valid   (act_beat_valid),
      .beat_ready   (act_beat_ready),
      .beat_data    (act_beat_data),
      .act_wr_en    (act_wr_en),
      .act_wr_half  (act_wr_half),
      .act_wr_addr  (act_wr_addr),
      .act_wr_data  (act_wr_data),
      .idle         (act_idle)
  );

  sk_dma_wt u_wt (
      .clk         (clk),
      .rst         (rst),
      .flush       (abandon_rd),
      .drop        (wt_drop),
      .cfg_conv1   (cfg_conv1),
      .cfg_k       (cfg_k),
      .cfg_cb      (cfg_cb),
      .cfg_wt_addr (cfg_wt_addr),
      .cfg_par_addr(cfg_par_addr),
      .wf_valid    (wf_valid),
      .wf_ready    (wf_ready),
      .wf_half     (wf_half),
      .wf_kb0      (wf_kb0),
      .wf_nkb      (wf_nkb),
      .wf_cb0      (wf_cb0),
      .wf_ncb      (wf_ncb),
      .wf_rows     (wf_rows),
      .wf_par      (wf_par),
      .wf_row0     (wf_row0),
      .wf_done     (wf_done),
      .req_valid   (wt_req_valid),
      .req_ready   (wt_req_ready),
      .req_addr    (wt_req_addr),
      .req_len     (wt_req_len),
      .beat_valid  (wt_beat_valid),
      .beat_ready  (wt_beat_ready),
      .beat_data   (wt_beat_data),
      .wt_wr_en    (wt_wr_en),
      .wt_wr_half  (wt_wr_half),
      .wt_wr_row   (wt_wr_row),
      .wt_wr_data  (wt_wr_data),
      .par_wr_en   (par_wr_en),
      .par_wr_half (par_wr_half),
      .par_wr_addr (par_wr_addr),
      .par_wr_data (par_wr_data),
      .idle        (wt_idle)
  );

  // =========================================================================
  // Sparse decoder runs
  // =========================================================================
  // No run is taken while beats of abandoned runs are still being dropped.
  // The dense build ties sd_rd_valid low, so the splitter stays idle there.
  assign sd_rd_ready = sd_seg_free && !abandon_rd && !sd_drop;

  sk_dma_seg u_sd_seg (
      .clk       (clk),
      .rst       (rst),
      .flush     (abandon_rd),
      .load      (sd_rd_valid && sd_rd_ready),
      .load_addr (sd_rd_addr),
      .load_beats(sd_rd_beats),
      .free      (sd_seg_free),
      .req_valid (sd_req_valid),
      .req_ready (sd_req_ready),
      .req_addr  (sd_req_addr),
      .req_len   (sd_req_len)
  );

  // =========================================================================
  // Write client
  // =========================================================================
  sk_dma_wr u_wr (
      .clk         (clk),
      .rst         (rst),
      .abandon     (abandon_wr),
      .cfg_conv1   (cfg_conv1),
      .cfg_k       (cfg_k),
      .cfg_ho      (cfg_ho),
      .cfg_wo      (cfg_wo),
      .cfg_out_addr(cfg_out_addr),
      .cfg_out_ps  (cfg_out_ps),
      .cfg_out_rs  (cfg_out_rs),
      .wo_valid    (wo_valid),
      .wo_ready    (wo_ready),
      .wo_stg_half (wo_stg_half),
      .wo_ntiles   (wo_ntiles),
      .wo_tile_y   (wo_tile_y),
      .wo_tile_x   (wo_tile_x),
      .wo_kb0      (wo_kb0),
      .wo_nkb      (wo_nkb),
      .wo_read_done(wo_read_done),
      .stg_rd_en   (stg_rd_en),
      .stg_rd_half (stg_rd_half),
      .stg_rd_addr (stg_rd_addr),
      .stg_rd_data (stg_rd_data),
      .piece_valid (piece_valid),
      .piece_ready (piece_ready),
      .piece_addr  (piece_addr),
      .piece_data  (piece_data),
      .piece_strb  (piece_strb),
      .piece_beats (piece_beats),
      .piece_first (piece_first),
      .piece_split (piece_split),
      .piece_last  (piece_last),
      .idle        (wr_idle)
  );

  sk_dma_wr_bus u_wr_bus (
      .clk          (clk),
      .rst          (rst),
      .abandon      (abandon_wr),
      .piece_valid  (piece_valid),
      .piece_ready  (piece_ready),
      .piece_addr   (piece_addr),
      .piece_data   (piece_data),
      .piece_strb   (piece_strb),
      .piece_beats  (piece_beats),
      .piece_first  (piece_first),
      .piece_split  (piece_split),
      .piece_last   (piece_last),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready),
      .wo_retired   (wo_retired),
      .wr_err_valid (wr_err_valid),
      .wr_err_resp  (wr_err_resp),
      .wr_err_addr  (wr_err_addr),
      .idle         (bus_idle)
  );

  // =========================================================================
  // Bus errors
  // =========================================================================
  // A read and a write error of the same cycle are reported one after the other.
  reg                 err_valid_reg;
  reg [          1:0] err_resp_reg;
  reg [SK_ADDR_W-1:0] err_addr_reg;
  reg                 held_valid_reg;
  reg [          1:0] held_resp_reg;
  reg [SK_ADDR_W-1:0] held_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg  <= 1'b0;
      held_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= rd_err_valid || wr_err_valid || held_valid_reg;
      if (rd_err_valid && wr_err_valid) held_valid_reg <= 1'b1;
      else if (!rd_err_valid && !wr_err_valid) held_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_err_valid) begin
      err_resp_reg <= rd_err_resp;
      err_addr_reg <= rd_err_addr;
    end else if (wr_err_valid) begin
      err_resp_reg <= wr_err_resp;
      err_addr_reg <= wr_err_addr;
    end else if (held_valid_reg) begin
      err_resp_reg <= held_resp_reg;
      err_addr_reg <= held_addr_reg;
    end
    if (rd_err_valid && wr_err_valid) begin
      held_resp_reg <= wr_err_resp;
      held_addr_reg <= wr_err_addr;
    end
  end

  // =========================================================================
  // Idle
  // =========================================================================
  reg idle_reg;
  reg bus_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      idle_reg     <= 1'b0;
      bus_wait_reg <= 1'b0;
    end else begin
      bus_wait_reg <= active;
      idle_reg <= rd_idle && act_idle && wt_idle && !sd_req_valid && wr_idle && bus_idle &&
          rd_out_reg == 5'd0 &&
          wr_out_reg == 4'd0 && !err_valid_reg && !held_valid_reg;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign m_axi_arvalid = arvalid;
  assign m_axi_rready  = rready;
  assign m_axi_awvalid = awvalid;
  assign m_axi_wvalid  = wvalid;
  assign m_axi_bready  = bready;

  assign m_axi_awsize  = 3'd5;
  assign m_axi_awburst = 2'd1;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arsize  = 3'd5;
  assign m_axi_arburst = 2'd1;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  assign bus_busy      = timed_out_reg || ended;
  assign bus_timeout   = timeout_reg;
  assign dma_idle      = idle_reg;
  assign bus_wait      = bus_wait_reg;
  assign bus_err_valid = err_valid_reg;
  assign bus_err_resp  = err_resp_reg;
  assign bus_err_addr  = err_addr_reg;

endmodule
