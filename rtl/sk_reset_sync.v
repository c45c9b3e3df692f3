// ---------------------------------------------------------------------------
// sk_reset_sync.v : reset synchronizer, asynchronous assert
// ---------------------------------------------------------------------------
module sk_reset_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst
);

  reg [1:0] sync_reg;

  // The only asynchronous reset in the design
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_reg <= 2'b11;
    else sync_reg <= {sync_reg[0], 1'b0};
  end

  assign rst = sync_reg[1];

endmodule
