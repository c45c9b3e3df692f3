// ---------------------------------------------------------------------------
// sk_secded_word.v : corrected data of one scratchpad word
// ---------------------------------------------------------------------------
module sk_secded_word #(
    // A word is LANES codewords of LANE_DW bits and, where TAIL_DW is not
    // zero, one more of TAIL_DW bits, each stored as {check, data}
    parameter integer LANES = 1,
    parameter integer LANE_DW = 64,
    parameter integer TAIL_DW = 0,
    parameter integer DW = 64,
    parameter integer CW = 72,
    // Derived, never overridden
    parameter integer NCODE = LANES + ((TAIL_DW > 0) ? 1 : 0)
) (
    input  wire [   CW-1:0] code,
    output wire [   DW-1:0] data,
    output wire [NCODE-1:0] single_err,
    output wire [NCODE-1:0] double_err
);

  function integer check_bits;
    input integer width;
    begin
      if (width <= 4) check_bits = 4;
      else if (width <= 11) check_bits = 5;
      else if (width <= 26) check_bits = 6;
      else if (width <= 57) check_bits = 7;
      else if (width <= 120) check_bits = 8;
      else if (width <= 247) check_bits = 9;
      else check_bits = 10;
    end
  endfunction

  localparam integer LANE_CB = check_bits(LANE_DW);
  localparam integer LANE_CW = LANE_DW + LANE_CB;
  localparam integer TAIL_CB = (TAIL_DW > 0) ? check_bits(TAIL_DW) : 0;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      sk_secded_dec #(
          .DW(LANE_DW)
      ) u_dec (
          .data_in   (code[l*LANE_CW+:LANE_DW]),
          .check_in  (code[l*LANE_CW+LANE_DW+:LANE_CB]),
          .data_out  (data[l*LANE_DW+:LANE_DW]),
          .single_err(single_err[l]),
          .double_err(double_err[l])
      );
    end

    if (TAIL_DW > 0) begin : g_tail
      sk_secded_dec #(
          .DW(TAIL_DW)
      ) u_dec (
          .data_in   (code[LANES*LANE_CW+:TAIL_DW]),
          .check_in  (code[LANES*LANE_CW+TAIL_DW+:TAIL_CB]),
          .data_out  (data[LANES*LANE_DW+:TAIL_DW]),
          .single_err(single_err[LANES]),
          .double_err(double_err[LANES])
      );
    end
  endgenerate

endmodule
