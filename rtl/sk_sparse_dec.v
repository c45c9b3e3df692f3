// ---------------------------------------------------------------------------
// sk_sparse_dec.v : sparse weight decoder, stream loads into banks
// ---------------------------------------------------------------------------
module sk_sparse_dec (
    clk,
    rst,
    flush,
    cfg_conv1,
    cfg_c,
    cfg_k,
    cfg_cb,
    cfg_wt_addr,
    sd_valid,
    sd_ready,
    sd_first,
    sd_again,
    sd_kb0,
    sd_nkb,
    sd_done,
    sd_err,
    sd_rd_valid,
    sd_rd_ready,
    sd_rd_addr,
    sd_rd_beats,
    sd_beat_valid,
    sd_beat_ready,
    sd_beat_data,
    wb_wr_en,
    wb_wr_lane,
    wb_wr_addr,
    wb_wr_data,
    bl_wr_en,
    bl_wr_lane,
    bl_wr_addr,
    bl_wr_data,
    wb_array_dbe,
    wb_array_addr,
    bl_array_dbe,
    sd_len,
    cnt_rd_en,
    cnt_rd_kb,
    cnt_rd_guest,
    cnt_rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BADDR_W = SK_ADDR_W - 5;  // beat address
  localparam integer SPAN_W = BADDR_W + 1;  // beat address with the carry past 2^40
  localparam integer RUNB_W = 16;  // beats of one run
  localparam integer RF_AW = 5;
  localparam integer RQ_W = 2 + 3 + SK_CHUNK_W + RF_AW + RUNB_W;
  localparam integer RQ_DEPTH = 16;
  localparam integer BQ_DEPTH = 4;
  localparam integer ENTRIES = 8;  // table entries per beat
  localparam integer PROD_W = 2 * SK_CB_W + 1;  // 1x1 k-group blocks, nkb x CB

  localparam integer RANK_W = 13;  // blocks of one kb

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_MUL = 4'd1;
  localparam [3:0] S_TAB = 4'd2;
  localparam [3:0] S_TWAIT = 4'd3;
  localparam [3:0] S_LOAD = 4'd4;
  localparam [3:0] S_LOAD1 = 4'd5;
  localparam [3:0] S_END = 4'd6;
  localparam [3:0] S_FIX = 4'd7;
  localparam [3:0] S_SEEK = 4'd8;
  localparam [3:0] S_BLOCK = 4'd9;

  // Run kinds: table beats from memory, a kept table row, 3x3 blocks, 1x1
  // blocks
  localparam [1:0] RK_TAB = 2'd0;
  localparam [1:0] RK_ROW = 2'd1;
  localparam [1:0] RK_BLK = 2'd2;
  localparam [1:0] RK_BLK1 = 2'd3;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire cfg_conv1;
  // Weights of channels past C or K are stored as given, nothing to mask
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SK_CH_W-1:0] cfg_c;
  input wire [SK_K_W-1:0] cfg_k;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SK_CB_W-1:0] cfg_cb;
  /* verilator lint_off UNUSEDSIGNAL */  // WT_ADDR is beat-aligned (descriptor check 4)
  input wire [SK_ADDR_W-1:0] cfg_wt_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sd_valid;
  output wire sd_ready;
  input wire sd_first;
  input wire sd_again;
  input wire [SK_KB_W-1:0] sd_kb0;
  input wire [SK_NKB_W-1:0] sd_nkb;
  output wire sd_done;
  output wire sd_err;
  output wire sd_rd_valid;
  input wire sd_rd_ready;
  output wire [SK_ADDR_W-1:0] sd_rd_addr;
  output wire [RUNB_W-1:0] sd_rd_beats;
  input wire sd_beat_valid;
  output wire sd_beat_ready;
  input wire [SK_AXI_DW-1:0] sd_beat_data;
  output wire [SK_NARR-1:0] wb_wr_en;
  output wire [SK_NARR-1:0] wb_wr_lane;
  output wire [2*SK_WB_AW-1:0] wb_wr_addr;
  output wire [2*SK_WB_DW-1:0] wb_wr_data;
  output wire [SK_NARR-1:0] bl_wr_en;
  output wire [SK_NARR-1:0] bl_wr_lane;
  output wire [2*SK_BL_AW-1:0] bl_wr_addr;
  output wire [2*SK_BL_DW-1:0] bl_wr_data;
  input wire [SK_NARR-1:0] wb_array_dbe;
  input wire [SK_NARR*SK_WB_AW-1:0] wb_array_addr;
  input wire [SK_NARR-1:0] bl_array_dbe;
  output wire [SK_NARR*SK_BLKCNT_W-1:0] sd_len;
  input wire cnt_rd_en;
  input wire [2:0] cnt_rd_kb;
  input wire cnt_rd_guest;
  output wire [SK_NARR*SK_BLKCNT_W-1:0] cnt_rd_data;

  function automatic [3:0] first_set16(input [SK_NARR-1:0] bits);
    integer i;
    begin
      first_set16 = 4'd0;
      for (i = SK_NARR - 1; i >= 0; i = i - 1) if (bits[i]) first_set16 = i[3:0];
    end
  endfunction

  // =========================================================================
  // Job constants
  // =========================================================================
  wire [5:0] table_beats = cfg_cb[SK_CB_W-1:3] + {5'd0, cfg_cb[2:0] != 3'd0};
  wire [RF_AW-1:0] last_chunk = table_beats[RF_AW-1:0] - 1'b1;
  wire [5:0] cb_high = cfg_cb[SK_CB_W-1:3];
  wire misaligned = cfg_cb[2:0] != 3'd0;
  wire [BADDR_W-1:0] cb_beats = {{(BADDR_W - SK_CB_W - 1) {1'b0}}, cfg_cb, 1'b0};

  // =========================================================================
  // Command
  // =========================================================================
  reg [3:0] state_reg;
  reg ready_reg;
  reg done_reg;
  reg err_reg;
  reg redo_reg;
  reg loaded_reg;
  reg conv1_reg;
  reg [SK_NKB_W-1:0] nkb_reg;
  reg [SPAN_W-1:0] group_start_reg;
  reg [SPAN_W-1:0] group_end_reg;
  reg [SPAN_W-1:0] stream_reg;
  reg [2:0] kb_reg;
  reg [RF_AW-1:0] chunk_reg;
  reg [RF_AW-1:0] rf_idx_reg;
  reg [RF_AW-1:0] tab_idx_reg;
  reg blocks_next_reg;
  reg [SK_NARR-1:0] bad_list_reg;
  reg bad_bank_reg;
  reg bad_banks_reg;
  reg [3:0] bad_array_reg;
  reg [SK_BL_AW-1:0] bad_block_reg;

  wire bq_empty;
  wire tab_idle;
  wire blk_idle;
  wire blk_ready;
  wire row_idle;
  wire fix_busy;
  wire fix_done;
  wire fix_fail;
  wire row_redo;

  wire accept = sd_valid && ready_reg;
  wire [2:0] last_kb = nkb_reg[2:0] - 3'd1;
  wire kb_end = kb_reg == last_kb;
  wire chunk_end = chunk_reg == last_chunk;

  // A reload after list double errors alone, on a 3x3 k-group that loaded
  // whole, rebuilds those lists from the kept table rows and reads nothing
  wire repair = sd_again && loaded_reg && !bad_bank_reg && bad_list_reg != {SK_NARR{1'b0}};

  // One bad bank block and no bad list refetches only that block, whose
  // stream address comes from the kept table rows
  wire refetch = sd_again && loaded_reg && bad_bank_reg && !bad_banks_reg &&
      bad_list_reg == {SK_NARR{1'b0}};

  wire drained;
  wire restart = state_reg == S_END && drained && redo_reg;
  wire start = (accept && !repair && !refetch) || restart;

  wire [SPAN_W-1:0] wt_beat = {1'b0, cfg_wt_addr[SK_ADDR_W-1:5]};
  wire [SPAN_W-1:0] load_start = (restart || sd_again) ? group_start_reg :
      (sd_first ? wt_beat : group_end_reg);

  // 1x1 k-group size, checked against the list depth
  wire [  PROD_W-1:0] conv1_blocks = {{(PROD_W - SK_CB_W) {1'b0}}, cfg_cb} * {{(PROD_W - SK_NKB_W) {1'b0}}, nkb_reg};
  wire conv1_over = conv1_blocks > SK_BLK_MAX[PROD_W-1:0];

  // =========================================================================
  // Request register and run queue
  // =========================================================================
  reg req_valid_reg;
  reg [BADDR_W-1:0] req_addr_reg;
  reg [RUNB_W-1:0] req_beats_reg;

  wire [RQ_W-1:0] rq_head;
  wire [4:0] rq_count;
  wire rq_pop;
  wire rq_empty = rq_count == 5'd0;

  reg want_req;
  reg [BADDR_W-1:0] want_addr;
  reg [RUNB_W-1:0] want_beats;
  reg [1:0] want_kind;

  // A kept table row enters the queue in stream order but reads no memory
  wire want_memory = want_kind != RK_ROW;
  wire issue = want_req && rq_count != RQ_DEPTH[4:0] &&
      (!want_memory || !req_valid_reg || sd_rd_ready);

  always @(posedge clk) begin
    if (rst || flush) begin
      req_valid_reg <= 1'b0;
    end else if (issue && want_memory) begin
      req_valid_reg <= 1'b1;
    end else if (sd_rd_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue && want_memory) begin
      req_addr_reg  <= want_addr;
      req_beats_reg <= want_beats;
    end
  end

  sk_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(RQ_DEPTH),
      .AW   (4),
      .PEEK (1),
      .PW   (1)
  ) u_runs (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (issue),
      .push_data({want_kind, kb_reg, chunk_reg, rf_idx_reg, want_beats}),
      .pop      (rq_pop),
      .peek_data(rq_head),
      .count    (rq_count)
  );

  // =========================================================================
  // Block stream pointer per kb
  // =========================================================================
  reg [SK_NKB_MAX*BADDR_W-1:0] block_ptr_reg;
  reg [BADDR_W-1:0] conv1_ptr_reg;
  reg [BADDR_W-1:0] conv1_chunk_reg;

  wire [BADDR_W-1:0] block_ptr = block_ptr_reg[kb_reg*BADDR_W+:BADDR_W];

  // Stream start of each kb's blocks, and the one block of a refetch
  reg [SK_NKB_MAX*BADDR_W-1:0] block_base_reg;
  reg [BADDR_W-1:0] refetch_addr_reg;

  wire [2:0] found_kb;
  wire [SK_CHUNK_W-1:0] found_chunk;
  wire [6:0] found_bit;
  wire found_guest;
  wire [RANK_W-1:0] found_rank;
  wire [BADDR_W-1:0] found_base = block_base_reg[found_kb*BADDR_W+:BADDR_W];
  wire [BADDR_W-1:0] found_offset = {{(BADDR_W - RANK_W - 1) {1'b0}}, found_rank, 1'b0} +
      {{(BADDR_W - RANK_W) {1'b0}}, found_rank};
  wire found_ok = state_reg == S_SEEK && fix_done && !fix_fail;

  // =========================================================================
  // Table counts
  // =========================================================================
  wire tab_beat_valid;
  wire tab_done;
  wire [15:0] tab_beats;
  wire tab_err_guest;
  wire tab_err_over;
  wire [7:0] chunk_blocks;
  wire [15:0] block_beats = {6'd0, chunk_blocks, 1'b0} + {8'd0, chunk_blocks} + {15'd0, misaligned};
  wire [           BADDR_W-1:0] block_step = {{(BADDR_W - 10) {1'b0}}, chunk_blocks, 1'b0} +
      {{(BADDR_W - 8) {1'b0}}, chunk_blocks};

  // Stream end of the kb just counted, and the table end of the next
  wire [SPAN_W-1:0] stream_end = stream_reg + {{(SPAN_W - 16) {1'b0}}, tab_beats};
  wire [SPAN_W-1:0] table_end = stream_reg + {{(SPAN_W - 6) {1'b0}}, table_beats};
  wire past_top_stream = stream_end[SPAN_W-1] && stream_end[BADDR_W-1:0] != {BADDR_W{1'b0}};
  wire past_top_table = table_end[SPAN_W-1] && table_end[BADDR_W-1:0] != {BADDR_W{1'b0}};
  wire tab_fail = tab_err_guest || tab_err_over || past_top_stream;

  // =========================================================================
  // 1x1 k-group base, WT_ADDR + kb0 x CB x 64
  // =========================================================================
  wire mul_busy;
  wire [BADDR_W-1:0] mul_product;

  sk_dma_mul #(
      .AW(BADDR_W),
      .BW(SK_KB_W)
  ) u_mul (
      .clk    (clk),
      .rst    (rst),
      .start  (accept),
      .a      (cb_beats),
      .b      (sd_kb0),
      .busy   (mul_busy),
      .product(mul_product)
  );

  // =========================================================================
  // Run issue
  // =========================================================================
  wire [5:0] conv1_chunk_cbs = (misaligned && chunk_reg == cb_high[RF_AW-1:0]) ?
      {3'd0, cfg_cb[2:0]} : 6'd8;

  // A (chunk, kb) without blocks needs neither its row nor a run
  wire no_blocks = chunk_blocks == 8'd0;

  always @(*) begin
    want_req   = 1'b0;
    want_addr  = block_ptr;
    want_beats = block_beats;
    want_kind  = RK_BLK;
    case (state_reg)
      S_TAB: begin
        want_req   = !past_top_table;
        want_addr  = stream_reg[BADDR_W-1:0];
        want_beats = {10'd0, table_beats};
        want_kind  = RK_TAB;
      end
      S_LOAD: begin
        want_req = !no_blocks;
        if (!blocks_next_reg) begin
          want_beats = 16'd0;
          want_kind  = RK_ROW;
        end
      end
      S_LOAD1: begin
        want_req   = 1'b1;
        want_addr  = conv1_ptr_reg;
        want_beats = {9'd0, conv1_chunk_cbs, 1'b0};
        want_kind  = RK_BLK1;
      end
      S_BLOCK: begin
        want_req   = 1'b1;
        want_addr  = refetch_addr_reg;
        want_beats = 16'd3 + {15'd0, misaligned};
      end
      default: ;
    endcase
  end

  // Advance to the next (chunk, kb), kb innermost
  wire step = (state_reg == S_LOAD && ((issue && blocks_next_reg) || no_blocks)) ||
      (state_reg == S_LOAD1 && issue);
  wire last_step = step && kb_end && chunk_end;

  assign drained = !req_valid_reg && rq_empty && bq_empty && tab_idle && blk_idle && row_idle;

  integer k;

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= S_IDLE;
      ready_reg <= 1'b0;
      done_reg  <= 1'b0;
      err_reg   <= 1'b0;
      redo_reg  <= 1'b0;
    end else begin
      ready_reg <= state_reg == S_IDLE && !accept;
      done_reg  <= 1'b0;
      if (start) begin
        err_reg  <= 1'b0;
        redo_reg <= 1'b0;
      end else if (row_redo || (fix_done && fix_fail)) begin
        redo_reg <= 1'b1;
      end
      case (state_reg)
        S_IDLE: begin
          if (accept) begin
            if (repair) state_reg <= S_FIX;
            else if (refetch) state_reg <= S_SEEK;
            else state_reg <= cfg_conv1 ? S_MUL : S_TAB;
          end
        end
        S_MUL: begin
          if (!mul_busy) begin
            if (conv1_over) begin
              err_reg   <= 1'b1;
              state_reg <= S_END;
            end else begin
              state_reg <= S_LOAD1;
            end
          end
        end
        S_TAB: begin
          if (past_top_table) begin
            err_reg   <= 1'b1;
            state_reg <= S_END;
          end else if (issue) begin
            state_reg <= S_TWAIT;
          end
        end
        S_TWAIT: begin
          if (tab_done) begin
            if (tab_fail) begin
              err_reg   <= 1'b1;
              state_reg <= S_END;
            end else begin
              state_reg <= kb_end ? S_LOAD : S_TAB;
            end
          end
        end
        S_LOAD, S_LOAD1: begin
          if (last_step) state_reg <= S_END;
        end
        S_FIX: begin
          if (fix_done) begin
            if (fix_fail) begin
              state_reg <= S_END;
            end else begin
              done_reg  <= 1'b1;
              state_reg <= S_IDLE;
            end
          end
        end
        S_SEEK: begin
          if (fix_done) state_reg <= fix_fail ? S_END : S_BLOCK;
        end
        S_BLOCK: begin
          if (issue) state_reg <= S_END;
        end
        S_END: begin
          if (restart) begin
            state_reg <= S_TAB;
          end else if (drained) begin
            done_reg  <= 1'b1;
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // Loop indices
  always @(posedge clk) begin
    if (start) begin
      if (accept) begin
        conv1_reg <= cfg_conv1;
        nkb_reg   <= sd_nkb;
      end
      stream_reg      <= load_start;
      group_start_reg <= load_start;
      kb_reg          <= 3'd0;
      chunk_reg       <= {RF_AW{1'b0}};
      rf_idx_reg      <= {RF_AW{1'b0}};
      blocks_next_reg <= 1'b0;
    end else if (state_reg == S_TWAIT && tab_done && !tab_fail) begin
      stream_reg <= stream_end;
      kb_reg     <= kb_end ? 3'd0 : kb_reg + 3'd1;
      if (kb_end) group_end_reg <= stream_end;
    end else if (found_ok) begin
      kb_reg    <= found_kb;
      chunk_reg <= found_chunk;
    end else if (state_reg == S_LOAD && issue && !blocks_next_reg) begin
      blocks_next_reg <= 1'b1;
    end else if (step) begin
      blocks_next_reg <= 1'b0;
      if (kb_end) begin
        kb_reg     <= 3'd0;
        chunk_reg  <= chunk_reg + 1'b1;
        rf_idx_reg <= chunk_reg + 1'b1;
      end else begin
        kb_reg     <= kb_reg + 3'd1;
        rf_idx_reg <= rf_idx_reg + table_beats[RF_AW-1:0];
      end
    end
  end

  // Pointers
  always @(posedge clk) begin
    for (k = 0; k < SK_NKB_MAX; k = k + 1) begin
      if (kb_reg == k[2:0]) begin
        if (state_reg == S_TWAIT && tab_done) begin
          block_ptr_reg[k*BADDR_W+:BADDR_W] <= stream_reg[BADDR_W-1:0] +
              {{(BADDR_W - 6) {1'b0}}, cb_high};
          block_base_reg[k*BADDR_W+:BADDR_W] <= stream_reg[BADDR_W-1:0] +
              {{(BADDR_W - 6) {1'b0}}, cb_high};
        end else if (state_reg == S_LOAD && issue && blocks_next_reg) begin
          block_ptr_reg[k*BADDR_W+:BADDR_W] <= block_ptr + block_step;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (found_ok) refetch_addr_reg <= found_base + found_offset;
  end

  always @(posedge clk) begin
    if (state_reg == S_MUL) begin
      conv1_ptr_reg   <= wt_beat[BADDR_W-1:0] + mul_product;
      conv1_chunk_reg <= wt_beat[BADDR_W-1:0] + mul_product;
    end else if (step && state_reg == S_LOAD1) begin
      if (kb_end) begin
        conv1_ptr_reg   <= conv1_chunk_reg + {{(BADDR_W - 5) {1'b0}}, 5'd16};
        conv1_chunk_reg <= conv1_chunk_reg + {{(BADDR_W - 5) {1'b0}}, 5'd16};
      end else begin
        conv1_ptr_reg <= conv1_ptr_reg + cb_beats;
      end
    end
  end

  // =========================================================================
  // Repair records
  // =========================================================================
  // A list or bank double error seen by the walkers is kept until the next
  // load. The lists can be rebuilt only while the k-group they hold loaded
  // whole and no bank word is bad. The first bad bank word names its array
  // and block, and a bad word of any other block marks the k-group for a
  // whole reload.
  wire bank_any = wb_array_dbe != {SK_NARR{1'b0}};
  wire bank_one = (wb_array_dbe & (wb_array_dbe - 1'b1)) == {SK_NARR{1'b0}};
  wire [3:0] bank_array = first_set16(wb_array_dbe);
  wire [SK_BL_AW-1:0] bank_block = wb_array_addr[bank_array*SK_WB_AW+2+:SK_BL_AW];
  wire bank_other = bad_bank_reg && (bank_array != bad_array_reg || bank_block != bad_block_reg);

  always @(posedge clk) begin
    if (rst || flush || start || (accept && refetch)) begin
      bad_bank_reg  <= 1'b0;
      bad_banks_reg <= 1'b0;
    end else if (bank_any) begin
      bad_bank_reg  <= 1'b1;
      bad_banks_reg <= bad_banks_reg || !bank_one || bank_other;
    end
  end

  always @(posedge clk) begin
    if (rst || flush || start) begin
      bad_list_reg <= {SK_NARR{1'b0}};
    end else begin
      bad_list_reg <= (fix_done && !fix_fail ? {SK_NARR{1'b0}} : bad_list_reg) | bl_array_dbe;
    end
  end

  always @(posedge clk) begin
    if (bank_any && !bad_bank_reg) begin
      bad_array_reg <= bank_array;
      bad_block_reg <= bank_block;
    end
  end

  always @(posedge clk) begin
    if (rst || flush || start) begin
      loaded_reg <= 1'b0;
    end else if (state_reg == S_END && drained && !redo_reg && !err_reg && !conv1_reg) begin
      loaded_reg <= 1'b1;
    end
  end

  // =========================================================================
  // Returned beats, routed by the run at the head of the queue
  // =========================================================================
  wire [SK_AXI_DW-1:0] bq_head;
  wire [          2:0] bq_count;
  wire                 bq_pop;
  reg  [   RUNB_W-1:0] run_beat_reg;

  assign bq_empty = bq_count == 3'd0;

  sk_fifo #(
      .WIDTH(SK_AXI_DW),
      .DEPTH(BQ_DEPTH),
      .AW   (2),
      .PEEK (1),
      .PW   (1)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (sd_beat_valid),
      .push_data(sd_beat_data),
      .pop      (bq_pop),
      .peek_data(bq_head),
      .count    (bq_count)
  );

  wire [1:0] head_kind = rq_head[RQ_W-1-:2];
  wire [2:0] head_kb = rq_head[RQ_W-3-:3];
  wire [SK_CHUNK_W-1:0] head_chunk = rq_head[RF_AW+RUNB_W+:SK_CHUNK_W];
  wire [RF_AW-1:0] head_rf = rq_head[RUNB_W+:RF_AW];
  wire [RUNB_W-1:0] head_beats = rq_head[RUNB_W-1:0];
  wire head_last = run_beat_reg == head_beats - 1'b1;
  wire head_row = !rq_empty && head_kind == RK_ROW;

  // After a format error nothing is decoded; beats still arriving are dropped
  wire route_ready = err_reg || head_kind == RK_TAB || blk_ready;
  assign bq_pop = !bq_empty && !rq_empty && head_kind != RK_ROW && route_ready;

  always @(posedge clk) begin
    if (rst || flush) run_beat_reg <= {RUNB_W{1'b0}};
    else if (bq_pop) run_beat_reg <= head_last ? {RUNB_W{1'b0}} : run_beat_reg + 1'b1;
  end

  assign tab_beat_valid = bq_pop && !err_reg && head_kind == RK_TAB;
  wire blk_beat_valid = bq_pop && !err_reg && head_kind != RK_TAB;

  // =========================================================================
  // Kept table rows
  // =========================================================================
  // Every table beat is read from memory once per load and kept. The block
  // runs take their rows from here, so a table that changes in memory
  // during the load cannot move a block.
  reg row_pend_reg;

  wire row_out_valid;
  wire [ENTRIES*SK_NARR-1:0] row_occ;
  wire [ENTRIES*SK_NARR-1:0] row_guest;
  wire row_dbe;
  wire fix_rd_en;
  wire [RF_AW-1:0] fix_rd_index;

  wire row_read = head_row && !err_reg && !row_pend_reg;
  wire row_back = row_pend_reg && row_out_valid;
  wire row_pop = head_row && ((err_reg && !row_pend_reg) || row_back);
  assign row_redo = row_back && row_dbe;

  assign rq_pop   = (bq_pop && head_last) || row_pop;
  assign row_idle = !row_pend_reg;

  always @(posedge clk) begin
    if (rst || flush) row_pend_reg <= 1'b0;
    else if (row_read) row_pend_reg <= 1'b1;
    else if (row_out_valid) row_pend_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (start) tab_idx_reg <= {RF_AW{1'b0}};
    else if (tab_beat_valid) tab_idx_reg <= tab_idx_reg + 1'b1;
  end

  sk_sparse_dec_row u_row (
      .clk      (clk),
      .rst      (rst),
      .cfg_cb   (cfg_cb),
      .wr_valid (tab_beat_valid),
      .wr_index (tab_idx_reg),
      .wr_chunk (run_beat_reg[SK_CHUNK_W-1:0]),
      .wr_data  (bq_head),
      .rd_en    (row_read || fix_rd_en),
      .rd_index (fix_busy ? fix_rd_index : head_rf),
      .out_valid(row_out_valid),
      .out_occ  (row_occ),
      .out_guest(row_guest),
      .out_dbe  (row_dbe)
  );

  sk_sparse_dec_tab u_tab (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .clear       (start),
      .conv1       (conv1_reg),
      .len_load    (state_reg == S_MUL && !mul_busy),
      .len_value   (conv1_blocks[SK_BLKCNT_W-1:0]),
      .cfg_cb      (cfg_cb),
      .nkb         (nkb_reg),
      .beat_valid  (tab_beat_valid),
      .beat_data   (bq_head),
      .beat_index  (run_beat_reg[SK_CHUNK_W-1:0]),
      .beat_last   (head_last),
      .beat_kb     (head_kb),
      .tab_done    (tab_done),
      .tab_beats   (tab_beats),
      .err_guest   (tab_err_guest),
      .err_over    (tab_err_over),
      .idle        (tab_idle),
      .rf_idx      (rf_idx_reg),
      .rf_blocks   (chunk_blocks),
      .cnt_rd_en   (cnt_rd_en),
      .cnt_rd_kb   (cnt_rd_kb),
      .cnt_rd_guest(cnt_rd_guest),
      .cnt_rd_data (cnt_rd_data),
      .sd_len      (sd_len)
  );

  wire [SK_NARR-1:0] blk_bl_en;
  wire [SK_NARR-1:0] blk_bl_lane;
  wire [2*SK_BL_AW-1:0] blk_bl_addr;
  wire [2*SK_BL_DW-1:0] blk_bl_data;

  // A refetched block comes with a row that holds its bit alone, and its
  // array's next entry set back to the block's place
  wire [ENTRIES*SK_NARR-1:0] found_occ = {{(ENTRIES * SK_NARR - 1) {1'b0}}, 1'b1} << found_bit;
  wire [ENTRIES*SK_NARR-1:0] blk_occ = found_ok ? found_occ : row_occ;
  wire [ENTRIES*SK_NARR-1:0] blk_guest = found_ok ? (found_guest ? found_occ :
      {(ENTRIES * SK_NARR) {1'b0}}) : row_guest;

  sk_sparse_dec_blk u_blk (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .clear     (start),
      .seek      (found_ok),
      .seek_array(bad_array_reg),
      .seek_index(bad_block_reg),
      .cb_low    (cfg_cb[2:0]),
      .row_valid ((row_back && !err_reg) || found_ok),
      .row_occ   (blk_occ),
      .row_guest (blk_guest),
      .beat_valid(blk_beat_valid),
      .beat_kind (head_kind),
      .beat_kb   (head_kb),
      .beat_chunk(head_chunk),
      .beat_first(run_beat_reg == {RUNB_W{1'b0}}),
      .beat_block(run_beat_reg[3:1]),
      .beat_data (bq_head),
      .beat_ready(blk_ready),
      .idle      (blk_idle),
      .wb_wr_en  (wb_wr_en),
      .wb_wr_lane(wb_wr_lane),
      .wb_wr_addr(wb_wr_addr),
      .wb_wr_data(wb_wr_data),
      .bl_wr_en  (blk_bl_en),
      .bl_wr_lane(blk_bl_lane),
      .bl_wr_addr(blk_bl_addr),
      .bl_wr_data(blk_bl_data)
  );

  // =========================================================================
  // List repair
  // =========================================================================
  wire [ SK_NARR-1:0] fix_bl_en;
  wire [SK_BL_AW-1:0] fix_bl_addr;
  wire [SK_BL_DW-1:0] fix_bl_data;

  sk_sparse_dec_fix u_fix (
      .clk        (clk),
      .rst        (rst),
      .flush      (flush),
      .start      (accept && (repair || refetch)),
      .seek       (refetch),
      .seek_index (bad_block_reg),
      .arrays     (refetch ? {{(SK_NARR - 1) {1'b0}}, 1'b1} << bad_array_reg : bad_list_reg),
      .last_kb    (last_kb),
      .last_chunk (last_chunk),
      .rd_en      (fix_rd_en),
      .rd_index   (fix_rd_index),
      .row_valid  (row_out_valid),
      .row_occ    (row_occ),
      .row_guest  (row_guest),
      .row_dbe    (row_dbe),
      .bl_wr_en   (fix_bl_en),
      .bl_wr_addr (fix_bl_addr),
      .bl_wr_data (fix_bl_data),
      .busy       (fix_busy),
      .done       (fix_done),
      .fail       (fix_fail),
      .found_kb   (found_kb),
      .found_chunk(found_chunk),
      .found_bit  (found_bit),
      .found_guest(found_guest),
      .found_rank (found_rank)
  );

  // The repair writes on the first list port, which no load uses meanwhile
  assign bl_wr_en      = blk_bl_en | fix_bl_en;
  assign bl_wr_lane    = fix_busy ? {SK_NARR{1'b0}} : blk_bl_lane;
  assign bl_wr_addr    = fix_busy ? {blk_bl_addr[SK_BL_AW+:SK_BL_AW], fix_bl_addr} : blk_bl_addr;
  assign bl_wr_data    = fix_busy ? {blk_bl_data[SK_BL_DW+:SK_BL_DW], fix_bl_data} : blk_bl_data;

  // =========================================================================
  // Outputs
  // =========================================================================
  assign sd_ready      = ready_reg;
  assign sd_done       = done_reg;
  assign sd_err        = err_reg;
  assign sd_rd_valid   = req_valid_reg;
  assign sd_rd_addr    = {req_addr_reg, 5'd0};
  assign sd_rd_beats   = req_beats_reg;
  assign sd_beat_ready = !rst && bq_count != BQ_DEPTH[2:0];

endmodule
