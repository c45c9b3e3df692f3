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
  // Arrays up to FLOP_MAX_BITS stay flops. A larger array takes the deepest
  // fakeram7 depth that does not exceed its own (64 words when it is
  // shallower), and its word is split into columns of at most two macro
  // widths of that depth, chosen for the fewest padding bits and then the
  // fewest macros.
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer KINDS_MAX = 4;

  localparam integer FIELD_MAIN_W = 0;
  localparam integer FIELD_MAIN_N = 1;
  localparam integer FIELD_TAIL_W = 2;
  localparam integer FIELD_TAIL_N = 3;

  function integer macro_aw;
    input integer depth;
    begin
      if (depth >= 2048) macro_aw = 11;
      else if (depth >= 256) macro_aw = 8;
      else if (depth >= 128) macro_aw = 7;
      else macro_aw = 6;
    end
  endfunction

  // Macro widths of one depth, zero past the last
  function integer macro_width;
    input integer aw;
    input integer index;
    begin
      macro_width = 0;
      if (aw == 11) begin
        if (index == 0) macro_width = 39;
      end else if (aw == 8) begin
        if (index == 0) macro_width = 32;
        else if (index == 1) macro_width = 34;
        else if (index == 2) macro_width = 256;
      end else if (aw == 7) begin
        if (index == 0) macro_width = 64;
      end else begin
        if (index == 0) macro_width = 21;
        else if (index == 1) macro_width = 25;
        else if (index == 2) macro_width = 28;
        else if (index == 3) macro_width = 256;
      end
    end
  endfunction

  // Column split of the word
  function integer tiling;
    input integer width;
    input integer aw;
    input integer field;
    integer i;
    integer j;
    integer main_w;
    integer main_n;
    integer tail_w;
    integer tail_n;
    integer pad;
    integer best_pad;
    integer best_n;
    begin
      tiling   = 0;
      best_pad = 0;
      best_n   = 0;
      for (i = 0; i < KINDS_MAX; i = i + 1) begin
        for (j = 0; j < KINDS_MAX; j = j + 1) begin
          main_w = macro_width(aw, i);
          tail_w = macro_width(aw, j);
          if (main_w > 0 && tail_w > 0) begin
            for (main_n = 1; main_n <= (width + main_w - 1) / main_w; main_n = main_n + 1) begin
              if (width > main_n * main_w) tail_n = (width - main_n * main_w + tail_w - 1) / tail_w;
              else tail_n = 0;
              pad = main_n * main_w + tail_n * tail_w;
              if (best_n == 0 || pad < best_pad || (pad == best_pad && main_n + tail_n < best_n)) begin
                best_pad = pad;
                best_n   = main_n + tail_n;
                if (field == FIELD_MAIN_W) tiling = main_w;
                else if (field == FIELD_MAIN_N) tiling = main_n;
                else if (field == FIELD_TAIL_W) tiling = tail_w;
                else tiling = tail_n;
              end
            end
          end
        end
      end
    end
  endfunction

  localparam integer MACRO_AW = macro_aw(DEPTH);
  localparam integer MACRO_D = 1 << MACRO_AW;
  localparam integer MAIN_W = tiling(WIDTH, MACRO_AW, FIELD_MAIN_W);
  localparam integer MAIN_N = tiling(WIDTH, MACRO_AW, FIELD_MAIN_N);
  localparam integer TAIL_W = tiling(WIDTH, MACRO_AW, FIELD_TAIL_W);
  localparam integer TAIL_N = tiling(WIDTH, MACRO_AW, FIELD_TAIL_N);
  localparam integer COLS = MAIN_N + TAIL_N;
  localparam integer ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam integer ROW_W = (AW > MACRO_AW) ? AW - MACRO_AW : 1;
  localparam integer PAD_W = MAIN_N * MAIN_W + TAIL_N * TAIL_W;

  genvar r;
  genvar c;
  generate
    if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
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
          localparam integer COL_W = (c < MAIN_N) ? MAIN_W : TAIL_W;
          localparam integer COL_LSB = (c < MAIN_N) ? c * MAIN_W : MAIN_N * MAIN_W + (c - MAIN_N) * TAIL_W;

          if (MACRO_AW == 11) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (MACRO_AW == 8 && COL_W == 32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (MACRO_AW == 8 && COL_W == 34) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (MACRO_AW == 8) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (MACRO_AW == 7) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (COL_W == 21) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (COL_W == 25) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else if (COL_W == 28) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
            );
          end else begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[COL_LSB+:COL_W]),
                .rd_out (row_rdata[r][COL_LSB+:COL_W])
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
