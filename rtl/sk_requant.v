// ---------------------------------------------------------------------------
// sk_requant.v : bias, requantization, ReLU and int8 saturation
// ---------------------------------------------------------------------------
module sk_requant #(
    parameter integer TAG_W = 8
) (
    clk,
    rst,
    cfg_relu,
    in_valid,
    in_tag,
    in_value,
    in_bias,
    in_mult,
    in_shift,
    out_valid,
    out_tag,
    out_byte
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = 2 * SK_NCOL;  // one output row: 2 pixels x 8 channels
  localparam integer HALF_W = SK_MULT_W / 2;  // 16 x 16 partial products
  localparam integer SUM_W = SK_YQ_W + 1;  // value + bias before sat32
  localparam integer CROSS_W = SK_MULT_W + 1;  // unsigned half x signed half
  localparam integer MID_W = SK_MULT_W + 2;  // sum of the two cross products
  localparam integer PROD_W = 2 * SK_MULT_W;
  localparam integer RND_W = PROD_W + 1;  // p + 2^(shift-1) can reach 2^63

  input wire clk;
  input wire rst;
  input wire cfg_relu;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [LANES*SK_YQ_W-1:0] in_value;
  input wire [SK_NCOL*SK_BIAS_W-1:0] in_bias;
  input wire [SK_NCOL*SK_MULT_W-1:0] in_mult;
  input wire [SK_NCOL*SK_SHIFT_W-1:0] in_shift;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [LANES*SK_D_W-1:0] out_byte;

  // =========================================================================
  // Stage control
  // =========================================================================
  localparam integer ST_BIAS = 0;
  localparam integer ST_PP = 1;
  localparam integer ST_MID = 2;
  localparam integer ST_PROD = 3;
  localparam integer ST_RND = 4;
  localparam integer ST_SHIFT = 5;
  localparam integer ST_SAT = 6;
  localparam integer NST = 7;

  reg [      NST-1:0] valid_reg;
  reg [NST*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NST{1'b0}};
    end else begin
      valid_reg <= {valid_reg[NST-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      tag_reg[0+:TAG_W] <= in_tag;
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

  // =========================================================================
  // Per-channel multiplier and shift
  // =========================================================================
  // The multiplier is used one stage after the bias and the shift up to the
  // shift stage, so they travel with the row.
  localparam integer SHIFTS_W = SK_NCOL * SK_SHIFT_W;

  reg [  SK_NCOL*SK_MULT_W-1:0] mult_reg;
  reg [(ST_RND+1)*SHIFTS_W-1:0] shift_reg;

  always @(posedge clk) begin
    if (in_valid) begin
      mult_reg <= in_mult;
      shift_reg[ST_BIAS*SHIFTS_W+:SHIFTS_W] <= in_shift;
    end
  end

  generate
    for (stage = ST_BIAS + 1; stage <= ST_RND; stage = stage + 1) begin : g_shift
      always @(posedge clk) begin
        if (valid_reg[stage-1]) begin
          shift_reg[stage*SHIFTS_W+:SHIFTS_W] <= shift_reg[(stage-1)*SHIFTS_W+:SHIFTS_W];
        end
      end
    end
  endgenerate

  // Rounding constant 2^(shift-1), none for shift 0. It is decoded a stage
  // ahead of the rounding add to keep the decode out of that 65-bit path.
  reg [SK_NCOL*RND_W-1:0] half_reg;

  genvar ch;

  generate
    for (ch = 0; ch < SK_NCOL; ch = ch + 1) begin : g_half
      wire [SK_SHIFT_W-1:0] shift = shift_reg[ST_MID*SHIFTS_W+ch*SK_SHIFT_W+:SK_SHIFT_W];
      wire [RND_W-1:0] half = (shift == {SK_SHIFT_W{1'b0}}) ? {RND_W{1'b0}} :
          {{(RND_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1);

      always @(posedge clk) begin
        if (valid_reg[ST_MID]) begin
          half_reg[ch*RND_W+:RND_W] <= half;
        end
      end
    end
  endgenerate

  // =========================================================================
  // Datapath, one lane per pixel and channel
  // =========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam integer CH = lane % SK_NCOL;

      // t = sat32(value + bias)
      wire [SK_YQ_W-1:0] value = in_value[lane*SK_YQ_W+:SK_YQ_W];
      wire [SK_BIAS_W-1:0] bias = in_bias[CH*SK_BIAS_W+:SK_BIAS_W];
      wire [SUM_W-1:0] sum = {value[SK_YQ_W-1], value} + {{(SUM_W - SK_BIAS_W) {bias[SK_BIAS_W-1]}}, bias};
      wire sum_fits = (sum[SUM_W-1:SK_BIAS_W-1] == {(SUM_W - SK_BIAS_W + 1) {1'b0}}) |
          (sum[SUM_W-1:SK_BIAS_W-1] == {(SUM_W - SK_BIAS_W + 1) {1'b1}});

      reg [SK_BIAS_W-1:0] t_reg;

      always @(posedge clk) begin
        if (in_valid) begin
          if (sum_fits) begin
            t_reg <= sum[SK_BIAS_W-1:0];
          end else if (sum[SUM_W-1]) begin
            t_reg <= {1'b1, {(SK_BIAS_W - 1) {1'b0}}};
          end else begin
            t_reg <= {1'b0, {(SK_BIAS_W - 1) {1'b1}}};
          end
        end
      end

      // Partial products of t x mult, the low halves taken as unsigned
      wire [SK_MULT_W-1:0] mult = mult_reg[CH*SK_MULT_W+:SK_MULT_W];
      wire [HALF_W-1:0] t_lo = t_reg[HALF_W-1:0];
      wire [HALF_W-1:0] t_hi = t_reg[SK_MULT_W-1:HALF_W];
      wire [HALF_W-1:0] m_lo = mult[HALF_W-1:0];
      wire [HALF_W-1:0] m_hi = mult[SK_MULT_W-1:HALF_W];
      wire [SK_MULT_W-1:0] t_lo_u = {{HALF_W{1'b0}}, t_lo};
      wire [SK_MULT_W-1:0] m_lo_u = {{HALF_W{1'b0}}, m_lo};
      wire signed [SK_MULT_W-1:0] t_hi_s = {{HALF_W{t_hi[HALF_W-1]}}, t_hi};
      wire signed [SK_MULT_W-1:0] m_hi_s = {{HALF_W{m_hi[HALF_W-1]}}, m_hi};
      wire signed [CROSS_W-1:0] t_lo_c = {{(CROSS_W - HALF_W) {1'b0}}, t_lo};
      wire signed [CROSS_W-1:0] m_lo_c = {{(CROSS_W - HALF_W) {1'b0}}, m_lo};
      wire signed [CROSS_W-1:0] t_hi_c = {{(CROSS_W - HALF_W) {t_hi[HALF_W-1]}}, t_hi};
      wire signed [CROSS_W-1:0] m_hi_c = {{(CROSS_W - HALF_W) {m_hi[HALF_W-1]}}, m_hi};

      reg [SK_MULT_W-1:0] pp_ll_reg;
      reg [SK_MULT_W-1:0] pp_hh_reg;
      reg [CROSS_W-1:0] pp_lh_reg;
      reg [CROSS_W-1:0] pp_hl_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_BIAS]) begin
          pp_ll_reg <= t_lo_u * m_lo_u;
          pp_hh_reg <= t_hi_s * m_hi_s;
          pp_lh_reg <= t_lo_c * m_hi_c;
          pp_hl_reg <= t_hi_c * m_lo_c;
        end
      end

      // Cross products summed
      reg [SK_MULT_W-1:0] mid_ll_reg;
      reg [SK_MULT_W-1:0] mid_hh_reg;
      reg [MID_W-1:0] mid_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_PP]) begin
          mid_ll_reg <= pp_ll_reg;
          mid_hh_reg <= pp_hh_reg;
          mid_reg <= {pp_lh_reg[CROSS_W-1], pp_lh_reg} + {pp_hl_reg[CROSS_W-1], pp_hl_reg};
        end
      end

      // p = hh x 2^32 + mid x 2^16 + ll
      wire [PROD_W-1:0] mid_shifted = {
        {(PROD_W - MID_W - HALF_W) {mid_reg[MID_W-1]}}, mid_reg, {HALF_W{1'b0}}
      };

      reg [PROD_W-1:0] prod_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_MID]) begin
          prod_reg <= {mid_hh_reg, mid_ll_reg} + mid_shifted;
        end
      end

      // Half-up rounding
      wire [RND_W-1:0] half = half_reg[CH*RND_W+:RND_W];

      reg  [RND_W-1:0] rnd_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_PROD]) begin
          rnd_reg <= {prod_reg[PROD_W-1], prod_reg} + half;
        end
      end

      // Arithmetic shift
      wire [SK_SHIFT_W-1:0] shift_r = shift_reg[ST_RND*SHIFTS_W+CH*SK_SHIFT_W+:SK_SHIFT_W];

      reg signed [RND_W-1:0] shifted_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_RND]) begin
          shifted_reg <= $signed(rnd_reg) >>> shift_r;
        end
      end

      // ReLU and int8 saturation
      wire negative = shifted_reg[RND_W-1];
      wire byte_fits = (shifted_reg[RND_W-1:SK_D_W-1] == {(RND_W - SK_D_W + 1) {1'b0}}) |
          (shifted_reg[RND_W-1:SK_D_W-1] == {(RND_W - SK_D_W + 1) {1'b1}});

      reg [SK_D_W-1:0] byte_reg;

      always @(posedge clk) begin
        if (valid_reg[ST_SHIFT]) begin
          if (negative && cfg_relu) begin
            byte_reg <= {SK_D_W{1'b0}};
          end else if (byte_fits) begin
            byte_reg <= shifted_reg[SK_D_W-1:0];
          end else if (negative) begin
            byte_reg <= {1'b1, {(SK_D_W - 1) {1'b0}}};
          end else begin
            byte_reg <= {1'b0, {(SK_D_W - 1) {1'b1}}};
          end
        end
      end

      assign out_byte[lane*SK_D_W+:SK_D_W] = byte_reg;
    end
  endgenerate

  // =========================================================================
  // Outputs
  // =========================================================================
  assign out_valid = valid_reg[ST_SAT];
  assign out_tag   = tag_reg[ST_SAT*TAG_W+:TAG_W];

endmodule
