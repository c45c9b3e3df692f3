// ---------------------------------------------------------------------------
// tb_secded_case.sv : SECDED test of one data width
// ---------------------------------------------------------------------------

module tb_secded_case #(
    parameter int DW = 32,
    parameter int CB = 7,
    parameter int WORDS = 8,
    parameter bit EXHAUSTIVE = 1'b1,
    parameter int RANDOM_PAIRS = 0
) (
    output int passed,
    output int failed,
    output bit done
);

  localparam int N = DW + CB;
  localparam int R = CB - 1;

  logic [DW-1:0] enc_data;
  logic [CB-1:0] enc_check;
  logic [DW-1:0] dec_data_in;
  logic [CB-1:0] dec_check_in;
  logic [DW-1:0] dec_data_out;
  logic          dec_single;
  logic          dec_double;

  sk_secded_enc #(
      .DW(DW)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  sk_secded_dec #(
      .DW(DW)
  ) u_dec (
      .data_in   (dec_data_in),
      .check_in  (dec_check_in),
      .data_out  (dec_data_out),
      .single_err(dec_single),
      .double_err(dec_double)
  );

  // Reference check bits, built from Hamming positions 1 to DW + R
  function automatic logic [CB-1:0] reference_check(input logic [DW-1:0] data);
    logic [CB-1:0] check;
    int position;
    int index;
    check = '0;
    index = 0;
    for (position = 1; index < DW; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          for (int j = 0; j < R; j++) if (position[j]) check[j] ^= 1'b1;
        end
        index++;
      end
    end
    check[R] = ^{data, check[R-1:0]};
    return check;
  endfunction

  function automatic logic [DW-1:0] random_word();
    logic [DW-1:0] word;
    word = '0;
    for (int i = 0; i < DW; i += 32) word = (word << 32) | DW'($urandom());
    return word;
  endfunction

  task automatic judge(input logic [DW-1:0] data, input int flips, input string what);
    logic ok;
    case (flips)
      0: ok = (dec_data_out == data) && !dec_single && !dec_double;
      1: ok = (dec_data_out == data) && dec_single && !dec_double;
      default: ok = !dec_single && dec_double;
    endcase
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 10)
        $display(
            "FAIL DW=%0d %s data=%h out=%h single=%b double=%b",
            DW,
            what,
            data,
            dec_data_out,
            dec_single,
            dec_double
        );
    end
  endtask

  task automatic decode_flipped(input logic [N-1:0] code, input int first, input int second);
    logic [N-1:0] flipped;
    flipped = code;
    if (first >= 0) flipped[first] = ~flipped[first];
    if (second >= 0) flipped[second] = ~flipped[second];
    {dec_check_in, dec_data_in} = flipped;
    #1;
  endtask

  initial begin
    logic [DW-1:0] data;
    logic [N-1:0] code;
    int first;
    int second;
    passed = 0;
    failed = 0;
    done   = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      case (w)
        0: data = '0;
        1: data = '1;
        default: data = random_word();
      endcase
      enc_data = data;
      #1;
      code = {enc_check, data};

      // Check bits against the reference
      if (enc_check == reference_check(data)) passed++;
      else begin
        failed++;
        $display("FAIL DW=%0d check bits %h, reference %h", DW, enc_check, reference_check(data));
      end

      // Clean word
      decode_flipped(code, -1, -1);
      judge(data, 0, "clean");

      // Every single flip
      for (first = 0; first < N; first++) begin
        decode_flipped(code, first, -1);
        judge(data, 1, $sformatf("flip %0d", first));
      end

      // Double flips
      if (EXHAUSTIVE) begin
        for (first = 0; first < N; first++)
        for (second = first + 1; second < N; second++) begin
          decode_flipped(code, first, second);
          judge(data, 2, $sformatf("flip %0d,%0d", first, second));
        end
      end else begin
        for (int p = 0; p < RANDOM_PAIRS; p++) begin
          first  = $urandom_range(N - 1);
          second = $urandom_range(N - 2);
          if (second >= first) second++;
          decode_flipped(code, first, second);
          judge(data, 2, $sformatf("flip %0d,%0d", first, second));
        end
      end
    end
    done = 1'b1;
  end

endmodule
