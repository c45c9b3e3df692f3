// ---------------------------------------------------------------------------
// sk_dma_wt.v : weight rows and parameter words of a k-group
// ---------------------------------------------------------------------------
module sk_dma_wt (
    clk,
    rst,
    flush,
    drop,
    cfg_conv1,
    cfg_k,
    cfg_cb,
    cfg_wt_addr,
    cfg_par_addr,
    wf_valid,
    wf_ready,
    wf_half,
    wf_kb0,
    wf_nkb,
    wf_cb0,
    wf_ncb,
    wf_rows,
    wf_par,
    wf_row0,
    wf_done,
    req_valid,
    req_ready,
    req_addr,
    req_len,
    beat_valid,
    beat_ready,
    beat_data,
    wt_wr_en,
    wt_wr_half,
    wt_wr_row,
    wt_wr_data,
    par_wr_en,
    par_wr_half,
    par_wr_addr,
    par_wr_data,
    idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEATS_W = 16;
  localparam integer BLOCKS_W = 12;
  localparam integer ROWS_W = BLOCKS_W + 3;
  localparam integer OFFSET_W = SK_CB_W + 10;

  localparam [2:0] W_IDLE = 3'd0;
  localparam [2:0] W_SETUP = 3'd1;
  localparam [2:0] W_MUL = 3'd2;
  localparam [2:0] W_SIZE = 3'd3;
  localparam [2:0] W_WSEG = 3'd4;
  localparam [2:0] W_PSEG = 3'd5;
  localparam [2:0] W_DATA = 3'd6;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire drop;
  input wire cfg_conv1;
  input wire [SK_K_W-1:0] cfg_k;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [SK_ADDR_W-1:0] cfg_wt_addr;
  input wire [SK_ADDR_W-1:0] cfg_par_addr;
  input wire wf_valid;
  output wire wf_ready;
  input wire wf_half;
  input wire [SK_KB_W-1:0] wf_kb0;
  input wire [SK_NKB_W-1:0] wf_nkb;
  input wire [SK_CB_W-1:0] wf_cb0;
  input wire [SK_NCB_W-1:0] wf_ncb;
  input wire wf_rows;
  input wire wf_par;
  input wire [SK_WT_AW-1:0] wf_row0;
  output wire wf_done;
  output wire req_valid;
  input wire req_ready;
  output wire [SK_ADDR_W-1:0] req_addr;
  output wire [3:0] req_len;
  input wire beat_valid;
  output wire beat_ready;
  input wire [SK_AXI_DW-1:0] beat_data;
  output wire wt_wr_en;
  output wire wt_wr_half;
  output wire [SK_WT_AW-1:0] wt_wr_row;
  output wire [SK_WT_DW-1:0] wt_wr_data;
  output wire par_wr_en;
  output wire par_wr_half;
  output wire [SK_PAR_AW-1:0] par_wr_addr;
  output wire [SK_PAR_DW-1:0] par_wr_data;
  output wire idle;

  // =========================================================================
  // Command and sizes
  // =========================================================================
  reg  [          2:0] state_reg;
  reg                  ready_reg;
  reg                  half_reg;
  reg  [  SK_KB_W-1:0] kb0_reg;
  reg  [ SK_NKB_W-1:0] nkb_reg;
  reg  [  SK_CB_W-1:0] cb0_reg;
  reg  [ SK_NCB_W-1:0] ncb_reg;
  reg                  with_rows_reg;
  reg                  with_par_reg;
  reg  [ SK_WT_AW-1:0] row0_reg;
  reg  [          6:0] nch_reg;
  reg  [SK_ADDR_W-1:0] wt_base_reg;
  reg  [SK_ADDR_W-1:0] wt_start_reg;
  reg  [SK_ADDR_W-1:0] par_start_reg;
  reg  [  BEATS_W-1:0] wt_beats_reg;
  reg  [  BEATS_W-1:0] par_beats_reg;
  reg  [   ROWS_W-1:0] rows_reg;
  reg                  conv1_reg;

  wire                 accept = wf_valid && ready_reg;
  wire                 data_done;
  wire                 seg_free;

  // Channels of the group that exist, 8 kb0 up to min(K, 8 (kb0 + nkb))
  wire [   SK_K_W-1:0] ch_first = {kb0_reg, 3'd0};
  wire [   SK_K_W-1:0] ch_end = {kb0_reg + {{(SK_KB_W - SK_NKB_W) {1'b0}}, nkb_reg}, 3'd0};
  wire [   SK_K_W-1:0] ch_lim = (ch_end < cfg_k) ? ch_end : cfg_k;
  /* verilator lint_off UNUSEDSIGNAL */  // a k-group holds at most 64 channels
  wire [   SK_K_W-1:0] nch_full = ch_lim - ch_first;
  /* verilator lint_on UNUSEDSIGNAL */

  // Block offset (kb0 x CB + cb0) x 576, or x 64 for 1x1 blocks, and block
  // count nkb x ncb
  wire [ OFFSET_W-1:0] conv3_block_bytes = {cfg_cb, 9'd0} + {3'd0, cfg_cb, 6'd0};
  wire [ OFFSET_W-1:0] conv3_cb0_bytes = {cb0_reg, 9'd0} + {3'd0, cb0_reg, 6'd0};
  wire [ OFFSET_W-1:0] block_bytes = conv1_reg ? {4'd0, cfg_cb, 6'd0} : conv3_block_bytes;
  wire [ OFFSET_W-1:0] cb0_bytes = conv1_reg ? {4'd0, cb0_reg, 6'd0} : conv3_cb0_bytes;
  wire                 mul_off_busy;
  wire                 mul_cnt_busy;
  wire [SK_ADDR_W-1:0] block_offset;
  wire [ BLOCKS_W-1:0] block_count;
  wire                 mul_start = state_reg == W_SETUP;

  sk_dma_mul #(
      .AW(SK_ADDR_W),
      .BW(SK_KB_W)
  ) u_mul_off (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      ({{(SK_ADDR_W - OFFSET_W) {1'b0}}, block_bytes}),
      .b      (kb0_reg),
      .busy   (mul_off_busy),
      .product(block_offset)
  );

  sk_dma_mul #(
      .AW(BLOCKS_W),
      .BW(SK_NKB_W)
  ) u_mul_cnt (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      ({{(BLOCKS_W - SK_NCB_W) {1'b0}}, ncb_reg}),
      .b      (nkb_reg),
      .busy   (mul_cnt_busy),
      .product(block_count)
  );

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= W_IDLE;
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= state_reg == W_IDLE && !accept && !drop;
      case (state_reg)
        W_IDLE:  if (accept) state_reg <= W_SETUP;
        W_SETUP: state_reg <= W_MUL;
        W_MUL:   if (!mul_off_busy && !mul_cnt_busy) state_reg <= W_SIZE;
        W_SIZE:  state_reg <= with_rows_reg ? W_WSEG : W_PSEG;
        W_WSEG:  if (seg_free) state_reg <= with_par_reg ? W_PSEG : W_DATA;
        W_PSEG:  if (seg_free) state_reg <= W_DATA;
        W_DATA:  if (data_done) state_reg <= W_IDLE;
        default: state_reg <= W_IDLE;
      endcase
    end
  end

  // Two beats per 1x1 block and eighteen per 3x3 block
  wire [BEATS_W-1:0] conv1_beats = {3'd0, block_count, 1'd0};
  wire [BEATS_W-1:0] conv3_beats = {block_count, 4'd0} + {3'd0, block_count, 1'd0};

  always @(posedge clk) begin
    if (accept) begin
      half_reg <= wf_half;
      kb0_reg  <= wf_kb0;
      nkb_reg  <= wf_nkb;
    end
    if (state_reg == W_SETUP) begin
      nch_reg     <= nch_full[6:0];
      wt_base_reg <= cfg_wt_addr + {{(SK_ADDR_W - OFFSET_W) {1'b0}}, cb0_bytes};
    end
    if (state_reg == W_SIZE) begin
      wt_start_reg <= wt_base_reg + block_offset;
      par_start_reg <= cfg_par_addr + {{(SK_ADDR_W - SK_KB_W - 7) {1'b0}}, kb0_reg, 7'd0};
      wt_beats_reg <= conv1_reg ? conv1_beats : conv3_beats;
      par_beats_reg <= with_par_reg ?
          {{(BEATS_W - 6) {1'b0}}, nch_reg[6:1]} + {{(BEATS_W - 1) {1'b0}}, nch_reg[0]} :
          {BEATS_W{1'b0}};
      rows_reg <= with_rows_reg ? {block_count, 3'd0} : {ROWS_W{1'b0}};
    end
  end

  // Row range and parts of the fill
  always @(posedge clk) begin
    if (accept) begin
      cb0_reg       <= wf_cb0;
      ncb_reg       <= wf_ncb;
      with_rows_reg <= wf_rows;
      with_par_reg  <= wf_par;
      row0_reg      <= wf_row0;
      conv1_reg     <= cfg_conv1;
    end
  end

  // Weights first, then parameters, from one burst splitter
  wire seg_load = (state_reg == W_WSEG || state_reg == W_PSEG) && seg_free;

  sk_dma_seg u_seg (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .load      (seg_load),
      .load_addr (state_reg == W_WSEG ? wt_start_reg : par_start_reg),
      .load_beats(state_reg == W_WSEG ? wt_beats_reg : par_beats_reg),
      .free      (seg_free),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_addr  (req_addr),
      .req_len   (req_len)
  );

  // =========================================================================
  // Beat window
  // =========================================================================
  wire [            1:0] beat_pops;
  wire [3*SK_AXI_DW-1:0] window;
  wire [            2:0] beat_count;
  wire                   beats_full;
  wire                   beats_empty;

  sk_fifo #(
      .WIDTH(SK_AXI_DW),
      .DEPTH(4),
      .AW   (2),
      .PEEK (3),
      .PW   (2)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (beat_valid),
      .push_data(beat_data),
      .pop      (beat_pops),
      .peek_data(window),
      .count    (beat_count)
  );

  assign beats_full  = beat_count == 3'd4;
  assign beats_empty = beat_count == 3'd0;


  // =========================================================================
  // Weight rows, 72 bytes at offset 8 (r mod 4) of three beats, or 8 bytes
  // of one beat for 1x1 blocks
  // =========================================================================
  reg [ROWS_W-1:0] row_reg;
  reg [BEATS_W-1:0] pbeat_reg;
  reg active_reg;

  wire rows_left = row_reg != rows_reg;
  wire row_beats = conv1_reg ? !beats_empty : beat_count >= 3'd3;
  wire row_step = active_reg && rows_left && row_beats && !flush;
  wire [1:0] row_phase = row_reg[1:0];
  wire [1:0] conv3_pops = (row_phase == 2'd3) ? 2'd3 : 2'd2;
  wire [1:0] conv1_pops = {1'b0, row_phase == 2'd3};
  wire [1:0] row_pops = conv1_reg ? conv1_pops : conv3_pops;

  // Codewords 1 to 8 of a 1x1 row hold zero data
  wire [SK_WT_DW-1:0] conv3_row = window[row_phase*64+:SK_WT_DW];
  wire [SK_WT_DW-1:0] conv1_row = {
    {(SK_WT_DW - SK_WT_LANE_DW) {1'b0}}, window[row_phase*64+:SK_WT_LANE_DW]
  };

  // =========================================================================
  // Parameter beats of two channels each
  // =========================================================================
  wire par_step = active_reg && !rows_left && pbeat_reg != par_beats_reg && !beats_empty && !flush;
  wire [1:0] pair = pbeat_reg[1:0];
  wire word_end = pair == 2'd3 || pbeat_reg == par_beats_reg - 1'b1;
  wire odd_valid = {pbeat_reg[5:0], 1'b1} < nch_reg;

  wire [SK_PARAM_W-1:0] par_even = {
    window[64+:SK_SHIFT_W], window[32+:SK_MULT_W], window[0+:SK_BIAS_W]
  };
  wire [SK_PARAM_W-1:0] par_odd = odd_valid ? {
    window[192+:SK_SHIFT_W], window[160+:SK_MULT_W], window[128+:SK_BIAS_W]
  } : {SK_PARAM_W{1'b0}};

  reg [SK_PAR_DW-1:0] par_data_reg;
  reg [SK_PAR_DW-1:0] par_merge;

  // A word is built up in the output register and written with its last beat
  always @(*) begin
    par_merge = (pair == 2'd0) ? {SK_PAR_DW{1'b0}} : par_data_reg;
    par_merge[{pair, 1'b0}*SK_PARAM_W+:SK_PARAM_W] = par_even;
    par_merge[{pair, 1'b1}*SK_PARAM_W+:SK_PARAM_W] = par_odd;
  end

  assign beat_pops = row_step ? row_pops : {1'b0, par_step};
  assign data_done = active_reg && !rows_left && pbeat_reg == par_beats_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      active_reg <= 1'b0;
    end else if (state_reg == W_SIZE) begin
      active_reg <= 1'b1;
    end else if (data_done) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (state_reg == W_SIZE) begin
      row_reg   <= {ROWS_W{1'b0}};
      pbeat_reg <= {BEATS_W{1'b0}};
    end else begin
      if (row_step) row_reg <= row_reg + 1'b1;
      if (par_step) pbeat_reg <= pbeat_reg + 1'b1;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  reg                 wt_en_reg;
  reg [ SK_WT_AW-1:0] wt_row_reg;
  reg [ SK_WT_DW-1:0] wt_data_reg;
  reg                 par_en_reg;
  reg [SK_PAR_AW-1:0] par_addr_reg;
  reg                 done_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      wt_en_reg  <= 1'b0;
      par_en_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      wt_en_reg <= row_step;
      par_en_reg <= par_step && word_end;
      done_reg   <= (par_step && pbeat_reg == par_beats_reg - 1'b1) ||
          (row_step && !with_par_reg && row_reg == rows_reg - 1'b1);
    end
  end

  always @(posedge clk) begin
    if (row_step) begin
      wt_row_reg  <= row0_reg + row_reg[SK_WT_AW-1:0];
      wt_data_reg <= conv1_reg ? conv1_row : conv3_row;
    end
    if (par_step) par_data_reg <= par_merge;
    if (par_step && word_end) par_addr_reg <= pbeat_reg[SK_PAR_AW+1:2];
  end

  assign wf_ready    = ready_reg;
  assign wf_done     = done_reg;
  assign beat_ready  = !beats_full;
  assign wt_wr_en    = wt_en_reg;
  assign wt_wr_half  = half_reg;
  assign wt_wr_row   = wt_row_reg;
  assign wt_wr_data  = wt_data_reg;
  assign par_wr_en   = par_en_reg;
  assign par_wr_half = half_reg;
  assign par_wr_addr = par_addr_reg;
  assign par_wr_data = par_data_reg;
  assign idle        = state_reg == W_IDLE && !done_reg;

endmodule
