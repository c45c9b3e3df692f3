// ---------------------------------------------------------------------------
// sk_tb_top.sv : top-level testbench of sk_top
// ---------------------------------------------------------------------------
module sk_tb_top #(
    parameter int SPARSE = 0
);
  import sk_tb_pkg::*;

  localparam realtime ClockHalfPeriod = 1.389ns;
  localparam int unsigned ResetCycles = 8;

  sk_sys_if sys ();

  sk_axi_if axi (
      .clk  (sys.clk),
      .rst_n(sys.rst_n)
  );

  sk_axil_if axil (
      .clk  (sys.clk),
      .rst_n(sys.rst_n)
  );

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  sk_top #(
      .SPARSE(SPARSE)
  ) u_dut (
      .clk           (sys.clk),
      .rst_n         (sys.rst_n),
      .irq           (sys.irq),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready)
  );

  // ---------------------------------------------------------------------------
  // Protocol checkers
  // ---------------------------------------------------------------------------
  bind sk_top sk_axi_chk u_axi_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .irq          (irq),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  bind sk_top sk_axil_chk u_axil_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  // rst_n falls before the first clock edge, so that asynchronous reset
  // flops see an edge whatever their initial state
  initial begin
    sys.clk   = 1'b0;
    sys.rst_n = 1'b1;
    sys.cycle = 0;
    #(ClockHalfPeriod / 4) sys.rst_n = 1'b0;
    forever #(ClockHalfPeriod) sys.clk = ~sys.clk;
  end

  always @(posedge sys.clk) sys.cycle <= sys.cycle + 1;

  // ---------------------------------------------------------------------------
  // Run summary
  // ---------------------------------------------------------------------------
  string       test_name = "";
  string       seed_name = "";
  int unsigned seed = 1;

  function automatic void finish_run();
    int unsigned assertion_failures = u_dut.u_axi_chk.failures + u_dut.u_axil_chk.failures;
    string       verdict;

    if (assertion_failures != 0)
      sk_report::fail($sformatf("%0d protocol assertions failed", assertion_failures));
    if (sk_report::passed == 0) sk_report::fail("the run checked nothing");
    verdict = (sk_report::failed == 0) ? "PASS" : "FAIL";
    $display("%s %s seed %s%0d: %0d passed, %0d failed", verdict, test_name, seed_name, seed,
             sk_report::passed, sk_report::failed);
    if (sk_report::failed != 0) $fatal(1, "%s seed %s%0d failed", test_name, seed_name, seed);
    $finish;
  endfunction

  // a hang is a failure
  initial begin : watchdog
    longint unsigned limit;
    limit = 3_000_000;
    void'($value$plusargs("WATCHDOG=%d", limit));
    wait (sys.cycle >= limit);
    sk_report::fail($sformatf("watchdog: %0d cycles without the test ending", limit));
    finish_run();
  end

  // Fault log trace for debugging, with +TRACE_LOG
  bit trace_log;

  initial trace_log = $test$plusargs("TRACE_LOG");

  always @(posedge sys.clk) begin
    if (trace_log && u_dut.u_seq.log_valid) begin
      $display("[%0d] log: tile (%0d, %0d) source %0d kind %0d syndrome 0x%08h", sys.cycle,
               u_dut.u_seq.log_tile_y, u_dut.u_seq.log_tile_x, u_dut.u_seq.log_src,
               u_dut.u_seq.log_kind, u_dut.u_seq.log_syndrome);
    end
  end

  // Accumulator port trace of array 0 for debugging, with +TRACE_ACC
  bit trace_acc;

  initial trace_acc = $test$plusargs("TRACE_ACC");

  always @(posedge sys.clk) begin
    if (trace_acc) begin
      if (u_dut.u_spad.sacc_wr_en[0] || u_dut.u_spad.acc_wr_en)
        $display("[%0d] acc write: half %0d address %0d (dense %0d)", sys.cycle,
                 u_dut.u_spad.acc_wr_half, u_dut.u_spad.sacc_wr_addr[5:0],
                 u_dut.u_spad.acc_wr_addr);
      if (u_dut.u_spad.sacc_rd_en[0] || u_dut.u_spad.acc_rd_en)
        $display("[%0d] acc read: half %0d address %0d (dense %0d)", sys.cycle,
                 u_dut.u_spad.acc_rd_half, u_dut.u_spad.sacc_rd_addr[5:0],
                 u_dut.u_spad.acc_rd_addr);
      if (u_dut.u_spad.dacc_rd_en)
        $display("[%0d] drain read: half %0d address %0d", sys.cycle, u_dut.u_spad.dacc_rd_half,
                 u_dut.u_spad.dacc_rd_addr);
    end
  end

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin : main
    sk_env   env;
    sk_tests tests;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    if ($value$plusargs("SEED_NAME=%s", seed_name)) seed_name = {seed_name, " "};
    process::self().srandom(seed);
    sk_reg::load();
    $display("%s seed %s%0d, build SPARSE=%0d", test_name, seed_name, seed, SPARSE);

    env   = new(sys, axi, axil, SPARSE != 0);
    tests = new(env);
    env.start();
    repeat (ResetCycles) @(negedge sys.clk);
    sys.rst_n = 1'b1;
    repeat (4) @(posedge sys.clk);

    tests.run(test_name);
    env.cycles(20);
    finish_run();
  end
endmodule
