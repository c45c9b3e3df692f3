// ---------------------------------------------------------------------------
// sk_regs_check.v : descriptor checks before a job starts
// ---------------------------------------------------------------------------
module sk_regs_check (
    clk,
    rst,
    start,
    desc,
    done,
    status
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer SPARSE = 0;

  input wire clk;
  input wire rst;
  input wire start;
  input wire [SK_DESC_W-1:0] desc;
  output wire done;
  output wire [7:0] status;

  localparam integer HALF_W = SK_STRIDE_W / 2;
  localparam integer PART_W = SK_DIM_W + HALF_W;
  localparam integer PROD_W = SK_DIM_W + SK_STRIDE_W;

  localparam [SK_DIM_W-1:0] DIM_MAX = 13'd4096;
  localparam [SK_DIM_W-1:0] DIM_MIN_PAD0 = 13'd3;
  localparam [SK_CH_W-1:0] C_MAX = 12'd2048;
  localparam [SK_K_W-1:0] K_MAX = 13'd4096;
  localparam [3:0] FORMATS = (SPARSE != 0) ? 4'b0010 : 4'b0001;

  // =========================================================================
  // Fields
  // =========================================================================
  wire [            1:0] op = desc[SK_DF_OP+:2];
  wire [            1:0] wfmt = desc[SK_DF_WFMT+:2];
  wire [   SK_DIM_W-1:0] height = desc[SK_DF_H+:SK_DIM_W];
  wire [   SK_DIM_W-1:0] width = desc[SK_DF_W+:SK_DIM_W];
  wire [    SK_CH_W-1:0] channels = desc[SK_DF_C+:SK_CH_W];
  wire [     SK_K_W-1:0] kernels = desc[SK_DF_K+:SK_K_W];
  wire [            4:0] wt_low = desc[SK_DF_WT_LO+:5];
  wire [            4:0] par_low = desc[SK_DF_PAR_LO+:5];
  wire [SK_STRIDE_W-1:0] in_ps = desc[SK_DF_IN_PS+:SK_STRIDE_W];
  wire [SK_STRIDE_W-1:0] in_rs = desc[SK_DF_IN_RS+:SK_STRIDE_W];
  wire [SK_STRIDE_W-1:0] out_ps = desc[SK_DF_OUT_PS+:SK_STRIDE_W];
  wire [SK_STRIDE_W-1:0] out_rs = desc[SK_DF_OUT_RS+:SK_STRIDE_W];

  // Addresses above bit 4, flags and reserved words are not checked
  wire [  SK_DESC_W-1:0] desc_unused = desc;

  // =========================================================================
  // Stage 1: field checks and output width
  // =========================================================================
  reg                    valid1_reg;
  reg                    bad_op_reg;
  reg                    bad_format_reg;
  reg                    bad_size_reg;
  reg                    bad_align_reg;
  reg                    bad_pix_reg;
  reg  [   SK_DIM_W-1:0] out_width_reg;

  always @(posedge clk) begin
    if (rst) valid1_reg <= 1'b0;
    else valid1_reg <= start;
  end

  always @(posedge clk) begin
    if (start) begin
      bad_op_reg <= (op == 2'd3);
      bad_format_reg <= (op == SK_OP_CONV1) ? (wfmt != SK_WFMT_DENSE) : ~FORMATS[wfmt];
      bad_size_reg <= (height == {SK_DIM_W{1'b0}}) | (height > DIM_MAX) |
          (width == {SK_DIM_W{1'b0}}) | (width > DIM_MAX) |
          (channels == {SK_CH_W{1'b0}}) | (channels > C_MAX) |
          (kernels == {SK_K_W{1'b0}}) | (kernels > K_MAX) |
          ((op == SK_OP_CONV3_PAD0) & ((height < DIM_MIN_PAD0) | (width < DIM_MIN_PAD0)));
      bad_align_reg <= (wt_low != 5'd0) | (par_low != 5'd0);
      bad_pix_reg <= (in_ps < {{(SK_STRIDE_W - SK_CH_W) {1'b0}}, channels}) |
          (out_ps < {{(SK_STRIDE_W - SK_K_W) {1'b0}}, kernels});
      out_width_reg <= (op == SK_OP_CONV3_PAD0) ? width - 13'd2 : width;
    end
  end

  // =========================================================================
  // Stage 2: row products in 16-bit halves
  // =========================================================================
  reg              valid2_reg;
  reg [PART_W-1:0] in_lo_reg;
  reg [PART_W-1:0] in_hi_reg;
  reg [PART_W-1:0] out_lo_reg;
  reg [PART_W-1:0] out_hi_reg;

  always @(posedge clk) begin
    if (rst) valid2_reg <= 1'b0;
    else valid2_reg <= valid1_reg;
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      in_lo_reg  <= width * in_ps[0+:HALF_W];
      in_hi_reg  <= width * in_ps[HALF_W+:HALF_W];
      out_lo_reg <= out_width_reg * out_ps[0+:HALF_W];
      out_hi_reg <= out_width_reg * out_ps[HALF_W+:HALF_W];
    end
  end

  // =========================================================================
  // Stage 3: sum of the halves
  // =========================================================================
  reg              valid3_reg;
  reg [PROD_W-1:0] in_prod_reg;
  reg [PROD_W-1:0] out_prod_reg;

  always @(posedge clk) begin
    if (rst) valid3_reg <= 1'b0;
    else valid3_reg <= valid2_reg;
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      in_prod_reg <= {
        in_hi_reg + {{HALF_W{1'b0}}, in_lo_reg[PART_W-1:HALF_W]}, in_lo_reg[HALF_W-1:0]
      };
      out_prod_reg <= {
        out_hi_reg + {{HALF_W{1'b0}}, out_lo_reg[PART_W-1:HALF_W]}, out_lo_reg[HALF_W-1:0]
      };
    end
  end

  // =========================================================================
  // Stage 4: row strides and the first failing check
  // =========================================================================
  wire in_row_short = (in_prod_reg[PROD_W-1:SK_STRIDE_W] != {SK_DIM_W{1'b0}}) |
      (in_rs < in_prod_reg[SK_STRIDE_W-1:0]);
  wire out_row_short = (out_prod_reg[PROD_W-1:SK_STRIDE_W] != {SK_DIM_W{1'b0}}) |
      (out_rs < out_prod_reg[SK_STRIDE_W-1:0]);

  reg [7:0] status_next;

  always @* begin
    status_next = SK_RES_OK;
    if (bad_op_reg) status_next = SK_RES_BAD_OP;
    else if (bad_format_reg) status_next = SK_RES_BAD_FORMAT;
    else if (bad_size_reg) status_next = SK_RES_BAD_SIZE;
    else if (bad_align_reg) status_next = SK_RES_BAD_ALIGN;
    else if (bad_pix_reg | in_row_short | out_row_short) status_next = SK_RES_BAD_STRIDE;
  end

  reg       done_reg;
  reg [7:0] status_reg;

  always @(posedge clk) begin
    if (rst) done_reg <= 1'b0;
    else done_reg <= valid3_reg;
  end

  always @(posedge clk) begin
    if (valid3_reg) status_reg <= status_next;
  end

  assign done   = done_reg;
  assign status = status_reg;

endmodule
