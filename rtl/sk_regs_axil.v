// ---------------------------------------------------------------------------
// sk_regs_axil.v : AXI4-Lite subordinate for the register file
// ---------------------------------------------------------------------------
module sk_regs_axil (
    clk,
    rst,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    wr_valid,
    wr_addr,
    wr_data,
    wr_strb,
    rd_addr,
    rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_AW = SK_AXIL_AW - 2;
  localparam integer STRB_W = SK_AXIL_DW / 8;

  input wire clk;
  input wire rst;

  input wire [SK_AXIL_AW-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [SK_AXIL_DW-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [SK_AXIL_AW-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [SK_AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Register file side
  output wire wr_valid;
  output wire [WORD_AW-1:0] wr_addr;
  output wire [SK_AXIL_DW-1:0] wr_data;
  output wire [STRB_W-1:0] wr_strb;
  output wire [WORD_AW-1:0] rd_addr;
  input wire [SK_AXIL_DW-1:0] rd_data;

  // =========================================================================
  // Write channel
  // =========================================================================
  reg                   aw_held_reg;
  reg  [   WORD_AW-1:0] aw_addr_reg;
  reg                   w_held_reg;
  reg  [SK_AXIL_DW-1:0] w_data_reg;
  reg  [    STRB_W-1:0] w_strb_reg;
  reg                   b_valid_reg;

  wire                  aw_take = s_axil_awvalid & ~aw_held_reg & ~b_valid_reg;
  wire                  w_take = s_axil_wvalid & ~w_held_reg & ~b_valid_reg;
  wire                  wr_go = aw_held_reg & w_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (wr_go) aw_held_reg <= 1'b0;
      else if (aw_take) aw_held_reg <= 1'b1;

      if (wr_go) w_held_reg <= 1'b0;
      else if (w_take) w_held_reg <= 1'b1;

      if (wr_go) b_valid_reg <= 1'b1;
      else if (s_axil_bready) b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr[SK_AXIL_AW-1:2];
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Registers are word aligned
  wire [1:0] awaddr_byte_unused = s_axil_awaddr[1:0];
  wire [1:0] araddr_byte_unused = s_axil_araddr[1:0];

  assign s_axil_awready = ~aw_held_reg & ~b_valid_reg;
  assign s_axil_wready  = ~w_held_reg & ~b_valid_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_bresp   = 2'b00;

  assign wr_valid       = wr_go;
  assign wr_addr        = aw_addr_reg;
  assign wr_data        = w_data_reg;
  assign wr_strb        = w_strb_reg;

  // =========================================================================
  // Read channel
  // =========================================================================
  // A read waits one cycle when a write is performed in its cycle, so a read
  // and a write accepted together return the written value.
  reg                   ar_held_reg;
  reg  [   WORD_AW-1:0] ar_addr_reg;
  reg                   r_valid_reg;
  reg  [SK_AXIL_DW-1:0] r_data_reg;

  wire                  ar_take = s_axil_arvalid & ~ar_held_reg & ~r_valid_reg;
  wire                  rd_go = ar_held_reg & ~wr_go;

  always @(posedge clk) begin
    if (rst) begin
      ar_held_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (rd_go) ar_held_reg <= 1'b0;
      else if (ar_take) ar_held_reg <= 1'b1;

      if (rd_go) r_valid_reg <= 1'b1;
      else if (s_axil_rready) r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) ar_addr_reg <= s_axil_araddr[SK_AXIL_AW-1:2];
    if (rd_go) r_data_reg <= rd_data;
  end

  assign s_axil_arready = ~ar_held_reg & ~r_valid_reg;
  assign s_axil_rvalid  = r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = 2'b00;

  assign rd_addr        = ar_addr_reg;

endmodule
