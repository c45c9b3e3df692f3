// ---------------------------------------------------------------------------
// sk_fifo.v : small register FIFO with multi-entry peek
// ---------------------------------------------------------------------------
module sk_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer AW = 2,
    parameter integer PEEK = 1,
    parameter integer PW = 1
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  flush,
    input  wire                  push,
    input  wire [     WIDTH-1:0] push_data,
    input  wire [        PW-1:0] pop,
    output wire [PEEK*WIDTH-1:0] peek_data,
    output wire [          AW:0] count
);

  reg  [DEPTH*WIDTH-1:0] mem_reg;
  reg  [         AW-1:0] wr_ptr_reg;
  reg  [         AW-1:0] rd_ptr_reg;
  reg  [           AW:0] count_reg;

  wire [           AW:0] pop_count = {{(AW + 1 - PW) {1'b0}}, pop};

  // Pointers and fill level
  always @(posedge clk) begin
    if (rst || flush) begin
      wr_ptr_reg <= {AW{1'b0}};
      rd_ptr_reg <= {AW{1'b0}};
      count_reg  <= {(AW + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      rd_ptr_reg <= rd_ptr_reg + pop_count[AW-1:0];
      count_reg  <= count_reg + {{AW{1'b0}}, push} - pop_count;
    end
  end

  // Storage
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      always @(posedge clk) begin
        if (push && wr_ptr_reg == i[AW-1:0]) mem_reg[i*WIDTH+:WIDTH] <= push_data;
      end
    end

    for (i = 0; i < PEEK; i = i + 1) begin : g_peek
      wire [AW-1:0] index = rd_ptr_reg + i[AW-1:0];
      assign peek_data[i*WIDTH+:WIDTH] = mem_reg[index*WIDTH+:WIDTH];
    end
  endgenerate

  assign count = count_reg;

endmodule
