// ---------------------------------------------------------------------------
// sk_tests_mut.svh : stride limits, V fill handshake and slot tests
// ---------------------------------------------------------------------------
typedef class sk_tests;

class sk_tests_mut;
  sk_tests tests;
  sk_env   env;

  function new(sk_tests owner);
    tests = owner;
    env   = owner.env;
  endfunction

  static task run(sk_tests owner, string name, output bit found);
    sk_tests_mut self = new(owner);
    found = 1'b1;
    case (name)
      "stride_limits":    self.stride_limits();
      "vfill_ready_hold": self.vfill_ready_hold();
      "sparse_unused_slots": self.sparse_unused_slots();
      default:            found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // stride_limits
  // -------------------------------------------------------------------------
  // Pixel strides of 2^16 bytes and more, where the row check needs the upper
  // half of the stride in its product, and products past 2^32
  task stride_limits();
    sk_layer     layer = new("wide_strides");
    int unsigned words                       [16];
    int unsigned entries = 4;
    int unsigned index = 0;
    int unsigned value;
    bit          reached;
    string       name;

    if (env.sparse) begin
      sk_report::fail("stride_limits needs the dense build");
      return;
    end

    layer.op            = 1;
    layer.h             = 4;
    layer.w             = 5;
    layer.c             = 12;
    layer.k             = 10;
    layer.relu          = 1;
    layer.irq_on_done   = 1;
    layer.in_pix_slack  = 32'h0001_0000;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 32'h0001_0000;
    layer.out_row_slack = 0;
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());

    env.mem.set_backpressure(60, 100);
    env.ring_setup(entries);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);

    for (int step = 0; step < 6; step++) begin
      layer.descriptor(words);
      case (step)
        0: begin
          name = "OUT_ROW_STRIDE Wo x OUT_PIX_STRIDE - 1, OUT_PIX_STRIDE above 2^16";
          words[sk_reg::desc_out_row_stride] = layer.wo * layer.out_pix_stride - 1;
        end
        1: begin
          name = "OUT_ROW_STRIDE 2^32 - 1, Wo x OUT_PIX_STRIDE above 2^32";
          words[sk_reg::desc_out_pix_stride] = 32'h4000_0001;
          words[sk_reg::desc_out_row_stride] = 32'hffff_ffff;
        end
        2: begin
          name = "OUT_ROW_STRIDE Wo x OUT_PIX_STRIDE - 2^16, OUT_PIX_STRIDE 2^16 + K";
          words[sk_reg::desc_out_row_stride] = layer.wo * layer.out_pix_stride - 32'h0001_0000;
        end
        3: begin
          name = "IN_ROW_STRIDE W x IN_PIX_STRIDE - 1, IN_PIX_STRIDE above 2^16";
          words[sk_reg::desc_in_row_stride] = layer.w * layer.in_pix_stride - 1;
        end
        4: begin
          name = "IN_ROW_STRIDE 2^32 - 1, W x IN_PIX_STRIDE above 2^32";
          words[sk_reg::desc_in_pix_stride] = 32'h3400_0000;
          words[sk_reg::desc_in_row_stride] = 32'hffff_ffff;
        end
        default: name = "row strides equal to the products";
      endcase

      env.mem.clear_log();
      env.ring_push_words(words);
      if (step == 5) begin
        env.wait_head((index + 1) % entries, tests.job_bound(layer), reached);
        if (!reached) return;
        env.read(sk_reg::status, value);
        sk_report::check(value == (sk_reg::result_ok << sk_reg::status_result_shift), $sformatf(
                         "%s: STATUS 0x%08h, expected result OK", name, value));
        env.check_job(layer);
        break;
      end

      env.wait_head((index + 1) % entries, 20_000, reached);
      if (!reached) return;
      env.read(sk_reg::status, value);
      sk_report::check(
          value == ((sk_reg::result_bad_stride << sk_reg::status_result_shift) |
                                 sk_reg::status_halted),
          $sformatf("%s: STATUS 0x%08h, expected BAD_STRIDE and HALTED", name, value));
      sk_report::check(env.mem.aw_log.size() == 0, $sformatf(
                       "%s: %0d writes issued", name, env.mem.aw_log.size()));
      env.write(sk_reg::irq_status, sk_reg::irq_error);
      env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
      index++;
    end
  endtask

  // -------------------------------------------------------------------------
  // vfill_ready_hold
  // -------------------------------------------------------------------------
  // The transform may take a V fill command late. Its ready is held low for
  // random stretches, so the sequencer must hold each command until it is
  // taken. Layers have C above 64, so a pass has several chunks.
  task vfill_ready_hold();
    sk_layer     jobs            [$];
    int unsigned count = 4;
    int unsigned entries = 3;
    int unsigned held_offers = 0;
    int unsigned taken = 0;
    bit          running = 1;

    if (env.sparse) begin
      sk_report::fail("vfill_ready_hold needs the dense build");
      return;
    end

    env.mem.read_latency  = $urandom_range(8, 40);
    env.mem.write_latency = $urandom_range(8, 40);
    env.mem.set_backpressure(70, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int i = 0; i < count; i++) begin
      sk_layer layer = new($sformatf("job%0d", i));
      layer.op_max = 1;
      layer.h_max  = 12;
      layer.w_max  = 12;
      layer.c_min  = 65;
      layer.c_max  = 200;
      layer.k_max  = 40;
      if (!layer.randomize_job()) begin
        sk_report::fail("vfill_ready_hold: layer randomization failed");
        return;
      end
      env.load(layer);
      sk_report::note(layer.describe());
      jobs.push_back(layer);
    end

    // A nonblocking deposit at the falling edge holds ready low at the next
    // rising edge; the transform sets it again on that edge.
    fork
      begin
        int unsigned hold = 0;
        while (running) begin
          @(negedge env.sys.clk);
          if (hold == 0 && $urandom_range(0, 7) == 0) hold = $urandom_range(1, 40);
          if (hold != 0) begin
            sk_tb_top.u_dut.u_xform.u_in.ready_reg <= 1'b0;
            hold--;
          end
        end
      end
      begin
        while (running) begin
          @(posedge env.sys.clk);
          if (sk_tb_top.u_dut.vf_valid && !sk_tb_top.u_dut.vf_ready) held_offers++;
          if (sk_tb_top.u_dut.vf_valid && sk_tb_top.u_dut.vf_ready) taken++;
        end
      end
    join_none

    tests.run_jobs(jobs, entries);
    running = 0;
    env.cycles(2);
    sk_report::note($sformatf(
                    "V fill commands taken %0d, cycles offered and held %0d", taken, held_offers));
    sk_report::check(
        held_offers > 0 && taken > 0, $sformatf(
        "V fill commands held while ready was low: %0d cycles, %0d taken", held_offers, taken));
  endtask

  // -------------------------------------------------------------------------
  // sparse_unused_slots
  // -------------------------------------------------------------------------
  // A one-tile layer leaves slots 1 to 3 of every sparse pass empty, so
  // their V words are never read. Both codewords of those words get a double
  // error before the job, which must still end OK and exact with nothing
  // logged or corrected. The first job writes valid codewords into every V
  // word of both halves, so each flip is a double error.
  task sparse_unused_slots();
    sk_sparse_layer layers[2];
    int             rams  [$];
    int unsigned    value;
    int unsigned    flipped = 0;
    int unsigned    entries;
    bit             ended;
    bit             found;

    if (!tests.sparse_build_needed("sparse_unused_slots")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 100);
    tests.sparse_ring(3);

    layers[0] = tests.sparse_layer("every_slot", 1, 8, 8, 64, 8);
    layers[1] = tests.sparse_layer("one_tile", 0, 4, 4, 64, 8);
    foreach (layers[i]) begin
      layers[i].occupancy_pct = 100;
      tests.sparse_spread(layers[i]);
      layers[i].build();
      env.load(layers[i]);
    end

    tests.sparse_job(layers[0], sk_reg::result_ok, ended);
    if (!ended) return;

    // V words of slots 1 to 3, address {cb, slot}
    tests.sparse_rams(32, 208, 208, "", rams);
    if (rams.size() != 32) begin
      sk_report::fail($sformatf("%0d V RAMs of 32 words found, expected 32", rams.size()));
      return;
    end
    foreach (rams[i]) begin
      for (int addr = 0; addr < 32; addr++) begin
        if (addr % 4 == 0) continue;
        void'(sk_ram_flip(rams[i], addr, 0));
        void'(sk_ram_flip(rams[i], addr, 1));
        void'(sk_ram_flip(rams[i], addr, 104));
        void'(sk_ram_flip(rams[i], addr, 105));
        flipped++;
      end
    end
    sk_report::note($sformatf("fault: double errors in both codewords of %0d unused V words",
                              flipped));

    env.read(sk_reg::corr_count, value);
    tests.sparse_job(layers[1], sk_reg::result_ok, ended);
    if (!ended) return;

    tests.sparse_log_find(0, 0, found, entries);
    sk_report::check(entries == 0, $sformatf("one_tile: %0d error log entries, expected none",
                                             entries));
    env.expect_reg(sk_reg::corr_count, 0, "one_tile: CORR_COUNT");
    env.expect_reg(sk_reg::suspect, 0, "one_tile: SUSPECT");
  endtask
endclass
