// ---------------------------------------------------------------------------
// sk_top.v : Skoll-CNN top level
// ---------------------------------------------------------------------------
module sk_top #(
    parameter integer SPARSE = 0
) (
    input  wire clk,
    input  wire rst_n,
    output wire irq,

    // AXI4 manager
    output wire [  0:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID per direction, so IDs are not checked
    input  wire [  0:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  0:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    /* verilator lint_off UNUSEDSIGNAL */  // one ID per direction, so IDs are not checked
    input  wire [  0:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,

    // AXI4-Lite subordinate
    input  wire [11:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not used
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [11:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not used
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, the top uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // =========================================================================
  // Reset
  // =========================================================================
  wire rst;

  sk_reset_sync u_reset_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .rst  (rst)
  );

  // =========================================================================
  // Port gating in reset
  // =========================================================================
  // Gate on the pin as well as on rst, so the ports are quiet whenever rst_n
  // is low, including before the first clock edge after power-up.
  wire s_axil_awready_unit;
  wire s_axil_wready_unit;
  wire s_axil_arready_unit;
  wire s_axil_bvalid_unit;
  wire s_axil_rvalid_unit;
  wire m_axi_arvalid_unit;
  wire m_axi_awvalid_unit;
  wire m_axi_wvalid_unit;
  wire m_axi_rready_unit;
  wire m_axi_bready_unit;
  wire irq_unit;

  assign s_axil_awready = s_axil_awready_unit & ~rst & rst_n;
  assign s_axil_wready = s_axil_wready_unit & ~rst & rst_n;
  assign s_axil_arready = s_axil_arready_unit & ~rst & rst_n;
  assign s_axil_bvalid = s_axil_bvalid_unit & ~rst & rst_n;
  assign s_axil_rvalid = s_axil_rvalid_unit & ~rst & rst_n;
  assign m_axi_arvalid = m_axi_arvalid_unit & ~rst & rst_n;
  assign m_axi_awvalid = m_axi_awvalid_unit & ~rst & rst_n;
  assign m_axi_wvalid = m_axi_wvalid_unit & ~rst & rst_n;
  assign m_axi_rready = m_axi_rready_unit & ~rst & rst_n;
  assign m_axi_bready = m_axi_bready_unit & ~rst & rst_n;
  assign irq = irq_unit & ~rst & rst_n;

  // =========================================================================
  // Interconnect
  // =========================================================================
  // Job configuration, static while a job runs
  wire                              cfg_pad;
  wire                              cfg_conv1;
  wire                              cfg_relu;
  wire [              SK_DIM_W-1:0] cfg_h;
  wire [              SK_DIM_W-1:0] cfg_w;
  wire [              SK_DIM_W-1:0] cfg_ho;
  wire [              SK_DIM_W-1:0] cfg_wo;
  wire [               SK_CH_W-1:0] cfg_c;
  wire [                SK_K_W-1:0] cfg_k;
  wire [               SK_CB_W-1:0] cfg_cb;
  wire [             SK_BCOL_W-1:0] cfg_bank_cols;
  wire [             SK_ADDR_W-1:0] cfg_in_addr;
  wire [             SK_ADDR_W-1:0] cfg_out_addr;
  wire [             SK_ADDR_W-1:0] cfg_wt_addr;
  wire [             SK_ADDR_W-1:0] cfg_par_addr;
  wire [           SK_STRIDE_W-1:0] cfg_in_ps;
  wire [           SK_STRIDE_W-1:0] cfg_in_rs;
  wire [           SK_STRIDE_W-1:0] cfg_out_ps;
  wire [           SK_STRIDE_W-1:0] cfg_out_rs;

  // Registers to sequencer
  wire                              job_valid;
  wire                              job_ready;
  wire [             SK_DESC_W-1:0] job_desc;
  wire                              job_abort;
  wire                              done_valid;
  wire [                       7:0] done_status;
  wire [             SK_ADDR_W-1:0] done_err_addr;
  wire                              done_suspect_valid;
  wire [              SK_SRC_W-1:0] done_suspect_src;
  wire                              log_valid;
  wire [             SK_TILE_W-1:0] log_tile_y;
  wire [             SK_TILE_W-1:0] log_tile_x;
  wire [              SK_SRC_W-1:0] log_src;
  wire [             SK_KIND_W-1:0] log_kind;
  wire [                      31:0] log_syndrome;
  wire                              busy_pulse;
  wire                              seq_busy_pulse;
  wire                              cl_busy;

  // Registers to DMA
  wire                              desc_req_valid;
  wire                              desc_req_ready;
  wire [             SK_ADDR_W-1:0] desc_req_addr;
  wire                              desc_rsp_valid;
  wire [             SK_DESC_W-1:0] desc_rsp_data;
  wire                              desc_rsp_err;
  wire [                      31:0] timeout_cycles;
  wire                              bus_busy;

  // Sequencer to DMA
  wire                              af_valid;
  wire                              af_ready;
  wire                              af_half;
  wire [            SK_COORD_W-1:0] af_iy0;
  wire [            SK_COORD_W-1:0] af_ix0;
  wire [            SK_PATCH_W-1:0] af_rows;
  wire [            SK_PATCH_W-1:0] af_cols;
  wire [            SK_PATCH_W-1:0] af_ly0;
  wire [            SK_PATCH_W-1:0] af_lx0;
  wire                              af_done;
  wire                              wf_valid;
  wire                              wf_ready;
  wire                              wf_half;
  wire [               SK_KB_W-1:0] wf_kb0;
  wire [              SK_NKB_W-1:0] wf_nkb;
  wire [               SK_CB_W-1:0] wf_cb0;
  wire [              SK_NCB_W-1:0] wf_ncb;
  wire                              wf_rows;
  wire                              wf_par;
  wire [              SK_WT_AW-1:0] wf_row0;
  wire                              wf_done;
  wire                              wo_valid;
  wire                              wo_ready;
  wire                              wo_stg_half;
  wire [                       3:0] wo_ntiles;
  wire [    SK_SLOTS*SK_TILE_W-1:0] wo_tile_y;
  wire [    SK_SLOTS*SK_TILE_W-1:0] wo_tile_x;
  wire [               SK_KB_W-1:0] wo_kb0;
  wire [              SK_NKB_W-1:0] wo_nkb;
  wire                              wo_read_done;
  wire                              wo_retired;
  wire                              dma_stop;
  wire                              unit_clear;
  wire                              dma_idle;
  wire                              bus_wait;
  wire                              bus_err_valid;
  wire [                       1:0] bus_err_resp;
  wire [             SK_ADDR_W-1:0] bus_err_addr;
  wire                              bus_timeout;

  // Sequencer to transform (V fill)
  wire                              vf_valid;
  wire                              vf_ready;
  wire                              vf_act_half;
  wire                              vf_v_half;
  wire [                       3:0] vf_ntiles;
  wire [             SK_TILE_W-1:0] vf_reg_ty0;
  wire [             SK_TILE_W-1:0] vf_reg_tx0;
  wire [    SK_SLOTS*SK_TILE_W-1:0] vf_tile_y;
  wire [    SK_SLOTS*SK_TILE_W-1:0] vf_tile_x;
  wire [               SK_CB_W-1:0] vf_cb0;
  wire [                       3:0] vf_ncb;
  wire                              vf_done;
  wire                              vf_near;

  // Accumulate issue: weight rows
  wire                              wt_rd_en;
  wire                              wt_rd_half;
  wire [              SK_WT_AW-1:0] wt_rd_row;
  wire [              SK_WT_CW-1:0] wt_rd_data;
  wire                              wx_valid;
  wire [                       2:0] wx_row;
  wire                              wrow_valid;
  wire [                       2:0] wrow_idx;
  wire [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  wire [       SK_NARR*SK_UC_W-1:0] wrow_uc;

  // Accumulate issue: V and tags
  wire                              vb_rd_en;
  wire                              vb_rd_half;
  wire [              SK_VB_AW-1:0] vb_rd_addr;
  wire [      SK_NARR*SK_VB_DW-1:0] vb_rd_data;
  wire                              cl_in_valid;
  wire [             SK_SLOT_W-1:0] cl_in_slot;
  wire [                       2:0] cl_in_kb;
  wire                              cl_in_first;
  wire                              cl_in_swap;
  wire                              cl_in_last;
  wire                              cl_in_acc_half;
  wire [             SK_PASS_W-1:0] cl_in_pass;
  wire [             SK_PASS_W-1:0] cl_acc_pass;
  wire                              cl_pass_done;

  // Sequencer to output unit (drain)
  wire                              dr_valid;
  wire                              dr_ready;
  wire                              dr_acc_half;
  wire                              dr_stg_half;
  wire                              dr_par_half;
  wire [                       3:0] dr_ntiles;
  wire [               SK_KB_W-1:0] dr_kb0;
  wire [              SK_NKB_W-1:0] dr_nkb;
  wire [              SK_CNT_W-1:0] dr_cnt_expect;
  wire                              dr_done;

  // Scratchpad ports
  wire [          SK_ACT_BANKS-1:0] act_wr_en;
  wire                              act_wr_half;
  wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
  wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
  wire [          SK_ACT_BANKS-1:0] act_rd_en;
  wire                              act_rd_half;
  wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_rd_addr;
  wire [SK_ACT_BANKS*SK_ACT_CW-1:0] act_rd_data;
  wire                              vb_wr_en;
  wire                              vb_wr_half;
  wire [              SK_VB_AW-1:0] vb_wr_addr;
  wire [      SK_NARR*SK_VB_DW-1:0] vb_wr_data;
  wire                              wt_wr_en;
  wire                              wt_wr_half;
  wire [              SK_WT_AW-1:0] wt_wr_row;
  wire [              SK_WT_DW-1:0] wt_wr_data;
  wire                              par_wr_en;
  wire                              par_wr_half;
  wire [             SK_PAR_AW-1:0] par_wr_addr;
  wire [             SK_PAR_DW-1:0] par_wr_data;
  wire                              par_rd_en;
  wire                              par_rd_half;
  wire [             SK_PAR_AW-1:0] par_rd_addr;
  wire [             SK_PAR_DW-1:0] par_rd_data;
  wire                              acc_rd_en;
  wire                              acc_rd_half;
  wire [            SK_ACCB_AW-1:0] acc_rd_addr;
  wire [    SK_NARR*SK_ACCB_DW-1:0] acc_rd_data;
  wire                              acc_wr_en;
  wire                              acc_wr_half;
  wire [            SK_ACCB_AW-1:0] acc_wr_addr;
  wire [    SK_NARR*SK_ACCB_DW-1:0] acc_wr_data;
  wire                              dacc_rd_en;
  wire                              dacc_rd_half;
  wire [            SK_ACCB_AW-1:0] dacc_rd_addr;
  wire [    SK_NARR*SK_ACCB_CW-1:0] dacc_rd_data;
  wire                              stg_wr_en;
  wire                              stg_wr_half;
  wire [             SK_STG_AW-1:0] stg_wr_addr;
  wire [             SK_STG_DW-1:0] stg_wr_data;
  wire                              stg_ck_rd_en;
  wire                              stg_ck_rd_half;
  wire [             SK_STG_AW-1:0] stg_ck_rd_addr;
  wire                              stg_ck_rd_dbe;
  wire                              stg_rd_en;
  wire                              stg_rd_half;
  wire [             SK_STG_AW-1:0] stg_rd_addr;
  wire [             SK_STG_DW-1:0] stg_rd_data;
  wire [                       4:0] corr_inc;

  // Sparse weight path
  wire                                 sd_valid;
  wire                                 sd_ready;
  wire                                 sd_first;
  wire                                 sd_again;
  wire [                  SK_KB_W-1:0] sd_kb0;
  wire [                 SK_NKB_W-1:0] sd_nkb;
  wire                                 sd_done;
  wire                                 sd_err;
  wire                                 sd_rd_valid;
  wire                                 sd_rd_ready;
  wire [                SK_ADDR_W-1:0] sd_rd_addr;
  wire [                         15:0] sd_rd_beats;
  wire                                 sd_beat_valid;
  wire                                 sd_beat_ready;
  wire [                SK_AXI_DW-1:0] sd_beat_data;
  wire [                  SK_NARR-1:0] wb_wr_en;
  wire [                  SK_NARR-1:0] wb_wr_lane;
  wire [               2*SK_WB_AW-1:0] wb_wr_addr;
  wire [               2*SK_WB_DW-1:0] wb_wr_data;
  wire [                  SK_NARR-1:0] wb_rd_en;
  wire [         SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  wire [         SK_NARR*SK_WB_CW-1:0] wb_rd_data;
  wire [                  SK_NARR-1:0] bl_wr_en;
  wire [                  SK_NARR-1:0] bl_wr_lane;
  wire [               2*SK_BL_AW-1:0] bl_wr_addr;
  wire [               2*SK_BL_DW-1:0] bl_wr_data;
  wire [                  SK_NARR-1:0] wb_array_dbe;
  wire [         SK_NARR*SK_WB_AW-1:0] wb_array_addr;
  wire [                  SK_NARR-1:0] bl_array_dbe;
  wire [                  SK_NARR-1:0] bl_rd_en;
  wire [         SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  wire [         SK_NARR*SK_BL_DW-1:0] bl_rd_data;
  wire [      SK_NARR*SK_BLKCNT_W-1:0] sd_len;
  wire                                 cnt_rd_en;
  wire [                  SK_NARR-1:0] dacc_rd_skip;
  wire [                          2:0] cnt_rd_kb;
  wire                                 cnt_rd_guest;
  wire [      SK_NARR*SK_BLKCNT_W-1:0] cnt_rd_data;
  wire                                 sw_valid;
  wire                                 sw_ready;
  wire                                 sw_first;
  wire                                 sw_last;
  wire [               SK_CHUNK_W-1:0] sw_chunk;
  wire [                          2:0] sw_ntiles;
  wire                                 sw_v_half;
  wire                                 sw_acc_half;
  wire [                SK_PASS_W-1:0] sw_pass;
  wire                                 sw_tag;
  wire                                 sw_done;
  wire                                 sw_done_tag;
  wire [                SK_PASS_W-1:0] cl_rd_pass;
  wire                                 svb_rd_half;
  wire [                  SK_NARR-1:0] svb_rd_en;
  wire [                  SK_NARR-1:0] svb_rd_guest;
  wire [        SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  wire [                  SK_NARR-1:0] sacc_rd_en;
  wire [       SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  wire [                  SK_NARR-1:0] sacc_wr_en;
  wire [       SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;

  // Fault reports to the sequencer
  wire                              sp_err_valid;
  wire [              SK_SRC_W-1:0] sp_err_src;
  wire                              sp_err_half;
  wire [                      31:0] sp_err_addr;
  wire                              xf_err_valid;
  wire [              SK_SRC_W-1:0] xf_err_src;
  wire [             SK_KIND_W-1:0] xf_err_kind;
  wire [             SK_SLOT_W-1:0] xf_err_slot;
  wire [             SK_SLOT_W-1:0] xf_act_slot;
  wire                              xf_act_tag;
  wire                              xf_err_tag;
  wire [                      31:0] xf_err_syndrome;
  wire                              cl_err_valid;
  wire [              SK_SRC_W-1:0] cl_err_src;
  wire [             SK_KIND_W-1:0] cl_err_kind;
  wire [             SK_SLOT_W-1:0] cl_err_slot;
  wire [                      31:0] cl_err_syndrome;
  wire [             SK_PASS_W-1:0] cl_err_pass;
  wire                              out_err_valid;
  wire [              SK_SRC_W-1:0] out_err_src;
  wire [             SK_KIND_W-1:0] out_err_kind;
  wire [             SK_SLOT_W-1:0] out_err_slot;
  wire [                      31:0] out_err_syndrome;

  // =========================================================================
  // Registers and job queue
  // =========================================================================
  sk_regs #(
      .SPARSE(SPARSE)
  ) u_regs (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready_unit),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready_unit),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid_unit),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready_unit),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid_unit),
      .s_axil_rready     (s_axil_rready),
      .irq               (irq_unit),
      .desc_req_valid    (desc_req_valid),
      .desc_req_ready    (desc_req_ready),
      .desc_req_addr     (desc_req_addr),
      .desc_rsp_valid    (desc_rsp_valid),
      .desc_rsp_data     (desc_rsp_data),
      .desc_rsp_err      (desc_rsp_err),
      .timeout_cycles    (timeout_cycles),
      .bus_busy          (bus_busy),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_desc          (job_desc),
      .job_abort         (job_abort),
      .done_valid        (done_valid),
      .done_status       (done_status),
      .done_err_addr     (done_err_addr),
      .done_suspect_valid(done_suspect_valid),
      .done_suspect_src  (done_suspect_src),
      .log_valid         (log_valid),
      .log_tile_y        (log_tile_y),
      .log_tile_x        (log_tile_x),
      .log_src           (log_src),
      .log_kind          (log_kind),
      .log_syndrome      (log_syndrome),
      .busy_pulse        (busy_pulse),
      .corr_inc          (corr_inc)
  );

  // =========================================================================
  // Layer sequencer
  // =========================================================================
  sk_seq #(
      .SPARSE(SPARSE)
  ) u_seq (
      .clk               (clk),
      .rst               (rst),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_desc          (job_desc),
      .job_abort         (job_abort),
      .done_valid        (done_valid),
      .done_status       (done_status),
      .done_err_addr     (done_err_addr),
      .done_suspect_valid(done_suspect_valid),
      .done_suspect_src  (done_suspect_src),
      .log_valid         (log_valid),
      .log_tile_y        (log_tile_y),
      .log_tile_x        (log_tile_x),
      .log_src           (log_src),
      .log_kind          (log_kind),
      .log_syndrome      (log_syndrome),
      .busy_pulse        (seq_busy_pulse),
      .unit_clear        (unit_clear),
      .cfg_pad           (cfg_pad),
      .cfg_conv1         (cfg_conv1),
      .cfg_relu          (cfg_relu),
      .cfg_h             (cfg_h),
      .cfg_w             (cfg_w),
      .cfg_ho            (cfg_ho),
      .cfg_wo            (cfg_wo),
      .cfg_c             (cfg_c),
      .cfg_k             (cfg_k),
      .cfg_cb            (cfg_cb),
      .cfg_bank_cols     (cfg_bank_cols),
      .cfg_in_addr       (cfg_in_addr),
      .cfg_out_addr      (cfg_out_addr),
      .cfg_wt_addr       (cfg_wt_addr),
      .cfg_par_addr      (cfg_par_addr),
      .cfg_in_ps         (cfg_in_ps),
      .cfg_in_rs         (cfg_in_rs),
      .cfg_out_ps        (cfg_out_ps),
      .cfg_out_rs        (cfg_out_rs),
      .af_valid          (af_valid),
      .af_ready          (af_ready),
      .af_half           (af_half),
      .af_iy0            (af_iy0),
      .af_ix0            (af_ix0),
      .af_rows           (af_rows),
      .af_cols           (af_cols),
      .af_ly0            (af_ly0),
      .af_lx0            (af_lx0),
      .af_done           (af_done),
      .wf_valid          (wf_valid),
      .wf_ready          (wf_ready),
      .wf_half           (wf_half),
      .wf_kb0            (wf_kb0),
      .wf_nkb            (wf_nkb),
      .wf_cb0            (wf_cb0),
      .wf_ncb            (wf_ncb),
      .wf_rows           (wf_rows),
      .wf_par            (wf_par),
      .wf_row0           (wf_row0),
      .wf_done           (wf_done),
      .wo_valid          (wo_valid),
      .wo_ready          (wo_ready),
      .wo_stg_half       (wo_stg_half),
      .wo_ntiles         (wo_ntiles),
      .wo_tile_y         (wo_tile_y),
      .wo_tile_x         (wo_tile_x),
      .wo_kb0            (wo_kb0),
      .wo_nkb            (wo_nkb),
      .wo_read_done      (wo_read_done),
      .wo_retired        (wo_retired),
      .dma_stop          (dma_stop),
      .dma_idle          (dma_idle),
      .bus_wait          (bus_wait),
      .bus_err_valid     (bus_err_valid),
      .bus_err_resp      (bus_err_resp),
      .bus_err_addr      (bus_err_addr),
      .bus_timeout       (bus_timeout),
      .vf_valid          (vf_valid),
      .vf_ready          (vf_ready),
      .vf_act_half       (vf_act_half),
      .vf_v_half         (vf_v_half),
      .vf_ntiles         (vf_ntiles),
      .vf_reg_ty0        (vf_reg_ty0),
      .vf_reg_tx0        (vf_reg_tx0),
      .vf_tile_y         (vf_tile_y),
      .vf_tile_x         (vf_tile_x),
      .vf_cb0            (vf_cb0),
      .vf_ncb            (vf_ncb),
      .vf_done           (vf_done),
      .vf_near           (vf_near),
      .wt_rd_en          (wt_rd_en),
      .wt_rd_half        (wt_rd_half),
      .wt_rd_row         (wt_rd_row),
      .wx_valid          (wx_valid),
      .wx_row            (wx_row),
      .vb_rd_en          (vb_rd_en),
      .vb_rd_half        (vb_rd_half),
      .vb_rd_addr        (vb_rd_addr),
      .cl_in_valid       (cl_in_valid),
      .cl_in_slot        (cl_in_slot),
      .cl_in_kb          (cl_in_kb),
      .cl_in_first       (cl_in_first),
      .cl_in_swap        (cl_in_swap),
      .cl_in_last        (cl_in_last),
      .cl_in_acc_half    (cl_in_acc_half),
      .cl_in_pass        (cl_in_pass),
      .cl_pass_done      (cl_pass_done),
      .cl_acc_pass       (cl_acc_pass),
      .dr_valid          (dr_valid),
      .dr_ready          (dr_ready),
      .dr_acc_half       (dr_acc_half),
      .dr_stg_half       (dr_stg_half),
      .dr_par_half       (dr_par_half),
      .dr_ntiles         (dr_ntiles),
      .dr_kb0            (dr_kb0),
      .dr_nkb            (dr_nkb),
      .dr_cnt_expect     (dr_cnt_expect),
      .dr_done           (dr_done),
      .sp_err_valid      (sp_err_valid),
      .sp_err_src        (sp_err_src),
      .sp_err_half       (sp_err_half),
      .sp_err_addr       (sp_err_addr),
      .xf_err_valid      (xf_err_valid),
      .xf_err_src        (xf_err_src),
      .xf_err_kind       (xf_err_kind),
      .xf_err_slot       (xf_err_slot),
      .xf_err_syndrome   (xf_err_syndrome),
      .xf_act_slot       (xf_act_slot),
      .xf_act_tag        (xf_act_tag),
      .xf_err_tag        (xf_err_tag),
      .cl_err_valid      (cl_err_valid),
      .cl_err_src        (cl_err_src),
      .cl_err_kind       (cl_err_kind),
      .cl_err_slot       (cl_err_slot),
      .cl_err_syndrome   (cl_err_syndrome),
      .cl_err_pass       (cl_err_pass),
      .out_err_valid     (out_err_valid),
      .out_err_src       (out_err_src),
      .out_err_kind      (out_err_kind),
      .out_err_slot      (out_err_slot),
      .out_err_syndrome  (out_err_syndrome),
      .sd_valid        (sd_valid),
      .sd_ready        (sd_ready),
      .sd_first        (sd_first),
      .sd_again        (sd_again),
      .sd_kb0          (sd_kb0),
      .sd_nkb          (sd_nkb),
      .sd_done         (sd_done),
      .sd_err          (sd_err),
      .sw_valid        (sw_valid),
      .sw_ready        (sw_ready),
      .sw_first        (sw_first),
      .sw_last         (sw_last),
      .sw_chunk        (sw_chunk),
      .sw_ntiles       (sw_ntiles),
      .sw_v_half       (sw_v_half),
      .sw_acc_half     (sw_acc_half),
      .sw_pass         (sw_pass),
      .sw_tag          (sw_tag),
      .sw_done         (sw_done),
      .sw_done_tag     (sw_done_tag),
      .cl_rd_pass      (cl_rd_pass)
  );

  // =========================================================================
  // DMA
  // =========================================================================
  sk_dma u_dma (
      .clk           (clk),
      .rst           (rst),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid_unit),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid_unit),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready_unit),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid_unit),
      .m_axi_arready (m_axi_arready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready_unit),
      .timeout_cycles(timeout_cycles),
      .bus_busy      (bus_busy),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr (desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data (desc_rsp_data),
      .desc_rsp_err  (desc_rsp_err),
      .cfg_conv1     (cfg_conv1),
      .cfg_c         (cfg_c),
      .cfg_k         (cfg_k),
      .cfg_cb        (cfg_cb),
      .cfg_h         (cfg_h),
      .cfg_w         (cfg_w),
      .cfg_ho        (cfg_ho),
      .cfg_wo        (cfg_wo),
      .cfg_bank_cols (cfg_bank_cols),
      .cfg_in_addr   (cfg_in_addr),
      .cfg_out_addr  (cfg_out_addr),
      .cfg_wt_addr   (cfg_wt_addr),
      .cfg_par_addr  (cfg_par_addr),
      .cfg_in_ps     (cfg_in_ps),
      .cfg_in_rs     (cfg_in_rs),
      .cfg_out_ps    (cfg_out_ps),
      .cfg_out_rs    (cfg_out_rs),
      .af_valid      (af_valid),
      .af_ready      (af_ready),
      .af_half       (af_half),
      .af_iy0        (af_iy0),
      .af_ix0        (af_ix0),
      .af_rows       (af_rows),
      .af_cols       (af_cols),
      .af_ly0        (af_ly0),
      .af_lx0        (af_lx0),
      .af_done       (af_done),
      .wf_valid      (wf_valid),
      .wf_ready      (wf_ready),
      .wf_half       (wf_half),
      .wf_kb0        (wf_kb0),
      .wf_nkb        (wf_nkb),
      .wf_cb0        (wf_cb0),
      .wf_ncb        (wf_ncb),
      .wf_rows       (wf_rows),
      .wf_par        (wf_par),
      .wf_row0       (wf_row0),
      .wf_done       (wf_done),
      .wo_valid      (wo_valid),
      .wo_ready      (wo_ready),
      .wo_stg_half   (wo_stg_half),
      .wo_ntiles     (wo_ntiles),
      .wo_tile_y     (wo_tile_y),
      .wo_tile_x     (wo_tile_x),
      .wo_kb0        (wo_kb0),
      .wo_nkb        (wo_nkb),
      .wo_read_done  (wo_read_done),
      .wo_retired    (wo_retired),
      .dma_stop      (dma_stop),
      .unit_clear    (unit_clear),
      .dma_idle      (dma_idle),
      .bus_wait      (bus_wait),
      .bus_err_valid (bus_err_valid),
      .bus_err_resp  (bus_err_resp),
      .bus_err_addr  (bus_err_addr),
      .bus_timeout   (bus_timeout),
      .act_wr_en     (act_wr_en),
      .act_wr_half   (act_wr_half),
      .act_wr_addr   (act_wr_addr),
      .act_wr_data   (act_wr_data),
      .wt_wr_en      (wt_wr_en),
      .wt_wr_half    (wt_wr_half),
      .wt_wr_row     (wt_wr_row),
      .wt_wr_data    (wt_wr_data),
      .par_wr_en     (par_wr_en),
      .par_wr_half   (par_wr_half),
      .par_wr_addr   (par_wr_addr),
      .par_wr_data   (par_wr_data),
      .stg_rd_en     (stg_rd_en),
      .stg_rd_half   (stg_rd_half),
      .stg_rd_addr   (stg_rd_addr),
      .stg_rd_data   (stg_rd_data),
      .sd_rd_valid     (sd_rd_valid),
      .sd_rd_ready     (sd_rd_ready),
      .sd_rd_addr      (sd_rd_addr),
      .sd_rd_beats     (sd_rd_beats),
      .sd_beat_valid   (sd_beat_valid),
      .sd_beat_ready   (sd_beat_ready),
      .sd_beat_data    (sd_beat_data)
  );

  assign m_axi_awid = 1'b0;
  assign m_axi_arid = 1'b0;

  // =========================================================================
  // Scratchpads
  // =========================================================================
  sk_spad #(
      .SPARSE(SPARSE)
  ) u_spad (
      .clk           (clk),
      .rst           (rst),
      .act_wr_en     (act_wr_en),
      .act_wr_half   (act_wr_half),
      .act_wr_addr   (act_wr_addr),
      .act_wr_data   (act_wr_data),
      .act_rd_en     (act_rd_en),
      .act_rd_half   (act_rd_half),
      .act_rd_addr   (act_rd_addr),
      .act_rd_data   (act_rd_data),
      .vb_wr_en      (vb_wr_en),
      .vb_wr_half    (vb_wr_half),
      .vb_wr_addr    (vb_wr_addr),
      .vb_wr_data    (vb_wr_data),
      .vb_rd_en      (vb_rd_en),
      .vb_rd_half    ((SPARSE != 0) ? svb_rd_half : vb_rd_half),
      .vb_rd_addr    (vb_rd_addr),
      .vb_rd_data    (vb_rd_data),
      .wt_wr_en      (wt_wr_en),
      .wt_wr_half    (wt_wr_half),
      .wt_wr_row     (wt_wr_row),
      .wt_wr_data    (wt_wr_data),
      .wt_rd_en      (wt_rd_en),
      .wt_rd_half    (wt_rd_half),
      .wt_rd_row     (wt_rd_row),
      .wt_rd_data    (wt_rd_data),
      .par_wr_en     (par_wr_en),
      .par_wr_half   (par_wr_half),
      .par_wr_addr   (par_wr_addr),
      .par_wr_data   (par_wr_data),
      .par_rd_en     (par_rd_en),
      .par_rd_half   (par_rd_half),
      .par_rd_addr   (par_rd_addr),
      .par_rd_data   (par_rd_data),
      .acc_rd_en     (acc_rd_en),
      .acc_rd_half   (acc_rd_half),
      .acc_rd_addr   (acc_rd_addr),
      .acc_rd_data   (acc_rd_data),
      .acc_wr_en     (acc_wr_en),
      .acc_wr_half   (acc_wr_half),
      .acc_wr_addr   (acc_wr_addr),
      .acc_wr_data   (acc_wr_data),
      .dacc_rd_en    (dacc_rd_en),
      .dacc_rd_half  (dacc_rd_half),
      .dacc_rd_addr  (dacc_rd_addr),
      .dacc_rd_data  (dacc_rd_data),
      .dacc_rd_skip  (dacc_rd_skip),
      .stg_wr_en     (stg_wr_en),
      .stg_wr_half   (stg_wr_half),
      .stg_wr_addr   (stg_wr_addr),
      .stg_wr_data   (stg_wr_data),
      .stg_ck_rd_en  (stg_ck_rd_en),
      .stg_ck_rd_half(stg_ck_rd_half),
      .stg_ck_rd_addr(stg_ck_rd_addr),
      .stg_ck_rd_dbe (stg_ck_rd_dbe),
      .stg_rd_en     (stg_rd_en),
      .stg_rd_half   (stg_rd_half),
      .stg_rd_addr   (stg_rd_addr),
      .stg_rd_data   (stg_rd_data),
      .corr_inc      (corr_inc),
      .sp_err_valid  (sp_err_valid),
      .sp_err_src    (sp_err_src),
      .sp_err_half   (sp_err_half),
      .sp_err_addr   (sp_err_addr),
      .svb_rd_en       (svb_rd_en),
      .svb_rd_guest    (svb_rd_guest),
      .svb_rd_addr     (svb_rd_addr),
      .wb_wr_en        (wb_wr_en),
      .wb_wr_lane      (wb_wr_lane),
      .wb_wr_addr      (wb_wr_addr),
      .wb_wr_data      (wb_wr_data),
      .wb_rd_en        (wb_rd_en),
      .wb_rd_addr      (wb_rd_addr),
      .wb_rd_data      (wb_rd_data),
      .bl_wr_en        (bl_wr_en),
      .bl_wr_lane      (bl_wr_lane),
      .bl_wr_addr      (bl_wr_addr),
      .bl_wr_data      (bl_wr_data),
      .bl_rd_en        (bl_rd_en),
      .bl_rd_addr      (bl_rd_addr),
      .bl_rd_data      (bl_rd_data),
      .wb_array_dbe    (wb_array_dbe),
      .wb_array_addr   (wb_array_addr),
      .bl_array_dbe    (bl_array_dbe),
      .sacc_rd_en      (sacc_rd_en),
      .sacc_rd_addr    (sacc_rd_addr),
      .sacc_wr_en      (sacc_wr_en),
      .sacc_wr_addr    (sacc_wr_addr)
  );

  // =========================================================================
  // Transform unit
  // =========================================================================
  sk_xform u_xform (
      .clk            (clk),
      .rst            (rst),
      .clear          (unit_clear),
      .cfg_pad        (cfg_pad),
      .cfg_conv1      (cfg_conv1),
      .cfg_h          (cfg_h),
      .cfg_w          (cfg_w),
      .cfg_cb         (cfg_cb),
      .cfg_bank_cols  (cfg_bank_cols),
      .vf_valid       (vf_valid),
      .vf_ready       (vf_ready),
      .vf_act_half    (vf_act_half),
      .vf_v_half      (vf_v_half),
      .vf_ntiles      (vf_ntiles),
      .vf_reg_ty0     (vf_reg_ty0),
      .vf_reg_tx0     (vf_reg_tx0),
      .vf_tile_y      (vf_tile_y),
      .vf_tile_x      (vf_tile_x),
      .vf_cb0         (vf_cb0),
      .vf_ncb         (vf_ncb),
      .vf_done        (vf_done),
      .vf_near        (vf_near),
      .act_rd_en      (act_rd_en),
      .act_rd_half    (act_rd_half),
      .act_rd_addr    (act_rd_addr),
      .act_rd_data    (act_rd_data),
      .act_rd_slot    (xf_act_slot),
      .act_rd_tag     (xf_act_tag),
      .vb_wr_en       (vb_wr_en),
      .vb_wr_half     (vb_wr_half),
      .vb_wr_addr     (vb_wr_addr),
      .vb_wr_data     (vb_wr_data),
      .wx_valid       (wx_valid),
      .wx_row         (wx_row),
      .wt_rd_data     (wt_rd_data),
      .wrow_valid     (wrow_valid),
      .wrow_idx       (wrow_idx),
      .wrow_u         (wrow_u),
      .wrow_uc        (wrow_uc),
      .xf_err_valid   (xf_err_valid),
      .xf_err_src     (xf_err_src),
      .xf_err_kind    (xf_err_kind),
      .xf_err_slot    (xf_err_slot),
      .xf_err_tag     (xf_err_tag),
      .xf_err_syndrome(xf_err_syndrome)
  );

  // =========================================================================
  // Systolic cluster
  // =========================================================================
  // The sparse build counts busy cycles where its list walkers feed the
  // arrays, since the command window also holds their gaps.
  assign busy_pulse = (SPARSE != 0) ? cl_busy : seq_busy_pulse;

  sk_cluster #(
      .SPARSE(SPARSE)
  ) u_cluster (
      .clk            (clk),
      .rst            (rst),
      .wrow_valid     (wrow_valid),
      .wrow_idx       (wrow_idx),
      .wrow_u         (wrow_u),
      .wrow_uc        (wrow_uc),
      .cl_in_valid    (cl_in_valid),
      .cl_in_v        (vb_rd_data),
      .cl_in_slot     (cl_in_slot),
      .cl_in_kb       (cl_in_kb),
      .cl_in_first    (cl_in_first),
      .cl_in_swap     (cl_in_swap),
      .cl_in_last     (cl_in_last),
      .cl_in_acc_half (cl_in_acc_half),
      .cl_in_pass     (cl_in_pass),
      .acc_rd_en      (acc_rd_en),
      .acc_rd_half    (acc_rd_half),
      .acc_rd_addr    (acc_rd_addr),
      .acc_rd_data    (acc_rd_data),
      .acc_wr_en      (acc_wr_en),
      .acc_wr_half    (acc_wr_half),
      .acc_wr_addr    (acc_wr_addr),
      .acc_wr_data    (acc_wr_data),
      .cl_pass_done   (cl_pass_done),
      .cl_acc_pass    (cl_acc_pass),
      .cl_err_valid   (cl_err_valid),
      .cl_err_src     (cl_err_src),
      .cl_err_kind    (cl_err_kind),
      .cl_err_slot    (cl_err_slot),
      .cl_err_syndrome(cl_err_syndrome),
      .cl_err_pass    (cl_err_pass),
      .sw_valid        (sw_valid),
      .sw_ready        (sw_ready),
      .sw_first        (sw_first),
      .sw_last         (sw_last),
      .sw_chunk        (sw_chunk),
      .sw_ntiles       (sw_ntiles),
      .sw_v_half       (sw_v_half),
      .sw_acc_half     (sw_acc_half),
      .sw_pass         (sw_pass),
      .sw_tag          (sw_tag),
      .sw_done         (sw_done),
      .sw_done_tag     (sw_done_tag),
      .cl_stop         (dma_stop),
      .cl_busy         (cl_busy),
      .cl_rd_pass      (cl_rd_pass),
      .sd_len          (sd_len),
      .bl_wr_en        (bl_wr_en),
      .svb_rd_en       (svb_rd_en),
      .svb_rd_half     (svb_rd_half),
      .svb_rd_guest    (svb_rd_guest),
      .svb_rd_addr     (svb_rd_addr),
      .wb_rd_en        (wb_rd_en),
      .wb_rd_addr      (wb_rd_addr),
      .wb_rd_data      (wb_rd_data),
      .bl_rd_en        (bl_rd_en),
      .bl_rd_addr      (bl_rd_addr),
      .bl_rd_data      (bl_rd_data),
      .sacc_rd_en      (sacc_rd_en),
      .sacc_rd_addr    (sacc_rd_addr),
      .sacc_wr_en      (sacc_wr_en),
      .sacc_wr_addr    (sacc_wr_addr)
  );

  // =========================================================================
  // Output unit
  // =========================================================================
  sk_out #(
      .SPARSE(SPARSE)
  ) u_out (
      .clk             (clk),
      .rst             (rst),
      .clear           (unit_clear),
      .cfg_conv1       (cfg_conv1),
      .cfg_relu        (cfg_relu),
      .cfg_k           (cfg_k),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_acc_half     (dr_acc_half),
      .dr_stg_half     (dr_stg_half),
      .dr_par_half     (dr_par_half),
      .dr_ntiles       (dr_ntiles),
      .dr_kb0          (dr_kb0),
      .dr_nkb          (dr_nkb),
      .dr_cnt_expect   (dr_cnt_expect),
      .dr_done         (dr_done),
      .dacc_rd_en      (dacc_rd_en),
      .dacc_rd_half    (dacc_rd_half),
      .dacc_rd_addr    (dacc_rd_addr),
      .dacc_rd_data    (dacc_rd_data),
      .par_rd_en       (par_rd_en),
      .par_rd_half     (par_rd_half),
      .par_rd_addr     (par_rd_addr),
      .par_rd_data     (par_rd_data),
      .stg_wr_en       (stg_wr_en),
      .stg_wr_half     (stg_wr_half),
      .stg_wr_addr     (stg_wr_addr),
      .stg_wr_data     (stg_wr_data),
      .stg_ck_rd_en    (stg_ck_rd_en),
      .stg_ck_rd_half  (stg_ck_rd_half),
      .stg_ck_rd_addr  (stg_ck_rd_addr),
      .stg_ck_rd_dbe   (stg_ck_rd_dbe),
      .out_err_valid   (out_err_valid),
      .out_err_src     (out_err_src),
      .out_err_kind    (out_err_kind),
      .out_err_slot    (out_err_slot),
      .out_err_syndrome(out_err_syndrome),
      .cnt_rd_en       (cnt_rd_en),
      .cnt_rd_kb       (cnt_rd_kb),
      .cnt_rd_guest    (cnt_rd_guest),
      .cnt_rd_data     (cnt_rd_data)
  );

  // =========================================================================
  // Sparse weight decoder
  // =========================================================================
  genvar r;

  generate
    if (SPARSE != 0) begin : g_sparse
      sk_sparse_dec u_sparse_dec (
          .clk          (clk),
          .rst          (rst),
          .flush        (dma_stop),
          .cfg_conv1    (cfg_conv1),
          .cfg_c        (cfg_c),
          .cfg_k        (cfg_k),
          .cfg_cb       (cfg_cb),
          .cfg_wt_addr  (cfg_wt_addr),
          .sd_valid     (sd_valid),
          .sd_ready     (sd_ready),
          .sd_first     (sd_first),
          .sd_again     (sd_again),
          .sd_kb0       (sd_kb0),
          .sd_nkb       (sd_nkb),
          .sd_done      (sd_done),
          .sd_err       (sd_err),
          .sd_rd_valid  (sd_rd_valid),
          .sd_rd_ready  (sd_rd_ready),
          .sd_rd_addr   (sd_rd_addr),
          .sd_rd_beats  (sd_rd_beats),
          .sd_beat_valid(sd_beat_valid),
          .sd_beat_ready(sd_beat_ready),
          .sd_beat_data (sd_beat_data),
          .wb_wr_en     (wb_wr_en),
          .wb_wr_lane   (wb_wr_lane),
          .wb_wr_addr   (wb_wr_addr),
          .wb_wr_data   (wb_wr_data),
          .bl_wr_en     (bl_wr_en),
          .bl_wr_lane   (bl_wr_lane),
          .bl_wr_addr   (bl_wr_addr),
          .bl_wr_data   (bl_wr_data),
          .wb_array_dbe (wb_array_dbe),
          .wb_array_addr(wb_array_addr),
          .bl_array_dbe (bl_array_dbe),
          .sd_len       (sd_len),
          .cnt_rd_en    (cnt_rd_en),
          .cnt_rd_kb    (cnt_rd_kb),
          .cnt_rd_guest (cnt_rd_guest),
          .cnt_rd_data  (cnt_rd_data)
      );
      // A drain word whose expected count is 0 is never used
      for (r = 0; r < SK_NARR; r = r + 1) begin : g_skip
        assign dacc_rd_skip[r] = cnt_rd_data[r*SK_BLKCNT_W+:SK_BLKCNT_W] == {SK_BLKCNT_W{1'b0}};
      end
    end else begin : g_dense
      assign dacc_rd_skip  = {SK_NARR{1'b0}};
      // Decoder requests and count reads go nowhere in the dense build
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sparse = &{1'b0, sd_valid, sd_first, sd_again, sd_kb0, sd_nkb, sd_rd_ready,
                             sd_beat_valid, sd_beat_data, cnt_rd_en, cnt_rd_kb, cnt_rd_guest,
                             wb_array_dbe, wb_array_addr, bl_array_dbe};
      /* verilator lint_on UNUSEDSIGNAL */

      assign sd_ready      = 1'b0;
      assign sd_done       = 1'b0;
      assign sd_err        = 1'b0;
      assign sd_rd_valid   = 1'b0;
      assign sd_rd_addr    = {SK_ADDR_W{1'b0}};
      assign sd_rd_beats   = 16'd0;
      assign sd_beat_ready = 1'b0;
      assign wb_wr_en      = {SK_NARR{1'b0}};
      assign wb_wr_lane    = {SK_NARR{1'b0}};
      assign wb_wr_addr    = {(2 * SK_WB_AW) {1'b0}};
      assign wb_wr_data    = {(2 * SK_WB_DW) {1'b0}};
      assign bl_wr_en      = {SK_NARR{1'b0}};
      assign bl_wr_lane    = {SK_NARR{1'b0}};
      assign bl_wr_addr    = {(2 * SK_BL_AW) {1'b0}};
      assign bl_wr_data    = {(2 * SK_BL_DW) {1'b0}};
      assign sd_len        = {(SK_NARR * SK_BLKCNT_W) {1'b0}};
      assign cnt_rd_data   = {(SK_NARR * SK_BLKCNT_W) {1'b0}};
    end
  endgenerate

endmodule
