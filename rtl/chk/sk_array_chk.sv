// ---------------------------------------------------------------------------
// sk_array_chk.sv : shadow weight load window assertions
// ---------------------------------------------------------------------------
module sk_array_chk (
    clk,
    rst,
    pe_load,
    pe_swap
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter int SPARSE = 0;

  localparam int PES = SK_NROW * SK_NLANE;

  input logic clk;
  input logic rst;
  input logic [PES-1:0] pe_load;
  input logic [PES-1:0] pe_swap;

  // ===========================================================================
  // Shadow row state per PE
  // ===========================================================================
  // A shadow row is fresh from its load until the swap that makes it active.
  // A load in the cycle of a swap belongs to the next block.
  logic [PES-1:0] fresh;

  always_ff @(posedge clk) begin
    if (rst) begin
      fresh <= '0;
    end else begin
      fresh <= pe_load | (fresh & ~pe_swap);
    end
  end

  // ===========================================================================
  // Load window
  // ===========================================================================
  // Sparse build only. The dense issue may leave rows in the shadow at a
  // rewind and reload them, and its fault tests move swaps on purpose.
  generate
    if (SPARSE != 0) begin : g_window
      a_swap_fresh :
      assert property (@(posedge clk) disable iff (rst) (pe_swap & ~fresh) == '0);

      a_load_window :
      assert property (@(posedge clk) disable iff (rst) (pe_load & ~pe_swap & fresh) == '0);

      c_load_at_swap :
      cover property (@(posedge clk) disable iff (rst) (pe_load & pe_swap) != '0);
    end
  endgenerate

endmodule

bind sk_array sk_array_chk #(
    .SPARSE(SPARSE)
) u_array_chk (
    .clk    (clk),
    .rst    (rst),
    .pe_load(pe_load),
    .pe_swap(pe_swap)
);
