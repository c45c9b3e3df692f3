// ---------------------------------------------------------------------------
// sk_dma_act.v : activation fill, pixel runs and read bursts
// ---------------------------------------------------------------------------
module sk_dma_act (
    clk,
    rst,
    flush,
    drop,
    cfg_c,
    cfg_cb,
    cfg_h,
    cfg_w,
    cfg_bank_cols,
    cfg_in_addr,
    cfg_in_ps,
    cfg_in_rs,
    af_valid,
    af_ready,
    af_half,
    af_iy0,
    af_ix0,
    af_rows,
    af_cols,
    af_ly0,
    af_lx0,
    af_done,
    req_valid,
    req_ready,
    req_addr,
    req_len,
    beat_valid,
    beat_ready,
    beat_data,
    act_wr_en,
    act_wr_half,
    act_wr_addr,
    act_wr_data,
    idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PW = SK_PATCH_W;
  localparam integer RUN_W = 1 + 5 + 3 * PW;
  localparam integer BEATS_W = 16;
  localparam integer BYTES_W = 16;

  localparam [2:0] G_IDLE = 3'd0;
  localparam [2:0] G_CLIP = 3'd1;
  localparam [2:0] G_SIZE = 3'd2;
  localparam [2:0] G_MUL = 3'd3;
  localparam [2:0] G_BASE = 3'd4;
  localparam [2:0] G_COL = 3'd5;
  localparam [2:0] G_RUN = 3'd6;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire drop;
  input wire [SK_CH_W-1:0] cfg_c;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [SK_DIM_W-1:0] cfg_h;
  input wire [SK_DIM_W-1:0] cfg_w;
  input wire [SK_BCOL_W-1:0] cfg_bank_cols;
  input wire [SK_ADDR_W-1:0] cfg_in_addr;
  input wire [SK_STRIDE_W-1:0] cfg_in_ps;
  input wire [SK_STRIDE_W-1:0] cfg_in_rs;
  input wire af_valid;
  output wire af_ready;
  input wire af_half;
  input wire [SK_COORD_W-1:0] af_iy0;
  input wire [SK_COORD_W-1:0] af_ix0;
  input wire [PW-1:0] af_rows;
  input wire [PW-1:0] af_cols;
  input wire [PW-1:0] af_ly0;
  input wire [PW-1:0] af_lx0;
  output wire af_done;
  output wire req_valid;
  input wire req_ready;
  output wire [SK_ADDR_W-1:0] req_addr;
  output wire [3:0] req_len;
  input wire beat_valid;
  output wire beat_ready;
  input wire [SK_AXI_DW-1:0] beat_data;
  output wire [SK_ACT_BANKS-1:0] act_wr_en;
  output wire act_wr_half;
  output wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
  output wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
  output wire idle;

  // =========================================================================
  // Command
  // =========================================================================
  reg  [           2:0] state_reg;
  reg                   ready_reg;
  reg                   half_reg;
  reg  [SK_COORD_W-1:0] iy0_reg;
  reg  [SK_COORD_W-1:0] ix0_reg;
  reg  [        PW-1:0] rows_reg;
  reg  [        PW-1:0] cols_reg;
  reg  [        PW-1:0] ly0_reg;
  reg  [        PW-1:0] lx0_reg;

  // Per-job constants of the packer
  reg  [           5:0] grp_last_reg;
  reg  [           5:0] c_tail_reg;
  reg  [           2:0] cb_tail_reg;

  wire                  accept = af_valid && ready_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // only the group index bits are kept
  wire [   SK_CB_W-1:0] cb_minus_one = cfg_cb - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  pack_idle;

  // =========================================================================
  // Clipping to the tensor
  // =========================================================================
  localparam integer SW = SK_COORD_W + 1;

  reg  [       SW-1:0] y_first_reg;
  reg  [       SW-1:0] x_first_reg;
  reg  [       SW-1:0] y_end_reg;
  reg  [       SW-1:0] x_end_reg;
  reg  [       PW-1:0] ly_first_reg;
  reg  [       PW-1:0] lx_first_reg;
  reg  [       PW-1:0] nrows_reg;
  reg  [       PW-1:0] ncols_reg;
  reg                  contig_reg;

  wire [       SW-1:0] iy0_ext = {iy0_reg[SK_COORD_W-1], iy0_reg};
  wire [       SW-1:0] ix0_ext = {ix0_reg[SK_COORD_W-1], ix0_reg};
  wire [       SW-1:0] y_end_raw = iy0_ext + {{(SW - PW) {1'b0}}, rows_reg};
  wire [       SW-1:0] x_end_raw = ix0_ext + {{(SW - PW) {1'b0}}, cols_reg};
  wire [       PW-1:0] y_skip = iy0_reg[SK_COORD_W-1] ? {PW{1'b0}} - iy0_reg[PW-1:0] : {PW{1'b0}};
  wire [       PW-1:0] x_skip = ix0_reg[SK_COORD_W-1] ? {PW{1'b0}} - ix0_reg[PW-1:0] : {PW{1'b0}};
  wire [       SW-1:0] h_ext = {{(SW - SK_DIM_W) {1'b0}}, cfg_h};
  wire [       SW-1:0] w_ext = {{(SW - SK_DIM_W) {1'b0}}, cfg_w};
  wire [       SW-1:0] y_lim = ($signed(y_end_reg) < $signed(h_ext)) ? y_end_reg : h_ext;
  wire [       SW-1:0] x_lim = ($signed(x_end_reg) < $signed(w_ext)) ? x_end_reg : w_ext;
  wire [       SW-1:0] nrows_full = y_lim - y_first_reg;
  wire [       SW-1:0] ncols_full = x_lim - x_first_reg;
  wire                 empty = $signed(nrows_full) <= 0 || $signed(ncols_full) <= 0;

  // =========================================================================
  // Offsets: first row, first column and run length
  // =========================================================================
  wire                 mul_row_busy;
  wire                 mul_col_busy;
  wire                 mul_len_busy;
  wire [SK_ADDR_W-1:0] row_offset;
  wire [SK_ADDR_W-1:0] col_offset;
  wire [  BYTES_W-1:0] len_product;
  wire                 mul_start = state_reg == G_SIZE && !empty;

  sk_dma_mul #(
      .AW(SK_ADDR_W),
      .BW(SK_DIM_W)
  ) u_mul_row (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      ({{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_in_rs}),
      .b      (y_first_reg[SK_DIM_W-1:0]),
      .busy   (mul_row_busy),
      .product(row_offset)
  );

  sk_dma_mul #(
      .AW(SK_ADDR_W),
      .BW(SK_DIM_W)
  ) u_mul_col (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      ({{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_in_ps}),
      .b      (x_first_reg[SK_DIM_W-1:0]),
      .busy   (mul_col_busy),
      .product(col_offset)
  );

  sk_dma_mul #(
      .AW(BYTES_W),
      .BW(PW)
  ) u_mul_len (
      .clk    (clk),
      .rst    (rst),
      .start  (mul_start),
      .a      ({{(BYTES_W - SK_CH_W) {1'b0}}, cfg_c}),
      .b      (ncols_full[PW-1:0]),
      .busy   (mul_len_busy),
      .product(len_product)
  );

  // =========================================================================
  // Run generator
  // =========================================================================
  reg [SK_ADDR_W-1:0] row_addr_reg;
  reg [SK_ADDR_W-1:0] pix_addr_reg;
  reg [BYTES_W-1:0] run_bytes_reg;
  reg [PW-1:0] ly_reg;
  reg [PW-1:0] lx_reg;
  reg [PW-1:0] row_cnt_reg;
  reg [PW-1:0] pix_cnt_reg;
  reg empty_done_reg;

  wire seg_free;
  wire runs_full;
  wire run_push = state_reg == G_RUN && seg_free && !runs_full && !flush;
  wire row_end = contig_reg || pix_cnt_reg == ncols_reg - 1'b1;
  wire last_run = row_end && row_cnt_reg == nrows_reg - 1'b1;
  wire [SK_ADDR_W-1:0] next_row_addr = row_addr_reg + {{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_in_rs};
  wire [  BYTES_W-1:0] run_span = {{(BYTES_W - 5) {1'b0}}, pix_addr_reg[4:0]} + run_bytes_reg + 16'd31;
  wire [BEATS_W-1:0] run_beats = run_span >> 5;
  wire [PW-1:0] run_npix = contig_reg ? ncols_reg : {{(PW - 1) {1'b0}}, 1'b1};
  wire [RUN_W-1:0] run_entry = {last_run, pix_addr_reg[4:0], run_npix, lx_reg, ly_reg};

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg      <= G_IDLE;
      ready_reg      <= 1'b0;
      empty_done_reg <= 1'b0;
    end else begin
      ready_reg      <= state_reg == G_IDLE && !accept && !empty_done_reg && pack_idle && !drop;
      empty_done_reg <= 1'b0;
      case (state_reg)
        G_IDLE:  if (accept) state_reg <= G_CLIP;
        G_CLIP:  state_reg <= G_SIZE;
        G_SIZE: begin
          if (empty) begin
            empty_done_reg <= 1'b1;
            state_reg      <= G_IDLE;
          end else begin
            state_reg <= G_MUL;
          end
        end
        G_MUL:   if (!mul_row_busy && !mul_col_busy && !mul_len_busy) state_reg <= G_BASE;
        G_BASE:  state_reg <= G_COL;
        G_COL:   state_reg <= G_RUN;
        G_RUN:   if (run_push && last_run) state_reg <= G_IDLE;
        default: state_reg <= G_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      half_reg     <= af_half;
      iy0_reg      <= af_iy0;
      ix0_reg      <= af_ix0;
      rows_reg     <= af_rows;
      cols_reg     <= af_cols;
      ly0_reg      <= af_ly0;
      lx0_reg      <= af_lx0;
      grp_last_reg <= cb_minus_one[7:2];
      c_tail_reg   <= {1'b0, cfg_c[4:0] - 5'd1} + 6'd1;
      cb_tail_reg  <= {1'b0, cfg_cb[1:0] - 2'd1} + 3'd1;
      contig_reg   <= cfg_in_ps == {{(SK_STRIDE_W - SK_CH_W) {1'b0}}, cfg_c};
    end

    // Clip, then size
    if (state_reg == G_CLIP) begin
      y_first_reg  <= iy0_reg[SK_COORD_W-1] ? {SW{1'b0}} : iy0_ext;
      x_first_reg  <= ix0_reg[SK_COORD_W-1] ? {SW{1'b0}} : ix0_ext;
      ly_first_reg <= y_skip + ly0_reg;
      lx_first_reg <= x_skip + lx0_reg;
      y_end_reg    <= y_end_raw;
      x_end_reg    <= x_end_raw;
    end
    if (state_reg == G_SIZE) begin
      nrows_reg <= nrows_full[PW-1:0];
      ncols_reg <= ncols_full[PW-1:0];
    end

    // First pixel address
    if (state_reg == G_BASE) begin
      row_addr_reg  <= cfg_in_addr + row_offset;
      run_bytes_reg <= contig_reg ? len_product : {{(BYTES_W - SK_CH_W) {1'b0}}, cfg_c};
    end
    if (state_reg == G_COL) begin
      row_addr_reg <= row_addr_reg + col_offset;
      pix_addr_reg <= row_addr_reg + col_offset;
      ly_reg       <= ly_first_reg;
      lx_reg       <= lx_first_reg;
      row_cnt_reg  <= {PW{1'b0}};
      pix_cnt_reg  <= {PW{1'b0}};
    end

    // One run per row, or per pixel when pixels are not packed
    if (run_push) begin
      if (row_end) begin
        row_addr_reg <= next_row_addr;
        pix_addr_reg <= next_row_addr;
        ly_reg       <= ly_reg + 1'b1;
        lx_reg       <= lx_first_reg;
        row_cnt_reg  <= row_cnt_reg + 1'b1;
        pix_cnt_reg  <= {PW{1'b0}};
      end else begin
        pix_addr_reg <= pix_addr_reg + {{(SK_ADDR_W - SK_STRIDE_W) {1'b0}}, cfg_in_ps};
        lx_reg       <= lx_reg + 1'b1;
        pix_cnt_reg  <= pix_cnt_reg + 1'b1;
      end
    end
  end

  sk_dma_seg u_seg (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .load      (run_push),
      .load_addr ({pix_addr_reg[SK_ADDR_W-1:5], 5'd0}),
      .load_beats(run_beats),
      .free      (seg_free),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_addr  (req_addr),
      .req_len   (req_len)
  );

  // =========================================================================
  // Packer
  // =========================================================================
  sk_dma_act_pack u_pack (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .cfg_cb       (cfg_cb),
      .cfg_bank_cols(cfg_bank_cols),
      .grp_last     (grp_last_reg),
      .c_tail       (c_tail_reg),
      .cb_tail      (cb_tail_reg),
      .half         (half_reg),
      .run_push     (run_push),
      .run_entry    (run_entry),
      .runs_full    (runs_full),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .empty_done   (empty_done_reg),
      .af_done      (af_done),
      .act_wr_en    (act_wr_en),
      .act_wr_half  (act_wr_half),
      .act_wr_addr  (act_wr_addr),
      .act_wr_data  (act_wr_data),
      .idle         (pack_idle)
  );

  assign af_ready = ready_reg;
  assign idle     = state_reg == G_IDLE && pack_idle;

endmodule
