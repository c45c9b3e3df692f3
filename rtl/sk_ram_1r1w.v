// ---------------------------------------------------------------------------
// sk_ram_1r1w.v : one-read one-write RAM wrapper, registered read
// ---------------------------------------------------------------------------
module sk_ram_1r1w #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 64,
    parameter integer AW = 6
) (
    input  wire             clk,
    input  wire             wen,
    input  wire [   AW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             ren,
    input  wire [   AW-1:0] raddr,
    output wire [WIDTH-1:0] rdata
);

`ifdef SK_ASAP7_MACROS

  // ===========================================================================
  // ASAP7 macro tiling
  // ===========================================================================
  // Arrays up to FLOP_MAX_BITS stay flops. A larger array is tiled from the
  // deepest fakeregfile that does not exceed its depth (32 words when it is
  // shallower). Both macro clocks run on clk.
  localparam integer FLOP_MAX_BITS = 4096;

  function integer macro_aw;
    input integer depth;
    begin
      if (depth >= 128) macro_aw = 7;
      else if (depth >= 64) macro_aw = 6;
      else macro_aw = 5;
    end
  endfunction

  localparam integer MACRO_AW = macro_aw(DEPTH);
  localparam integer MACRO_W = (MACRO_AW == 5) ? 46 : 64;
  localparam integer MACRO_D = 1 << MACRO_AW;
  localparam integer COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer ROW_W = (AW > MACRO_AW) ? AW - MACRO_AW : 1;
  localparam integer PAD_W = COLS * MACRO_W;

  genvar r;
  genvar c;
  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (wen) mem[waddr] <= wdata;
        if (ren) rdata_reg <= mem[raddr];
      end

      assign rdata = rdata_reg;
    end else begin : g_macro
      wire [MACRO_AW-1:0] macro_waddr;
      wire [MACRO_AW-1:0] macro_raddr;
      wire [   ROW_W-1:0] wrow;
      wire [   ROW_W-1:0] rrow;
      wire [   PAD_W-1:0] wdata_pad;
      wire [   PAD_W-1:0] row_rdata    [0:ROWS-1];
      wire [   PAD_W-1:0] rdata_pad;
      reg  [   ROW_W-1:0] row_read_reg;

      // Address split
      if (AW >= MACRO_AW) begin : g_addr
        assign macro_waddr = waddr[MACRO_AW-1:0];
        assign macro_raddr = raddr[MACRO_AW-1:0];
      end else begin : g_addr_short
        assign macro_waddr = {{(MACRO_AW - AW) {1'b0}}, waddr};
        assign macro_raddr = {{(MACRO_AW - AW) {1'b0}}, raddr};
      end

      if (AW > MACRO_AW) begin : g_row
        assign wrow = waddr[AW-1:MACRO_AW];
        assign rrow = raddr[AW-1:MACRO_AW];
      end else begin : g_one_row
        assign wrow = 1'b0;
        assign rrow = 1'b0;
      end

      // Width padding
      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // Row of the last read, for the output select
      always @(posedge clk) begin
        if (ren) row_read_reg <= rrow;
      end

      // Tiles
      for (r = 0; r < ROWS; r = r + 1) begin : g_row_tile
        localparam [ROW_W-1:0] ROW_INDEX = r;

        wire row_wen = wen & (wrow == ROW_INDEX);
        wire row_ren = ren & (rrow == ROW_INDEX);

        for (c = 0; c < COLS; c = c + 1) begin : g_col_tile
          if (MACRO_AW == 7) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_AW == 6) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (row_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_pad[c*MACRO_W+:MACRO_W]),
                .wmask_in ({MACRO_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (row_ren),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_W+:MACRO_W])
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

  // A read of the word written in the same cycle returns the old word
  always @(posedge clk) begin
    if (wen) mem[waddr] <= wdata;
    if (ren) rdata_reg <= mem[raddr];
  end

  assign rdata = rdata_reg;

`endif

endmodule
