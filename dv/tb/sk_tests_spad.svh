// ---------------------------------------------------------------------------
// sk_tests_spad.svh : scratchpad report tests
// ---------------------------------------------------------------------------
  task spad_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "spad_two_dbe": spad_two_dbe();
      default:        found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // spad_two_dbe
  // -------------------------------------------------------------------------
  // Double errors on two scratchpad ports in one cycle: an activation word
  // read by the V fill of one pass and an accumulator word of array 0 read
  // by the drain of an earlier pass. Both words are flipped on the falling
  // edge before the rising edge that reads them. The activation error must
  // refetch and refill, the drain error must rerun its pass, and the job
  // must end OK with exact outputs and both errors in the log. Other
  // windows can read the activation word before its refetch, and the drained
  // word can fail its lane relation too, so further entries are allowed.
  localparam int unsigned SpadSourceActRam = 16;
  localparam int unsigned SpadSourceAccRam = 19;
  localparam int unsigned SpadKindRam = 5;
  localparam int SpadActBanks = 16;
  localparam int SpadActAddrBits = 10;

  bit spad_stop;

  task spad_pair_flip(output bit placed, output int act_bank, output int drain_addr);
    placed = 0;
    act_bank = -1;
    drain_addr = -1;
    while (!spad_stop) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_spad.dacc_rd_en === 1'b1 && sk_tb_top.u_dut.u_spad.act_rd_en != '0) begin
        logic [SpadActBanks-1:0] act_en = sk_tb_top.u_dut.u_spad.act_rd_en;
        int                      act_half = int'(sk_tb_top.u_dut.u_spad.act_rd_half);
        int                      drain_half = int'(sk_tb_top.u_dut.u_spad.dacc_rd_half);
        int                      act_addr;
        int                      bits[$];
        sk_fault_site            site;

        for (int b = SpadActBanks - 1; b >= 0; b--) if (act_en[b]) act_bank = b;
        act_addr = int'(sk_tb_top.u_dut.u_spad.act_rd_addr >> (act_bank * SpadActAddrBits)) &
            ((1 << SpadActAddrBits) - 1);
        drain_addr = int'(sk_tb_top.u_dut.u_spad.dacc_rd_addr);

        bit_pair(72, bits);
        site = sk_fault::ram_word(SK_SITE_ACT, act_bank, act_half, act_addr, bits);
        fault.flip(site);
        bit_pair(32, bits);
        site = sk_fault::ram_word(SK_SITE_ACC, 0, drain_half, drain_addr, bits);
        fault.flip(site);
        sk_report::note($sformatf(
                        "fault: activation bank %0d half %0d word %0d and accumulator array 0 half %0d word %0d at cycle %0d",
                        act_bank,
                        act_half,
                        act_addr,
                        drain_half,
                        drain_addr,
                        env.sys.cycle
                        ));
        placed = 1;
        return;
      end
    end
  endtask

  task spad_two_dbe();
    sk_layer     layer;
    bit          ended;
    bit          placed;
    int          act_bank;
    int          drain_addr;
    int unsigned status;
    int unsigned data0;
    int unsigned data1;
    int unsigned act_entries = 0;
    int unsigned acc_entries = 0;
    int unsigned other_entries = 0;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    sparse_ring(3);

    layer = make_layer("two_ports", 1, 16, 16, 64, 64, 0);
    env.load(layer);
    spad_stop = 0;
    fork
      spad_pair_flip(placed, act_bank, drain_addr);
    join_none
    sparse_job(layer, sk_reg::result_ok, ended);
    spad_stop = 1;
    #0;
    if (!ended) return;
    sk_report::check(placed, "no cycle with an activation read and a drain read in the job");

    env.read(sk_reg::errlog_status, status);
    for (int unsigned i = 0; i < (status & 32'hff); i++) begin
      env.read(sk_reg::errlog_data0, data0);
      env.read(sk_reg::errlog_data1, data1);
      sk_report::note($sformatf("  log: source %0d kind %0d tile (%0d, %0d) syndrome 0x%08h",
                                data0[28:24], data0[31:29], data0[23:12], data0[11:0], data1));
      if (data0[31:29] == 3'(SpadKindRam) && data0[28:24] == 5'(SpadSourceActRam)) act_entries++;
      else if (data0[31:29] == 3'(SpadKindRam) && data0[28:24] == 5'(SpadSourceAccRam) &&
               data1 == {8'd0, 8'd0, 16'(drain_addr)})
        acc_entries++;
      else other_entries++;
      env.write(sk_reg::errlog_pop, 0);
    end
    sk_report::check(act_entries >= 1 && acc_entries >= 1, $sformatf(
                     "log holds %0d activation and %0d drain double errors, expected both",
                     act_entries, acc_entries));
    sk_report::note($sformatf("log: %0d other entries", other_entries));
    env.expect_reg(sk_reg::suspect, 0, "SUSPECT after two double errors");
  endtask
