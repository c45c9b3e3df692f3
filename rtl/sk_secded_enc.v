// ---------------------------------------------------------------------------
// sk_secded_enc.v : extended Hamming SECDED check bit encoder
// ---------------------------------------------------------------------------
// The codeword is {check, data}. Data bit i sits at the i-th Hamming position
// from 3 up that is not a power of two, check bit j (j < CB - 1) at position
// 2^j, and check bit CB - 1 is the even parity over every other bit.
module sk_secded_enc #(
    parameter integer DW = 64,
    // Derived from DW, never overridden
    parameter integer CB = (DW <= 4) ? 4 : (DW <= 11) ? 5 : (DW <= 26) ? 6 :
        (DW <= 57) ? 7 : (DW <= 120) ? 8 : (DW <= 247) ? 9 : 10
) (
    input  wire [DW-1:0] data,
    output wire [CB-1:0] check
);

  localparam integer R = CB - 1;

  // Column j holds the data bits covered by Hamming check bit j
  function [R*DW-1:0] cover_masks;
    input integer width;
    integer index;
    integer bit_index;
    integer position;
    begin
      cover_masks = {R * DW{1'b0}};
      position = 3;
      for (index = 0; index < width; index = index + 1) begin
        while ((position & (position - 1)) == 0) position = position + 1;
        for (bit_index = 0; bit_index < R; bit_index = bit_index + 1) begin
          cover_masks[bit_index*DW+index] = position[bit_index];
        end
        position = position + 1;
      end
    end
  endfunction

  localparam [R*DW-1:0] MASKS = cover_masks(DW);

  wire [R-1:0] hamming;

  genvar j;
  generate
    for (j = 0; j < R; j = j + 1) begin : g_check
      assign hamming[j] = ^(data & MASKS[j*DW+:DW]);
    end
  endgenerate

  assign check = {(^data) ^ (^hamming), hamming};

endmodule
