// ---------------------------------------------------------------------------
// sk_dma_mul.v : serial shift-add multiplier for address offsets
// ---------------------------------------------------------------------------
module sk_dma_mul #(
    parameter integer AW = 40,
    parameter integer BW = 13
) (
    input  wire          clk,
    input  wire          rst,
    input  wire          start,
    input  wire [AW-1:0] a,
    input  wire [BW-1:0] b,
    output wire          busy,
    output wire [AW-1:0] product
);

  reg [AW-1:0] acc_reg;
  reg [AW-1:0] a_reg;
  reg [BW-1:0] b_reg;

  // One multiplier bit per cycle, product modulo 2^AW
  always @(posedge clk) begin
    if (rst) begin
      b_reg <= {BW{1'b0}};
    end else if (start) begin
      b_reg <= b;
    end else begin
      b_reg <= b_reg >> 1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      acc_reg <= {AW{1'b0}};
      a_reg   <= a;
    end else if (b_reg != {BW{1'b0}}) begin
      if (b_reg[0]) acc_reg <= acc_reg + a_reg;
      a_reg <= a_reg << 1;
    end
  end

  assign busy    = b_reg != {BW{1'b0}};
  assign product = acc_reg;

endmodule
