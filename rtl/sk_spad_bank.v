// ---------------------------------------------------------------------------
// sk_spad_bank.v : RAM halves with SECDED write encode
// ---------------------------------------------------------------------------
module sk_spad_bank #(
    // A word is LANES codewords of LANE_DW bits and, where TAIL_DW is not
    // zero, one more of TAIL_DW bits. DW and CW are its data and stored widths.
    parameter integer LANES = 1,
    parameter integer LANE_DW = 64,
    parameter integer TAIL_DW = 0,
    parameter integer DW = 64,
    parameter integer CW = 72,
    parameter integer AW = 10,
    parameter integer DEPTH = 1024,
    parameter integer TWO_PORT = 0,
    // One for a single-buffered RAM, which is written and read as half 0
    parameter integer HALVES = 2
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 wr_en,
    input  wire                 wr_half,
    input  wire [       AW-1:0] wr_addr,
    input  wire [       DW-1:0] wr_data,
    input  wire [   HALVES-1:0] rd_en,
    input  wire [HALVES*AW-1:0] rd_addr,
    output wire [HALVES*CW-1:0] rd_code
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

  localparam integer LANE_CW = LANE_DW + check_bits(LANE_DW);
  localparam integer TAIL_CW = (TAIL_DW > 0) ? TAIL_DW + check_bits(TAIL_DW) : 0;

  // =========================================================================
  // Encode
  // =========================================================================
  wire [CW-1:0] wr_code;

  genvar l;
  genvar h;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [LANE_CW-LANE_DW-1:0] check;

      sk_secded_enc #(
          .DW(LANE_DW)
      ) u_enc (
          .data (wr_data[l*LANE_DW+:LANE_DW]),
          .check(check)
      );

      assign wr_code[l*LANE_CW+:LANE_CW] = {check, wr_data[l*LANE_DW+:LANE_DW]};
    end

    if (TAIL_DW > 0) begin : g_tail
      wire [TAIL_CW-TAIL_DW-1:0] check;

      sk_secded_enc #(
          .DW(TAIL_DW)
      ) u_enc (
          .data (wr_data[LANES*LANE_DW+:TAIL_DW]),
          .check(check)
      );

      assign wr_code[LANES*LANE_CW+:TAIL_CW] = {check, wr_data[LANES*LANE_DW+:TAIL_DW]};
    end

    // =======================================================================
    // Halves
    // =======================================================================
    if (TWO_PORT != 0) begin : g_two_port
      reg          wr_valid_reg;
      reg          wr_half_reg;
      reg [AW-1:0] wr_addr_reg;
      reg [CW-1:0] wr_code_reg;

      always @(posedge clk) begin
        if (rst) wr_valid_reg <= 1'b0;
        else wr_valid_reg <= wr_en;
      end

      always @(posedge clk) begin
        if (wr_en) begin
          wr_half_reg <= wr_half;
          wr_addr_reg <= wr_addr;
          wr_code_reg <= wr_code;
        end
      end

      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        localparam [0:0] HALF = h;

        sk_ram_1r1w #(
            .WIDTH(CW),
            .DEPTH(DEPTH),
            .AW   (AW)
        ) u_ram (
            .clk  (clk),
            .wen  (wr_valid_reg & (wr_half_reg == HALF)),
            .waddr(wr_addr_reg),
            .wdata(wr_code_reg),
            .ren  (rd_en[h]),
            .raddr(rd_addr[h*AW+:AW]),
            .rdata(rd_code[h*CW+:CW])
        );
      end
    end else begin : g_one_port
      for (h = 0; h < HALVES; h = h + 1) begin : g_half
        localparam [0:0] HALF = h;

        wire          rd = rd_en[h];
        wire [AW-1:0] raddr = rd_addr[h*AW+:AW];
        wire          wr = wr_en & (wr_half == HALF);
        wire [CW-1:0] ram_rdata;

        // Encoded write waiting for the port. A read takes the port first, so
        // the write stays here until a cycle without a read, and a read of its
        // address is answered from this register.
        reg           pend_valid_reg;
        reg  [AW-1:0] pend_addr_reg;
        reg  [CW-1:0] pend_code_reg;
        reg           hit_reg;

        always @(posedge clk) begin
          if (rst) pend_valid_reg <= 1'b0;
          else if (wr) pend_valid_reg <= 1'b1;
          else if (!rd) pend_valid_reg <= 1'b0;
        end

        always @(posedge clk) begin
          if (wr) begin
            pend_addr_reg <= wr_addr;
            pend_code_reg <= wr_code;
          end
        end

        always @(posedge clk) begin
          if (rst) hit_reg <= 1'b0;
          else hit_reg <= rd & pend_valid_reg & (raddr == pend_addr_reg);
        end

        sk_ram_1rw #(
            .WIDTH(CW),
            .DEPTH(DEPTH),
            .AW   (AW)
        ) u_ram (
            .clk  (clk),
            .en   (rd | pend_valid_reg),
            .we   (~rd),
            .addr (rd ? raddr : pend_addr_reg),
            .wdata(pend_code_reg),
            .rdata(ram_rdata)
        );

        assign rd_code[h*CW+:CW] = hit_reg ? pend_code_reg : ram_rdata;
      end
    end
  endgenerate

endmodule
