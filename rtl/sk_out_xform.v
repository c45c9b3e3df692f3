// ---------------------------------------------------------------------------
// sk_out_xform.v : output transform A^T M A and divide by 4
// ---------------------------------------------------------------------------
module sk_out_xform #(
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    cfg_conv1,
    in_valid,
    in_tag,
    in_m,
    y_valid,
    y_row,
    y_data,
    q_valid,
    q_row,
    q_tag,
    q_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer M_W = SK_NARR * SK_NCOL * SK_ACC_W;
  localparam integer ROW_N = 2 * SK_NCOL;  // one output row: 2 pixels x 8 channels
  localparam integer A_W = SK_ACC_W + 1;  // M1 +- M2
  localparam integer T_W = SK_ACC_W + 2;  // row of A^T M
  localparam integer S_W = SK_ACC_W + 3;  // T1 +- T2
  localparam integer ROW_W = 3;  // output row of an item, up to 8 for 1x1

  input wire clk;
  input wire rst;
  input wire cfg_conv1;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [M_W-1:0] in_m;
  output wire y_valid;
  output wire [ROW_W-1:0] y_row;
  output wire [ROW_N*SK_Y_W-1:0] y_data;
  output wire q_valid;
  output wire [ROW_W-1:0] q_row;
  output wire [TAG_W-1:0] q_tag;
  output wire [ROW_N*SK_YQ_W-1:0] q_data;

  // =========================================================================
  // Stage control
  // =========================================================================
  // An item is held in m_reg for two cycles. Row 0 of Y (pixels 0 and 1) is
  // formed from it in the first cycle and row 1 in the second, so every later
  // stage carries one output row per cycle. A 1x1 item is held for eight
  // cycles, and row r carries the pixels of arrays 2 r and 2 r + 1.
  localparam integer ST_M = 0;
  localparam integer ST_R1 = 1;
  localparam integer ST_R2 = 2;
  localparam integer ST_C1 = 3;
  localparam integer ST_Y = 4;
  localparam integer ST_Q = 5;
  localparam integer NST = 6;

  reg  [      NST-1:0] valid_reg;
  reg  [NST*ROW_W-1:0] row_reg;
  reg  [NST*TAG_W-1:0] tag_reg;

  wire [    ROW_W-1:0] m_row = row_reg[ST_M*ROW_W+:ROW_W];
  wire [    ROW_W-1:0] last_row = cfg_conv1 ? {ROW_W{1'b1}} : {{(ROW_W - 1) {1'b0}}, 1'b1};
  wire                 m_hold = valid_reg[ST_M] & (m_row != last_row);

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NST{1'b0}};
      row_reg   <= {(NST * ROW_W) {1'b0}};
    end else begin
      valid_reg[ST_M] <= in_valid | m_hold;
      row_reg[ST_M*ROW_W+:ROW_W] <= (~in_valid & m_hold) ? m_row + 1'b1 : {ROW_W{1'b0}};
      valid_reg[NST-1:1] <= valid_reg[NST-2:0];
      row_reg[NST*ROW_W-1:ROW_W] <= row_reg[(NST-1)*ROW_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      tag_reg[ST_M*TAG_W+:TAG_W] <= in_tag;
    end
  end

  genvar stage;

  generate
    for (stage = 1; stage < NST; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        if (valid_reg[stage-1]) begin
          tag_reg[stage*TAG_W+:TAG_W] <= tag_reg[(stage-1)*TAG_W+:TAG_W];
        end
      end
    end
  endgenerate

  wire r1_row = row_reg[ST_R1*ROW_W];

  // =========================================================================
  // Accumulator values
  // =========================================================================
  reg [M_W-1:0] m_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      m_reg <= in_m;
    end
  end

  // =========================================================================
  // Datapath, one channel per lane
  // =========================================================================
  genvar j;
  genvar c;

  generate
    for (j = 0; j < SK_NCOL; j = j + 1) begin : g_lane
      reg [     4*A_W-1:0] r1_a_reg;
      reg [4*SK_ACC_W-1:0] r1_b_reg;
      reg [     4*T_W-1:0] r2_t_reg;

      // Rows of A^T M, one column of M per adder pair
      for (c = 0; c < 4; c = c + 1) begin : g_col
        wire [SK_ACC_W-1:0] m0 = m_reg[((0*4+c)*SK_NCOL+j)*SK_ACC_W+:SK_ACC_W];
        wire [SK_ACC_W-1:0] m1 = m_reg[((1*4+c)*SK_NCOL+j)*SK_ACC_W+:SK_ACC_W];
        wire [SK_ACC_W-1:0] m2 = m_reg[((2*4+c)*SK_NCOL+j)*SK_ACC_W+:SK_ACC_W];
        wire [SK_ACC_W-1:0] m3 = m_reg[((3*4+c)*SK_NCOL+j)*SK_ACC_W+:SK_ACC_W];
        wire [A_W-1:0] m1_x = {m1[SK_ACC_W-1], m1};
        wire [A_W-1:0] m2_x = {m2[SK_ACC_W-1], m2};
        wire [A_W-1:0] a = r1_a_reg[c*A_W+:A_W];
        wire [SK_ACC_W-1:0] b = r1_b_reg[c*SK_ACC_W+:SK_ACC_W];
        wire [T_W-1:0] a_x = {a[A_W-1], a};
        wire [T_W-1:0] b_x = {{2{b[SK_ACC_W-1]}}, b};

        // 1x1 pixel of array 2 r + c, for columns 0 and 1
        localparam integer PICK = c % 2;
        wire [3:0] pixel_array = {m_row, PICK[0]};
        wire [SK_ACC_W-1:0] pixel = m_reg[(pixel_array*SK_NCOL+j)*SK_ACC_W+:SK_ACC_W];

        // Row 0 is M0 + M1 + M2, row 1 is M1 - M2 - M3
        always @(posedge clk) begin
          if (valid_reg[ST_M]) begin
            if (cfg_conv1) begin
              r1_a_reg[c*A_W+:A_W] <= {A_W{1'b0}};
              r1_b_reg[c*SK_ACC_W+:SK_ACC_W] <= (c < 2) ? pixel : {SK_ACC_W{1'b0}};
            end else if (m_row[0]) begin
              r1_a_reg[c*A_W+:A_W] <= m1_x - m2_x;
              r1_b_reg[c*SK_ACC_W+:SK_ACC_W] <= m3;
            end else begin
              r1_a_reg[c*A_W+:A_W] <= m1_x + m2_x;
              r1_b_reg[c*SK_ACC_W+:SK_ACC_W] <= m0;
            end
          end
        end

        always @(posedge clk) begin
          if (valid_reg[ST_R1]) begin
            if (r1_row && !cfg_conv1) begin
              r2_t_reg[c*T_W+:T_W] <= a_x - b_x;
            end else begin
              r2_t_reg[c*T_W+:T_W] <= a_x + b_x;
            end
          end
        end
      end

      // Columns: Y0 = T0 + T1 + T2, Y1 = T1 - T2 - T3. A 1x1 row passes its
      // two pixels in T0 and T1, the latter through the T3 register.
      wire [T_W-1:0] t0 = r2_t_reg[0*T_W+:T_W];
      wire [T_W-1:0] t1 = r2_t_reg[1*T_W+:T_W];
      wire [T_W-1:0] t2 = r2_t_reg[2*T_W+:T_W];
      wire [T_W-1:0] t3 = r2_t_reg[3*T_W+:T_W];
      wire [S_W-1:0] t1_x = {t1[T_W-1], t1};
      wire [S_W-1:0] t2_x = {t2[T_W-1], t2};

      reg  [S_W-1:0] c1_sum_reg;
      reg  [S_W-1:0] c1_diff_reg;
      reg  [T_W-1:0] c1_t0_reg;
      reg  [T_W-1:0] c1_t3_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_R2]) begin
          c1_sum_reg  <= t1_x + t2_x;
          c1_diff_reg <= t1_x - t2_x;
          c1_t0_reg   <= t0;
          c1_t3_reg   <= cfg_conv1 ? t1 : t3;
        end
      end

      wire [SK_Y_W-1:0] sum_x = {c1_sum_reg[S_W-1], c1_sum_reg};
      wire [SK_Y_W-1:0] diff_x = {c1_diff_reg[S_W-1], c1_diff_reg};
      wire [SK_Y_W-1:0] t0_x = {{2{c1_t0_reg[T_W-1]}}, c1_t0_reg};
      wire [SK_Y_W-1:0] t3_x = {{2{c1_t3_reg[T_W-1]}}, c1_t3_reg};

      reg  [SK_Y_W-1:0] y0_reg;
      reg  [SK_Y_W-1:0] y1_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_C1]) begin
          y0_reg <= cfg_conv1 ? t0_x : t0_x + sum_x;
          y1_reg <= cfg_conv1 ? t3_x : diff_x - t3_x;
        end
      end

      // The quotient registers hold Y + 2 for 3x3 layers and 4 Y + 2 for 1x1
      // layers, so q is bits 35:2 of either. They also feed the output
      // check, which then covers the last register before post-processing.
      localparam [SK_Y_W-1:0] ROUND = 2;

      reg [SK_Y_W-1:0] yq0_reg;
      reg [SK_Y_W-1:0] yq1_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_Y]) begin
          yq0_reg <= cfg_conv1 ? {y0_reg[SK_YQ_W-1:0], ROUND[1:0]} : y0_reg + ROUND;
          yq1_reg <= cfg_conv1 ? {y1_reg[SK_YQ_W-1:0], ROUND[1:0]} : y1_reg + ROUND;
        end
      end

      // Lane order dx x 8 + j, the byte order of a staging row
      assign y_data[j*SK_Y_W+:SK_Y_W] = yq0_reg;
      assign y_data[(SK_NCOL+j)*SK_Y_W+:SK_Y_W] = yq1_reg;
      assign q_data[j*SK_YQ_W+:SK_YQ_W] = yq0_reg[SK_Y_W-1:2];
      assign q_data[(SK_NCOL+j)*SK_YQ_W+:SK_YQ_W] = yq1_reg[SK_Y_W-1:2];
    end
  endgenerate

  // =========================================================================
  // Outputs
  // =========================================================================
  assign y_valid = valid_reg[ST_Q];
  assign y_row   = row_reg[ST_Q*ROW_W+:ROW_W];
  assign q_valid = valid_reg[ST_Q];
  assign q_row   = row_reg[ST_Q*ROW_W+:ROW_W];
  assign q_tag   = tag_reg[ST_Q*TAG_W+:TAG_W];

endmodule
