// ---------------------------------------------------------------------------
// sk_xform_wt.v : dense weight transform and checksum weights
// ---------------------------------------------------------------------------
module sk_xform_wt (
    clk,
    rst,
    cfg_conv1,
    wx_valid,
    wx_row,
    wt_rd_data,
    wrow_valid,
    wrow_idx,
    wrow_u,
    wrow_uc
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Filter geometry and intermediate widths
  localparam integer TAPS = 3;
  localparam integer FILT_BYTES = TAPS * TAPS;
  localparam integer W1_BYTES = SK_NCOL;  // 1x1 weights of one input channel
  localparam integer WIN = 4;
  localparam integer EDGE_W = SK_D_W + 1;  // g0 + g2
  localparam integer COL_W = SK_D_W + 2;  // 2G g
  localparam integer CEDGE_W = COL_W + 1;  // (2G g)[i][0] + (2G g)[i][2]
  localparam integer PAIR_W = SK_D_W + 1;  // sum of two filters
  localparam integer HALF_W = SK_D_W + 2;  // sum of four filters
  localparam integer TSUM_W = SK_D_W + 3;  // sum of eight filters
  localparam integer CS_EDGE_W = TSUM_W + 1;
  localparam integer CS_COL_W = TSUM_W + 2;
  localparam integer CS_CEDGE_W = CS_COL_W + 1;

  input wire clk;
  input wire rst;

  input wire cfg_conv1;

  input wire wx_valid;
  input wire [2:0] wx_row;
  input wire [SK_WT_CW-1:0] wt_rd_data;

  output wire wrow_valid;
  output wire [2:0] wrow_idx;
  output wire [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  output wire [SK_NARR*SK_UC_W-1:0] wrow_uc;

  // =========================================================================
  // Row tag
  // =========================================================================
  // The tag (valid and row index) carries a Hamming code and is corrected at
  // the output. One index feeds the data and checksum columns of every array,
  // so a wrong tag would move or drop a whole row with its checksum weight
  // and leave the lane relation intact.
  localparam integer TAG_W = 4;
  localparam integer TAG_CHK_W = 3;

  reg  [    TAG_W*SK_WX_LAT-1:0] tag_pipe_reg;
  reg  [TAG_CHK_W*SK_WX_LAT-1:0] tag_chk_pipe_reg;

  wire [              TAG_W-1:0] tag_in = {wx_row, wx_valid};
  wire [          TAG_CHK_W-1:0] tag_chk_in;

  assign tag_chk_in[0] = tag_in[0] ^ tag_in[1] ^ tag_in[3];
  assign tag_chk_in[1] = tag_in[0] ^ tag_in[2] ^ tag_in[3];
  assign tag_chk_in[2] = tag_in[1] ^ tag_in[2] ^ tag_in[3];

  always @(posedge clk) begin
    if (rst) begin
      tag_pipe_reg     <= {(TAG_W * SK_WX_LAT) {1'b0}};
      tag_chk_pipe_reg <= {(TAG_CHK_W * SK_WX_LAT) {1'b0}};
    end else begin
      tag_pipe_reg     <= {tag_pipe_reg[TAG_W*(SK_WX_LAT-1)-1:0], tag_in};
      tag_chk_pipe_reg <= {tag_chk_pipe_reg[TAG_CHK_W*(SK_WX_LAT-1)-1:0], tag_chk_in};
    end
  end

  // Correction
  wire [    TAG_W-1:0] tag_out = tag_pipe_reg[TAG_W*SK_WX_LAT-1-:TAG_W];
  wire [TAG_CHK_W-1:0] tag_chk_out = tag_chk_pipe_reg[TAG_CHK_W*SK_WX_LAT-1-:TAG_CHK_W];
  wire [TAG_CHK_W-1:0] tag_syndrome;
  wire [    TAG_W-1:0] tag_fix;

  assign tag_syndrome[0] = tag_chk_out[0] ^ tag_out[0] ^ tag_out[1] ^ tag_out[3];
  assign tag_syndrome[1] = tag_chk_out[1] ^ tag_out[0] ^ tag_out[2] ^ tag_out[3];
  assign tag_syndrome[2] = tag_chk_out[2] ^ tag_out[1] ^ tag_out[2] ^ tag_out[3];

  assign tag_fix[0] = (tag_syndrome == 3'd3);
  assign tag_fix[1] = (tag_syndrome == 3'd5);
  assign tag_fix[2] = (tag_syndrome == 3'd6);
  assign tag_fix[3] = (tag_syndrome == 3'd7);

  assign wrow_valid = tag_out[0] ^ tag_fix[0];
  assign wrow_idx = tag_out[3:1] ^ tag_fix[3:1];

  // =========================================================================
  // Row decode
  // =========================================================================
  // The scratchpad passes the codeword on, and the row is decoded here, where
  // the U path and the checksum path part. No register then holds decoded
  // weights that feed both.
  wire [SK_WT_DW-1:0] row;

  // The scratchpad port reports and counts errors, so the flags are unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SK_WT_DW/SK_WT_LANE_DW-1:0] row_single_unused;
  wire [SK_WT_DW/SK_WT_LANE_DW-1:0] row_double_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_secded_word #(
      .LANES  (SK_WT_DW / SK_WT_LANE_DW),
      .LANE_DW(SK_WT_LANE_DW),
      .TAIL_DW(0),
      .DW     (SK_WT_DW),
      .CW     (SK_WT_CW)
  ) u_dec (
      .code      (wt_rd_data),
      .data      (row),
      .single_err(row_single_unused),
      .double_err(row_double_unused)
  );

  // A 1x1 row holds weight co in byte co of codeword 0
  wire [W1_BYTES*SK_D_W-1:0] row_1x1 = row[W1_BYTES*SK_D_W-1:0];

  // =========================================================================
  // U = (2G) g (2G)^T, one filter per output channel
  // =========================================================================
  // A 1x1 weight takes the tap 0 registers of its filter through stages 1 to
  // 3, unscaled, and is copied to all 16 positions at stage 4.
  reg [SK_NCOL*TAPS*EDGE_W-1:0] edge_reg;
  reg [SK_NCOL*TAPS*SK_D_W-1:0] top_reg;
  reg [SK_NCOL*TAPS*SK_D_W-1:0] mid_reg;
  reg [SK_NCOL*TAPS*SK_D_W-1:0] bot_reg;
  reg [SK_NCOL*WIN*TAPS*COL_W-1:0] col_reg;
  reg [SK_NCOL*WIN*CEDGE_W-1:0] cedge_reg;
  reg [SK_NCOL*WIN*COL_W-1:0] left_reg;
  reg [SK_NCOL*WIN*COL_W-1:0] centre_reg;
  reg [SK_NCOL*WIN*COL_W-1:0] right_reg;
  reg [SK_NARR*SK_NCOL*SK_U_W-1:0] u_reg;

  genvar co;
  genvar s;
  genvar i;
  genvar t;

  generate
    for (co = 0; co < SK_NCOL; co = co + 1) begin : g_filt
      // Stage 1: outer taps of each filter column
      for (s = 0; s < TAPS; s = s + 1) begin : g_s1
        wire signed [SK_D_W-1:0] g0 = row[(co*FILT_BYTES+s)*SK_D_W+:SK_D_W];
        wire signed [SK_D_W-1:0] g1 = row[(co*FILT_BYTES+TAPS+s)*SK_D_W+:SK_D_W];
        wire signed [SK_D_W-1:0] g2 = row[(co*FILT_BYTES+2*TAPS+s)*SK_D_W+:SK_D_W];
        wire signed [EDGE_W-1:0] outer = {g0[SK_D_W-1], g0} + {g2[SK_D_W-1], g2};
        wire signed [SK_D_W-1:0] top = ((s == 0) && cfg_conv1) ? row_1x1[co*SK_D_W+:SK_D_W] : g0;

        always @(posedge clk) begin
          edge_reg[(co*TAPS+s)*EDGE_W+:EDGE_W] <= outer;
          top_reg[(co*TAPS+s)*SK_D_W+:SK_D_W]  <= top;
          mid_reg[(co*TAPS+s)*SK_D_W+:SK_D_W]  <= g1;
          bot_reg[(co*TAPS+s)*SK_D_W+:SK_D_W]  <= g2;
        end
      end

      // Stage 2: T = (2G) g, rows i = 0..3 of each column
      for (s = 0; s < TAPS; s = s + 1) begin : g_s2
        wire signed [EDGE_W-1:0] outer = edge_reg[(co*TAPS+s)*EDGE_W+:EDGE_W];
        wire signed [SK_D_W-1:0] g0 = top_reg[(co*TAPS+s)*SK_D_W+:SK_D_W];
        wire signed [SK_D_W-1:0] g1 = mid_reg[(co*TAPS+s)*SK_D_W+:SK_D_W];
        wire signed [SK_D_W-1:0] g2 = bot_reg[(co*TAPS+s)*SK_D_W+:SK_D_W];
        wire signed [ COL_W-1:0] g0_ext = {{2{g0[SK_D_W-1]}}, g0};
        wire signed [ COL_W-1:0] t0 = ((s == 0) && cfg_conv1) ? g0_ext : g0_ext <<< 1;
        wire signed [ COL_W-1:0] t1 = {outer[EDGE_W-1], outer} + {{2{g1[SK_D_W-1]}}, g1};
        wire signed [ COL_W-1:0] t2 = {outer[EDGE_W-1], outer} - {{2{g1[SK_D_W-1]}}, g1};
        wire signed [ COL_W-1:0] t3 = {{2{g2[SK_D_W-1]}}, g2} <<< 1;

        always @(posedge clk) begin
          col_reg[((co*WIN+0)*TAPS+s)*COL_W+:COL_W] <= t0;
          col_reg[((co*WIN+1)*TAPS+s)*COL_W+:COL_W] <= t1;
          col_reg[((co*WIN+2)*TAPS+s)*COL_W+:COL_W] <= t2;
          col_reg[((co*WIN+3)*TAPS+s)*COL_W+:COL_W] <= t3;
        end
      end

      // Stage 3: outer columns of each row of T
      for (i = 0; i < WIN; i = i + 1) begin : g_s3
        wire signed [  COL_W-1:0] t0 = col_reg[((co*WIN+i)*TAPS+0)*COL_W+:COL_W];
        wire signed [  COL_W-1:0] t1 = col_reg[((co*WIN+i)*TAPS+1)*COL_W+:COL_W];
        wire signed [  COL_W-1:0] t2 = col_reg[((co*WIN+i)*TAPS+2)*COL_W+:COL_W];
        wire signed [CEDGE_W-1:0] outer = {t0[COL_W-1], t0} + {t2[COL_W-1], t2};

        always @(posedge clk) begin
          cedge_reg[(co*WIN+i)*CEDGE_W+:CEDGE_W] <= outer;
          left_reg[(co*WIN+i)*COL_W+:COL_W]      <= t0;
          centre_reg[(co*WIN+i)*COL_W+:COL_W]    <= t1;
          right_reg[(co*WIN+i)*COL_W+:COL_W]     <= t2;
        end
      end

      // Stage 4: U = T (2G)^T, position p = 4 i + j
      for (i = 0; i < WIN; i = i + 1) begin : g_s4
        wire signed [CEDGE_W-1:0] outer = cedge_reg[(co*WIN+i)*CEDGE_W+:CEDGE_W];
        wire signed [  COL_W-1:0] t0 = left_reg[(co*WIN+i)*COL_W+:COL_W];
        wire signed [  COL_W-1:0] t1 = centre_reg[(co*WIN+i)*COL_W+:COL_W];
        wire signed [  COL_W-1:0] t2 = right_reg[(co*WIN+i)*COL_W+:COL_W];
        wire signed [ SK_U_W-1:0] u0 = {t0[COL_W-1], t0} <<< 1;
        wire signed [ SK_U_W-1:0] u1 = {outer[CEDGE_W-1], outer} + {{2{t1[COL_W-1]}}, t1};
        wire signed [ SK_U_W-1:0] u2 = {outer[CEDGE_W-1], outer} - {{2{t1[COL_W-1]}}, t1};
        wire signed [ SK_U_W-1:0] u3 = {t2[COL_W-1], t2} <<< 1;
        wire signed [  COL_W-1:0] w = left_reg[(co*WIN+0)*COL_W+:COL_W];
        wire signed [ SK_U_W-1:0] w_ext = {{(SK_U_W - COL_W) {w[COL_W-1]}}, w};

        always @(posedge clk) begin
          u_reg[((i*WIN+0)*SK_NCOL+co)*SK_U_W+:SK_U_W] <= cfg_conv1 ? w_ext : u0;
          u_reg[((i*WIN+1)*SK_NCOL+co)*SK_U_W+:SK_U_W] <= cfg_conv1 ? w_ext : u1;
          u_reg[((i*WIN+2)*SK_NCOL+co)*SK_U_W+:SK_U_W] <= cfg_conv1 ? w_ext : u2;
          u_reg[((i*WIN+3)*SK_NCOL+co)*SK_U_W+:SK_U_W] <= cfg_conv1 ? w_ext : u3;
        end
      end
    end
  endgenerate

  assign wrow_u = u_reg;

  // =========================================================================
  // Checksum weights: transform of the sum of the eight raw filters
  // =========================================================================
  // This path starts again from the raw row and shares no register with the
  // U path, so a fault on either side breaks the lane relation. The 1x1
  // checksum weight is the sum of the row's 8 weights, formed in the tap 0
  // registers and copied to all 16 positions at stage 4.

  reg [FILT_BYTES*4*PAIR_W-1:0] pair_reg;
  reg [FILT_BYTES*TSUM_W-1:0] tap_sum_reg;
  reg [WIN*TAPS*CS_COL_W-1:0] cs_col_reg;
  reg [SK_NARR*SK_UC_W-1:0] uc_reg;

  generate
    for (t = 0; t < FILT_BYTES; t = t + 1) begin : g_tap
      // Stage 1: filter pairs
      for (co = 0; co < SK_NCOL; co = co + 2) begin : g_pair
        wire signed [SK_D_W-1:0] ga = ((t == 0) && cfg_conv1) ?
            row_1x1[co*SK_D_W+:SK_D_W] : row[(co*FILT_BYTES+t)*SK_D_W+:SK_D_W];
        wire signed [SK_D_W-1:0] gb = ((t == 0) && cfg_conv1) ?
            row_1x1[(co+1)*SK_D_W+:SK_D_W] : row[((co+1)*FILT_BYTES+t)*SK_D_W+:SK_D_W];

        always @(posedge clk) begin
          pair_reg[(t*4+co/2)*PAIR_W+:PAIR_W] <= {ga[SK_D_W-1], ga} + {gb[SK_D_W-1], gb};
        end
      end

      // Stage 2: sum of all eight filters
      wire signed [PAIR_W-1:0] pr0 = pair_reg[(t*4+0)*PAIR_W+:PAIR_W];
      wire signed [PAIR_W-1:0] pr1 = pair_reg[(t*4+1)*PAIR_W+:PAIR_W];
      wire signed [PAIR_W-1:0] pr2 = pair_reg[(t*4+2)*PAIR_W+:PAIR_W];
      wire signed [PAIR_W-1:0] pr3 = pair_reg[(t*4+3)*PAIR_W+:PAIR_W];
      wire signed [HALF_W-1:0] half0 = {pr0[PAIR_W-1], pr0} + {pr1[PAIR_W-1], pr1};
      wire signed [HALF_W-1:0] half1 = {pr2[PAIR_W-1], pr2} + {pr3[PAIR_W-1], pr3};

      always @(posedge clk) begin
        tap_sum_reg[t*TSUM_W+:TSUM_W] <= {half0[HALF_W-1], half0} + {half1[HALF_W-1], half1};
      end
    end

    // Stage 3: (2G) S on the summed filter
    for (s = 0; s < TAPS; s = s + 1) begin : g_cs_col
      wire signed [TSUM_W-1:0] g0 = tap_sum_reg[s*TSUM_W+:TSUM_W];
      wire signed [TSUM_W-1:0] g1 = tap_sum_reg[(TAPS+s)*TSUM_W+:TSUM_W];
      wire signed [TSUM_W-1:0] g2 = tap_sum_reg[(2*TAPS+s)*TSUM_W+:TSUM_W];
      wire signed [CS_EDGE_W-1:0] outer = {g0[TSUM_W-1], g0} + {g2[TSUM_W-1], g2};
      wire signed [CS_COL_W-1:0] g0_ext = {{2{g0[TSUM_W-1]}}, g0};

      always @(posedge clk) begin
        cs_col_reg[(0*TAPS+s)*CS_COL_W+:CS_COL_W] <=
            ((s == 0) && cfg_conv1) ? g0_ext : g0_ext <<< 1;
        cs_col_reg[(1*TAPS+s)*CS_COL_W+:CS_COL_W] <=
            {outer[CS_EDGE_W-1], outer} + {{2{g1[TSUM_W-1]}}, g1};
        cs_col_reg[(2*TAPS+s)*CS_COL_W+:CS_COL_W] <=
            {outer[CS_EDGE_W-1], outer} - {{2{g1[TSUM_W-1]}}, g1};
        cs_col_reg[(3*TAPS+s)*CS_COL_W+:CS_COL_W] <= {{2{g2[TSUM_W-1]}}, g2} <<< 1;
      end
    end

    // Stage 4: ((2G) S) (2G)^T, position p = 4 i + j
    for (i = 0; i < WIN; i = i + 1) begin : g_cs_row
      wire signed [CS_COL_W-1:0] t0 = cs_col_reg[(i*TAPS+0)*CS_COL_W+:CS_COL_W];
      wire signed [CS_COL_W-1:0] t1 = cs_col_reg[(i*TAPS+1)*CS_COL_W+:CS_COL_W];
      wire signed [CS_COL_W-1:0] t2 = cs_col_reg[(i*TAPS+2)*CS_COL_W+:CS_COL_W];
      wire signed [CS_CEDGE_W-1:0] outer = {t0[CS_COL_W-1], t0} + {t2[CS_COL_W-1], t2};
      wire signed [SK_UC_W-1:0] u0 = {{(SK_UC_W - CS_COL_W) {t0[CS_COL_W-1]}}, t0} <<< 1;
      wire signed [SK_UC_W-1:0] u1 =
          {{(SK_UC_W - CS_CEDGE_W) {outer[CS_CEDGE_W-1]}}, outer} +
          {{(SK_UC_W - CS_COL_W) {t1[CS_COL_W-1]}}, t1};
      wire signed [SK_UC_W-1:0] u2 =
          {{(SK_UC_W - CS_CEDGE_W) {outer[CS_CEDGE_W-1]}}, outer} -
          {{(SK_UC_W - CS_COL_W) {t1[CS_COL_W-1]}}, t1};
      wire signed [SK_UC_W-1:0] u3 = {{(SK_UC_W - CS_COL_W) {t2[CS_COL_W-1]}}, t2} <<< 1;
      wire signed [CS_COL_W-1:0] w = cs_col_reg[0*CS_COL_W+:CS_COL_W];
      wire signed [SK_UC_W-1:0] w_ext = {{(SK_UC_W - CS_COL_W) {w[CS_COL_W-1]}}, w};

      always @(posedge clk) begin
        uc_reg[(i*WIN+0)*SK_UC_W+:SK_UC_W] <= cfg_conv1 ? w_ext : u0;
        uc_reg[(i*WIN+1)*SK_UC_W+:SK_UC_W] <= cfg_conv1 ? w_ext : u1;
        uc_reg[(i*WIN+2)*SK_UC_W+:SK_UC_W] <= cfg_conv1 ? w_ext : u2;
        uc_reg[(i*WIN+3)*SK_UC_W+:SK_UC_W] <= cfg_conv1 ? w_ext : u3;
      end
    end
  endgenerate

  assign wrow_uc = uc_reg;

endmodule
