// ---------------------------------------------------------------------------
// sk_out_check.v : drain checks on lanes, counts and Y
// ---------------------------------------------------------------------------
module sk_out_check #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    cfg_conv1,
    cnt_expect,
    in_valid,
    in_guest,
    in_slot,
    in_expect,
    in_word,
    y_valid,
    y_row,
    y_data,
    err_valid,
    err_src,
    err_kind,
    err_slot,
    err_syndrome
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_N = 2 * SK_NCOL;
  localparam integer CNT_LSB = SK_NLANE * SK_ACC_W;
  localparam integer L1_W = SK_ACC_W + 1;
  localparam integer L2_W = SK_ACC_W + 2;
  localparam integer LS_W = SK_ACC_W + 3;  // sum of 8 lanes at full width
  localparam integer PS_W = LS_W + ((SPARSE != 0) ? 1 : 0);  // home plus guest
  localparam integer X1_W = PS_W + 1;
  localparam integer X2_W = PS_W + 2;
  localparam integer X3_W = PS_W + 3;
  localparam integer REF_W = PS_W + 4;  // A^T (sum M) A
  localparam integer Z1_W = SK_Y_W + 1;
  localparam integer Z2_W = SK_Y_W + 2;
  localparam integer DIFF_W = REF_W + 1;
  localparam integer ROW_W = 3;

  input wire clk;
  input wire rst;
  input wire cfg_conv1;
  input wire [SK_CNT_W-1:0] cnt_expect;
  input wire in_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the dense build reads no guest words
  input wire in_guest;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SK_SLOT_W-1:0] in_slot;
  input wire [SK_NARR*SK_BLKCNT_W-1:0] in_expect;
  input wire [SK_NARR*SK_ACCB_DW-1:0] in_word;
  input wire y_valid;
  input wire [ROW_W-1:0] y_row;
  input wire [ROW_N*SK_Y_W-1:0] y_data;
  output reg err_valid;
  output reg [SK_SRC_W-1:0] err_src;
  output reg [SK_KIND_W-1:0] err_kind;
  output reg [SK_SLOT_W-1:0] err_slot;
  output reg [31:0] err_syndrome;

  // =========================================================================
  // Stage control
  // =========================================================================
  wire                    pos_valid;
  wire [   SK_SLOT_W-1:0] pos_slot;
  wire [SK_NARR*PS_W-1:0] pos_sum;

  reg                     l1_valid_reg;
  reg                     l2_valid_reg;
  reg                     l3_valid_reg;
  reg                     x1_valid_reg;
  reg                     x2_valid_reg;
  reg                     x3_valid_reg;
  reg                     x4_valid_reg;
  reg                     x5_valid_reg;
  reg  [             2:0] z_valid_reg;
  reg  [     3*ROW_W-1:0] z_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      l1_valid_reg <= 1'b0;
      l2_valid_reg <= 1'b0;
      l3_valid_reg <= 1'b0;
      x1_valid_reg <= 1'b0;
      x2_valid_reg <= 1'b0;
      x3_valid_reg <= 1'b0;
      x4_valid_reg <= 1'b0;
      x5_valid_reg <= 1'b0;
      z_valid_reg  <= 3'b000;
      z_row_reg    <= {(3 * ROW_W) {1'b0}};
    end else begin
      l1_valid_reg <= in_valid;
      l2_valid_reg <= l1_valid_reg;
      l3_valid_reg <= l2_valid_reg;
      x1_valid_reg <= pos_valid;
      x2_valid_reg <= x1_valid_reg;
      x3_valid_reg <= x2_valid_reg;
      x4_valid_reg <= x3_valid_reg;
      x5_valid_reg <= x4_valid_reg;
      z_valid_reg  <= {z_valid_reg[1:0], y_valid};
      z_row_reg    <= {z_row_reg[2*ROW_W-1:0], y_row};
    end
  end

  // Slot tags
  reg [SK_SLOT_W-1:0] l1_slot_reg;
  reg [SK_SLOT_W-1:0] l2_slot_reg;
  reg [SK_SLOT_W-1:0] l3_slot_reg;
  reg [SK_SLOT_W-1:0] lane_slot_reg;
  reg [SK_SLOT_W-1:0] x1_slot_reg;
  reg [SK_SLOT_W-1:0] x2_slot_reg;
  reg [SK_SLOT_W-1:0] x3_slot_reg;
  reg [SK_SLOT_W-1:0] x4_slot_reg;
  reg [SK_SLOT_W-1:0] ref_slot_reg;
  reg [SK_SLOT_W-1:0] xf_slot_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      l1_slot_reg <= in_slot;
    end
    if (l1_valid_reg) begin
      l2_slot_reg <= l1_slot_reg;
    end
    if (l2_valid_reg) begin
      l3_slot_reg <= l2_slot_reg;
    end
    if (l3_valid_reg) begin
      lane_slot_reg <= l3_slot_reg;
    end
    if (pos_valid) begin
      x1_slot_reg <= pos_slot;
    end
    if (x1_valid_reg) begin
      x2_slot_reg <= x1_slot_reg;
    end
    if (x2_valid_reg) begin
      x3_slot_reg <= x2_slot_reg;
    end
    if (x3_valid_reg) begin
      x4_slot_reg <= x3_slot_reg;
    end
    if (x5_valid_reg) begin
      ref_slot_reg <= x4_slot_reg;
    end
    if (z_valid_reg[2]) begin
      xf_slot_reg <= ref_slot_reg;
    end
  end

  // =========================================================================
  // Per-position checks on the drained words
  // =========================================================================
  reg [         SK_NARR-1:0] cnt_err_reg;
  reg [SK_NARR*SK_CNT_W-1:0] cnt_val_reg;
  reg [         SK_NARR-1:0] lane_err_reg;
  reg [      SK_NARR*32-1:0] lane_syn_reg;
  reg [    SK_NARR*LS_W-1:0] l3_sum_reg;

  genvar p;
  genvar k;

  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_pos
      wire [SK_ACCB_DW-1:0] word = in_word[p*SK_ACCB_DW+:SK_ACCB_DW];
      wire [SK_CNT_W-1:0] count = word[CNT_LSB+:SK_CNT_W];
      wire [SK_BLKCNT_W-1:0] blocks = in_expect[p*SK_BLKCNT_W+:SK_BLKCNT_W];
      wire [  SK_CNT_W-1:0] count_expect = (SPARSE != 0) ?
          {{(SK_CNT_W - SK_BLKCNT_W) {1'b0}}, blocks} : cnt_expect;

      // Update count
      always @(posedge clk) begin
        if (rst) begin
          cnt_err_reg[p] <= 1'b0;
        end else begin
          cnt_err_reg[p] <= in_valid && (count != count_expect);
        end
      end

      always @(posedge clk) begin
        if (in_valid) begin
          cnt_val_reg[p*SK_CNT_W+:SK_CNT_W] <= count;
        end
      end

      // Lane sum tree
      reg [  4*L1_W-1:0] l1_sum_reg;
      reg [  2*L2_W-1:0] l2_sum_reg;
      reg [SK_ACC_W-1:0] l1_check_reg;
      reg [SK_ACC_W-1:0] l2_check_reg;
      reg [SK_ACC_W-1:0] l3_check_reg;

      for (k = 0; k < 4; k = k + 1) begin : g_l1
        wire [SK_ACC_W-1:0] lane_a = word[(2*k)*SK_ACC_W+:SK_ACC_W];
        wire [SK_ACC_W-1:0] lane_b = word[(2*k+1)*SK_ACC_W+:SK_ACC_W];

        always @(posedge clk) begin
          if (in_valid) begin
            l1_sum_reg[k*L1_W+:L1_W] <= {lane_a[SK_ACC_W-1], lane_a} + {lane_b[SK_ACC_W-1], lane_b};
          end
        end
      end

      for (k = 0; k < 2; k = k + 1) begin : g_l2
        wire [L1_W-1:0] sum_a = l1_sum_reg[(2*k)*L1_W+:L1_W];
        wire [L1_W-1:0] sum_b = l1_sum_reg[(2*k+1)*L1_W+:L1_W];

        always @(posedge clk) begin
          if (l1_valid_reg) begin
            l2_sum_reg[k*L2_W+:L2_W] <= {sum_a[L1_W-1], sum_a} + {sum_b[L1_W-1], sum_b};
          end
        end
      end

      wire [L2_W-1:0] half_a = l2_sum_reg[0+:L2_W];
      wire [L2_W-1:0] half_b = l2_sum_reg[L2_W+:L2_W];

      always @(posedge clk) begin
        if (in_valid) begin
          l1_check_reg <= word[SK_NCOL*SK_ACC_W+:SK_ACC_W];
        end
        if (l1_valid_reg) begin
          l2_check_reg <= l1_check_reg;
        end
        if (l2_valid_reg) begin
          l3_check_reg <= l2_check_reg;
          l3_sum_reg[p*LS_W+:LS_W] <= {half_a[L2_W-1], half_a} + {half_b[L2_W-1], half_b};
        end
      end

      // Lane relation modulo 2^32
      wire [SK_ACC_W-1:0] lane_sum = l3_sum_reg[p*LS_W+:SK_ACC_W];
      wire [SK_ACC_W-1:0] syndrome = l3_check_reg - lane_sum;

      always @(posedge clk) begin
        if (rst) begin
          lane_err_reg[p] <= 1'b0;
        end else begin
          lane_err_reg[p] <= l3_valid_reg && (l3_check_reg != lane_sum);
        end
      end

      always @(posedge clk) begin
        if (l3_valid_reg) begin
          lane_syn_reg[p*32+:32] <= syndrome;
        end
      end
    end
  endgenerate

  // =========================================================================
  // Position sums, home plus guest in the sparse build
  // =========================================================================
  // The lane sums of the home word of array p and the guest word of array
  // p + 1 are added here, apart from the transform's own add, so that a
  // fault in either add fails the full-width check. The transform adds the
  // two words lane by lane modulo 2^32, so every lane whose home and guest
  // values add past the int32 range takes 2^32 off, or puts it back, here.
  generate
    if (SPARSE != 0) begin : g_pos_sum
      // Lanes wrapped up minus lanes wrapped down, modulo 16, which is enough
      // because the true sum fits in LS_W bits
      localparam integer WRAP_W = PS_W - SK_ACC_W;

      reg [SK_NARR*LS_W-1:0] home_sum_reg;
      reg [SK_NARR*PS_W-1:0] pos_sum_reg;
      reg                    l1_guest_reg;
      reg                    l2_guest_reg;
      reg                    l3_guest_reg;
      reg                    pos_valid_reg;
      reg [   SK_SLOT_W-1:0] pos_slot_reg;

      always @(posedge clk) begin
        if (rst) begin
          l1_guest_reg  <= 1'b0;
          l2_guest_reg  <= 1'b0;
          l3_guest_reg  <= 1'b0;
          pos_valid_reg <= 1'b0;
        end else begin
          l1_guest_reg  <= in_guest;
          l2_guest_reg  <= l1_guest_reg;
          l3_guest_reg  <= l2_guest_reg;
          pos_valid_reg <= l3_valid_reg & l3_guest_reg;
        end
      end

      always @(posedge clk) begin
        if (l3_valid_reg && !l3_guest_reg) begin
          home_sum_reg <= l3_sum_reg;
        end
        if (l3_valid_reg && l3_guest_reg) begin
          pos_slot_reg <= l3_slot_reg;
        end
      end

      for (p = 0; p < SK_NARR; p = p + 1) begin : g_pos
        localparam integer GUEST = (p + 1) % SK_NARR;

        reg  [SK_NCOL*SK_ACC_W-1:0] home_lane_reg;
        reg  [         SK_NCOL-1:0] wrap_up_reg;
        reg  [         SK_NCOL-1:0] wrap_down_reg;
        reg  [          WRAP_W-1:0] l2_wrap_reg;
        reg  [          WRAP_W-1:0] l3_wrap_reg;
        reg  [          WRAP_W-1:0] wrap_count;
        wire [            LS_W-1:0] home = home_sum_reg[p*LS_W+:LS_W];
        wire [            LS_W-1:0] guest = l3_sum_reg[GUEST*LS_W+:LS_W];

        always @(posedge clk) begin
          if (in_valid && !in_guest) begin
            home_lane_reg <= in_word[p*SK_ACCB_DW+:SK_NCOL*SK_ACC_W];
          end
        end

        // Lane overflow, up past 2^31 - 1 or down past -2^31
        for (k = 0; k < SK_NCOL; k = k + 1) begin : g_wrap
          wire [SK_ACC_W-1:0] home_lane = home_lane_reg[k*SK_ACC_W+:SK_ACC_W];
          wire [SK_ACC_W-1:0] guest_lane = in_word[GUEST*SK_ACCB_DW+k*SK_ACC_W+:SK_ACC_W];
          // Only the carry out of the low 31 bits is used
          /* verilator lint_off UNUSEDSIGNAL */
          wire [SK_ACC_W-1:0] low_sum = {1'b0, home_lane[SK_ACC_W-2:0]} +
              {1'b0, guest_lane[SK_ACC_W-2:0]};
          /* verilator lint_on UNUSEDSIGNAL */
          wire home_neg = home_lane[SK_ACC_W-1];
          wire guest_neg = guest_lane[SK_ACC_W-1];

          always @(posedge clk) begin
            if (in_valid && in_guest) begin
              wrap_up_reg[k]   <= ~home_neg & ~guest_neg & low_sum[SK_ACC_W-1];
              wrap_down_reg[k] <= home_neg & guest_neg & ~low_sum[SK_ACC_W-1];
            end
          end
        end

        always @(*) begin : p_wrap_count
          integer lane;
          wrap_count = {WRAP_W{1'b0}};
          for (lane = 0; lane < SK_NCOL; lane = lane + 1) begin
            wrap_count = wrap_count + {{(WRAP_W - 1) {1'b0}}, wrap_up_reg[lane]} -
                {{(WRAP_W - 1) {1'b0}}, wrap_down_reg[lane]};
          end
        end

        always @(posedge clk) begin
          if (l1_valid_reg && l1_guest_reg) begin
            l2_wrap_reg <= wrap_count;
          end
          if (l2_valid_reg && l2_guest_reg) begin
            l3_wrap_reg <= l2_wrap_reg;
          end
        end

        always @(posedge clk) begin
          if (l3_valid_reg && l3_guest_reg) begin
            pos_sum_reg[p*PS_W+:PS_W] <= {home[LS_W-1], home} + {guest[LS_W-1], guest} -
                {l3_wrap_reg, {SK_ACC_W{1'b0}}};
          end
        end
      end

      assign pos_valid = pos_valid_reg;
      assign pos_slot  = pos_slot_reg;
      assign pos_sum   = pos_sum_reg;
    end else begin : g_pos_dense
      assign pos_valid = l3_valid_reg;
      assign pos_slot  = l3_slot_reg;
      assign pos_sum   = l3_sum_reg;
    end
  endgenerate

  // =========================================================================
  // Reference transform of the lane sums
  // =========================================================================
  // Yref = A^T S A at full width, S the 4x4 matrix of lane sums. For 1x1
  // layers A is the identity and the hold takes the 16 lane sums themselves,
  // which meet the eight rows of the item. Entry 2 r + dx serves row r, pixel
  // dx. The Y values come from the quotient registers as Y + 2 (3x3) or
  // 4 Y + 2 (1x1), so the hold takes Yref, or 4 Yref, plus 16 for the eight
  // channels of a pixel. It is written one cycle after Yref is formed and
  // then meets both rows of the Y sums.
  localparam [REF_W-1:0] ROUND_SUM = 2 * SK_NCOL;

  reg [       4*X1_W-1:0] x1_add_reg;
  reg [       4*X1_W-1:0] x1_sub_reg;
  reg [       4*PS_W-1:0] x1_s0_reg;
  reg [       4*PS_W-1:0] x1_s3_reg;
  reg [       4*X2_W-1:0] x2_t0_reg;
  reg [       4*X2_W-1:0] x2_t1_reg;
  reg [       2*X3_W-1:0] x3_add_reg;
  reg [       2*X3_W-1:0] x3_sub_reg;
  reg [       2*X2_W-1:0] x3_c0_reg;
  reg [       2*X2_W-1:0] x3_c3_reg;
  reg [      4*REF_W-1:0] x4_ref_reg;
  reg [SK_NARR*REF_W-1:0] ref_hold_reg;

  genvar cc;
  genvar r;

  generate
    for (cc = 0; cc < 4; cc = cc + 1) begin : g_ref_col
      wire [PS_W-1:0] s0 = pos_sum[(0*4+cc)*PS_W+:PS_W];
      wire [PS_W-1:0] s1 = pos_sum[(1*4+cc)*PS_W+:PS_W];
      wire [PS_W-1:0] s2 = pos_sum[(2*4+cc)*PS_W+:PS_W];
      wire [PS_W-1:0] s3 = pos_sum[(3*4+cc)*PS_W+:PS_W];
      wire [X1_W-1:0] s1_x = {s1[PS_W-1], s1};
      wire [X1_W-1:0] s2_x = {s2[PS_W-1], s2};

      always @(posedge clk) begin
        if (pos_valid) begin
          x1_add_reg[cc*X1_W+:X1_W] <= s1_x + s2_x;
          x1_sub_reg[cc*X1_W+:X1_W] <= s1_x - s2_x;
          x1_s0_reg[cc*PS_W+:PS_W]  <= s0;
          x1_s3_reg[cc*PS_W+:PS_W]  <= s3;
        end
      end

      wire [X1_W-1:0] add = x1_add_reg[cc*X1_W+:X1_W];
      wire [X1_W-1:0] sub = x1_sub_reg[cc*X1_W+:X1_W];
      wire [PS_W-1:0] c0 = x1_s0_reg[cc*PS_W+:PS_W];
      wire [PS_W-1:0] c3 = x1_s3_reg[cc*PS_W+:PS_W];

      always @(posedge clk) begin
        if (x1_valid_reg) begin
          x2_t0_reg[cc*X2_W+:X2_W] <= {{2{c0[PS_W-1]}}, c0} + {add[X1_W-1], add};
          x2_t1_reg[cc*X2_W+:X2_W] <= {sub[X1_W-1], sub} - {{2{c3[PS_W-1]}}, c3};
        end
      end
    end

    for (r = 0; r < 2; r = r + 1) begin : g_ref_row
      wire [4*X2_W-1:0] row = (r == 0) ? x2_t0_reg : x2_t1_reg;
      wire [  X2_W-1:0] t0 = row[0*X2_W+:X2_W];
      wire [  X2_W-1:0] t1 = row[1*X2_W+:X2_W];
      wire [  X2_W-1:0] t2 = row[2*X2_W+:X2_W];
      wire [  X2_W-1:0] t3 = row[3*X2_W+:X2_W];
      wire [  X3_W-1:0] t1_x = {t1[X2_W-1], t1};
      wire [  X3_W-1:0] t2_x = {t2[X2_W-1], t2};

      always @(posedge clk) begin
        if (x2_valid_reg) begin
          x3_add_reg[r*X3_W+:X3_W] <= t1_x + t2_x;
          x3_sub_reg[r*X3_W+:X3_W] <= t1_x - t2_x;
          x3_c0_reg[r*X2_W+:X2_W]  <= t0;
          x3_c3_reg[r*X2_W+:X2_W]  <= t3;
        end
      end

      wire [X3_W-1:0] add = x3_add_reg[r*X3_W+:X3_W];
      wire [X3_W-1:0] sub = x3_sub_reg[r*X3_W+:X3_W];
      wire [X2_W-1:0] c0 = x3_c0_reg[r*X2_W+:X2_W];
      wire [X2_W-1:0] c3 = x3_c3_reg[r*X2_W+:X2_W];

      always @(posedge clk) begin
        if (x3_valid_reg) begin
          x4_ref_reg[(2*r+0)*REF_W+:REF_W] <= {{2{c0[X2_W-1]}}, c0} + {add[X3_W-1], add};
          x4_ref_reg[(2*r+1)*REF_W+:REF_W] <= {sub[X3_W-1], sub} - {{2{c3[X2_W-1]}}, c3};
        end
      end
    end

    for (p = 0; p < SK_NARR; p = p + 1) begin : g_ref_hold
      wire [ PS_W-1:0] sum = pos_sum[p*PS_W+:PS_W];
      wire [REF_W-1:0] sum_x4 = {{(REF_W - PS_W - 2) {sum[PS_W-1]}}, sum, 2'b00};

      always @(posedge clk) begin
        if (x5_valid_reg) begin
          if (cfg_conv1) begin
            ref_hold_reg[p*REF_W+:REF_W] <= sum_x4 + ROUND_SUM;
          end else if (p < 4) begin
            ref_hold_reg[p*REF_W+:REF_W] <= x4_ref_reg[(p%4)*REF_W+:REF_W] + ROUND_SUM;
          end
        end
      end
    end
  endgenerate

  // =========================================================================
  // Sum of Y over the 8 channels, one row per cycle
  // =========================================================================
  reg [2*4*Z1_W-1:0] z1_sum_reg;
  reg [2*2*Z2_W-1:0] z2_sum_reg;
  reg [ 2*REF_W-1:0] z3_sum_reg;
  reg [         1:0] xf_err_reg;
  reg [        63:0] xf_syn_reg;

  genvar dx;

  generate
    for (dx = 0; dx < 2; dx = dx + 1) begin : g_ysum
      for (k = 0; k < 4; k = k + 1) begin : g_z1
        wire [SK_Y_W-1:0] y_a = y_data[(dx*SK_NCOL+2*k)*SK_Y_W+:SK_Y_W];
        wire [SK_Y_W-1:0] y_b = y_data[(dx*SK_NCOL+2*k+1)*SK_Y_W+:SK_Y_W];

        always @(posedge clk) begin
          if (y_valid) begin
            z1_sum_reg[(dx*4+k)*Z1_W+:Z1_W] <= {y_a[SK_Y_W-1], y_a} + {y_b[SK_Y_W-1], y_b};
          end
        end
      end

      for (k = 0; k < 2; k = k + 1) begin : g_z2
        wire [Z1_W-1:0] sum_a = z1_sum_reg[(dx*4+2*k)*Z1_W+:Z1_W];
        wire [Z1_W-1:0] sum_b = z1_sum_reg[(dx*4+2*k+1)*Z1_W+:Z1_W];

        always @(posedge clk) begin
          if (z_valid_reg[0]) begin
            z2_sum_reg[(dx*2+k)*Z2_W+:Z2_W] <= {sum_a[Z1_W-1], sum_a} + {sum_b[Z1_W-1], sum_b};
          end
        end
      end

      wire [Z2_W-1:0] half_a = z2_sum_reg[(dx*2)*Z2_W+:Z2_W];
      wire [Z2_W-1:0] half_b = z2_sum_reg[(dx*2+1)*Z2_W+:Z2_W];

      always @(posedge clk) begin
        if (z_valid_reg[1]) begin
          z3_sum_reg[dx*REF_W+:REF_W] <= {{(REF_W - Z2_W) {half_a[Z2_W-1]}}, half_a} +
              {{(REF_W - Z2_W) {half_b[Z2_W-1]}}, half_b};
        end
      end

      // Compare with Yref at full width
      wire [ REF_W-1:0] y_sum = z3_sum_reg[dx*REF_W+:REF_W];
      wire [ ROW_W-1:0] z_row = z_row_reg[2*ROW_W+:ROW_W];
      wire [ REF_W-1:0] y_ref = ref_hold_reg[(2*z_row+dx)*REF_W+:REF_W];
      wire [DIFF_W-1:0] diff = {y_sum[REF_W-1], y_sum} - {y_ref[REF_W-1], y_ref};

      always @(posedge clk) begin
        if (rst) begin
          xf_err_reg[dx] <= 1'b0;
        end else begin
          xf_err_reg[dx] <= z_valid_reg[2] && (diff != {DIFF_W{1'b0}});
        end
      end

      always @(posedge clk) begin
        if (z_valid_reg[2]) begin
          xf_syn_reg[dx*32+:32] <= diff[31:0];
        end
      end
    end
  endgenerate

  // =========================================================================
  // Report, one per cycle
  // =========================================================================
  reg                     report_valid;
  reg     [ SK_SRC_W-1:0] report_src;
  reg     [SK_KIND_W-1:0] report_kind;
  reg     [SK_SLOT_W-1:0] report_slot;
  reg     [         31:0] report_syndrome;

  integer                 i;

  always @(*) begin
    report_valid    = 1'b0;
    report_src      = {SK_SRC_W{1'b0}};
    report_kind     = SK_KIND_LANE;
    report_slot     = {SK_SLOT_W{1'b0}};
    report_syndrome = 32'd0;

    for (i = SK_NARR - 1; i >= 0; i = i - 1) begin
      if (lane_err_reg[i]) begin
        report_valid    = 1'b1;
        report_src      = i[SK_SRC_W-1:0];
        report_kind     = SK_KIND_LANE;
        report_slot     = lane_slot_reg;
        report_syndrome = lane_syn_reg[i*32+:32];
      end
    end

    for (i = SK_NARR - 1; i >= 0; i = i - 1) begin
      if (cnt_err_reg[i]) begin
        report_valid    = 1'b1;
        report_src      = i[SK_SRC_W-1:0];
        report_kind     = SK_KIND_COUNT;
        report_slot     = l1_slot_reg;
        report_syndrome = {{(32 - SK_CNT_W) {1'b0}}, cnt_val_reg[i*SK_CNT_W+:SK_CNT_W]};
      end
    end

    for (i = 1; i >= 0; i = i - 1) begin
      if (xf_err_reg[i]) begin
        report_valid    = 1'b1;
        report_src      = SK_SRC_OUT_XFORM;
        report_kind     = SK_KIND_OUT_SUM;
        report_slot     = xf_slot_reg;
        report_syndrome = xf_syn_reg[i*32+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= report_valid;
    end
  end

  always @(posedge clk) begin
    err_src      <= report_src;
    err_kind     <= report_kind;
    err_slot     <= report_slot;
    err_syndrome <= report_syndrome;
  end

endmodule
