// ---------------------------------------------------------------------------
// sk_ram_1rw.v : single-port RAM wrapper, registered read
// ---------------------------------------------------------------------------
module sk_ram_1rw #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64,
    parameter integer AW = 6
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Read data holds until the next read
  always @(posedge clk) begin
    if (en & we) mem[addr] <= wdata;
    if (en & ~we) rdata_reg <= mem[addr];
  end

  assign rdata = rdata_reg;

endmodule
