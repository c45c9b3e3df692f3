// ---------------------------------------------------------------------------
// sk_fifo_chk.sv : FIFO overflow and underflow assertions
// ---------------------------------------------------------------------------
module sk_fifo_chk #(
    parameter integer DEPTH = 4,
    parameter integer AW = 2,
    parameter integer PW = 1
) (
    input logic          clk,
    input logic          rst,
    input logic          flush,
    input logic          push,
    input logic [PW-1:0] pop,
    input logic [  AW:0] count
);

  a_underflow :
  assert property (@(posedge clk) disable iff (rst || flush) (AW + 1)'(pop) <= count);
  a_overflow :
  assert property (@(posedge clk) disable iff (rst || flush)
      push |-> count - (AW + 1)'(pop) < (AW + 1)'(DEPTH));

endmodule

bind sk_fifo sk_fifo_chk #(
    .DEPTH(DEPTH),
    .AW   (AW),
    .PW   (PW)
) u_fifo_chk (
    .clk  (clk),
    .rst  (rst),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .count(count)
);
