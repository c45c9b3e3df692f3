// ---------------------------------------------------------------------------
// sk_xform.v : transform unit
// ---------------------------------------------------------------------------
module sk_xform (
    clk,
    rst,
    clear,
    cfg_pad,
    cfg_conv1,
    cfg_h,
    cfg_w,
    cfg_cb,
    cfg_bank_cols,
    vf_valid,
    vf_ready,
    vf_act_half,
    vf_v_half,
    vf_ntiles,
    vf_reg_ty0,
    vf_reg_tx0,
    vf_tile_y,
    vf_tile_x,
    vf_cb0,
    vf_ncb,
    vf_done,
    vf_near,
    act_rd_en,
    act_rd_half,
    act_rd_addr,
    act_rd_data,
    act_rd_slot,
    act_rd_tag,
    vb_wr_en,
    vb_wr_half,
    vb_wr_addr,
    vb_wr_data,
    wx_valid,
    wx_row,
    wt_rd_data,
    wrow_valid,
    wrow_idx,
    wrow_u,
    wrow_uc,
    xf_err_valid,
    xf_err_src,
    xf_err_kind,
    xf_err_slot,
    xf_err_tag,
    xf_err_syndrome
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst;
  input wire clear;

  // Configuration
  input wire cfg_pad;
  input wire cfg_conv1;
  input wire [SK_DIM_W-1:0] cfg_h;
  input wire [SK_DIM_W-1:0] cfg_w;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [3:0] cfg_bank_cols;

  // V fill command
  input wire vf_valid;
  output wire vf_ready;
  input wire vf_act_half;
  input wire vf_v_half;
  input wire [3:0] vf_ntiles;
  input wire [SK_TILE_W-1:0] vf_reg_ty0;
  input wire [SK_TILE_W-1:0] vf_reg_tx0;
  input wire [SK_SLOTS*SK_TILE_W-1:0] vf_tile_y;
  input wire [SK_SLOTS*SK_TILE_W-1:0] vf_tile_x;
  input wire [SK_CB_W-1:0] vf_cb0;
  input wire [3:0] vf_ncb;
  output wire vf_done;
  output wire vf_near;

  // Activation reads
  output wire [SK_ACT_BANKS-1:0] act_rd_en;
  output wire act_rd_half;
  output wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_rd_addr;
  input wire [SK_ACT_BANKS*SK_ACT_CW-1:0] act_rd_data;
  output wire [SK_SLOT_W-1:0] act_rd_slot;
  output wire act_rd_tag;

  // V buffer writes
  output wire vb_wr_en;
  output wire vb_wr_half;
  output wire [SK_VB_AW-1:0] vb_wr_addr;
  output wire [SK_NARR*SK_VB_DW-1:0] vb_wr_data;

  // Weight rows
  input wire wx_valid;
  input wire [2:0] wx_row;
  input wire [SK_WT_CW-1:0] wt_rd_data;
  output wire wrow_valid;
  output wire [2:0] wrow_idx;
  output wire [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  output wire [SK_NARR*SK_UC_W-1:0] wrow_uc;

  // Fault reports
  output wire xf_err_valid;
  output wire [SK_SRC_W-1:0] xf_err_src;
  output wire [SK_KIND_W-1:0] xf_err_kind;
  output wire [SK_SLOT_W-1:0] xf_err_slot;
  output wire xf_err_tag;
  output wire [31:0] xf_err_syndrome;

  // =========================================================================
  // Input transform
  // =========================================================================
  sk_xform_in u_in (
      .clk            (clk),
      .rst            (rst),
      .clear          (clear),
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
      .act_rd_slot    (act_rd_slot),
      .act_rd_tag     (act_rd_tag),
      .vb_wr_en       (vb_wr_en),
      .vb_wr_half     (vb_wr_half),
      .vb_wr_addr     (vb_wr_addr),
      .vb_wr_data     (vb_wr_data),
      .xf_err_valid   (xf_err_valid),
      .xf_err_kind    (xf_err_kind),
      .xf_err_slot    (xf_err_slot),
      .xf_err_tag     (xf_err_tag),
      .xf_err_syndrome(xf_err_syndrome)
  );

  assign xf_err_src = SK_SRC_IN_XFORM;

  // =========================================================================
  // Dense weight transform
  // =========================================================================
  sk_xform_wt u_wt (
      .clk       (clk),
      .rst       (rst),
      .cfg_conv1 (cfg_conv1),
      .wx_valid  (wx_valid),
      .wx_row    (wx_row),
      .wt_rd_data(wt_rd_data),
      .wrow_valid(wrow_valid),
      .wrow_idx  (wrow_idx),
      .wrow_u    (wrow_u),
      .wrow_uc   (wrow_uc)
  );

endmodule
