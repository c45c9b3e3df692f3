// ---------------------------------------------------------------------------
// sk_xform_in.v : input transform and its sum check
// ---------------------------------------------------------------------------
module sk_xform_in (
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
    xf_err_valid,
    xf_err_kind,
    xf_err_slot,
    xf_err_tag,
    xf_err_syndrome
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Window and coordinate widths
  localparam integer WIN = 4;
  localparam integer WIN_PIX = WIN * WIN;
  localparam integer CBL_W = 3;  // cb within a chunk
  localparam integer TILE_OFF_W = 3;  // tile offset within a region, 0 to 7
  localparam integer GRP_W = TILE_OFF_W;  // 4-pixel group of a local pixel, 0 to 7
  localparam integer AW = SK_ACT_AW;
  localparam integer DW = SK_ACT_DW;
  localparam integer CW = SK_ACT_CW;

  // Arithmetic widths
  localparam integer ROWT_W = SK_D_W + 1;  // B^T d
  localparam integer PAIR_W = SK_D_W + 1;
  localparam integer QUAD_W = SK_D_W + 2;
  localparam integer VPAIR_W = SK_V_W + 1;
  localparam integer VQUAD_W = SK_V_W + 2;
  localparam integer SUM_W = 16;  // channel sums and their difference

  // The sum path adds (x ^ 8'hff) for each pixel of weight -1, which is
  // -x - 1. Exactly six pixels of a 3x3 window have weight -1, so 6 restores
  // the sum whether or not those pixels are padding. A 1x1 window has none.
  localparam [SUM_W-1:0] NEG_FIX = 6;

  // Pipeline stages, counted from the issue counters
  localparam integer ST_TILE = 1;
  localparam integer ST_GRID = ST_TILE + 1;
  localparam integer ST_REQ = ST_GRID + 1;
  localparam integer ST_RET = ST_REQ + 2;
  localparam integer ST_WR = SK_VF_WR_LAT - 1;
  localparam integer ST_NEAR = ST_WR - SK_VF_NEAR;
  localparam integer ST_VSUM = 10;
  localparam integer NSTAGE = ST_VSUM;

  input wire clk;
  input wire rst;
  input wire clear;

  input wire cfg_pad;
  input wire cfg_conv1;
  input wire [SK_DIM_W-1:0] cfg_h;
  input wire [SK_DIM_W-1:0] cfg_w;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [3:0] cfg_bank_cols;

  input wire vf_valid;
  output wire vf_ready;
  input wire vf_act_half;
  input wire vf_v_half;
  input wire [3:0] vf_ntiles;
  /* verilator lint_off UNUSEDSIGNAL */  // a region spans at most 8 tiles, so only low bits matter
  input wire [SK_TILE_W-1:0] vf_reg_ty0;
  input wire [SK_TILE_W-1:0] vf_reg_tx0;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SK_SLOTS*SK_TILE_W-1:0] vf_tile_y;
  input wire [SK_SLOTS*SK_TILE_W-1:0] vf_tile_x;
  input wire [SK_CB_W-1:0] vf_cb0;
  input wire [3:0] vf_ncb;
  output wire vf_done;
  output wire vf_near;

  output wire [SK_ACT_BANKS-1:0] act_rd_en;
  output wire act_rd_half;
  output wire [SK_ACT_BANKS*AW-1:0] act_rd_addr;
  input wire [SK_ACT_BANKS*CW-1:0] act_rd_data;
  output wire [SK_SLOT_W-1:0] act_rd_slot;
  output wire act_rd_tag;

  output wire vb_wr_en;
  output wire vb_wr_half;
  output wire [SK_VB_AW-1:0] vb_wr_addr;
  output wire [SK_NARR*SK_VB_DW-1:0] vb_wr_data;

  output wire xf_err_valid;
  output wire [SK_KIND_W-1:0] xf_err_kind;
  output wire [SK_SLOT_W-1:0] xf_err_slot;
  output wire xf_err_tag;
  output wire [31:0] xf_err_syndrome;

  genvar a;
  genvar b;
  genvar j;
  genvar k;
  integer n;

  // =========================================================================
  // Command and window issue
  // =========================================================================
  reg ready_reg;
  reg issue_reg;
  reg empty_reg;
  reg [SK_SLOT_W-1:0] slot_reg;
  reg [CBL_W-1:0] cb_local_reg;

  reg act_half_reg;
  reg v_dest_reg;
  reg v_half_reg;
  reg [3:0] ntiles_reg;
  reg [3:0] ncb_reg;
  reg [TILE_OFF_W-1:0] region_ty0_reg;
  reg [TILE_OFF_W-1:0] region_tx0_reg;
  reg [SK_SLOTS*SK_TILE_W-1:0] tile_y_reg;
  reg [SK_SLOTS*SK_TILE_W-1:0] tile_x_reg;
  reg [SK_CB_W-1:0] cb0_reg;
  reg [AW-1:0] row_stride_reg;

  reg cmd_par_reg;

  reg [NSTAGE:1] valid_pipe_reg;
  reg [NSTAGE:1] last_pipe_reg;
  reg [ST_REQ:1] act_half_pipe_reg;
  reg [ST_REQ:1] act_half_par_pipe_reg;
  reg [ST_WR-1:1] v_half_pipe_reg;
  reg [ST_VSUM:ST_WR+1] v_tag_pipe_reg;
  reg [NSTAGE*SK_SLOT_W-1:0] slot_pipe_reg;
  reg [ST_WR*CBL_W-1:0] cb_local_pipe_reg;
  reg [ST_WR:1] v_addr_par_pipe_reg;

  wire accept = vf_valid & ready_reg;
  wire cmd_empty = (vf_ntiles == 4'd0) | (vf_ncb == 4'd0);

  // The loops also end at the last slot and cb that a chunk can hold. A
  // flipped count of 0 or above 8 would otherwise never match, and the V
  // fill would hold off the recovery that its own command check started.
  wire slot_end = ({1'b0, slot_reg} == ntiles_reg - 4'd1) | (&slot_reg);
  wire cb_end = ({1'b0, cb_local_reg} == ncb_reg - 4'd1) | (&cb_local_reg);
  wire issue_last = issue_reg & slot_end & cb_end;
  wire chunk_end = last_pipe_reg[ST_VSUM];

  // Bank rows are bank_cols x CB words apart
  wire [AW-1:0] row_stride_next = {{(AW - 4) {1'b0}}, cfg_bank_cols} *
      {{(AW - SK_CB_W) {1'b0}}, cfg_cb};

  always @(posedge clk) begin
    if (rst) begin
      ready_reg    <= 1'b0;
      issue_reg    <= 1'b0;
      empty_reg    <= 1'b0;
      slot_reg     <= {SK_SLOT_W{1'b0}};
      cb_local_reg <= {CBL_W{1'b0}};
      act_half_reg <= 1'b0;
      v_dest_reg   <= 1'b0;
    end else if (clear) begin
      ready_reg    <= 1'b0;
      issue_reg    <= 1'b0;
      empty_reg    <= 1'b0;
      slot_reg     <= {SK_SLOT_W{1'b0}};
      cb_local_reg <= {CBL_W{1'b0}};
    end else begin
      empty_reg <= 1'b0;

      if (accept) begin
        ready_reg    <= 1'b0;
        issue_reg    <= ~cmd_empty;
        empty_reg    <= cmd_empty;
        slot_reg     <= {SK_SLOT_W{1'b0}};
        cb_local_reg <= {CBL_W{1'b0}};
        act_half_reg <= vf_act_half;
        v_dest_reg   <= vf_v_half;
      end else begin
        if (issue_reg) begin
          if (slot_end) begin
            slot_reg     <= {SK_SLOT_W{1'b0}};
            cb_local_reg <= cb_local_reg + 1'b1;
          end else begin
            slot_reg <= slot_reg + 1'b1;
          end

          if (issue_last) begin
            issue_reg <= 1'b0;
          end
        end

        // The next fill is taken once the last window of this one is issued
        ready_reg <= ~issue_reg | issue_last;
      end
    end
  end

  // The command is held for the whole chunk, and its parity is checked in
  // every busy cycle, because every address of the chunk comes from it
  wire cmd_par_next = ^{
    vf_act_half,
    vf_v_half,
    vf_ntiles,
    vf_ncb,
    vf_reg_ty0[TILE_OFF_W-1:0],
    vf_reg_tx0[TILE_OFF_W-1:0],
    vf_tile_y,
    vf_tile_x,
    vf_cb0,
    row_stride_next
  };
  wire cmd_par = ^{
    act_half_reg,
    v_dest_reg,
    ntiles_reg,
    ncb_reg,
    region_ty0_reg,
    region_tx0_reg,
    tile_y_reg,
    tile_x_reg,
    cb0_reg,
    row_stride_reg
  };

  always @(posedge clk) begin
    if (accept) begin
      ntiles_reg     <= vf_ntiles;
      ncb_reg        <= vf_ncb;
      region_ty0_reg <= vf_reg_ty0[TILE_OFF_W-1:0];
      region_tx0_reg <= vf_reg_tx0[TILE_OFF_W-1:0];
      tile_y_reg     <= vf_tile_y;
      tile_x_reg     <= vf_tile_x;
      cb0_reg        <= vf_cb0;
      row_stride_reg <= row_stride_next;
      cmd_par_reg    <= cmd_par_next;
    end
  end

  // Window tags. The V write enable, address and half get their parity
  // from the issue counters and travel with it to the write. The read half
  // gets its own parity bit, checked with the bank requests, because a fill
  // can be taken while the windows of the one before are still in flight.
  wire v_addr_par_next = ^{issue_reg, cb_local_reg, slot_reg, v_dest_reg};
  wire act_half_par_next = ~act_half_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg        <= {NSTAGE{1'b0}};
      last_pipe_reg         <= {NSTAGE{1'b0}};
      act_half_pipe_reg     <= {ST_REQ{1'b0}};
      act_half_par_pipe_reg <= {ST_REQ{1'b0}};
      v_half_pipe_reg       <= {(ST_WR - 1) {1'b0}};
      v_half_reg            <= 1'b0;
      v_tag_pipe_reg        <= {(ST_VSUM - ST_WR) {1'b0}};
      slot_pipe_reg         <= {NSTAGE * SK_SLOT_W{1'b0}};
      cb_local_pipe_reg     <= {ST_WR * CBL_W{1'b0}};
      v_addr_par_pipe_reg   <= {ST_WR{1'b0}};
    end else begin
      valid_pipe_reg        <= {valid_pipe_reg[NSTAGE-1:1], issue_reg};
      last_pipe_reg         <= {last_pipe_reg[NSTAGE-1:1], issue_last | empty_reg};
      act_half_pipe_reg     <= {act_half_pipe_reg[ST_REQ-1:1], act_half_reg};
      act_half_par_pipe_reg <= {act_half_par_pipe_reg[ST_REQ-1:1], act_half_par_next};
      v_half_pipe_reg       <= {v_half_pipe_reg[ST_WR-2:1], v_dest_reg};
      v_half_reg            <= v_half_pipe_reg[ST_WR-1];
      v_tag_pipe_reg        <= {v_tag_pipe_reg[ST_VSUM-1:ST_WR+1], v_half_reg};
      slot_pipe_reg         <= {slot_pipe_reg[(NSTAGE-1)*SK_SLOT_W-1:0], slot_reg};
      cb_local_pipe_reg     <= {cb_local_pipe_reg[(ST_WR-1)*CBL_W-1:0], cb_local_reg};
      v_addr_par_pipe_reg   <= {v_addr_par_pipe_reg[ST_WR-1:1], v_addr_par_next};
    end
  end

  assign vf_ready = ready_reg;

  // =========================================================================
  // Stage 1: tile select
  // =========================================================================
  reg [SK_CB_W-1:0] tile_cb_reg;
  reg [TILE_OFF_W-1:0] tile_dy_reg;
  reg [TILE_OFF_W-1:0] tile_dx_reg;
  reg [SK_COORD_W-1:0] patch_y_reg;
  reg [SK_COORD_W-1:0] patch_x_reg;

  wire [SK_TILE_W-1:0] tile_y = tile_y_reg[slot_reg*SK_TILE_W+:SK_TILE_W];
  wire [SK_TILE_W-1:0] tile_x = tile_x_reg[slot_reg*SK_TILE_W+:SK_TILE_W];
  wire [SK_COORD_W-1:0] pad_coord = {{(SK_COORD_W - 1) {1'b0}}, cfg_pad};

  // A 3x3 patch starts at (2 ty - pad, 2 tx - pad), a 1x1 patch at (4 ty, 4 tx)
  wire [SK_COORD_W-1:0] patch_y_next = cfg_conv1 ?
      {{(SK_COORD_W - SK_TILE_W - 2) {1'b0}}, tile_y, 2'b00} :
      {{(SK_COORD_W - SK_TILE_W - 1) {1'b0}}, tile_y, 1'b0} - pad_coord;
  wire [SK_COORD_W-1:0] patch_x_next = cfg_conv1 ?
      {{(SK_COORD_W - SK_TILE_W - 2) {1'b0}}, tile_x, 2'b00} :
      {{(SK_COORD_W - SK_TILE_W - 1) {1'b0}}, tile_x, 1'b0} - pad_coord;
  wire [SK_CB_W-1:0] tile_cb_next = cb0_reg + {{(SK_CB_W - CBL_W) {1'b0}}, cb_local_reg};
  wire [TILE_OFF_W-1:0] tile_dy_next = tile_y[TILE_OFF_W-1:0] - region_ty0_reg;
  wire [TILE_OFF_W-1:0] tile_dx_next = tile_x[TILE_OFF_W-1:0] - region_tx0_reg;

  // Parity of the stage, checked as stage 2 reads it
  reg tile_par_reg;

  always @(posedge clk) begin
    tile_cb_reg  <= tile_cb_next;
    tile_dy_reg  <= tile_dy_next;
    tile_dx_reg  <= tile_dx_next;
    patch_y_reg  <= patch_y_next;
    patch_x_reg  <= patch_x_next;
    tile_par_reg <= ^{tile_cb_next, tile_dy_next, tile_dx_next, patch_y_next, patch_x_next};
  end

  wire tile_par_fail = ^{
    tile_par_reg, tile_cb_reg, tile_dy_reg, tile_dx_reg, patch_y_reg, patch_x_reg
  };

  // =========================================================================
  // Stage 2: window rows and columns
  // =========================================================================
  reg [WIN-1:0] grid_row_ok_reg;
  reg [WIN-1:0] grid_col_ok_reg;
  reg [WIN*AW-1:0] grid_row_off_reg;
  reg [WIN*AW-1:0] grid_col_off_reg;
  reg [1:0] grid_rot_y_reg;
  reg [1:0] grid_rot_x_reg;

  wire [WIN-1:0] row_ok_next;
  wire [WIN-1:0] col_ok_next;
  wire [WIN*AW-1:0] row_off_next;
  wire [WIN*AW-1:0] col_off_next;
  wire [SK_COORD_W-1:0] height = {{(SK_COORD_W - SK_DIM_W) {1'b0}}, cfg_h};
  wire [SK_COORD_W-1:0] width = {{(SK_COORD_W - SK_DIM_W) {1'b0}}, cfg_w};

  generate
    for (a = 0; a < WIN; a = a + 1) begin : g_grid
      localparam [SK_COORD_W-1:0] PIX_OFF = a;
      localparam [GRP_W-1:0] LOWER_HALF = {GRP_W{1'b0}};
      localparam [GRP_W-1:0] UPPER_HALF = {{(GRP_W - 1) {1'b0}}, 1'b1};
      localparam [GRP_W-1:0] CARRY = (a >= 2) ? UPPER_HALF : LOWER_HALF;

      // Group of local pixel 2 d + a is d / 2, plus one for an odd d past the
      // middle of the window. Local pixel 4 d + a of a 1x1 window is in group d.
      wire [GRP_W-1:0] carry_y = CARRY & {GRP_W{tile_dy_reg[0]}};
      wire [GRP_W-1:0] carry_x = CARRY & {GRP_W{tile_dx_reg[0]}};
      wire [GRP_W-1:0] group_y = cfg_conv1 ? tile_dy_reg :
          {1'b0, tile_dy_reg[TILE_OFF_W-1:1]} + carry_y;
      wire [GRP_W-1:0] group_x = cfg_conv1 ? tile_dx_reg :
          {1'b0, tile_dx_reg[TILE_OFF_W-1:1]} + carry_x;
      wire [SK_COORD_W-1:0] pixel_y = patch_y_reg + PIX_OFF;
      wire [SK_COORD_W-1:0] pixel_x = patch_x_reg + PIX_OFF;

      // Pixels outside the tensor are never read
      assign row_ok_next[a] = ~pixel_y[SK_COORD_W-1] & (pixel_y < height);
      assign col_ok_next[a] = ~pixel_x[SK_COORD_W-1] & (pixel_x < width);

      assign row_off_next[a*AW+:AW] = {{(AW - GRP_W) {1'b0}}, group_y} * row_stride_reg;
      assign col_off_next[a*AW+:AW] = {{(AW - GRP_W) {1'b0}}, group_x} *
          {{(AW - SK_CB_W) {1'b0}}, cfg_cb} + {{(AW - SK_CB_W) {1'b0}}, tile_cb_reg};
    end
  endgenerate

  wire [1:0] rot_y_next = {tile_dy_reg[0] & ~cfg_conv1, 1'b0};
  wire [1:0] rot_x_next = {tile_dx_reg[0] & ~cfg_conv1, 1'b0} + tile_cb_reg[1:0];

  // The grid parity is checked as the bank requests are formed. The rotation
  // parity travels with the rotation to the window unmux, because a 1x1 sum
  // check cannot see pixels moved within a window.
  reg grid_par_reg;
  reg grid_rot_par_reg;

  always @(posedge clk) begin
    grid_row_ok_reg  <= row_ok_next;
    grid_col_ok_reg  <= col_ok_next;
    grid_row_off_reg <= row_off_next;
    grid_col_off_reg <= col_off_next;
    grid_rot_y_reg   <= rot_y_next;
    grid_rot_x_reg   <= rot_x_next;
    grid_par_reg     <= ^{row_ok_next, col_ok_next, row_off_next, col_off_next};
    grid_rot_par_reg <= ^{rot_y_next, rot_x_next};
  end

  wire grid_par_fail = ^{
    grid_par_reg, grid_row_ok_reg, grid_col_ok_reg, grid_row_off_reg, grid_col_off_reg
  };

  // =========================================================================
  // Stage 3: bank requests
  // =========================================================================
  // Bank (r, c) holds window pixel ((r - rot_y) mod 4, (c - rot_x) mod 4).
  reg [SK_ACT_BANKS-1:0] act_rd_en_reg;
  reg [SK_ACT_BANKS*AW-1:0] act_rd_addr_reg;
  reg [SK_ACT_BANKS-1:0] act_rd_par_reg;
  reg [SK_ACT_BANKS-1:0] req_sum_en_reg;
  reg [SK_ACT_BANKS-1:0] req_sum_neg_reg;
  reg [1:0] req_rot_y_reg;
  reg [1:0] req_rot_x_reg;
  reg req_rot_par_reg;

  wire [SK_ACT_BANKS-1:0] bank_inside_next;
  wire [SK_ACT_BANKS-1:0] bank_en_next;
  wire [SK_ACT_BANKS*AW-1:0] bank_addr_next;
  wire [SK_ACT_BANKS-1:0] bank_neg_next;
  wire [SK_ACT_BANKS-1:0] bank_par_next;
  wire [SK_ACT_BANKS-1:0] bank_par_fail;

  generate
    for (a = 0; a < WIN; a = a + 1) begin : g_bank_row
      for (b = 0; b < WIN; b = b + 1) begin : g_bank_col
        localparam integer BANK = a * WIN + b;
        localparam [1:0] BANK_ROW = a;
        localparam [1:0] BANK_COL = b;

        wire [1:0] win_row = BANK_ROW - grid_rot_y_reg;
        wire [1:0] win_col = BANK_COL - grid_rot_x_reg;

        assign bank_inside_next[BANK] = grid_row_ok_reg[win_row] & grid_col_ok_reg[win_col];
        assign bank_en_next[BANK] = valid_pipe_reg[ST_GRID] & bank_inside_next[BANK];
        assign bank_addr_next[BANK*AW+:AW] = grid_row_off_reg[win_row*AW+:AW] +
            grid_col_off_reg[win_col*AW+:AW];
        assign bank_neg_next[BANK] = ~cfg_conv1 & ((win_row == 2'd3) ^ (win_col == 2'd3));

        // Read request parity, checked as the request leaves for the bank
        assign bank_par_next[BANK] = ^{bank_en_next[BANK], bank_addr_next[BANK*AW+:AW]};
        assign bank_par_fail[BANK] = ^{
          act_rd_par_reg[BANK], act_rd_en_reg[BANK], act_rd_addr_reg[BANK*AW+:AW]
        };
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      act_rd_en_reg  <= {SK_ACT_BANKS{1'b0}};
      req_sum_en_reg <= {SK_ACT_BANKS{1'b0}};
    end else begin
      act_rd_en_reg  <= bank_en_next;
      req_sum_en_reg <= bank_inside_next;
    end
  end

  always @(posedge clk) begin
    act_rd_addr_reg <= bank_addr_next;
    act_rd_par_reg  <= bank_par_next;
    req_sum_neg_reg <= bank_neg_next;
    req_rot_y_reg   <= grid_rot_y_reg;
    req_rot_x_reg   <= grid_rot_x_reg;
    req_rot_par_reg <= grid_rot_par_reg;
  end

  assign act_rd_en   = act_rd_en_reg;
  assign act_rd_half = act_half_pipe_reg[ST_REQ];
  assign act_rd_addr = act_rd_addr_reg;
  assign act_rd_slot = slot_pipe_reg[ST_RET*SK_SLOT_W-1-:SK_SLOT_W];
  assign act_rd_tag  = v_half_pipe_reg[ST_RET];

  // =========================================================================
  // Stages 4 and 5: read latency
  // =========================================================================
  // The transform and the sum check mask padding with their own copies of
  // the bank enables, so one flipped enable cannot corrupt both alike. The
  // sum copy is not gated by the window valid, which also keeps synthesis
  // from merging the two.
  reg [SK_ACT_BANKS-1:0] wait_xf_en_reg;
  reg [SK_ACT_BANKS-1:0] wait_sum_en_reg;
  reg [SK_ACT_BANKS-1:0] wait_sum_neg_reg;
  reg [1:0] wait_rot_y_reg;
  reg [1:0] wait_rot_x_reg;
  reg wait_rot_par_reg;
  reg [SK_ACT_BANKS-1:0] ret_xf_en_reg;
  reg [SK_ACT_BANKS-1:0] ret_sum_en_reg;
  reg [SK_ACT_BANKS-1:0] ret_sum_neg_reg;
  reg [1:0] ret_rot_y_reg;
  reg [1:0] ret_rot_x_reg;
  reg ret_rot_par_reg;

  always @(posedge clk) begin
    if (rst) begin
      wait_xf_en_reg  <= {SK_ACT_BANKS{1'b0}};
      wait_sum_en_reg <= {SK_ACT_BANKS{1'b0}};
      ret_xf_en_reg   <= {SK_ACT_BANKS{1'b0}};
      ret_sum_en_reg  <= {SK_ACT_BANKS{1'b0}};
    end else begin
      wait_xf_en_reg  <= act_rd_en_reg;
      wait_sum_en_reg <= req_sum_en_reg;
      ret_xf_en_reg   <= wait_xf_en_reg;
      ret_sum_en_reg  <= wait_sum_en_reg;
    end
  end

  always @(posedge clk) begin
    wait_sum_neg_reg <= req_sum_neg_reg;
    wait_rot_y_reg   <= req_rot_y_reg;
    wait_rot_x_reg   <= req_rot_x_reg;
    wait_rot_par_reg <= req_rot_par_reg;
    ret_sum_neg_reg  <= wait_sum_neg_reg;
    ret_rot_y_reg    <= wait_rot_y_reg;
    ret_rot_x_reg    <= wait_rot_x_reg;
    ret_rot_par_reg  <= wait_rot_par_reg;
  end

  // =========================================================================
  // Stage 6: decode, window unmux and first sum levels
  // =========================================================================
  // The banks return codewords, decoded here where the transform and the sum
  // check part, so no register holds decoded pixels that feed both.
  wire [SK_ACT_BANKS*DW-1:0] act_word;

  generate
    for (a = 0; a < SK_ACT_BANKS; a = a + 1) begin : g_dec
      // The scratchpad port reports and counts errors, so the flags are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire single_unused;
      wire double_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      sk_secded_word #(
          .LANES  (1),
          .LANE_DW(DW),
          .TAIL_DW(0),
          .DW     (DW),
          .CW     (CW)
      ) u_dec (
          .code      (act_rd_data[a*CW+:CW]),
          .data      (act_word[a*DW+:DW]),
          .single_err(single_unused),
          .double_err(double_unused)
      );
    end
  endgenerate

  reg [WIN_PIX*DW-1:0] win_reg;
  reg [SK_NROW*WIN*QUAD_W-1:0] dquad_reg;

  wire [WIN_PIX*DW-1:0] win_next;
  wire [SK_NROW*WIN*QUAD_W-1:0] dquad_next;

  generate
    for (a = 0; a < WIN; a = a + 1) begin : g_win_row
      for (b = 0; b < WIN; b = b + 1) begin : g_win_col
        localparam [1:0] WIN_ROW = a;
        localparam [1:0] WIN_COL = b;

        wire [1:0] bank_row = WIN_ROW + ret_rot_y_reg;
        wire [1:0] bank_col = WIN_COL + ret_rot_x_reg;
        wire [3:0] bank = {bank_row, bank_col};

        assign win_next[(a*WIN+b)*DW+:DW] = act_word[bank*DW+:DW] & {DW{ret_xf_en_reg[bank]}};
      end
    end

    // Bank-order sum of s_a s_b d, four banks per quad
    for (j = 0; j < SK_NROW; j = j + 1) begin : g_dsum
      for (k = 0; k < WIN; k = k + 1) begin : g_quad
        wire [SK_D_W-1:0] x[0:WIN-1];
        wire signed [PAIR_W-1:0] pair0;
        wire signed [PAIR_W-1:0] pair1;

        for (a = 0; a < WIN; a = a + 1) begin : g_term
          localparam integer BANK = k * WIN + a;
          assign x[a] = (act_word[BANK*DW+j*SK_D_W+:SK_D_W] & {SK_D_W{ret_sum_en_reg[BANK]}}) ^
              {SK_D_W{ret_sum_neg_reg[BANK]}};
        end

        assign pair0 = {x[0][SK_D_W-1], x[0]} + {x[1][SK_D_W-1], x[1]};
        assign pair1 = {x[2][SK_D_W-1], x[2]} + {x[3][SK_D_W-1], x[3]};
        assign dquad_next[(j*WIN+k)*QUAD_W+:QUAD_W] = {pair0[PAIR_W-1], pair0} +
            {pair1[PAIR_W-1], pair1};
      end
    end
  endgenerate

  always @(posedge clk) begin
    win_reg   <= win_next;
    dquad_reg <= dquad_next;
  end

  // =========================================================================
  // Stage 7: B^T d
  // =========================================================================
  // A 1x1 window passes through this stage and the next unchanged.
  reg [WIN_PIX*SK_NROW*ROWT_W-1:0] row_reg;
  reg [SK_NROW*SUM_W-1:0] dsum_row_reg;

  wire [WIN_PIX*SK_NROW*ROWT_W-1:0] row_next;
  wire [SK_NROW*SUM_W-1:0] dsum_next;

  generate
    for (j = 0; j < SK_NROW; j = j + 1) begin : g_bt
      for (b = 0; b < WIN; b = b + 1) begin : g_col
        wire [SK_D_W-1:0] d0 = win_reg[(0*WIN+b)*DW+j*SK_D_W+:SK_D_W];
        wire [SK_D_W-1:0] d1 = win_reg[(1*WIN+b)*DW+j*SK_D_W+:SK_D_W];
        wire [SK_D_W-1:0] d2 = win_reg[(2*WIN+b)*DW+j*SK_D_W+:SK_D_W];
        wire [SK_D_W-1:0] d3 = win_reg[(3*WIN+b)*DW+j*SK_D_W+:SK_D_W];
        wire [ROWT_W-1:0] e0 = {d0[SK_D_W-1], d0};
        wire [ROWT_W-1:0] e1 = {d1[SK_D_W-1], d1};
        wire [ROWT_W-1:0] e2 = {d2[SK_D_W-1], d2};
        wire [ROWT_W-1:0] e3 = {d3[SK_D_W-1], d3};

        assign row_next[((0*WIN+b)*SK_NROW+j)*ROWT_W+:ROWT_W] = cfg_conv1 ? e0 : e0 - e2;
        assign row_next[((1*WIN+b)*SK_NROW+j)*ROWT_W+:ROWT_W] = cfg_conv1 ? e1 : e1 + e2;
        assign row_next[((2*WIN+b)*SK_NROW+j)*ROWT_W+:ROWT_W] = cfg_conv1 ? e2 : e2 - e1;
        assign row_next[((3*WIN+b)*SK_NROW+j)*ROWT_W+:ROWT_W] = cfg_conv1 ? e3 : e1 - e3;
      end

      wire [QUAD_W-1:0] q0 = dquad_reg[(j*WIN+0)*QUAD_W+:QUAD_W];
      wire [QUAD_W-1:0] q1 = dquad_reg[(j*WIN+1)*QUAD_W+:QUAD_W];
      wire [QUAD_W-1:0] q2 = dquad_reg[(j*WIN+2)*QUAD_W+:QUAD_W];
      wire [QUAD_W-1:0] q3 = dquad_reg[(j*WIN+3)*QUAD_W+:QUAD_W];

      assign dsum_next[j*SUM_W+:SUM_W] = {{(SUM_W - QUAD_W) {q0[QUAD_W-1]}}, q0} +
          {{(SUM_W - QUAD_W) {q1[QUAD_W-1]}}, q1} + {{(SUM_W - QUAD_W) {q2[QUAD_W-1]}}, q2} +
          {{(SUM_W - QUAD_W) {q3[QUAD_W-1]}}, q3} + (NEG_FIX & {SUM_W{~cfg_conv1}});
    end
  endgenerate

  always @(posedge clk) begin
    row_reg      <= row_next;
    dsum_row_reg <= dsum_next;
  end

  // =========================================================================
  // Stage 8: V = (B^T d) B with parity, V buffer write
  // =========================================================================
  reg [SK_NARR*SK_VB_DW-1:0] vb_wr_data_reg;
  reg [SK_NROW*SUM_W-1:0] dsum_wr_reg;

  wire [SK_NARR*SK_VB_DW-1:0] v_next;

  generate
    for (j = 0; j < SK_NROW; j = j + 1) begin : g_v
      for (a = 0; a < WIN; a = a + 1) begin : g_row
        wire [ROWT_W-1:0] t0 = row_reg[((a*WIN+0)*SK_NROW+j)*ROWT_W+:ROWT_W];
        wire [ROWT_W-1:0] t1 = row_reg[((a*WIN+1)*SK_NROW+j)*ROWT_W+:ROWT_W];
        wire [ROWT_W-1:0] t2 = row_reg[((a*WIN+2)*SK_NROW+j)*ROWT_W+:ROWT_W];
        wire [ROWT_W-1:0] t3 = row_reg[((a*WIN+3)*SK_NROW+j)*ROWT_W+:ROWT_W];
        wire [SK_V_W-1:0] e0 = {{(SK_V_W - ROWT_W) {t0[ROWT_W-1]}}, t0};
        wire [SK_V_W-1:0] e1 = {{(SK_V_W - ROWT_W) {t1[ROWT_W-1]}}, t1};
        wire [SK_V_W-1:0] e2 = {{(SK_V_W - ROWT_W) {t2[ROWT_W-1]}}, t2};
        wire [SK_V_W-1:0] e3 = {{(SK_V_W - ROWT_W) {t3[ROWT_W-1]}}, t3};
        wire [SK_V_W-1:0] v0 = cfg_conv1 ? e0 : e0 - e2;
        wire [SK_V_W-1:0] v1 = cfg_conv1 ? e1 : e1 + e2;
        wire [SK_V_W-1:0] v2 = cfg_conv1 ? e2 : e2 - e1;
        wire [SK_V_W-1:0] v3 = cfg_conv1 ? e3 : e1 - e3;

        assign v_next[(a*WIN+0)*SK_VB_DW+j*SK_VE_W+:SK_VE_W] = {^v0, v0};
        assign v_next[(a*WIN+1)*SK_VB_DW+j*SK_VE_W+:SK_VE_W] = {^v1, v1};
        assign v_next[(a*WIN+2)*SK_VB_DW+j*SK_VE_W+:SK_VE_W] = {^v2, v2};
        assign v_next[(a*WIN+3)*SK_VB_DW+j*SK_VE_W+:SK_VE_W] = {^v3, v3};
      end
    end
  endgenerate

  always @(posedge clk) begin
    vb_wr_data_reg <= v_next;
    dsum_wr_reg    <= dsum_row_reg;
  end

  assign vb_wr_en = valid_pipe_reg[ST_WR];
  assign vb_wr_half = v_half_reg;
  assign vb_wr_addr = {
    cb_local_pipe_reg[ST_WR*CBL_W-1-:CBL_W], slot_pipe_reg[ST_WR*SK_SLOT_W-1-:SK_SLOT_W]
  };
  assign vb_wr_data = vb_wr_data_reg;

  // =========================================================================
  // Stages 9 and 10: sum of the written V values
  // =========================================================================
  // Taken from the output register, so a flip anywhere in the transform
  // pipeline changes this sum and not the one from the patch.
  reg [SK_NROW*WIN*VQUAD_W-1:0] vquad_reg;
  reg [SK_NROW*SUM_W-1:0] dsum_vquad_reg;
  reg [SK_NROW*SUM_W-1:0] vsum_reg;
  reg [SK_NROW*SUM_W-1:0] dsum_vsum_reg;

  wire [SK_NROW*WIN*VQUAD_W-1:0] vquad_next;
  wire [SK_NROW*SUM_W-1:0] vsum_next;
  wire [SK_NROW*SUM_W-1:0] diff;

  generate
    for (j = 0; j < SK_NROW; j = j + 1) begin : g_vsum
      for (a = 0; a < WIN; a = a + 1) begin : g_vquad
        wire [ SK_V_W-1:0] v0 = vb_wr_data_reg[(a*WIN+0)*SK_VB_DW+j*SK_VE_W+:SK_V_W];
        wire [ SK_V_W-1:0] v1 = vb_wr_data_reg[(a*WIN+1)*SK_VB_DW+j*SK_VE_W+:SK_V_W];
        wire [ SK_V_W-1:0] v2 = vb_wr_data_reg[(a*WIN+2)*SK_VB_DW+j*SK_VE_W+:SK_V_W];
        wire [ SK_V_W-1:0] v3 = vb_wr_data_reg[(a*WIN+3)*SK_VB_DW+j*SK_VE_W+:SK_V_W];
        wire [VPAIR_W-1:0] pair0 = {v0[SK_V_W-1], v0} + {v1[SK_V_W-1], v1};
        wire [VPAIR_W-1:0] pair1 = {v2[SK_V_W-1], v2} + {v3[SK_V_W-1], v3};

        assign vquad_next[(j*WIN+a)*VQUAD_W+:VQUAD_W] = {pair0[VPAIR_W-1], pair0} +
            {pair1[VPAIR_W-1], pair1};
      end

      wire [VQUAD_W-1:0] q0 = vquad_reg[(j*WIN+0)*VQUAD_W+:VQUAD_W];
      wire [VQUAD_W-1:0] q1 = vquad_reg[(j*WIN+1)*VQUAD_W+:VQUAD_W];
      wire [VQUAD_W-1:0] q2 = vquad_reg[(j*WIN+2)*VQUAD_W+:VQUAD_W];
      wire [VQUAD_W-1:0] q3 = vquad_reg[(j*WIN+3)*VQUAD_W+:VQUAD_W];
      wire [SUM_W-1:0] half0 = {{(SUM_W - VQUAD_W) {q0[VQUAD_W-1]}}, q0} +
          {{(SUM_W - VQUAD_W) {q1[VQUAD_W-1]}}, q1};
      wire [SUM_W-1:0] half1 = {{(SUM_W - VQUAD_W) {q2[VQUAD_W-1]}}, q2} +
          {{(SUM_W - VQUAD_W) {q3[VQUAD_W-1]}}, q3};

      assign vsum_next[j*SUM_W+:SUM_W] = half0 + half1;
      assign diff[j*SUM_W+:SUM_W] = vsum_reg[j*SUM_W+:SUM_W] - dsum_vsum_reg[j*SUM_W+:SUM_W];
    end
  endgenerate

  always @(posedge clk) begin
    vquad_reg      <= vquad_next;
    dsum_vquad_reg <= dsum_wr_reg;
    vsum_reg       <= vsum_next;
    dsum_vsum_reg  <= dsum_vquad_reg;
  end

  // =========================================================================
  // Address checks
  // =========================================================================
  // The read requests, the V write and the held command are checked by
  // parity, and the V writes of a chunk are counted against its window count
  // to catch a disturbed issue counter. Two fills can be in flight, one per
  // V half, so the chunk state and the expected count are kept per half.
  reg tile_fail_reg;
  reg grid_fail_reg;
  reg win_fail_reg;
  reg rot_fail_reg;
  reg [SK_SLOT_W-1:0] rot_fail_slot_reg;
  reg rot_fail_tag_reg;
  reg [SK_ACT_BANKS-1:0] req_fail_reg;
  reg req_half_fail_reg;
  reg [SK_SLOT_W-1:0] req_fail_slot_reg;
  reg req_fail_tag_reg;
  reg v_addr_fail_reg;
  reg v_count_fail_reg;
  reg cmd_fail_reg;
  reg cmd_seen_reg;
  reg [SK_SLOT_W-1:0] v_fail_slot_reg;
  reg v_fail_tag_reg;
  reg cmd_fail_tag_reg;
  reg [6:0] v_count_reg;
  reg [1:0] chunk_live_reg;
  reg [6:0] count_expect_reg[0:1];

  wire wr_tag = v_half_reg;
  wire [6:0] v_count_expect = count_expect_reg[wr_tag];
  wire v_last_write = vb_wr_en & last_pipe_reg[ST_WR];
  wire req_half_fail = valid_pipe_reg[ST_REQ] &
      (act_half_pipe_reg[ST_REQ] == act_half_par_pipe_reg[ST_REQ]);
  wire rot_fail = valid_pipe_reg[ST_RET] & (^{ret_rot_par_reg, ret_rot_y_reg, ret_rot_x_reg});

  // A chunk is in flight from its command to its last V write
  generate
    for (a = 0; a < 2; a = a + 1) begin : g_live
      localparam HALF = a;

      always @(posedge clk) begin
        if (rst) begin
          chunk_live_reg[a] <= 1'b0;
        end else if (accept & (vf_v_half == HALF[0])) begin
          chunk_live_reg[a] <= 1'b1;
        end else if (last_pipe_reg[ST_WR] & (wr_tag == HALF[0])) begin
          chunk_live_reg[a] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (accept) count_expect_reg[vf_v_half] <= {3'd0, vf_ntiles} * {3'd0, vf_ncb};
  end

  wire v_addr_fail = ^{
    v_addr_par_pipe_reg[ST_WR],
    valid_pipe_reg[ST_WR],
    cb_local_pipe_reg[ST_WR*CBL_W-1-:CBL_W],
    slot_pipe_reg[ST_WR*SK_SLOT_W-1-:SK_SLOT_W],
    v_half_reg
  };
  wire v_count_fail = (v_last_write & (v_count_reg + 7'd1 != v_count_expect)) |
      (vb_wr_en & ~chunk_live_reg[wr_tag]);

  always @(posedge clk) begin
    if (rst) begin
      v_count_reg <= 7'd0;
    end else if (v_last_write) begin
      v_count_reg <= 7'd0;
    end else if (vb_wr_en) begin
      v_count_reg <= v_count_reg + 7'd1;
    end
  end

  // A bad command stays bad, so it is reported once per command
  wire cmd_fail = chunk_live_reg[v_dest_reg] & (cmd_par != cmd_par_reg) & ~cmd_seen_reg;

  // A window stage failure follows its window to the bank requests
  always @(posedge clk) begin
    if (rst) begin
      tile_fail_reg <= 1'b0;
      grid_fail_reg <= 1'b0;
    end else begin
      tile_fail_reg <= valid_pipe_reg[ST_TILE] & tile_par_fail;
      grid_fail_reg <= tile_fail_reg | (valid_pipe_reg[ST_GRID] & grid_par_fail);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      win_fail_reg      <= 1'b0;
      rot_fail_reg      <= 1'b0;
      req_fail_reg      <= {SK_ACT_BANKS{1'b0}};
      req_half_fail_reg <= 1'b0;
      v_addr_fail_reg   <= 1'b0;
      v_count_fail_reg  <= 1'b0;
      cmd_fail_reg      <= 1'b0;
      cmd_seen_reg      <= 1'b0;
    end else begin
      win_fail_reg      <= grid_fail_reg;
      rot_fail_reg      <= rot_fail;
      req_fail_reg      <= bank_par_fail & {SK_ACT_BANKS{valid_pipe_reg[ST_REQ]}};
      req_half_fail_reg <= req_half_fail;
      v_addr_fail_reg   <= v_addr_fail;
      v_count_fail_reg  <= v_count_fail;
      cmd_fail_reg      <= cmd_fail;
      cmd_seen_reg      <= ~accept & (cmd_seen_reg | cmd_fail);
    end
  end

  always @(posedge clk) begin
    req_fail_slot_reg <= slot_pipe_reg[ST_REQ*SK_SLOT_W-1-:SK_SLOT_W];
    rot_fail_slot_reg <= slot_pipe_reg[ST_RET*SK_SLOT_W-1-:SK_SLOT_W];
    rot_fail_tag_reg  <= v_half_pipe_reg[ST_RET];
    req_fail_tag_reg  <= v_half_pipe_reg[ST_REQ];
    v_fail_slot_reg   <= slot_pipe_reg[ST_WR*SK_SLOT_W-1-:SK_SLOT_W];
    v_fail_tag_reg    <= wr_tag;
    cmd_fail_tag_reg  <= v_dest_reg;
  end

  wire req_any_fail = (|req_fail_reg) | req_half_fail_reg | win_fail_reg;
  wire v_any_fail = v_addr_fail_reg | v_count_fail_reg;
  wire addr_fail = req_any_fail | rot_fail_reg | v_any_fail | cmd_fail_reg;

  // =========================================================================
  // Stage 11: compare, report and done
  // =========================================================================
  // One report per cycle. An address failure wins over a sum mismatch in the
  // same cycle, and both charge the pass of the fill named by the tag, the V
  // half of the fill. The address syndrome holds the failing read requests
  // in bits 15:0, the V write parity in bit 16, the V write count in bit 17,
  // the command parity in bit 18, the read half in bit 19, the window stages
  // in bit 20 and the window rotation in bit 21.
  reg vf_done_reg;
  reg xf_err_valid_reg;
  reg [SK_KIND_W-1:0] xf_err_kind_reg;
  reg [SK_SLOT_W-1:0] xf_err_slot_reg;
  reg xf_err_tag_reg;
  reg [31:0] xf_err_syndrome_reg;
  reg mismatch;
  reg [SUM_W-1:0] mismatch_diff;

  // Lowest mismatching channel
  always @(*) begin
    mismatch      = 1'b0;
    mismatch_diff = {SUM_W{1'b0}};
    for (n = SK_NROW - 1; n >= 0; n = n - 1) begin
      if (diff[n*SUM_W+:SUM_W] != {SUM_W{1'b0}}) begin
        mismatch      = 1'b1;
        mismatch_diff = diff[n*SUM_W+:SUM_W];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vf_done_reg         <= 1'b0;
      xf_err_valid_reg    <= 1'b0;
      xf_err_kind_reg     <= SK_KIND_IN_SUM;
      xf_err_slot_reg     <= {SK_SLOT_W{1'b0}};
      xf_err_tag_reg      <= 1'b0;
      xf_err_syndrome_reg <= 32'd0;
    end else begin
      vf_done_reg      <= chunk_end;
      xf_err_valid_reg <= (valid_pipe_reg[ST_VSUM] & mismatch) | addr_fail;
      if (addr_fail) begin
        xf_err_kind_reg <= SK_KIND_ADDR;
        xf_err_slot_reg <= req_any_fail ? req_fail_slot_reg :
            rot_fail_reg ? rot_fail_slot_reg : v_fail_slot_reg;
        xf_err_tag_reg <= req_any_fail ? req_fail_tag_reg : rot_fail_reg ? rot_fail_tag_reg :
            v_any_fail ? v_fail_tag_reg : cmd_fail_tag_reg;
        xf_err_syndrome_reg <= {
          10'd0,
          rot_fail_reg,
          win_fail_reg,
          req_half_fail_reg,
          cmd_fail_reg,
          v_count_fail_reg,
          v_addr_fail_reg,
          req_fail_reg
        };
      end else begin
        xf_err_kind_reg     <= SK_KIND_IN_SUM;
        xf_err_slot_reg     <= slot_pipe_reg[ST_VSUM*SK_SLOT_W-1-:SK_SLOT_W];
        xf_err_tag_reg      <= v_tag_pipe_reg[ST_VSUM];
        xf_err_syndrome_reg <= {{(32 - SUM_W) {mismatch_diff[SUM_W-1]}}, mismatch_diff};
      end
    end
  end

  assign vf_done         = vf_done_reg;
  assign vf_near         = last_pipe_reg[ST_NEAR];
  assign xf_err_valid    = xf_err_valid_reg;
  assign xf_err_kind     = xf_err_kind_reg;
  assign xf_err_slot     = xf_err_slot_reg;
  assign xf_err_tag      = xf_err_tag_reg;
  assign xf_err_syndrome = xf_err_syndrome_reg;

endmodule
