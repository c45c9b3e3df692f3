// ---------------------------------------------------------------------------
// sk_seq_cfg.v : job configuration capture and layer derivation
// ---------------------------------------------------------------------------
module sk_seq_cfg (
    clk,
    rst,
    load,
    desc,
    ready,
    cfg_pad,
    cfg_conv1,
    cfg_relu,
    cfg_h,
    cfg_w,
    cfg_ho,
    cfg_wo,
    cfg_c,
    cfg_k,
    cfg_cb,
    cfg_kb,
    cfg_nkb,
    cfg_bank_cols,
    cfg_in_addr,
    cfg_out_addr,
    cfg_wt_addr,
    cfg_par_addr,
    cfg_in_ps,
    cfg_in_rs,
    cfg_out_ps,
    cfg_out_rs,
    tiles_y,
    tiles_x,
    regions_y,
    regions_x,
    region_count,
    side_w_log,
    side_h_log,
    one_kgroup,
    stream,
    chunk_cb,
    chunk_big
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer STAGES = 5;
  localparam [SK_DIM_W-1:0] BORDER = 2;  // output rows lost without padding
  localparam integer RCNT_W = 2 * SK_TILE_W;

  // Largest CB per region shape, 3x3 and 1x1
  localparam integer CB_MAX_8X8 = 40;
  localparam integer CB_MAX_8X4 = 68;
  localparam integer CB_MAX_4X4 = 113;
  localparam integer CB_MAX_4X2 = 170;
  localparam integer CB1_MAX_8X8 = 16;
  localparam integer CB1_MAX_8X4 = 32;
  localparam integer CB1_MAX_4X4 = 64;
  localparam integer CB1_MAX_4X2 = 128;

  input wire clk;
  input wire rst;
  input wire load;
  input wire [SK_DESC_W-1:0] desc;
  output wire ready;
  output wire cfg_pad;
  output wire cfg_conv1;
  output wire cfg_relu;
  output wire [SK_DIM_W-1:0] cfg_h;
  output wire [SK_DIM_W-1:0] cfg_w;
  output wire [SK_DIM_W-1:0] cfg_ho;
  output wire [SK_DIM_W-1:0] cfg_wo;
  output wire [SK_CH_W-1:0] cfg_c;
  output wire [SK_K_W-1:0] cfg_k;
  output wire [SK_CB_W-1:0] cfg_cb;
  output wire [SK_KB_W-1:0] cfg_kb;
  output wire [SK_NKB_W-1:0] cfg_nkb;
  output wire [SK_BCOL_W-1:0] cfg_bank_cols;
  output wire [SK_ADDR_W-1:0] cfg_in_addr;
  output wire [SK_ADDR_W-1:0] cfg_out_addr;
  output wire [SK_ADDR_W-1:0] cfg_wt_addr;
  output wire [SK_ADDR_W-1:0] cfg_par_addr;
  output wire [SK_STRIDE_W-1:0] cfg_in_ps;
  output wire [SK_STRIDE_W-1:0] cfg_in_rs;
  output wire [SK_STRIDE_W-1:0] cfg_out_ps;
  output wire [SK_STRIDE_W-1:0] cfg_out_rs;
  output wire [SK_TILE_W-1:0] tiles_y;
  output wire [SK_TILE_W-1:0] tiles_x;
  output wire [SK_TILE_W-1:0] regions_y;
  output wire [SK_TILE_W-1:0] regions_x;
  output wire [RCNT_W-1:0] region_count;
  output wire [1:0] side_w_log;
  output wire [1:0] side_h_log;
  output wire one_kgroup;
  output wire stream;
  output wire [3:0] chunk_cb;
  output wire [4:0] chunk_big;

  // =========================================================================
  // Descriptor capture
  // =========================================================================
  reg [            1:0] op_reg;
  reg                   relu_reg;
  reg [   SK_DIM_W-1:0] h_reg;
  reg [   SK_DIM_W-1:0] w_reg;
  reg [    SK_CH_W-1:0] c_reg;
  reg [     SK_K_W-1:0] k_reg;
  reg [  SK_ADDR_W-1:0] in_addr_reg;
  reg [  SK_ADDR_W-1:0] out_addr_reg;
  reg [  SK_ADDR_W-1:0] wt_addr_reg;
  reg [  SK_ADDR_W-1:0] par_addr_reg;
  reg [SK_STRIDE_W-1:0] in_ps_reg;
  reg [SK_STRIDE_W-1:0] in_rs_reg;
  reg [SK_STRIDE_W-1:0] out_ps_reg;
  reg [SK_STRIDE_W-1:0] out_rs_reg;
  reg [     STAGES-1:0] pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      op_reg       <= SK_OP_CONV3_PAD0;
      relu_reg     <= 1'b0;
      h_reg        <= {SK_DIM_W{1'b0}};
      w_reg        <= {SK_DIM_W{1'b0}};
      c_reg        <= {SK_CH_W{1'b0}};
      k_reg        <= {SK_K_W{1'b0}};
      in_addr_reg  <= {SK_ADDR_W{1'b0}};
      out_addr_reg <= {SK_ADDR_W{1'b0}};
      wt_addr_reg  <= {SK_ADDR_W{1'b0}};
      par_addr_reg <= {SK_ADDR_W{1'b0}};
      in_ps_reg    <= {SK_STRIDE_W{1'b0}};
      in_rs_reg    <= {SK_STRIDE_W{1'b0}};
      out_ps_reg   <= {SK_STRIDE_W{1'b0}};
      out_rs_reg   <= {SK_STRIDE_W{1'b0}};
    end else if (load) begin
      op_reg       <= desc[SK_DF_OP+:2];
      relu_reg     <= desc[SK_DF_RELU];
      h_reg        <= desc[SK_DF_H+:SK_DIM_W];
      w_reg        <= desc[SK_DF_W+:SK_DIM_W];
      c_reg        <= desc[SK_DF_C+:SK_CH_W];
      k_reg        <= desc[SK_DF_K+:SK_K_W];
      in_addr_reg  <= {desc[SK_DF_IN_HI+:8], desc[SK_DF_IN_LO+:32]};
      out_addr_reg <= {desc[SK_DF_OUT_HI+:8], desc[SK_DF_OUT_LO+:32]};
      wt_addr_reg  <= {desc[SK_DF_WT_HI+:8], desc[SK_DF_WT_LO+:32]};
      par_addr_reg <= {desc[SK_DF_PAR_HI+:8], desc[SK_DF_PAR_LO+:32]};
      in_ps_reg    <= desc[SK_DF_IN_PS+:SK_STRIDE_W];
      in_rs_reg    <= desc[SK_DF_IN_RS+:SK_STRIDE_W];
      out_ps_reg   <= desc[SK_DF_OUT_PS+:SK_STRIDE_W];
      out_rs_reg   <= desc[SK_DF_OUT_RS+:SK_STRIDE_W];
    end
  end

  // One bit per derivation stage; ready when the last stage holds the job.
  // A load drops the stages of an older job, so that a job accepted soon
  // after a stopped one never sees the older job's ready.
  always @(posedge clk) begin
    if (rst | load) begin
      pipe_reg <= {{(STAGES - 1) {1'b0}}, load};
    end else begin
      pipe_reg <= {pipe_reg[STAGES-2:0], 1'b0};
    end
  end

  assign ready = pipe_reg[STAGES-1];

  // =========================================================================
  // Output size and channel blocks
  // =========================================================================
  reg                pad_reg;
  reg                conv1_reg;
  reg [SK_DIM_W-1:0] ho_reg;
  reg [SK_DIM_W-1:0] wo_reg;
  reg [ SK_CB_W-1:0] cb_reg;
  reg [ SK_KB_W-1:0] kb_reg;

  always @(posedge clk) begin
    if (rst) begin
      pad_reg   <= 1'b0;
      conv1_reg <= 1'b0;
      ho_reg    <= {SK_DIM_W{1'b0}};
      wo_reg    <= {SK_DIM_W{1'b0}};
      cb_reg    <= {SK_CB_W{1'b0}};
      kb_reg    <= {SK_KB_W{1'b0}};
    end else begin
      pad_reg   <= (op_reg == SK_OP_CONV3_PAD1);
      conv1_reg <= (op_reg == SK_OP_CONV1);
      ho_reg    <= (op_reg == SK_OP_CONV3_PAD0) ? h_reg - BORDER : h_reg;
      wo_reg    <= (op_reg == SK_OP_CONV3_PAD0) ? w_reg - BORDER : w_reg;
      cb_reg    <= c_reg[SK_CH_W-1:3] + {{(SK_CB_W - 1) {1'b0}}, |c_reg[2:0]};
      kb_reg    <= k_reg[SK_K_W-1:3] + {{(SK_KB_W - 1) {1'b0}}, |k_reg[2:0]};
    end
  end

  // =========================================================================
  // Tiles, k-group size and region shape
  // =========================================================================
  reg [SK_TILE_W-1:0] ty_reg;
  reg [SK_TILE_W-1:0] tx_reg;
  reg [ SK_NKB_W-1:0] nkb_reg;
  reg                 stream_reg;
  reg [SK_BCOL_W-1:0] bank_cols_reg;
  reg [          1:0] w_log_reg;
  reg [          1:0] h_log_reg;

  reg [ SK_NKB_W-1:0] nkb_next;
  reg [          2:0] shape_next;
  reg [SK_BCOL_W-1:0] bank_cols_next;
  reg [          1:0] w_log_next;
  reg [          1:0] h_log_next;

  // A 3x3 tile covers 2 x 2 output pixels and a 1x1 tile 4 x 4
  function automatic [SK_TILE_W-1:0] tiles_of_2;
    input [SK_DIM_W-1:0] size;
    tiles_of_2 = size[SK_DIM_W-1:1] + {{(SK_TILE_W - 1) {1'b0}}, size[0]};
  endfunction

  function automatic [SK_TILE_W-1:0] tiles_of_4;
    input [SK_DIM_W-1:0] size;
    tiles_of_4 = {1'b0, size[SK_DIM_W-1:2]} + {{(SK_TILE_W - 1) {1'b0}}, |size[1:0]};
  endfunction

  // n_kb = max(1, min(8, floor(64 / CB)))
  always @(*) begin
    if (cb_reg <= 9'd8) nkb_next = 4'd8;
    else if (cb_reg == 9'd9) nkb_next = 4'd7;
    else if (cb_reg == 9'd10) nkb_next = 4'd6;
    else if (cb_reg <= 9'd12) nkb_next = 4'd5;
    else if (cb_reg <= 9'd16) nkb_next = 4'd4;
    else if (cb_reg <= 9'd21) nkb_next = 4'd3;
    else if (cb_reg <= 9'd32) nkb_next = 4'd2;
    else nkb_next = 4'd1;
  end

  // Region shape from CB by the bank rule; a 1x1 region of w tiles is 4 w
  // pixels wide without a halo, so its bank columns equal w
  wire [SK_CB_W-1:0] cb_max_8x8 = conv1_reg ? CB1_MAX_8X8[SK_CB_W-1:0] : CB_MAX_8X8[SK_CB_W-1:0];
  wire [SK_CB_W-1:0] cb_max_8x4 = conv1_reg ? CB1_MAX_8X4[SK_CB_W-1:0] : CB_MAX_8X4[SK_CB_W-1:0];
  wire [SK_CB_W-1:0] cb_max_4x4 = conv1_reg ? CB1_MAX_4X4[SK_CB_W-1:0] : CB_MAX_4X4[SK_CB_W-1:0];
  wire [SK_CB_W-1:0] cb_max_4x2 = conv1_reg ? CB1_MAX_4X2[SK_CB_W-1:0] : CB_MAX_4X2[SK_CB_W-1:0];

  always @(*) begin
    if (cb_reg <= cb_max_8x8) shape_next = SK_SHAPE_8X8;
    else if (cb_reg <= cb_max_8x4) shape_next = SK_SHAPE_8X4;
    else if (cb_reg <= cb_max_4x4) shape_next = SK_SHAPE_4X4;
    else if (cb_reg <= cb_max_4x2) shape_next = SK_SHAPE_4X2;
    else shape_next = SK_SHAPE_2X2;
  end

  always @(*) begin
    case (shape_next)
      SK_SHAPE_8X8: begin
        bank_cols_next = conv1_reg ? 4'd8 : 4'd5;
        w_log_next     = 2'd3;
        h_log_next     = 2'd3;
      end
      SK_SHAPE_8X4: begin
        bank_cols_next = conv1_reg ? 4'd8 : 4'd5;
        w_log_next     = 2'd3;
        h_log_next     = 2'd2;
      end
      SK_SHAPE_4X4: begin
        bank_cols_next = conv1_reg ? 4'd4 : 4'd3;
        w_log_next     = 2'd2;
        h_log_next     = 2'd2;
      end
      SK_SHAPE_4X2: begin
        bank_cols_next = conv1_reg ? 4'd4 : 4'd3;
        w_log_next     = 2'd2;
        h_log_next     = 2'd1;
      end
      default: begin
        bank_cols_next = 4'd2;
        w_log_next     = 2'd1;
        h_log_next     = 2'd1;
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      ty_reg        <= {SK_TILE_W{1'b0}};
      tx_reg        <= {SK_TILE_W{1'b0}};
      nkb_reg       <= {SK_NKB_W{1'b0}};
      stream_reg    <= 1'b0;
      bank_cols_reg <= {SK_BCOL_W{1'b0}};
      w_log_reg     <= 2'd0;
      h_log_reg     <= 2'd0;
    end else begin
      ty_reg        <= conv1_reg ? tiles_of_4(ho_reg) : tiles_of_2(ho_reg);
      tx_reg        <= conv1_reg ? tiles_of_4(wo_reg) : tiles_of_2(wo_reg);
      nkb_reg       <= nkb_next;
      stream_reg    <= (cb_reg > SK_CB_HALF[SK_CB_W-1:0]);
      bank_cols_reg <= bank_cols_next;
      w_log_reg     <= w_log_next;
      h_log_reg     <= h_log_next;
    end
  end

  // =========================================================================
  // Region grid
  // =========================================================================
  reg [SK_TILE_W-1:0] ry_reg;
  reg [SK_TILE_W-1:0] rx_reg;
  reg one_kgroup_reg;
  reg [RCNT_W-1:0] region_count_reg;

  // ceil(tiles / side) with a power-of-two side
  wire [SK_TILE_W-1:0] side_h_mask = ~({SK_TILE_W{1'b1}} << h_log_reg);
  wire [SK_TILE_W-1:0] side_w_mask = ~({SK_TILE_W{1'b1}} << w_log_reg);
  wire [SK_TILE_W-1:0] ry_next = (ty_reg >> h_log_reg) +
      {{(SK_TILE_W - 1) {1'b0}}, |(ty_reg & side_h_mask)};
  wire [SK_TILE_W-1:0] rx_next = (tx_reg >> w_log_reg) +
      {{(SK_TILE_W - 1) {1'b0}}, |(tx_reg & side_w_mask)};

  always @(posedge clk) begin
    if (rst) begin
      ry_reg           <= {SK_TILE_W{1'b0}};
      rx_reg           <= {SK_TILE_W{1'b0}};
      one_kgroup_reg   <= 1'b0;
      region_count_reg <= {RCNT_W{1'b0}};
    end else begin
      ry_reg           <= ry_next;
      rx_reg           <= rx_next;
      one_kgroup_reg   <= (kb_reg <= {{(SK_KB_W - SK_NKB_W) {1'b0}}, nkb_reg});
      region_count_reg <= ry_reg * rx_reg;
    end
  end

  // =========================================================================
  // Chunk sizes
  // =========================================================================
  // The ceil(CB / 8) chunks of a pass differ by at most one cb: chunk_big
  // chunks of chunk_cb + 1 cbs come first, then chunks of chunk_cb. Equal
  // chunks let each V fill run under the array work of the chunk before.
  // chunk_cb = floor(CB / n) is the largest m of 1 to 8 with m x n <= CB.
  reg     [                    5:0] chunks_reg;
  reg     [                    3:0] chunk_cb_reg;
  reg     [                    4:0] chunk_used_reg;
  reg     [                    4:0] chunk_big_reg;
  reg     [                    3:0] quotient;
  reg     [                    4:0] quotient_used;
  integer                           n;

  wire    [            SK_CB_W-1:0] chunks_wide = {{(SK_CB_W - 6) {1'b0}}, chunks_reg};
  wire    [SK_CHUNK_CB*SK_CB_W-1:0] multiples;

  genvar m;
  generate
    for (m = 1; m <= SK_CHUNK_CB; m = m + 1) begin : g_multiple
      localparam [3:0] FACTOR = m;
      assign multiples[(m-1)*SK_CB_W+:SK_CB_W] = chunks_wide * FACTOR;
    end
  endgenerate

  always @(*) begin
    quotient      = 4'd1;
    quotient_used = chunks_wide[4:0];
    for (n = 2; n <= SK_CHUNK_CB; n = n + 1) begin
      if (multiples[(n-1)*SK_CB_W+:SK_CB_W] <= cb_reg) begin
        quotient      = n[3:0];
        quotient_used = multiples[(n-1)*SK_CB_W+:5];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      chunks_reg     <= 6'd0;
      chunk_cb_reg   <= 4'd0;
      chunk_used_reg <= 5'd0;
      chunk_big_reg  <= 5'd0;
    end else begin
      chunks_reg     <= cb_reg[SK_CB_W-1:3] + {5'd0, |cb_reg[2:0]};
      chunk_cb_reg   <= quotient;
      chunk_used_reg <= quotient_used;
      chunk_big_reg  <= cb_reg[4:0] - chunk_used_reg;
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign cfg_pad       = pad_reg;
  assign cfg_conv1     = conv1_reg;
  assign cfg_relu      = relu_reg;
  assign cfg_h         = h_reg;
  assign cfg_w         = w_reg;
  assign cfg_ho        = ho_reg;
  assign cfg_wo        = wo_reg;
  assign cfg_c         = c_reg;
  assign cfg_k         = k_reg;
  assign cfg_cb        = cb_reg;
  assign cfg_kb        = kb_reg;
  assign cfg_nkb       = nkb_reg;
  assign cfg_bank_cols = bank_cols_reg;
  assign cfg_in_addr   = in_addr_reg;
  assign cfg_out_addr  = out_addr_reg;
  assign cfg_wt_addr   = wt_addr_reg;
  assign cfg_par_addr  = par_addr_reg;
  assign cfg_in_ps     = in_ps_reg;
  assign cfg_in_rs     = in_rs_reg;
  assign cfg_out_ps    = out_ps_reg;
  assign cfg_out_rs    = out_rs_reg;
  assign tiles_y       = ty_reg;
  assign tiles_x       = tx_reg;
  assign regions_y     = ry_reg;
  assign regions_x     = rx_reg;
  assign region_count  = region_count_reg;
  assign side_w_log    = w_log_reg;
  assign side_h_log    = h_log_reg;
  assign one_kgroup    = one_kgroup_reg;
  assign stream        = stream_reg;
  assign chunk_cb      = chunk_cb_reg;
  assign chunk_big     = chunk_big_reg;

endmodule
