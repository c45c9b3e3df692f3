// ---------------------------------------------------------------------------
// tb_spad_bank.sv : scratchpad bank read-after-write testbench
// ---------------------------------------------------------------------------
module tb_spad_bank;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
  end

  int passed[2];
  int failed[2];
  bit done  [2];

  // Staging shape on one-port halves, accumulator shape on two-port halves,
  // both shallow so that reads often meet the last write
  tb_spad_bank_case #(
      .LANES   (4),
      .LANE_DW (64),
      .TAIL_DW (0),
      .AW      (3),
      .TWO_PORT(0)
  ) u_one_port (
      .clk   (clk),
      .rst   (rst),
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );

  tb_spad_bank_case #(
      .LANES   (9),
      .LANE_DW (32),
      .TAIL_DW (9),
      .AW      (3),
      .TWO_PORT(1)
  ) u_two_port (
      .clk   (clk),
      .rst   (rst),
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );

  initial begin
    wait (done[0] && done[1]);
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0 || passed[0] == 0 || passed[1] == 0)
      $fatal(1, "scratchpad bank test failed");
    $finish;
  end

endmodule
