// ---------------------------------------------------------------------------
// sk_ram_1rw.v : single-port RAM wrapper, registered read
// ---------------------------------------------------------------------------
module sk_ram_1rw #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64,
    parameter integer AW = 6
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef SK_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 macro tiling
  // ===========================================================================
  // Arrays up to FLOP_MAX_BITS stay flops. Larger ones are tiled from
  // fakeram7_256x32 when deeper than 64 words, else from the 64-word macro
  // whose width wastes the fewest bits.
  localparam integer FLOP_MAX_BITS = 4096;

  localparam integer KIND_FLOPS = 0;
  localparam integer KIND_256X32 = 1;
  localparam integer KIND_64X21 = 2;
  localparam integer KIND_64X25 = 3;
  localparam integer KIND_64X28 = 4;

  function integer padded;
    input integer width;
    input integer step;
    begin
      padded = ((width + step - 1) / step) * step;
    end
  endfunction

  function integer macro_kind;
    input integer width;
    input integer depth;
    begin
      if (width * depth <= FLOP_MAX_BITS) macro_kind = KIND_FLOPS;
      else if (depth > 64) macro_kind = KIND_256X32;
      else if (padded(width, 21) <= padded(width, 25) && padded(width, 21) <= padded(width, 28))
        macro_kind = KIND_64X21;
      else if (padded(width, 25) <= padded(width, 28)) macro_kind = KIND_64X25;
      else macro_kind = KIND_64X28;
    end
  endfunction

  localparam integer KIND = macro_kind(WIDTH, DEPTH);
  localparam integer MACRO_W = (KIND == KIND_256X32) ? 32 :
                               (KIND == KIND_64X21) ? 21 :
                               (KIND == KIND_64X25) ? 25 : 28;
  localparam integer MACRO_AW = (KIND == KIND_256X32) ? 8 : 6;
  localparam integer MACRO_D = 1 << MACRO_AW;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer ROW_W = (AW > MACRO_AW) ? AW - MACRO_AW : 1;
  localparam integer PAD_W = COLS * MACRO_W;

  genvar r;
  genvar c;
  generate
    if (KIND == KIND_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en & we) mem[addr] <= wdata;
        if (en & ~we) rdata_reg <= mem[addr];
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [MACRO_AW-1:0] macro_addr;
      wire [   ROW_W-1:0] row;
      wire [   PAD_W-1:0] wdata_pad;
      wire [   PAD_W-1:0] row_rdata    [0:ROWS-1];
      wire [   PAD_W-1:0] rdata_pad;
      reg  [   ROW_W-1:0] row_read_reg;

      // Address split
      if (AW >= MACRO_AW) begin : g_addr
        assign macro_addr = addr[MACRO_AW-1:0];
      end else begin : g_addr_short
        assign macro_addr = {{(MACRO_AW - AW) {1'b0}}, addr};
      end

      if (AW > MACRO_AW) begin : g_row
        assign row = addr[AW-1:MACRO_AW];
      end else begin : g_one_row
        assign row = 1'b0;
      end

      // Width padding
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // Row of the last read, for the output select
      always @(posedge clk) begin
        if (en & ~we) row_read_reg <= row;
      end

      // Tiles
      for (r = 0; r < ROWS; r = r + 1) begin : g_row_tile
        localparam [ROW_W-1:0] ROW_INDEX = r;

        wire row_en = en & (row == ROW_INDEX);

        for (c = 0; c < COLS; c = c + 1) begin : g_col_tile
          if (KIND == KIND_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else if (KIND == KIND_64X21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else if (KIND == KIND_64X25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
                .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      // Output select
      if (ROWS > 1) begin : g_select
        assign rdata_pad = row_rdata[row_read_reg];
      end else begin : g_single
        wire unused_row_read = &{1'b0, row_read_reg};
        assign rdata_pad = row_rdata[0];
      end

      if (PAD_W > WIDTH) begin : g_unpad
        wire unused_pad = &{1'b0, rdata_pad[PAD_W-1:WIDTH]};
      end

      assign rdata = rdata_pad[WIDTH-1:0];
    end
  endgenerate

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // Read data holds until the next read
  always @(posedge clk) begin
    if (en & we) mem[addr] <= wdata;
    if (en & ~we) rdata_reg <= mem[addr];
  end

  assign rdata = rdata_reg;

`endif

endmodule
