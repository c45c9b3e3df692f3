// ---------------------------------------------------------------------------
// sk_dma_wr.v : write-out, staging reads and output pixel pieces
// ---------------------------------------------------------------------------
module sk_dma_wr (
    clk,
    rst,
    abandon,
    cfg_conv1,
    cfg_k,
    cfg_ho,
    cfg_wo,
    cfg_out_addr,
    cfg_out_ps,
    cfg_out_rs,
    wo_valid,
    wo_ready,
    wo_stg_half,
    wo_ntiles,
    wo_tile_y,
    wo_tile_x,
    wo_kb0,
    wo_nkb,
    wo_read_done,
    stg_rd_en,
    stg_rd_half,
    stg_rd_addr,
    stg_rd_data,
    piece_valid,
    piece_ready,
    piece_addr,
    piece_data,
    piece_strb,
    piece_beats,
    piece_first,
    piece_split,
    piece_last,
    idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PIX_W = SK_NKB_MAX * SK_NCOL * SK_D_W;  // 512
  localparam integer SLOT_W = 4 * PIX_W;
  localparam integer PSTRB_W = 3 * SK_AXI_SW;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SLOT = 3'd1;
  localparam [2:0] S_READ = 3'd2;
  localparam [2:0] S_SUM0 = 3'd3;
  localparam [2:0] S_SUM1 = 3'd4;
  localparam [2:0] S_SUM2 = 3'd5;
  localparam [2:0] S_SUM3 = 3'd6;
  localparam [2:0] S_ROW = 3'd7;

  input wire clk;
  input wire rst;
  input wire abandon;
  input wire cfg_conv1;
  input wire [SK_K_W-1:0] cfg_k;
  input wire [SK_DIM_W-1:0] cfg_ho;
  input wire [SK_DIM_W-1:0] cfg_wo;
  input wire [SK_ADDR_W-1:0] cfg_out_addr;
  input wire [SK_STRIDE_W-1:0] cfg_out_ps;
  input wire [SK_STRIDE_W-1:0] cfg_out_rs;
  input wire wo_valid;
  output wire wo_ready;
  input wire wo_stg_half;
  input wire [3:0] wo_ntiles;
  input wire [SK_SLOTS*SK_TILE_W-1:0] wo_tile_y;
  input wire [SK_SLOTS*SK_TILE_W-1:0] wo_tile_x;
  input wire [SK_KB_W-1:0] wo_kb0;
  input wire [SK_NKB_W-1:0] wo_nkb;
  output wire wo_read_done;
  output wire stg_rd_en;
  output wire stg_rd_half;
  output wire [SK_STG_AW-1:0] stg_rd_addr;
  input wire [SK_STG_DW-1:0] stg_rd_data;
  output wire piece_valid;
  input wire piece_ready;
  output wire [SK_ADDR_W-1:0] piece_addr;
  output wire [PIX_W-1:0] piece_data;
  output wire [PSTRB_W-1:0] piece_strb;
  output wire [1:0] piece_beats;
  output wire [1:0] piece_first;
  output wire piece_split;
  output wire piece_last;
  output wire idle;

  // =========================================================================
  // Command
  // =========================================================================
  reg  [                   2:0] state_reg;
  reg                           ready_reg;
  reg                           half_reg;
  reg  [                   3:0] ntiles_reg;
  reg  [SK_SLOTS*SK_TILE_W-1:0] ty_reg;
  reg  [SK_SLOTS*SK_TILE_W-1:0] tx_reg;
  reg  [           SK_KB_W-1:0] kb0_reg;
  reg  [          SK_NKB_W-1:0] nkb_reg;
  reg  [         SK_ADDR_W-1:0] base_reg;
  reg  [                   2:0] slot_reg;
  reg  [                   1:0] dy_reg;
  reg                           read_done_reg;
  reg                           held_reg;

  wire                          accept = wo_valid && ready_reg;
  wire                          last_slot = {1'b0, slot_reg} == ntiles_reg - 4'd1;
  wire                          row_start = state_reg == S_SLOT || state_reg == S_ROW;
  wire [         SK_TILE_W-1:0] ty = ty_reg[slot_reg*SK_TILE_W+:SK_TILE_W];
  wire [         SK_TILE_W-1:0] tx = tx_reg[slot_reg*SK_TILE_W+:SK_TILE_W];

  // Channels written, 8 kb0 up to min(K, 8 (kb0 + nkb))
  wire [            SK_K_W-1:0] ch_first = {kb0_reg, 3'd0};
  wire [            SK_K_W-1:0] ch_end = {kb0_reg + {{(SK_KB_W - SK_NKB_W) {1'b0}}, nkb_reg}, 3'd0};
  wire [            SK_K_W-1:0] ch_lim = (ch_end < cfg_k) ? ch_end : cfg_k;
  /* verilator lint_off UNUSEDSIGNAL */  // a k-group holds at most 64 channels
  wire [            SK_K_W-1:0] nch_full = ch_lim - ch_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output pixels of the tile that exist. A 1x1 slot is written as up to
  // four rows dy of four pixels, and its last row is the last one below Ho.
  wire [          SK_DIM_W-1:0] y0 = {ty, 1'b0};
  wire [          SK_DIM_W-1:0] x0 = {tx, 1'b0};
  wire                          row0 = y0 < cfg_ho;
  wire                          row1 = y0 + 1'b1 < cfg_ho;
  wire                          col0 = x0 < cfg_wo;
  wire                          col1 = x0 + 1'b1 < cfg_wo;
  wire [                   3:0] pix_mask = {row1 && col1, row1 && col0, row0 && col1, row0 && col0};

  wire [            SK_DIM_W:0] ho_ext = {1'b0, cfg_ho};
  wire [            SK_DIM_W:0] wo_ext = {1'b0, cfg_wo};
  wire [            SK_DIM_W:0] y1 = {ty, dy_reg};
  wire [            SK_DIM_W:0] x1 = {tx, 2'd0};
  wire                          row_last = !cfg_conv1 || dy_reg == 2'd3 || y1 + 1'b1 >= ho_ext;
  wire [                   3:0] row_mask;

  genvar dx;
  generate
    for (dx = 0; dx < 4; dx = dx + 1) begin : g_col
      localparam [SK_DIM_W:0] DX = dx;
      assign row_mask[dx] = x1 + DX < wo_ext;
    end
  endgenerate

  // =========================================================================
  // Tile offsets ty x 2 OUT_ROW_STRIDE and tx x 2 OUT_PIX_STRIDE
  // =========================================================================
  wire mul_y_busy;
  wire mul_x_busy;
  wire [SK_ADDR_W-1:0] offset_y;
  wire [SK_ADDR_W-1:0] offset_x;
  wire mul_start = state_reg == S_SLOT;

  // Tiles are 2 pixels apart, or 4 for 1x1 layers
  wire [         SK_ADDR_W-1:0] rs_tile = cfg_conv1 ?
      {{(SK_ADDR_W - SK_STRIDE_W - 2) {1'b0}}, cfg_out_rs, 2'd0} :
      {{(SK_ADDR_W - SK_STRIDE_W - 1) {1'b0}}, cfg_out_rs, 1'b0};
  wire [         SK_ADDR_W-1:0] ps_tile = cfg_conv1 ?
      {{(SK_ADDR_W - SK_STRIDE_W - 2) {1'b0}}, cfg_out_ps, 2'd0} :
      {{(SK_ADDR_W - SK_STRIDE_W - 1) {1'b0}}, cfg_out_ps, 1'b0};

  sk_dma_mul #(
      .AW(SK_ADDR_W),
      .BW(SK_TILE_W)
  ) u_mul_y (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      (rs_tile),
      .b      (ty),
      .busy   (mul_y_busy),
      .product(offset_y)
  );

  sk_dma_mul #(
      .AW(SK_ADDR_W),
      .BW(SK_TILE_W)
  ) u_mul_x (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      (ps_tile),
      .b      (tx),
      .busy   (mul_x_busy),
      .product(offset_x)
  );

  // =========================================================================
  // Slot buffer
  // =========================================================================
  // The reader refills the buffer only after every piece of the previous slot
  // has been taken.
  reg [SLOT_W-1:0] buf_data_reg;
  reg [4*SK_ADDR_W-1:0] buf_addr_reg;
  reg buf_full_reg;
  reg [3:0] buf_mask_reg;
  reg [6:0] buf_nch_reg;
  reg buf_last_reg;

  // Staging reads, two cycles to data
  reg rd_en_reg;
  reg [SK_STG_AW-1:0] rd_addr_reg;
  reg [3:0] rd_cnt_reg;
  reg [2:0] rd_kb_reg;
  reg [3:0] ret_cnt_reg;
  reg [1:0] ret_valid_reg;
  reg [5:0] ret_word_reg;
  reg [SK_ADDR_W-1:0] sum_reg;
  reg [3:0] mask_reg;
  reg [6:0] nch_reg;

  wire rd_issue = state_reg == S_READ && !buf_full_reg && rd_cnt_reg != nkb_reg && !abandon;
  wire reads_back = ret_cnt_reg == nkb_reg;
  wire [SK_ADDR_W-1:0] ps_ext = {{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_out_ps};
  wire [SK_ADDR_W-1:0] rs_ext = {{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_out_rs};
  wire [SK_ADDR_W-1:0] ps2_ext = {{(SK_ADDR_W - SK_STRIDE_W - 1) {1'b0}}, cfg_out_ps, 1'b0};

  always @(posedge clk) begin
    if (rst || abandon) begin
      state_reg     <= S_IDLE;
      ready_reg     <= 1'b0;
      read_done_reg <= 1'b0;
      rd_en_reg     <= 1'b0;
      ret_valid_reg <= 2'd0;
    end else begin
      ready_reg     <= state_reg == S_IDLE && !accept;
      read_done_reg <= 1'b0;
      rd_en_reg     <= rd_issue;
      ret_valid_reg <= {ret_valid_reg[0], rd_en_reg};
      case (state_reg)
        S_IDLE:  if (accept) state_reg <= S_SLOT;
        S_SLOT:  state_reg <= S_READ;
        S_ROW:   state_reg <= S_READ;
        S_READ:  if (reads_back && !mul_y_busy && !mul_x_busy) state_reg <= S_SUM0;
        S_SUM0:  state_reg <= S_SUM1;
        S_SUM1:  state_reg <= S_SUM2;
        S_SUM2:  state_reg <= S_SUM3;
        S_SUM3: begin
          if (!row_last) begin
            state_reg <= S_ROW;
          end else if (last_slot) begin
            read_done_reg <= 1'b1;
            state_reg     <= S_IDLE;
          end else begin
            state_reg <= S_SLOT;
          end
        end
        default: state_reg <= S_IDLE;
      endcase

      // A state that has left idle with no command held goes back at once,
      // before any staging read, because the fields are those of a pass
      // already written
      if (!held_reg && state_reg != S_IDLE) state_reg <= S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst || abandon) begin
      held_reg <= 1'b0;
    end else if (accept) begin
      held_reg <= 1'b1;
    end else if (state_reg == S_SUM3 && row_last && last_slot) begin
      held_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      half_reg   <= wo_stg_half;
      ntiles_reg <= wo_ntiles;
      ty_reg     <= wo_tile_y;
      tx_reg     <= wo_tile_x;
      kb0_reg    <= wo_kb0;
      nkb_reg    <= wo_nkb;
      base_reg   <= cfg_out_addr + {{(SK_ADDR_W - SK_KB_W - 3) {1'b0}}, wo_kb0, 3'd0};
      slot_reg   <= 3'd0;
      dy_reg     <= 2'd0;
    end else if (state_reg == S_SUM3) begin
      if (row_last) begin
        slot_reg <= slot_reg + 3'd1;
        dy_reg   <= 2'd0;
      end else begin
        dy_reg <= dy_reg + 2'd1;
      end
    end

    if (row_start) begin
      rd_cnt_reg  <= 4'd0;
      ret_cnt_reg <= 4'd0;
      mask_reg    <= cfg_conv1 ? row_mask : pix_mask;
      nch_reg     <= nch_full[6:0];
    end else begin
      if (rd_issue) rd_cnt_reg <= rd_cnt_reg + 4'd1;
      if (ret_valid_reg[1]) ret_cnt_reg <= ret_cnt_reg + 4'd1;
    end

    // Staging word slot x 8 + kb_local, or (slot x 8 + kb_local) x 4 + dy
    if (rd_issue) begin
      rd_addr_reg <= cfg_conv1 ? {slot_reg, rd_cnt_reg[2:0], dy_reg} :
          {2'd0, slot_reg, rd_cnt_reg[2:0]};
      rd_kb_reg <= rd_cnt_reg[2:0];
    end
    ret_word_reg <= {ret_word_reg[2:0], rd_kb_reg};

    // Staging word kb_local holds 8 channels of each of the 4 pixels
    if (ret_valid_reg[1]) begin : capture
      integer p;
      for (p = 0; p < 4; p = p + 1) begin
        buf_data_reg[p*PIX_W+ret_word_reg[5:3]*64+:64] <= stg_rd_data[p*64+:64];
      end
    end

    // Pixel addresses: base, + pixel stride, + row stride, + both. A 1x1
    // row holds four pixels side by side, and each row starts one row
    // stride below the last.
    if (state_reg == S_SUM0) sum_reg <= (dy_reg == 2'd0) ? base_reg + offset_y : sum_reg + rs_ext;
    if (state_reg == S_SUM1) buf_addr_reg[0+:SK_ADDR_W] <= sum_reg + offset_x;
    if (state_reg == S_SUM2) begin
      buf_addr_reg[SK_ADDR_W+:SK_ADDR_W] <= buf_addr_reg[0+:SK_ADDR_W] + ps_ext;
      buf_addr_reg[2*SK_ADDR_W+:SK_ADDR_W] <= buf_addr_reg[0+:SK_ADDR_W] +
          (cfg_conv1 ? ps2_ext : rs_ext);
    end
    if (state_reg == S_SUM3) begin
      buf_addr_reg[3*SK_ADDR_W+:SK_ADDR_W] <= buf_addr_reg[2*SK_ADDR_W+:SK_ADDR_W] + ps_ext;
      buf_mask_reg <= mask_reg;
      buf_nch_reg <= nch_reg;
      buf_last_reg <= last_slot && row_last;
    end
  end

  // =========================================================================
  // Piece former, one valid pixel per piece
  // =========================================================================
  reg  [3:0] taken_reg;
  reg  [1:0] pick;

  wire [3:0] remaining = buf_mask_reg & ~taken_reg;

  always @(*) begin
    pick = 2'd3;
    if (remaining[0]) pick = 2'd0;
    else if (remaining[1]) pick = 2'd1;
    else if (remaining[2]) pick = 2'd2;
  end

  wire [3:0] pick_bit = 4'd1 << pick;
  wire       pick_last = (remaining & ~pick_bit) == 4'd0;
  wire       piece_take = piece_valid && piece_ready;
  wire       slot_skip = buf_full_reg && remaining == 4'd0;
  wire       slot_end = (piece_take && pick_last) || slot_skip;

  always @(posedge clk) begin
    if (rst || abandon) begin
      buf_full_reg <= 1'b0;
      taken_reg    <= 4'd0;
    end else if (state_reg == S_SUM3) begin
      buf_full_reg <= 1'b1;
    end else if (slot_end) begin
      buf_full_reg <= 1'b0;
      taken_reg    <= 4'd0;
    end else if (piece_take) begin
      taken_reg <= taken_reg | pick_bit;
    end
  end

  wire [SK_ADDR_W-1:0] addr = buf_addr_reg[pick*SK_ADDR_W+:SK_ADDR_W];
  wire [    PIX_W-1:0] pixel = buf_data_reg[pick*PIX_W+:PIX_W];
  wire [          6:0] nch = buf_nch_reg;
  wire [          4:0] offset = addr[4:0];

  // Bytes at or above the channel count carry no strobe and read as zero
  wire [         63:0] byte_keep;
  wire [    PIX_W-1:0] bit_keep;

  genvar i;
  generate
    for (i = 0; i < 64; i = i + 1) begin : g_keep
      assign byte_keep[i]     = i < nch;
      assign bit_keep[i*8+:8] = {8{byte_keep[i]}};
    end
  endgenerate

  wire [PSTRB_W-1:0] strb_wide = {{(PSTRB_W - 64) {1'b0}}, byte_keep};
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are a byte offset
  wire [        6:0] span = {2'd0, offset} + nch + 7'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        1:0] beats = span[6:5];
  wire [        7:0] page_room = 8'd128 - {1'b0, addr[11:5]};
  wire               split = {6'd0, beats} > page_room;

  assign piece_valid  = buf_full_reg && remaining != 4'd0 && !abandon;
  assign piece_addr   = addr;
  assign piece_data   = pixel & bit_keep;
  assign piece_strb   = strb_wide << offset;
  assign piece_beats  = beats;
  assign piece_first  = split ? page_room[1:0] : beats;
  assign piece_split  = split;
  assign piece_last   = buf_last_reg && pick_last;

  assign wo_ready     = ready_reg;
  assign wo_read_done = read_done_reg;
  assign stg_rd_en    = rd_en_reg;
  assign stg_rd_half  = half_reg;
  assign stg_rd_addr  = rd_addr_reg;
  assign idle         = state_reg == S_IDLE && !buf_full_reg && !read_done_reg;

endmodule
