// ---------------------------------------------------------------------------
// tb_xprop_top.v : control outputs of sk_top after reset from X
// ---------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_xprop_top;

  parameter integer SPARSE = 0;
  parameter integer RESET_CYCLES = 16;
  parameter integer CHECK_CYCLES = 64;

  reg clk;
  reg rst_n;

  wire irq;
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;

  integer cycle;
  integer unknown;

  // Inputs are held idle and known, so any X comes from the design's own state
  sk_top #(
      .SPARSE(SPARSE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (irq),
      .m_axi_awid    (),
      .m_axi_awaddr  (),
      .m_axi_awlen   (),
      .m_axi_awsize  (),
      .m_axi_awburst (),
      .m_axi_awcache (),
      .m_axi_awprot  (),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (1'b0),
      .m_axi_wdata   (),
      .m_axi_wstrb   (),
      .m_axi_wlast   (),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (1'b0),
      .m_axi_bid     (1'b0),
      .m_axi_bresp   (2'b00),
      .m_axi_bvalid  (1'b0),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (),
      .m_axi_araddr  (),
      .m_axi_arlen   (),
      .m_axi_arsize  (),
      .m_axi_arburst (),
      .m_axi_arcache (),
      .m_axi_arprot  (),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (1'b0),
      .m_axi_rid     (1'b0),
      .m_axi_rdata   (256'd0),
      .m_axi_rresp   (2'b00),
      .m_axi_rlast   (1'b0),
      .m_axi_rvalid  (1'b0),
      .m_axi_rready  (m_axi_rready),
      .s_axil_awaddr (12'd0),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (32'd0),
      .s_axil_wstrb  (4'd0),
      .s_axil_wvalid (1'b0),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (1'b0),
      .s_axil_araddr (12'd0),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (1'b0)
  );

  wire [10:0] control = {
    irq,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Reset, then every control output is sampled
  // ===========================================================================
  initial begin
    rst_n   = 1'b0;
    unknown = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown = unknown + 1;
        if (unknown <= 5)
          $display("FAIL cycle %0d after reset: control outputs %b", cycle, control);
      end
    end

    $display("%0d passed, %0d failed", CHECK_CYCLES - unknown, unknown);
    if (unknown != 0) $fatal(1, "control outputs unknown after reset");
    $finish;
  end

endmodule
