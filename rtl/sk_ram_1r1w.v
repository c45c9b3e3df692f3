// ---------------------------------------------------------------------------
// sk_ram_1r1w.v : one-read one-write RAM wrapper, registered read
// ---------------------------------------------------------------------------
module sk_ram_1r1w #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64,
    parameter integer AW = 6
) (
    input  wire             clk,
    input  wire             wen,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             ren,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // A read of the word written in the same cycle returns the old word
  always @(posedge clk) begin
    if (wen) mem[waddr] <= wdata;
    if (ren) rdata_reg <= mem[raddr];
  end

  assign rdata = rdata_reg;

endmodule
