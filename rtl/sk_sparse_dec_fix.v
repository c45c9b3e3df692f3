// ---------------------------------------------------------------------------
// sk_sparse_dec_fix.v : list rebuild and bank block search, kept rows
// ---------------------------------------------------------------------------
module sk_sparse_dec_fix (
    clk,
    rst,
    flush,
    start,
    seek,
    seek_index,
    arrays,
    last_kb,
    last_chunk,
    rd_en,
    rd_index,
    row_valid,
    row_occ,
    row_guest,
    row_dbe,
    bl_wr_en,
    bl_wr_addr,
    bl_wr_data,
    busy,
    done,
    fail,
    found_kb,
    found_chunk,
    found_bit,
    found_guest,
    found_rank
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;
  localparam integer MASK_W = ENTRIES * SK_NARR;  // 128
  localparam integer SLOTS = 2 * ENTRIES;  // guest and home slot per cb
  localparam integer RF_AW = 5;
  localparam integer RANK_W = 13;  // blocks of one kb, 256 cbs x 16

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_READ = 3'd1;
  localparam [2:0] F_WAIT = 3'd2;
  localparam [2:0] F_EMIT = 3'd3;
  localparam [2:0] F_FOUND = 3'd4;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire start;
  input wire seek;
  input wire [SK_BL_AW-1:0] seek_index;
  input wire [SK_NARR-1:0] arrays;
  input wire [2:0] last_kb;
  input wire [SK_CHUNK_W-1:0] last_chunk;
  output wire rd_en;
  output wire [RF_AW-1:0] rd_index;
  input wire row_valid;
  input wire [MASK_W-1:0] row_occ;
  input wire [MASK_W-1:0] row_guest;
  input wire row_dbe;
  output wire [SK_NARR-1:0] bl_wr_en;
  output wire [SK_BL_AW-1:0] bl_wr_addr;
  output wire [SK_BL_DW-1:0] bl_wr_data;
  output wire busy;
  output wire done;
  output wire fail;
  output wire [2:0] found_kb;
  output wire [SK_CHUNK_W-1:0] found_chunk;
  output wire [6:0] found_bit;
  output wire found_guest;
  output wire [RANK_W-1:0] found_rank;

  function automatic [3:0] first_set16(input [15:0] bits);
    integer i;
    begin
      first_set16 = 4'd0;
      for (i = 15; i >= 0; i = i - 1) if (bits[i]) first_set16 = i[3:0];
    end
  endfunction

  function automatic [7:0] count_set128(input [MASK_W-1:0] bits);
    integer i;
    begin
      count_set128 = 8'd0;
      for (i = 0; i < MASK_W; i = i + 1) count_set128 = count_set128 + {7'd0, bits[i]};
    end
  endfunction

  reg [2:0] state_reg;
  reg seek_reg;
  reg [SK_NARR-1:0] todo_reg;
  reg [3:0] array_reg;
  reg [SK_CHUNK_W-1:0] chunk_reg;
  reg [2:0] kb_reg;
  reg [RF_AW-1:0] pair_reg;
  reg [SLOTS-1:0] seq_reg;
  reg [SK_BL_AW-1:0] index_reg;
  reg done_reg;
  reg fail_reg;

  wire kb_end = kb_reg == last_kb;
  wire chunk_end = chunk_reg == last_chunk;

  // =========================================================================
  // Slots of one array in a row, in list order
  // =========================================================================
  // Within a cb the blocks follow position order, so the guest block of
  // position r - 1 comes before the home block of r, except on array 0,
  // whose guest position is 15.
  wire [3:0] prev = array_reg - 4'd1;
  wire array_zero = array_reg == 4'd0;
  wire [SLOTS-1:0] row_seq;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_slot
      wire [SK_NARR-1:0] occ = row_occ[e*SK_NARR+:SK_NARR];
      wire [SK_NARR-1:0] guest = row_guest[e*SK_NARR+:SK_NARR];
      wire home_block = occ[array_reg] & ~guest[array_reg];
      wire guest_block = occ[prev] & guest[prev];
      assign row_seq[2*e]   = array_zero ? home_block : guest_block;
      assign row_seq[2*e+1] = array_zero ? guest_block : home_block;
    end
  endgenerate

  wire [         3:0] slot = first_set16(seq_reg);
  wire                slot_guest = array_zero ? slot[0] : ~slot[0];
  wire [   SLOTS-1:0] slot_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << slot;
  wire [ SK_NARR-1:0] next_todo = todo_reg & ~({{(SK_NARR - 1) {1'b0}}, 1'b1} << array_reg);

  // =========================================================================
  // Walk: arrays, then chunks, then kbs, as the load wrote them
  // =========================================================================
  reg                 emit_reg;
  reg  [ SK_NARR-1:0] en_reg;
  reg  [SK_BL_AW-1:0] addr_reg;
  reg  [SK_BL_DW-1:0] data_reg;

  wire                emit = state_reg == F_EMIT && seq_reg != {SLOTS{1'b0}};
  wire                pair_end = state_reg == F_EMIT && seq_reg == {SLOTS{1'b0}};
  wire                hit = emit && seek_reg && index_reg == seek_index;

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= F_IDLE;
      seek_reg  <= 1'b0;
      done_reg  <= 1'b0;
      fail_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        F_IDLE: begin
          if (start) begin
            seek_reg  <= seek;
            fail_reg  <= seek && arrays == {SK_NARR{1'b0}};
            state_reg <= arrays == {SK_NARR{1'b0}} ? F_IDLE : F_READ;
            done_reg  <= arrays == {SK_NARR{1'b0}};
          end
        end
        F_READ: begin
          state_reg <= F_WAIT;
        end
        F_WAIT: begin
          if (row_valid) begin
            if (row_dbe) begin
              fail_reg  <= 1'b1;
              done_reg  <= 1'b1;
              state_reg <= F_IDLE;
            end else begin
              state_reg <= F_EMIT;
            end
          end
        end
        F_EMIT: begin
          if (hit) begin
            state_reg <= F_FOUND;
          end else if (pair_end) begin
            if (kb_end && chunk_end && next_todo == {SK_NARR{1'b0}}) begin
              fail_reg  <= seek_reg;
              done_reg  <= 1'b1;
              state_reg <= F_IDLE;
            end else begin
              state_reg <= F_READ;
            end
          end
        end
        F_FOUND: begin
          done_reg  <= 1'b1;
          state_reg <= F_IDLE;
        end
        default: state_reg <= F_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == F_IDLE && start) begin
      todo_reg  <= arrays;
      array_reg <= first_set16(arrays);
      chunk_reg <= {SK_CHUNK_W{1'b0}};
      kb_reg    <= 3'd0;
      pair_reg  <= {RF_AW{1'b0}};
      index_reg <= {SK_BL_AW{1'b0}};
    end else if (state_reg == F_WAIT && row_valid) begin
      seq_reg <= row_seq;
    end else if (emit) begin
      seq_reg   <= seq_reg & ~slot_bit;
      index_reg <= index_reg + 1'b1;
    end else if (pair_end) begin
      if (!kb_end) begin
        kb_reg   <= kb_reg + 3'd1;
        pair_reg <= pair_reg + last_chunk + 1'b1;
      end else if (!chunk_end) begin
        kb_reg    <= 3'd0;
        chunk_reg <= chunk_reg + 1'b1;
        pair_reg  <= chunk_reg + 1'b1;
      end else begin
        todo_reg  <= next_todo;
        array_reg <= first_set16(next_todo);
        chunk_reg <= {SK_CHUNK_W{1'b0}};
        kb_reg    <= 3'd0;
        pair_reg  <= {RF_AW{1'b0}};
        index_reg <= {SK_BL_AW{1'b0}};
      end
    end
  end

  // =========================================================================
  // Bank block search
  // =========================================================================
  // The block at list entry seek_index of the array lies at this rank among
  // every block of its kb, in stream order: the blocks of the kb's earlier
  // chunks and those below its bit in the same row.
  reg [SK_NKB_MAX*RANK_W-1:0] kb_sum_reg;
  reg [7:0] row_total_reg;
  reg [MASK_W-1:0] below_reg;
  reg [2:0] found_kb_reg;
  reg [SK_CHUNK_W-1:0] found_chunk_reg;
  reg [6:0] found_bit_reg;
  reg found_guest_reg;
  reg [RANK_W-1:0] found_rank_reg;

  wire [3:0] slot_pos = slot_guest ? prev : array_reg;
  wire [6:0] slot_lin = {slot[3:1], slot_pos};
  wire [MASK_W-1:0] below_mask = ({{(MASK_W - 1) {1'b0}}, 1'b1} << slot_lin) - 1'b1;
  wire [RANK_W-1:0] kb_sum = kb_sum_reg[found_kb_reg*RANK_W+:RANK_W];

  integer k;
  always @(posedge clk) begin
    if (state_reg == F_IDLE && start) begin
      kb_sum_reg <= {(SK_NKB_MAX * RANK_W) {1'b0}};
    end else if (pair_end) begin
      for (k = 0; k < SK_NKB_MAX; k = k + 1) begin
        if (kb_reg == k[2:0]) begin
          kb_sum_reg[k*RANK_W+:RANK_W] <= kb_sum_reg[k*RANK_W+:RANK_W] +
              {{(RANK_W - 8) {1'b0}}, row_total_reg};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == F_WAIT && row_valid) row_total_reg <= count_set128(row_occ);
    if (hit) begin
      below_reg       <= row_occ & below_mask;
      found_kb_reg    <= kb_reg;
      found_chunk_reg <= chunk_reg;
      found_bit_reg   <= slot_lin;
      found_guest_reg <= slot_guest;
    end
    if (state_reg == F_FOUND) begin
      found_rank_reg <= kb_sum + {{(RANK_W - 8) {1'b0}}, count_set128(below_reg)};
    end
  end

  // =========================================================================
  // List write
  // =========================================================================
  always @(posedge clk) begin
    if (rst || flush) emit_reg <= 1'b0;
    else emit_reg <= emit && !seek_reg;
  end

  always @(posedge clk) begin
    if (emit) begin
      en_reg   <= {{(SK_NARR - 1) {1'b0}}, 1'b1} << array_reg;
      addr_reg <= index_reg;
      data_reg <= {slot_guest, kb_reg, chunk_reg, slot[3:1]};
    end
  end

  assign rd_en       = state_reg == F_READ;
  assign rd_index    = pair_reg;
  assign bl_wr_en    = emit_reg ? en_reg : {SK_NARR{1'b0}};
  assign bl_wr_addr  = addr_reg;
  assign bl_wr_data  = data_reg;
  assign busy        = state_reg != F_IDLE || emit_reg;
  assign done        = done_reg;
  assign fail        = fail_reg;

  assign found_kb    = found_kb_reg;
  assign found_chunk = found_chunk_reg;
  assign found_bit   = found_bit_reg;
  assign found_guest = found_guest_reg;
  assign found_rank  = found_rank_reg;

endmodule
