// ---------------------------------------------------------------------------
// tb_secded_word_case.sv : SECDED word decode test of one word shape
// ---------------------------------------------------------------------------
module tb_secded_word_case #(
    parameter int LANES   = 2,
    parameter int LANE_DW = 32,
    parameter int LANE_CB = 7,
    parameter int TAIL_DW = 0,
    parameter int TAIL_CB = 0,
    parameter int WORDS   = 200
) (
    output int passed,
    output int failed,
    output bit done
);

  localparam int LANE_CW = LANE_DW + LANE_CB;
  localparam int NCODE = LANES + ((TAIL_DW > 0) ? 1 : 0);
  localparam int DW = LANES * LANE_DW + TAIL_DW;
  localparam int CW = LANES * LANE_CW + TAIL_DW + TAIL_CB;

  logic [   DW-1:0] data;
  wire  [   CW-1:0] code;
  logic [   CW-1:0] received;
  wire  [   DW-1:0] fixed;
  wire  [NCODE-1:0] single;
  wire  [NCODE-1:0] double;

  // ===========================================================================
  // Encode and decode
  // ===========================================================================
  // The encoder is checked against the reference code in tb_secded_case, so
  // it only builds the stimulus here.
  for (genvar n = 0; n < NCODE; n++) begin : g_code
    localparam int WIDTH = (n < LANES) ? LANE_DW : TAIL_DW;
    localparam int CHECK = (n < LANES) ? LANE_CB : TAIL_CB;

    wire [CHECK-1:0] check;

    sk_secded_enc #(
        .DW(WIDTH)
    ) u_enc (
        .data (data[n*LANE_DW+:WIDTH]),
        .check(check)
    );

    assign code[n*LANE_CW+:WIDTH+CHECK] = {check, data[n*LANE_DW+:WIDTH]};
  end

  sk_secded_word #(
      .LANES  (LANES),
      .LANE_DW(LANE_DW),
      .TAIL_DW(TAIL_DW),
      .DW     (DW),
      .CW     (CW)
  ) dut (
      .code      (received),
      .data      (fixed),
      .single_err(single),
      .double_err(double)
  );

  // ===========================================================================
  // Flips per codeword
  // ===========================================================================
  function automatic int code_lsb(int n);
    return n * LANE_CW;
  endfunction

  function automatic int code_width(int n);
    return (n < LANES) ? LANE_CW : TAIL_DW + TAIL_CB;
  endfunction

  function automatic int data_lsb(int n);
    return n * LANE_DW;
  endfunction

  function automatic int data_width(int n);
    return (n < LANES) ? LANE_DW : TAIL_DW;
  endfunction

  // Each codeword gets 0, 1 or 2 flips. A codeword with one flip or none
  // must decode to its data, and the flags must give the flip count.
  task automatic judge(input int flips[NCODE], input string what);
    bit ok = 1'b1;
    for (int n = 0; n < NCODE; n++) begin
      if (single[n] !== (flips[n] == 1) || double[n] !== (flips[n] == 2)) ok = 1'b0;
      if (flips[n] < 2) begin
        for (int i = 0; i < data_width(n); i++) begin
          if (fixed[data_lsb(n)+i] !== data[data_lsb(n)+i]) ok = 1'b0;
        end
      end
    end
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("FAIL word %0dx%0d+%0d %s: data %h out %h single %b double %b", LANES, LANE_DW,
                 TAIL_DW, what, data, fixed, single, double);
      end
    end
  endtask

  initial begin
    int flips[NCODE];
    int first;
    int second;
    string what;
    passed = 0;
    failed = 0;
    done   = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      for (int i = 0; i < DW; i++) data[i] = (w == 1) ? 1'b1 : (w == 0) ? 1'b0 : 1'($urandom);
      #1;
      received = code;
      foreach (flips[n]) flips[n] = 0;
      #1;
      judge(flips, "clean");

      // Codeword w mod NCODE takes one or two flips, the others 0 to 2
      received = code;
      what = "";
      foreach (flips[n]) begin
        flips[n] = $urandom_range(0, 2);
        if (n == w % NCODE) flips[n] = 1 + (w / NCODE) % 2;
        if (flips[n] > 0) begin
          first  = $urandom_range(0, code_width(n) - 1);
          second = $urandom_range(0, code_width(n) - 2);
          if (second >= first) second++;
          received[code_lsb(n)+first] = ~received[code_lsb(n)+first];
          if (flips[n] == 2) received[code_lsb(n)+second] = ~received[code_lsb(n)+second];
          if (flips[n] == 1) second = -1;
          what = {what, $sformatf(" code %0d bits %0d,%0d", n, first, second)};
        end
      end
      #1;
      judge(flips, what);
    end
    done = 1'b1;
  end

endmodule
