// ---------------------------------------------------------------------------
// sk_spad_sparse.v : sparse weight banks and block lists
// ---------------------------------------------------------------------------
module sk_spad_sparse (
    clk,
    rst,
    wb_wr_en,
    wb_wr_lane,
    wb_wr_addr,
    wb_wr_data,
    wb_rd_en,
    wb_rd_addr,
    wb_rd_data,
    bl_wr_en,
    bl_wr_lane,
    bl_wr_addr,
    bl_wr_data,
    bl_rd_en,
    bl_rd_addr,
    bl_rd_data,
    wb_dec_dbe,
    wb_dec_addr,
    wb_sbe,
    bl_dec_dbe,
    bl_dec_addr,
    bl_sbe
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst;

  // Weight banks
  input wire [SK_NARR-1:0] wb_wr_en;
  input wire [SK_NARR-1:0] wb_wr_lane;
  input wire [2*SK_WB_AW-1:0] wb_wr_addr;
  input wire [2*SK_WB_DW-1:0] wb_wr_data;
  input wire [SK_NARR-1:0] wb_rd_en;
  input wire [SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  output wire [SK_NARR*SK_WB_CW-1:0] wb_rd_data;

  // Block lists
  input wire [SK_NARR-1:0] bl_wr_en;
  input wire [SK_NARR-1:0] bl_wr_lane;
  input wire [2*SK_BL_AW-1:0] bl_wr_addr;
  input wire [2*SK_BL_DW-1:0] bl_wr_data;
  input wire [SK_NARR-1:0] bl_rd_en;
  input wire [SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  output wire [SK_NARR*SK_BL_DW-1:0] bl_rd_data;

  // Flags, decode stage and output stage
  output wire [SK_NARR*2-1:0] wb_dec_dbe;
  output wire [SK_NARR*SK_WB_AW-1:0] wb_dec_addr;
  output wire [SK_NARR*2-1:0] wb_sbe;
  output wire [SK_NARR-1:0] bl_dec_dbe;
  output wire [SK_NARR*SK_BL_AW-1:0] bl_dec_addr;
  output wire [SK_NARR-1:0] bl_sbe;

  localparam integer WB_DEPTH = 1 << SK_WB_AW;
  localparam integer BL_DEPTH = 1 << SK_BL_AW;

  genvar b;

  // RAM arrays, where a testbench can flip stored bits (b array). Row q
  // sits at [103:0] of a weight bank word and row q + 4 at [207:104].
  //   g_array[b].u_wb.g_one_port.g_half[0].u_ram.mem   2 x 104 bits
  //   g_array[b].u_bl.g_one_port.g_half[0].u_ram.mem   1 x 18 bits
  generate
    for (b = 0; b < SK_NARR; b = b + 1) begin : g_array

      // =====================================================================
      // Weight bank
      // =====================================================================
      wire [SK_WB_CW-1:0] wb_code;
      wire wb_half_unused;
      wire wb_dbe_unused;

      // Each bank takes its write from one of the decoder's two writers
      wire [SK_WB_AW-1:0] wb_addr = wb_wr_lane[b] ? wb_wr_addr[SK_WB_AW+:SK_WB_AW] :
          wb_wr_addr[0+:SK_WB_AW];
      wire [SK_WB_DW-1:0] wb_data = wb_wr_lane[b] ? wb_wr_data[SK_WB_DW+:SK_WB_DW] :
          wb_wr_data[0+:SK_WB_DW];

      sk_spad_bank #(
          .LANES   (2),
          .LANE_DW (SK_WB_ROW_DW),
          .TAIL_DW (0),
          .DW      (SK_WB_DW),
          .CW      (SK_WB_CW),
          .AW      (SK_WB_AW),
          .DEPTH   (WB_DEPTH),
          .TWO_PORT(0),
          .HALVES  (1)
      ) u_wb (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (wb_wr_en[b]),
          .wr_half(1'b0),
          .wr_addr(wb_addr),
          .wr_data(wb_data),
          .rd_en  (wb_rd_en[b]),
          .rd_addr(wb_rd_addr[b*SK_WB_AW+:SK_WB_AW]),
          .rd_code(wb_code)
      );

      // The port selects between two copies of the one half
      sk_spad_port #(
          .LANES    (2),
          .LANE_DW  (SK_WB_ROW_DW),
          .TAIL_DW  (0),
          .DW       (SK_WB_DW),
          .CW       (SK_WB_CW),
          .NCODE    (2),
          .AW       (SK_WB_AW),
          .ZERO_IDLE(0),
          .CODE_OUT (1),
          .OUT_W    (SK_WB_CW)
      ) u_wb_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (wb_rd_en[b]),
          .req_half(1'b0),
          .req_addr(wb_rd_addr[b*SK_WB_AW+:SK_WB_AW]),
          .code    ({2{wb_code}}),
          .dec_dbe (wb_dec_dbe[b*2+:2]),
          .dec_half(wb_half_unused),
          .dec_addr(wb_dec_addr[b*SK_WB_AW+:SK_WB_AW]),
          .data    (wb_rd_data[b*SK_WB_CW+:SK_WB_CW]),
          .sbe     (wb_sbe[b*2+:2]),
          .dbe     (wb_dbe_unused)
      );

      // =====================================================================
      // Block list
      // =====================================================================
      wire [SK_BL_CW-1:0] bl_code;
      wire bl_half_unused;
      wire bl_dbe_unused;
      wire [SK_BL_AW-1:0] bl_addr = bl_wr_lane[b] ? bl_wr_addr[SK_BL_AW+:SK_BL_AW] :
          bl_wr_addr[0+:SK_BL_AW];
      wire [SK_BL_DW-1:0] bl_data = bl_wr_lane[b] ? bl_wr_data[SK_BL_DW+:SK_BL_DW] :
          bl_wr_data[0+:SK_BL_DW];

      sk_spad_bank #(
          .LANES   (1),
          .LANE_DW (SK_BL_DW),
          .TAIL_DW (0),
          .DW      (SK_BL_DW),
          .CW      (SK_BL_CW),
          .AW      (SK_BL_AW),
          .DEPTH   (BL_DEPTH),
          .TWO_PORT(0),
          .HALVES  (1)
      ) u_bl (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (bl_wr_en[b]),
          .wr_half(1'b0),
          .wr_addr(bl_addr),
          .wr_data(bl_data),
          .rd_en  (bl_rd_en[b]),
          .rd_addr(bl_rd_addr[b*SK_BL_AW+:SK_BL_AW]),
          .rd_code(bl_code)
      );

      sk_spad_port #(
          .LANES    (1),
          .LANE_DW  (SK_BL_DW),
          .TAIL_DW  (0),
          .DW       (SK_BL_DW),
          .CW       (SK_BL_CW),
          .NCODE    (1),
          .AW       (SK_BL_AW),
          .ZERO_IDLE(0)
      ) u_bl_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (bl_rd_en[b]),
          .req_half(1'b0),
          .req_addr(bl_rd_addr[b*SK_BL_AW+:SK_BL_AW]),
          .code    ({2{bl_code}}),
          .dec_dbe (bl_dec_dbe[b]),
          .dec_half(bl_half_unused),
          .dec_addr(bl_dec_addr[b*SK_BL_AW+:SK_BL_AW]),
          .data    (bl_rd_data[b*SK_BL_DW+:SK_BL_DW]),
          .sbe     (bl_sbe[b]),
          .dbe     (bl_dbe_unused)
      );
    end
  endgenerate

endmodule
