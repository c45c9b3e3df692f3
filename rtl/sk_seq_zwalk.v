// ---------------------------------------------------------------------------
// sk_seq_zwalk.v : region search in Z-Morton order
// ---------------------------------------------------------------------------
module sk_seq_zwalk (
    clk,
    rst,
    start,
    tiles_y,
    tiles_x,
    regions_y,
    regions_x,
    region_count,
    side_w_log,
    side_h_log,
    out_valid,
    out_ready,
    out_ty0,
    out_tx0,
    out_th,
    out_tw,
    done
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RC_W = SK_TILE_W - 1;  // region coordinate
  localparam integer CODE_W = 2 * RC_W;
  localparam integer RCNT_W = 2 * SK_TILE_W;
  localparam integer SIDE_W = 4;  // region side in tiles, 1 to 8

  input wire clk;
  input wire rst;
  input wire start;
  input wire [SK_TILE_W-1:0] tiles_y;
  input wire [SK_TILE_W-1:0] tiles_x;
  input wire [SK_TILE_W-1:0] regions_y;
  input wire [SK_TILE_W-1:0] regions_x;
  input wire [RCNT_W-1:0] region_count;
  input wire [1:0] side_w_log;
  input wire [1:0] side_h_log;
  output wire out_valid;
  input wire out_ready;
  output wire [SK_TILE_W-1:0] out_ty0;
  output wire [SK_TILE_W-1:0] out_tx0;
  output wire [SIDE_W-1:0] out_th;
  output wire [SIDE_W-1:0] out_tw;
  output wire done;

  genvar i;

  // =========================================================================
  // Candidate decode
  // =========================================================================
  reg  [CODE_W-1:0] code_reg;
  reg  [RCNT_W-1:0] found_reg;
  reg               out_valid_reg;

  wire [  RC_W-1:0] code_y;
  wire [  RC_W-1:0] code_x;
  wire [  RC_W-1:0] pair_used;
  wire [  RC_W-1:0] lowest_pair;
  wire [CODE_W-1:0] jump_size;

  // Tile x bit 0 is the lowest code bit, then y bit 0, x bit 1 and so on.
  // A candidate outside the grid starts an aligned block of 4^n codes that
  // all lie outside, n being its count of trailing zero bit pairs, so the
  // whole block is skipped at once.
  generate
    for (i = 0; i < RC_W; i = i + 1) begin : g_pair
      assign code_x[i]    = code_reg[2*i];
      assign code_y[i]    = code_reg[2*i+1];
      assign pair_used[i] = code_reg[2*i] | code_reg[2*i+1];
      assign jump_size[2*i]    = lowest_pair[i];
      assign jump_size[2*i+1]  = 1'b0;
    end
  endgenerate

  assign lowest_pair = pair_used & (~pair_used + 1'b1);

  wire in_grid = ({1'b0, code_y} < regions_y) && ({1'b0, code_x} < regions_x);
  wire searching = (found_reg != region_count);
  wire can_load = ~out_valid_reg | out_ready;
  wire take = searching & in_grid & can_load;
  wire jump = searching & ~in_grid;

  // =========================================================================
  // Clipped region
  // =========================================================================
  wire [SK_TILE_W-1:0] ty0 = {1'b0, code_y} << side_h_log;
  wire [SK_TILE_W-1:0] tx0 = {1'b0, code_x} << side_w_log;
  wire [SK_TILE_W-1:0] rows_left = tiles_y - ty0;
  wire [SK_TILE_W-1:0] cols_left = tiles_x - tx0;
  wire [SIDE_W-1:0] side_h = {{(SIDE_W - 1) {1'b0}}, 1'b1} << side_h_log;
  wire [SIDE_W-1:0] side_w = {{(SIDE_W - 1) {1'b0}}, 1'b1} << side_w_log;
  wire [SIDE_W-1:0] th = (rows_left >= {{(SK_TILE_W - SIDE_W) {1'b0}}, side_h}) ?
      side_h : rows_left[SIDE_W-1:0];
  wire [SIDE_W-1:0] tw = (cols_left >= {{(SK_TILE_W - SIDE_W) {1'b0}}, side_w}) ?
      side_w : cols_left[SIDE_W-1:0];

  // =========================================================================
  // Search state and output register
  // =========================================================================
  reg [SK_TILE_W-1:0] ty0_reg;
  reg [SK_TILE_W-1:0] tx0_reg;
  reg [SIDE_W-1:0] th_reg;
  reg [SIDE_W-1:0] tw_reg;

  always @(posedge clk) begin
    if (rst) begin
      code_reg      <= {CODE_W{1'b0}};
      found_reg     <= {RCNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else if (start) begin
      code_reg      <= {CODE_W{1'b0}};
      found_reg     <= {RCNT_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      if (take) begin
        code_reg      <= code_reg + 1'b1;
        found_reg     <= found_reg + 1'b1;
        out_valid_reg <= 1'b1;
      end else begin
        if (jump) code_reg <= code_reg + jump_size;
        if (out_ready) out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      ty0_reg <= ty0;
      tx0_reg <= tx0;
      th_reg  <= th;
      tw_reg  <= tw;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_ty0   = ty0_reg;
  assign out_tx0   = tx0_reg;
  assign out_th    = th_reg;
  assign out_tw    = tw_reg;
  assign done      = ~searching & ~out_valid_reg;

endmodule
