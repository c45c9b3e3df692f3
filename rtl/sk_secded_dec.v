// ---------------------------------------------------------------------------
// sk_secded_dec.v : extended Hamming SECDED decoder and corrector
// ---------------------------------------------------------------------------
module sk_secded_dec #(
    parameter integer DW = 64,
    // Derived from DW, never overridden
    parameter integer CB = (DW <= 4) ? 4 : (DW <= 11) ? 5 : (DW <= 26) ? 6 :
        (DW <= 57) ? 7 : (DW <= 120) ? 8 : (DW <= 247) ? 9 : 10
) (
    input  wire [DW-1:0] data_in,
    input  wire [CB-1:0] check_in,
    output wire [DW-1:0] data_out,
    output wire          single_err,
    output wire          double_err
);

  localparam integer R = CB - 1;

  function [R-1:0] data_position;
    input integer index;
    integer count;
    integer position;
    begin
      data_position = {R{1'b0}};
      count = 0;
      for (position = 3; count <= index; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (count == index) data_position = position[R-1:0];
          count = count + 1;
        end
      end
    end
  endfunction

  // Syndrome and overall parity
  wire [CB-1:0] check_calc;

  sk_secded_enc #(
      .DW(DW)
  ) u_enc (
      .data (data_in),
      .check(check_calc)
  );

  // The overall parity is checked over the received word instead
  wire calc_parity_unused = check_calc[R];

  wire [R-1:0] syndrome = check_calc[R-1:0] ^ check_in[R-1:0];
  wire parity_err = (^data_in) ^ (^check_in);

  // Locate the flipped bit
  wire [DW-1:0] bit_hit;

  genvar i;
  generate
    for (i = 0; i < DW; i = i + 1) begin : g_bit
      localparam [R-1:0] POSITION = data_position(i);
      assign bit_hit[i]  = (syndrome == POSITION);
      assign data_out[i] = data_in[i] ^ (parity_err & bit_hit[i]);
    end
  endgenerate

  wire syndrome_zero = (syndrome == {R{1'b0}});
  wire syndrome_check_bit = ~syndrome_zero & ((syndrome & (syndrome - 1'b1)) == {R{1'b0}});
  wire syndrome_known = syndrome_zero | syndrome_check_bit | (|bit_hit);

  // A parity error whose syndrome points past the codeword is an even number
  // of flips plus one, so it is reported as uncorrectable.
  assign single_err = parity_err & syndrome_known;
  assign double_err = parity_err ? ~syndrome_known : ~syndrome_zero;

endmodule
