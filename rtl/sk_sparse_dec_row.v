// ---------------------------------------------------------------------------
// sk_sparse_dec_row.v : sparse table rows kept for a k-group
// ---------------------------------------------------------------------------
module sk_sparse_dec_row (
    clk,
    rst,
    cfg_cb,
    wr_valid,
    wr_index,
    wr_chunk,
    wr_data,
    rd_en,
    rd_index,
    out_valid,
    out_occ,
    out_guest,
    out_dbe
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;
  localparam integer MASK_W = ENTRIES * SK_NARR;  // 128
  localparam integer ROW_DW = 2 * MASK_W;  // 256
  localparam integer LANE_DW = 64;
  localparam integer LANES = ROW_DW / LANE_DW;
  localparam integer LANE_CW = LANE_DW + 8;
  localparam integer ROW_CW = LANES * LANE_CW;  // 288
  localparam integer DEPTH = 32;  // (kb, chunk) pairs of a k-group
  localparam integer RF_AW = 5;

  input wire clk;
  input wire rst;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire wr_valid;
  input wire [RF_AW-1:0] wr_index;
  input wire [SK_CHUNK_W-1:0] wr_chunk;
  input wire [SK_AXI_DW-1:0] wr_data;
  input wire rd_en;
  input wire [RF_AW-1:0] rd_index;
  output wire out_valid;
  output wire [MASK_W-1:0] out_occ;
  output wire [MASK_W-1:0] out_guest;
  output wire out_dbe;

  // =========================================================================
  // Masks of the table beat, entries past CB cleared
  // =========================================================================
  wire [MASK_W-1:0] occ;
  wire [MASK_W-1:0] guest;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [SK_CB_W-1:0] entry_cb = {1'b0, wr_chunk, e[2:0]};
      wire valid = entry_cb < cfg_cb;
      assign occ[e*SK_NARR+:SK_NARR]   = valid ? wr_data[32*e+:SK_NARR] : {SK_NARR{1'b0}};
      assign guest[e*SK_NARR+:SK_NARR] = valid ? wr_data[32*e+16+:SK_NARR] : {SK_NARR{1'b0}};
    end
  endgenerate

  // =========================================================================
  // Encode and store
  // =========================================================================
  wire [ROW_DW-1:0] row = {guest, occ};
  wire [ROW_CW-1:0] code;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_enc
      wire [7:0] check;
      sk_secded_enc #(
          .DW(LANE_DW)
      ) u_enc (
          .data (row[l*LANE_DW+:LANE_DW]),
          .check(check)
      );
      assign code[l*LANE_CW+:LANE_CW] = {check, row[l*LANE_DW+:LANE_DW]};
    end
  endgenerate

  wire [ROW_CW-1:0] rd_code;

  sk_ram_1r1w #(
      .WIDTH(ROW_CW),
      .DEPTH(DEPTH),
      .AW   (RF_AW)
  ) u_ram (
      .clk  (clk),
      .wen  (wr_valid),
      .waddr(wr_index),
      .wdata(code),
      .ren  (rd_en),
      .raddr(rd_index),
      .rdata(rd_code)
  );

  // =========================================================================
  // Decode
  // =========================================================================
  wire [ROW_DW-1:0] fixed;
  wire [ LANES-1:0] single_unused;
  wire [ LANES-1:0] double;

  sk_secded_word #(
      .LANES  (LANES),
      .LANE_DW(LANE_DW),
      .TAIL_DW(0),
      .DW     (ROW_DW),
      .CW     (ROW_CW)
  ) u_dec (
      .code      (rd_code),
      .data      (fixed),
      .single_err(single_unused),
      .double_err(double)
  );

  reg              back_reg;
  reg              valid_reg;
  reg [ROW_DW-1:0] data_reg;
  reg              dbe_reg;

  always @(posedge clk) begin
    if (rst) begin
      back_reg  <= 1'b0;
      valid_reg <= 1'b0;
    end else begin
      back_reg  <= rd_en;
      valid_reg <= back_reg;
    end
  end

  always @(posedge clk) begin
    if (back_reg) begin
      data_reg <= fixed;
      dbe_reg  <= |double;
    end
  end

  assign out_valid = valid_reg;
  assign out_occ   = data_reg[0+:MASK_W];
  assign out_guest = data_reg[MASK_W+:MASK_W];
  assign out_dbe   = dbe_reg;

endmodule
