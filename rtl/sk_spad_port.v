// ---------------------------------------------------------------------------
// sk_spad_port.v : scratchpad read port, half select and decode
// ---------------------------------------------------------------------------
module sk_spad_port #(
    parameter integer LANES = 1,
    parameter integer LANE_DW = 64,
    parameter integer TAIL_DW = 0,
    parameter integer DW = 64,
    parameter integer CW = 72,
    parameter integer NCODE = 1,
    parameter integer AW = 10,
    // Data reads zero after a cycle without a request, instead of holding
    parameter integer ZERO_IDLE = 0,
    // Data is the codeword, for a reader that decodes its own copy
    parameter integer CODE_OUT = 0,
    parameter integer OUT_W = DW
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             req_en,
    input  wire             req_half,
    input  wire [   AW-1:0] req_addr,
    input  wire [ 2*CW-1:0] code,
    // Decode stage, one cycle ahead of the data
    output wire [NCODE-1:0] dec_dbe,
    output wire             dec_half,
    output wire [   AW-1:0] dec_addr,
    output wire [OUT_W-1:0] data,
    output wire [NCODE-1:0] sbe,
    output wire             dbe
);

  // =========================================================================
  // Request stage
  // =========================================================================
  reg          en_d1_reg;
  reg          half_d1_reg;
  reg [AW-1:0] addr_d1_reg;

  always @(posedge clk) begin
    if (rst) en_d1_reg <= 1'b0;
    else en_d1_reg <= req_en;
  end

  always @(posedge clk) begin
    if (req_en) begin
      half_d1_reg <= req_half;
      addr_d1_reg <= req_addr;
    end
  end

  // =========================================================================
  // Decode stage
  // =========================================================================
  wire [   CW-1:0] raw = half_d1_reg ? code[CW+:CW] : code[0+:CW];
  // Corrected data is not used where the port passes the codeword on
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   DW-1:0] fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NCODE-1:0] single;
  wire [NCODE-1:0] double;

  sk_secded_word #(
      .LANES  (LANES),
      .LANE_DW(LANE_DW),
      .TAIL_DW(TAIL_DW),
      .DW     (DW),
      .CW     (CW)
  ) u_dec (
      .code      (raw),
      .data      (fixed),
      .single_err(single),
      .double_err(double)
  );

  assign dec_dbe  = en_d1_reg ? double : {NCODE{1'b0}};
  assign dec_half = half_d1_reg;
  assign dec_addr = addr_d1_reg;

  // =========================================================================
  // Output registers
  // =========================================================================
  reg  [OUT_W-1:0] data_reg;
  reg  [NCODE-1:0] sbe_reg;
  reg              dbe_reg;
  wire [OUT_W-1:0] out_next;

  // The codeword of zero data is zero, so an idle codeword decodes to zero
  generate
    if (CODE_OUT != 0) begin : g_code_out
      assign out_next = raw;
    end else begin : g_data_out
      assign out_next = fixed;
    end

    if (ZERO_IDLE != 0) begin : g_zero_idle
      always @(posedge clk) begin
        if (en_d1_reg) data_reg <= out_next;
        else data_reg <= {OUT_W{1'b0}};
      end
    end else begin : g_hold_idle
      always @(posedge clk) begin
        if (en_d1_reg) data_reg <= out_next;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sbe_reg <= {NCODE{1'b0}};
      dbe_reg <= 1'b0;
    end else begin
      sbe_reg <= en_d1_reg ? single : {NCODE{1'b0}};
      dbe_reg <= |dec_dbe;
    end
  end

  assign data = data_reg;
  assign sbe  = sbe_reg;
  assign dbe  = dbe_reg;

endmodule
