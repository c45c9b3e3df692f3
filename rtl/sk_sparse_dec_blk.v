// ---------------------------------------------------------------------------
// sk_sparse_dec_blk.v : sparse block assembly and bank writes
// ---------------------------------------------------------------------------
module sk_sparse_dec_blk (
    clk,
    rst,
    flush,
    clear,
    seek,
    seek_array,
    seek_index,
    cb_low,
    row_valid,
    row_occ,
    row_guest,
    beat_valid,
    beat_kind,
    beat_kb,
    beat_chunk,
    beat_first,
    beat_block,
    beat_data,
    beat_ready,
    idle,
    wb_wr_en,
    wb_wr_lane,
    wb_wr_addr,
    wb_wr_data,
    bl_wr_en,
    bl_wr_lane,
    bl_wr_addr,
    bl_wr_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] RK_BLK = 2'd2;
  localparam [1:0] RK_BLK1 = 2'd3;

  localparam integer ENTRIES = 8;
  localparam integer MASK_W = ENTRIES * SK_NARR;  // 128
  localparam integer BLOCK_W = SK_NROW * SK_WB_ROW_DW;  // 768
  localparam integer QUAD_W = 4 * SK_WB_ROW_DW;  // four 12-bit rows
  localparam integer LANES = 2;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire clear;
  input wire seek;
  input wire [3:0] seek_array;
  input wire [SK_BL_AW-1:0] seek_index;
  input wire [2:0] cb_low;
  input wire row_valid;
  input wire [MASK_W-1:0] row_occ;
  input wire [MASK_W-1:0] row_guest;
  input wire beat_valid;
  input wire [1:0] beat_kind;
  input wire [2:0] beat_kb;
  input wire [SK_CHUNK_W-1:0] beat_chunk;
  input wire beat_first;
  input wire [2:0] beat_block;
  input wire [SK_AXI_DW-1:0] beat_data;
  output wire beat_ready;
  output wire idle;
  output wire [SK_NARR-1:0] wb_wr_en;
  output wire [SK_NARR-1:0] wb_wr_lane;
  output wire [LANES*SK_WB_AW-1:0] wb_wr_addr;
  output wire [LANES*SK_WB_DW-1:0] wb_wr_data;
  output wire [SK_NARR-1:0] bl_wr_en;
  output wire [SK_NARR-1:0] bl_wr_lane;
  output wire [LANES*SK_BL_AW-1:0] bl_wr_addr;
  output wire [LANES*SK_BL_DW-1:0] bl_wr_data;

  function automatic [3:0] first_set16(input [15:0] bits);
    integer i;
    begin
      first_set16 = 4'd0;
      for (i = 15; i >= 0; i = i - 1) if (bits[i]) first_set16 = i[3:0];
    end
  endfunction

  function automatic [2:0] first_set8(input [7:0] bits);
    integer i;
    begin
      first_set8 = 3'd0;
      for (i = 7; i >= 0; i = i - 1) if (bits[i]) first_set8 = i[2:0];
    end
  endfunction

  wire take_blk = beat_valid && beat_kind == RK_BLK;
  wire take_blk1 = beat_valid && beat_kind == RK_BLK1;

  reg [1:0] word_count_reg;
  wire word_valid;

  // =========================================================================
  // Table row of the current (chunk, kb)
  // =========================================================================
  reg [MASK_W-1:0] occ_reg;
  reg [MASK_W-1:0] guest_reg;
  reg [ENTRIES-1:0] entry_any;

  integer i;
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) entry_any[i] = |occ_reg[i*SK_NARR+:SK_NARR];
  end

  // Blocks follow in cb order, then position order, so the lowest set bit
  // names the next block
  wire [2:0] next_entry = first_set8(entry_any);
  wire [3:0] next_pos = first_set16(occ_reg[next_entry*SK_NARR+:SK_NARR]);
  wire [6:0] next_bit = {next_entry, next_pos};
  wire next_guest = guest_reg[next_bit];
  wire [SK_NARR-1:0] pos_bit = {{(SK_NARR - 1) {1'b0}}, 1'b1} << next_pos;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_row
      always @(posedge clk) begin
        if (rst || flush || clear) begin
          occ_reg[e*SK_NARR+:SK_NARR] <= {SK_NARR{1'b0}};
        end else if (row_valid) begin
          occ_reg[e*SK_NARR+:SK_NARR] <= row_occ[e*SK_NARR+:SK_NARR];
        end else if (word_valid && word_count_reg == 2'd0 && next_entry == e[2:0]) begin
          occ_reg[e*SK_NARR+:SK_NARR] <= occ_reg[e*SK_NARR+:SK_NARR] & ~pos_bit;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (row_valid) guest_reg <= row_guest;
  end

  // =========================================================================
  // Realignment by 4 x CB mod 32 bytes
  // =========================================================================
  reg [SK_AXI_DW-1:0] prev_reg;
  wire [2:0] shift = cb_low;
  wire [2*SK_AXI_DW-1:0] pair = {beat_data, prev_reg};
  wire [SK_AXI_DW-1:0] aligned = (shift == 3'd0) ? beat_data : pair[{1'b0, shift, 5'd0}+:SK_AXI_DW];

  // The first beat of a misaligned run only primes the window
  assign word_valid = take_blk && (shift == 3'd0 || !beat_first);

  always @(posedge clk) begin
    if (take_blk) prev_reg <= beat_data;
  end

  // 1x1 rows: eight int8 weights sign-extended to 12 bits
  reg [QUAD_W-1:0] conv1_rows;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      conv1_rows[b*SK_U_W+:SK_U_W] = {{(SK_U_W - SK_D_W) {beat_data[b*8+7]}}, beat_data[b*8+:8]};
    end
  end

  // =========================================================================
  // Block assembly
  // =========================================================================
  reg [BLOCK_W-1:0] asm_data_reg;
  reg asm_full_reg;
  reg [3:0] asm_array_reg;
  reg asm_all_reg;
  reg asm_guest_reg;
  reg [2:0] asm_kb_reg;
  reg [7:0] asm_cb_reg;

  wire block_end = (word_valid && word_count_reg == 2'd2) || (take_blk1 && word_count_reg == 2'd1);
  wire load_a;
  wire load_b;
  wire load_writer = load_a || load_b;

  always @(posedge clk) begin
    if (rst || flush || clear) begin
      word_count_reg <= 2'd0;
      asm_full_reg   <= 1'b0;
    end else begin
      if (block_end) word_count_reg <= 2'd0;
      else if (word_valid || take_blk1) word_count_reg <= word_count_reg + 2'd1;
      if (block_end) asm_full_reg <= 1'b1;
      else if (load_writer) asm_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (word_valid) asm_data_reg[word_count_reg*SK_AXI_DW+:SK_AXI_DW] <= aligned;
    if (take_blk1) asm_data_reg[word_count_reg[0]*QUAD_W+:QUAD_W] <= conv1_rows;
    if (word_valid && word_count_reg == 2'd0) begin
      asm_array_reg <= next_pos + {3'd0, next_guest};
      asm_all_reg   <= 1'b0;
      asm_guest_reg <= next_guest;
      asm_kb_reg    <= beat_kb;
      asm_cb_reg    <= {beat_chunk, next_entry};
    end
    if (take_blk1 && word_count_reg == 2'd0) begin
      asm_array_reg <= 4'd0;
      asm_all_reg   <= 1'b1;
      asm_guest_reg <= 1'b0;
      asm_kb_reg    <= beat_kb;
      asm_cb_reg    <= {beat_chunk, beat_block};
    end
  end

  // =========================================================================
  // Two bank writers, four words per block, the list entry with the first
  // =========================================================================
  // A block takes 4 write cycles against 3 bus beats, so two blocks are
  // written at once. A block waits while the other writer still holds one
  // of its arrays, which keeps every list in stream order.
  reg  [           LANES-1:0] wr_busy_reg;
  reg  [         2*LANES-1:0] wr_word_reg;
  reg  [   LANES*BLOCK_W-1:0] wr_data_reg;
  reg  [   LANES*SK_NARR-1:0] wr_mask_reg;
  reg  [  LANES*SK_BL_AW-1:0] wr_index_reg;
  reg  [  LANES*SK_BL_DW-1:0] wr_entry_reg;
  reg  [SK_NARR*SK_BL_AW-1:0] fill_reg;

  wire [           LANES-1:0] wr_free;
  wire [           LANES-1:0] wr_held;

  wire [        SK_BL_AW-1:0] fill_array = fill_reg[asm_array_reg*SK_BL_AW+:SK_BL_AW];
  wire [         SK_NARR-1:0] array_bit = {{(SK_NARR - 1) {1'b0}}, 1'b1} << asm_array_reg;
  wire [         SK_NARR-1:0] load_mask = asm_all_reg ? {SK_NARR{1'b1}} : array_bit;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_free
      wire last_word = wr_word_reg[2*l+:2] == 2'd3;
      assign wr_free[l] = !wr_busy_reg[l] || last_word;
      assign wr_held[l] = wr_busy_reg[l] && !last_word &&
          (wr_mask_reg[l*SK_NARR+:SK_NARR] & load_mask) != {SK_NARR{1'b0}};
    end
  endgenerate

  assign load_a = asm_full_reg && wr_free[0] && !wr_held[1];
  assign load_b = asm_full_reg && !load_a && wr_free[1] && !wr_held[0];

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_writer
      wire load = (l == 0) ? load_a : load_b;

      always @(posedge clk) begin
        if (rst || flush) begin
          wr_busy_reg[l]      <= 1'b0;
          wr_word_reg[2*l+:2] <= 2'd0;
        end else if (load) begin
          wr_busy_reg[l]      <= 1'b1;
          wr_word_reg[2*l+:2] <= 2'd0;
        end else if (wr_busy_reg[l]) begin
          wr_busy_reg[l]      <= wr_word_reg[2*l+:2] != 2'd3;
          wr_word_reg[2*l+:2] <= wr_word_reg[2*l+:2] + 2'd1;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          wr_data_reg[l*BLOCK_W+:BLOCK_W]    <= asm_data_reg;
          wr_mask_reg[l*SK_NARR+:SK_NARR]    <= load_mask;
          wr_index_reg[l*SK_BL_AW+:SK_BL_AW] <= fill_array;
          wr_entry_reg[l*SK_BL_DW+:SK_BL_DW] <= {asm_guest_reg, asm_kb_reg, asm_cb_reg};
        end
      end
    end
  endgenerate

  // Next free list entry per array. The table counts have already kept
  // every array within 64 entries, so the index cannot wrap. A block
  // refetch sets its array back to the block's entry.
  generate
    for (e = 0; e < SK_NARR; e = e + 1) begin : g_fill
      always @(posedge clk) begin
        if (rst || clear) begin
          fill_reg[e*SK_BL_AW+:SK_BL_AW] <= {SK_BL_AW{1'b0}};
        end else if (seek && seek_array == e[3:0]) begin
          fill_reg[e*SK_BL_AW+:SK_BL_AW] <= seek_index;
        end else if (load_writer && load_mask[e]) begin
          fill_reg[e*SK_BL_AW+:SK_BL_AW] <= fill_reg[e*SK_BL_AW+:SK_BL_AW] + 1'b1;
        end
      end
    end
  endgenerate

  // =========================================================================
  // Outputs, one registered port per writer
  // =========================================================================
  reg [SK_NARR-1:0] wb_en_reg;
  reg [SK_NARR-1:0] wb_lane_reg;
  reg [LANES*SK_WB_AW-1:0] wb_addr_reg;
  reg [LANES*SK_WB_DW-1:0] wb_data_reg;
  reg [SK_NARR-1:0] bl_en_reg;
  reg [LANES*SK_BL_AW-1:0] bl_addr_reg;
  reg [LANES*SK_BL_DW-1:0] bl_data_reg;

  wire [SK_NARR-1:0] mask_a = wr_busy_reg[0] ? wr_mask_reg[0+:SK_NARR] : {SK_NARR{1'b0}};
  wire [SK_NARR-1:0] mask_b = wr_busy_reg[1] ? wr_mask_reg[SK_NARR+:SK_NARR] : {SK_NARR{1'b0}};
  wire first_a = wr_word_reg[1:0] == 2'd0;
  wire first_b = wr_word_reg[3:2] == 2'd0;

  always @(posedge clk) begin
    if (rst || flush) begin
      wb_en_reg <= {SK_NARR{1'b0}};
      bl_en_reg <= {SK_NARR{1'b0}};
    end else begin
      wb_en_reg <= mask_a | mask_b;
      bl_en_reg <= (first_a ? mask_a : {SK_NARR{1'b0}}) | (first_b ? mask_b : {SK_NARR{1'b0}});
    end
  end

  always @(posedge clk) begin
    wb_lane_reg <= mask_b;
  end

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_port
      wire [1:0] word = wr_word_reg[2*l+:2];
      wire [2:0] row_low = {1'b0, word};
      wire [2:0] row_high = {1'b1, word};
      wire [BLOCK_W-1:0] data = wr_data_reg[l*BLOCK_W+:BLOCK_W];
      always @(posedge clk) begin
        if (wr_busy_reg[l]) begin
          wb_addr_reg[l*SK_WB_AW+:SK_WB_AW] <= {wr_index_reg[l*SK_BL_AW+:SK_BL_AW], word};
          wb_data_reg[l*SK_WB_DW+:SK_WB_DW] <= {
            data[row_high*SK_WB_ROW_DW+:SK_WB_ROW_DW], data[row_low*SK_WB_ROW_DW+:SK_WB_ROW_DW]
          };
          bl_addr_reg[l*SK_BL_AW+:SK_BL_AW] <= wr_index_reg[l*SK_BL_AW+:SK_BL_AW];
          bl_data_reg[l*SK_BL_DW+:SK_BL_DW] <= wr_entry_reg[l*SK_BL_DW+:SK_BL_DW];
        end
      end
    end
  endgenerate

  // A block may enter assembly in the cycle that the one before leaves it
  assign beat_ready = !asm_full_reg || load_writer;
  assign idle = !asm_full_reg && word_count_reg == 2'd0 && wr_busy_reg == {LANES{1'b0}} &&
      wb_en_reg == {SK_NARR{1'b0}};
  assign wb_wr_en = wb_en_reg;
  assign wb_wr_lane = wb_lane_reg;
  assign wb_wr_addr = wb_addr_reg;
  assign wb_wr_data = wb_data_reg;
  assign bl_wr_en = bl_en_reg;
  assign bl_wr_lane = wb_lane_reg;
  assign bl_wr_addr = bl_addr_reg;
  assign bl_wr_data = bl_data_reg;

endmodule
