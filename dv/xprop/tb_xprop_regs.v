// ---------------------------------------------------------------------------
// tb_xprop_regs.v : control outputs of the sk_regs netlist from X
// ---------------------------------------------------------------------------
`timescale 1ns / 1ps
module tb_xprop_regs;

  `include "sk_defs.vh"

  parameter integer RESET_CYCLES = 4;
  parameter integer CHECK_CYCLES = 64;

  reg clk;
  reg rst;

  wire irq;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire desc_req_valid;
  wire job_valid;
  wire job_abort;

  integer cycle;
  integer unknown;

  // Inputs are held idle and known, so any X comes from the netlist's own state
  sk_regs dut (
      .clk               (clk),
      .rst               (rst),
      .s_axil_awaddr     ({SK_AXIL_AW{1'b0}}),
      .s_axil_awvalid    (1'b0),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      ({SK_AXIL_DW{1'b0}}),
      .s_axil_wstrb      ({(SK_AXIL_DW / 8) {1'b0}}),
      .s_axil_wvalid     (1'b0),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (1'b0),
      .s_axil_araddr     ({SK_AXIL_AW{1'b0}}),
      .s_axil_arvalid    (1'b0),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (),
      .s_axil_rresp      (),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (1'b0),
      .irq               (irq),
      .desc_req_valid    (desc_req_valid),
      .desc_req_ready    (1'b0),
      .desc_req_addr     (),
      .desc_rsp_valid    (1'b0),
      .desc_rsp_data     ({SK_DESC_W{1'b0}}),
      .desc_rsp_err      (1'b0),
      .timeout_cycles    (),
      .bus_busy          (1'b0),
      .job_valid         (job_valid),
      .job_ready         (1'b0),
      .job_desc          (),
      .job_abort         (job_abort),
      .done_valid        (1'b0),
      .done_status       (8'd0),
      .done_err_addr     ({SK_ADDR_W{1'b0}}),
      .done_suspect_valid(1'b0),
      .done_suspect_src  ({SK_SRC_W{1'b0}}),
      .log_valid         (1'b0),
      .log_tile_y        ({SK_TILE_W{1'b0}}),
      .log_tile_x        ({SK_TILE_W{1'b0}}),
      .log_src           ({SK_SRC_W{1'b0}}),
      .log_kind          ({SK_KIND_W{1'b0}}),
      .log_syndrome      (32'd0),
      .busy_pulse        (1'b0),
      .corr_inc          (5'd0)
  );

  wire [8:0] control = {
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    desc_req_valid,
    job_valid,
    job_abort
  };

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Reset, then every control output is sampled
  // ===========================================================================
  initial begin
    rst     = 1'b1;
    unknown = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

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
