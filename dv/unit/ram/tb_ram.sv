// ---------------------------------------------------------------------------
// tb_ram.sv : RAM wrapper testbench over the scratchpad shapes
// ---------------------------------------------------------------------------
module tb_ram;

  localparam int CASES = 14;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int passed[CASES];
  int failed[CASES];
  bit done  [CASES];

  // Shapes of the scratchpad RAMs, plus shapes that reach the macros no
  // scratchpad RAM uses today and depths that leave a row partly empty
  tb_ram_case #(
      .WIDTH(72),
      .DEPTH(1024),
      .AW(10),
      .TWO_PORT(0)
  ) u_act (
      .clk(clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .done(done[0])
  );
  tb_ram_case #(
      .WIDTH(104),
      .DEPTH(64),
      .AW(6),
      .TWO_PORT(0)
  ) u_vb (
      .clk(clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .done(done[1])
  );
  tb_ram_case #(
      .WIDTH(104),
      .DEPTH(32),
      .AW(5),
      .TWO_PORT(0)
  ) u_vb_sparse (
      .clk(clk),
      .passed(passed[2]),
      .failed(failed[2]),
      .done(done[2])
  );
  tb_ram_case #(
      .WIDTH(208),
      .DEPTH(32),
      .AW(5),
      .TWO_PORT(0)
  ) u_vb_pair (
      .clk(clk),
      .passed(passed[3]),
      .failed(failed[3]),
      .done(done[3])
  );
  tb_ram_case #(
      .WIDTH(288),
      .DEPTH(256),
      .AW(8),
      .TWO_PORT(0)
  ) u_stg (
      .clk(clk),
      .passed(passed[4]),
      .failed(failed[4]),
      .done(done[4])
  );
  tb_ram_case #(
      .WIDTH(624),
      .DEPTH(8),
      .AW(3),
      .TWO_PORT(0)
  ) u_par (
      .clk(clk),
      .passed(passed[5]),
      .failed(failed[5]),
      .done(done[5])
  );
  tb_ram_case #(
      .WIDTH(648),
      .DEPTH(512),
      .AW(9),
      .TWO_PORT(0)
  ) u_wt (
      .clk(clk),
      .passed(passed[6]),
      .failed(failed[6]),
      .done(done[6])
  );
  tb_ram_case #(
      .WIDTH(208),
      .DEPTH(256),
      .AW(8),
      .TWO_PORT(0)
  ) u_wb (
      .clk(clk),
      .passed(passed[7]),
      .failed(failed[7]),
      .done(done[7])
  );
  tb_ram_case #(
      .WIDTH(18),
      .DEPTH(64),
      .AW(6),
      .TWO_PORT(0)
  ) u_bl (
      .clk(clk),
      .passed(passed[8]),
      .failed(failed[8]),
      .done(done[8])
  );
  tb_ram_case #(
      .WIDTH(40),
      .DEPTH(2048),
      .AW(11),
      .TWO_PORT(0)
  ) u_2048 (
      .clk(clk),
      .passed(passed[9]),
      .failed(failed[9]),
      .done(done[9])
  );
  tb_ram_case #(
      .WIDTH(70),
      .DEPTH(200),
      .AW(8),
      .TWO_PORT(0)
  ) u_128 (
      .clk(clk),
      .passed(passed[10]),
      .failed(failed[10]),
      .done(done[10])
  );
  tb_ram_case #(
      .WIDTH(365),
      .DEPTH(64),
      .AW(6),
      .TWO_PORT(1)
  ) u_acc (
      .clk(clk),
      .passed(passed[11]),
      .failed(failed[11]),
      .done(done[11])
  );
  tb_ram_case #(
      .WIDTH(100),
      .DEPTH(48),
      .AW(6),
      .TWO_PORT(1)
  ) u_rf32 (
      .clk(clk),
      .passed(passed[12]),
      .failed(failed[12]),
      .done(done[12])
  );
  tb_ram_case #(
      .WIDTH(64),
      .DEPTH(200),
      .AW(8),
      .TWO_PORT(1)
  ) u_rf128 (
      .clk(clk),
      .passed(passed[13]),
      .failed(failed[13]),
      .done(done[13])
  );

  initial begin
    int total_passed;
    int total_failed;
    int idle_cases;
    for (int i = 0; i < CASES; i++) wait (done[i]);
    total_passed = 0;
    total_failed = 0;
    idle_cases   = 0;
    for (int i = 0; i < CASES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
      if (passed[i] == 0) idle_cases++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || idle_cases != 0) $fatal(1, "RAM wrapper test failed");
    $finish;
  end

endmodule
