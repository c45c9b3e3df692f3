// ---------------------------------------------------------------------------
// tb_secded.sv : SECDED encoder and decoder self-checking testbench
// ---------------------------------------------------------------------------

module tb_secded;

  localparam int CASES = 8;

  int passed[CASES];
  int failed[CASES];
  bit done  [CASES];

  // Check bit counts: r + 1 with 2^r >= DW + r + 1
  tb_secded_case #(
      .DW(9),
      .CB(5),
      .WORDS(64),
      .EXHAUSTIVE(1'b1)
  ) u_w9 (
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );
  tb_secded_case #(
      .DW(32),
      .CB(7),
      .WORDS(12),
      .EXHAUSTIVE(1'b1)
  ) u_w32 (
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );
  tb_secded_case #(
      .DW(64),
      .CB(8),
      .WORDS(16),
      .EXHAUSTIVE(1'b0),
      .RANDOM_PAIRS(400)
  ) u_w64 (
      .passed(passed[2]),
      .failed(failed[2]),
      .done  (done[2])
  );
  tb_secded_case #(
      .DW(70),
      .CB(8),
      .WORDS(16),
      .EXHAUSTIVE(1'b0),
      .RANDOM_PAIRS(400)
  ) u_w70 (
      .passed(passed[3]),
      .failed(failed[3]),
      .done  (done[3])
  );
  tb_secded_case #(
      .DW(96),
      .CB(8),
      .WORDS(16),
      .EXHAUSTIVE(1'b0),
      .RANDOM_PAIRS(400)
  ) u_w96 (
      .passed(passed[4]),
      .failed(failed[4]),
      .done  (done[4])
  );

  // Word shapes of the activation, weight and accumulator RAMs
  tb_secded_word_case #(
      .LANES  (1),
      .LANE_DW(64),
      .LANE_CB(8)
  ) u_act_word (
      .passed(passed[5]),
      .failed(failed[5]),
      .done  (done[5])
  );
  tb_secded_word_case #(
      .LANES  (9),
      .LANE_DW(64),
      .LANE_CB(8)
  ) u_wt_word (
      .passed(passed[6]),
      .failed(failed[6]),
      .done  (done[6])
  );
  tb_secded_word_case #(
      .LANES  (9),
      .LANE_DW(32),
      .LANE_CB(7),
      .TAIL_DW(9),
      .TAIL_CB(5)
  ) u_acc_word (
      .passed(passed[7]),
      .failed(failed[7]),
      .done  (done[7])
  );

  initial begin
    int total_passed;
    int total_failed;
    foreach (done[i]) wait (done[i]);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < CASES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) $fatal(1, "SECDED test failed");
    $finish;
  end

endmodule
