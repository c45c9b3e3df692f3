// ---------------------------------------------------------------------------
// sk_pe.v : weight-stationary processing element
// ---------------------------------------------------------------------------
module sk_pe (
    clk,
    rst,
    v_in,
    v_valid_in,
    v_swap_in,
    w_load,
    w_data,
    psum_in,
    v_out,
    v_valid_out,
    v_swap_out,
    psum_out
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter integer WEIGHT_W = SK_U_W;

  localparam integer PROD_W = SK_V_W + WEIGHT_W;

  input wire clk;
  input wire rst;
  input wire [SK_VE_W-1:0] v_in;
  input wire v_valid_in;
  input wire v_swap_in;
  input wire w_load;
  input wire [WEIGHT_W-1:0] w_data;
  input wire [SK_ACC_W-1:0] psum_in;
  output wire [SK_VE_W-1:0] v_out;
  output wire v_valid_out;
  output wire v_swap_out;
  output wire [SK_ACC_W-1:0] psum_out;

  // ===========================================================================
  // V and its tags along the row
  // ===========================================================================
  reg [SK_VE_W-1:0] v_reg;
  reg               v_valid_reg;
  reg               v_swap_reg;

  always @(posedge clk) begin
    v_reg <= v_in;
  end

  always @(posedge clk) begin
    if (rst) begin
      v_valid_reg <= 1'b0;
      v_swap_reg  <= 1'b0;
    end else begin
      v_valid_reg <= v_valid_in;
      v_swap_reg  <= v_swap_in;
    end
  end

  // ===========================================================================
  // Shadow and active weights
  // ===========================================================================
  // The active weight changes on the edge that brings in the first V of a
  // block, so that V and the weight it belongs to meet in the multiply.
  reg [WEIGHT_W-1:0] w_shadow_reg;
  reg [WEIGHT_W-1:0] w_active_reg;

  always @(posedge clk) begin
    if (w_load) begin
      w_shadow_reg <= w_data;
    end
    if (v_swap_in) begin
      w_active_reg <= w_shadow_reg;
    end
  end

  // ===========================================================================
  // Multiply
  // ===========================================================================
  reg  [PROD_W-1:0] prod_reg;
  wire [PROD_W-1:0] prod_next;

  assign prod_next = $signed(v_reg[SK_V_W-1:0]) * $signed(w_active_reg);

  always @(posedge clk) begin
    prod_reg <= prod_next;
  end

  // ===========================================================================
  // Accumulate down the column
  // ===========================================================================
  reg  [SK_ACC_W-1:0] psum_reg;
  wire [SK_ACC_W-1:0] prod_ext;

  assign prod_ext = {{(SK_ACC_W - PROD_W) {prod_reg[PROD_W-1]}}, prod_reg};

  always @(posedge clk) begin
    psum_reg <= psum_in + prod_ext;
  end

  assign v_out       = v_reg;
  assign v_valid_out = v_valid_reg;
  assign v_swap_out  = v_swap_reg;
  assign psum_out    = psum_reg;

endmodule
