// ---------------------------------------------------------------------------
// fakeregfile_128x64.v : simulation model of the ASAP7 fakeregfile_128x64 macro
// ---------------------------------------------------------------------------
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] mem[0:127];

  // A mask bit of one writes its data bit. The platform files do not give the
  // polarity, so the wrapper ties the mask high and relies on no other value.
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // A read of the word written on the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
