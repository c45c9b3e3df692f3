// ---------------------------------------------------------------------------
// sk_tests_sparse.svh : sparse-build tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  task sparse_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "sparse_random":      sparse_random();
      "sparse_dense_equal": sparse_dense_equal();
      "sparse_conv1":       sparse_conv1();
      "sparse_format":      sparse_format();
      "sparse_wfmt":        sparse_wfmt();
      "sparse_target":      sparse_target();
      "sparse_retry":       sparse_retry();
      "sparse_reset":       sparse_reset();
      "sparse_recovery_cost": sparse_recovery_cost();
      "sparse_head_group":  sparse_head_group();
      "sparse_head_repair": sparse_head_repair();
      "sparse_head_stop":   sparse_head_stop();
      "sparse_head_deep":   sparse_head_deep();
      "sparse_lane_last":   sparse_lane_last();
      "sparse_acc_group":   sparse_acc_group();
      "sparse_wrap":        sparse_wrap();
      "sparse_space":       sparse_space();
      "sparse_space_long":  sparse_space_long();
      "sparse_conv1_limits": sparse_conv1_limits();
      default:              found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Shared steps
  // -------------------------------------------------------------------------
  localparam int unsigned SparseSourceVRam = 17;
  localparam int unsigned SparseSourceWeightRam = 18;
  localparam int unsigned SparseSourceListRam = 27;
  localparam int unsigned SparseKindLane = 0;
  localparam int unsigned SparseKindRam = 5;

  function bit sparse_build_needed(string test);
    if (!env.sparse) sk_report::fail({test, " needs the sparse build"});
    return env.sparse;
  endfunction

  // A 3x3 layer with sparse weights in the sparse build and dense ones in
  // the dense build, or a 1x1 layer, with packed tensors
  function sk_sparse_layer sparse_layer(string name, int unsigned op, int unsigned h,
                                        int unsigned w, int unsigned c, int unsigned k);
    sk_sparse_layer layer = new(name);
    layer.op            = 2'(op);
    layer.h             = h;
    layer.w             = w;
    layer.c             = c;
    layer.k             = k;
    layer.relu          = 1'($urandom_range(0, 1));
    layer.irq_on_done   = 1;
    layer.in_pix_slack  = 0;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 0;
    layer.out_row_slack = 0;
    layer.from_dense    = !env.sparse;
    layer.dense_format  = !env.sparse;
    return layer;
  endfunction

  // Random U is about five times the spread of transformed int8 filters, and
  // fewer stored blocks narrow the sums
  function void sparse_spread(sk_sparse_layer layer);
    if (layer.op != 2 && !layer.from_dense) layer.spread = 5.4 * $sqrt(layer.occupancy_pct / 100.0);
  endfunction

  task sparse_ring(int unsigned entries);
    env.ring_setup(entries);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);
  endtask

  // Runs one job through the ring set up by sparse_ring and checks its end.
  // A job expected OK is checked against the model, and a halted queue is
  // restarted, so the jobs after a failed one still run.
  task sparse_job(sk_layer layer, int unsigned result, output bit ended);
    int unsigned target = (env.ring_tail + 1) % env.ring_entries;
    int unsigned status;
    int unsigned value;
    int unsigned expected;

    sk_report::note(layer.describe());
    env.ring_push(layer);
    env.wait_head(target, job_bound(layer), ended);
    if (!ended) return;

    expected = result << sk_reg::status_result_shift;
    if (result != sk_reg::result_ok) expected |= sk_reg::status_halted;
    env.read(sk_reg::status, status);
    sk_report::check(status == expected, $sformatf(
                     "%s: STATUS 0x%08h, expected 0x%08h", layer.name, status, expected));
    expected = (result != sk_reg::result_ok) ? sk_reg::irq_error
             : layer.irq_on_done ? sk_reg::irq_done : 0;
    env.read(sk_reg::irq_status, value);
    sk_report::check(value == expected, $sformatf(
                     "%s: IRQ_STATUS 0x%08h, expected 0x%08h", layer.name, value, expected));
    if (value != 0) env.write(sk_reg::irq_status, value);

    if (result == sk_reg::result_ok) env.check_job(layer);

    // restart past a failed job
    if ((status & sk_reg::status_halted) != 0)
      env.restart_halted(layer, result == sk_reg::result_ok);
  endtask

  // Reads every error log entry, popping each; 1 when one has the source
  // and kind given
  task sparse_log_find(int unsigned source, int unsigned kind, output bit found,
                       output int unsigned entries);
    int unsigned status;
    int unsigned data0;
    int unsigned data1;

    found = 0;
    env.read(sk_reg::errlog_status, status);
    entries = status & 32'hff;
    for (int unsigned i = 0; i < entries; i++) begin
      env.read(sk_reg::errlog_data0, data0);
      env.read(sk_reg::errlog_data1, data1);
      sk_report::note($sformatf(
                      "  log: source %0d kind %0d tile (%0d, %0d) syndrome 0x%08h",
                      data0[28:24],
                      data0[31:29],
                      data0[23:12],
                      data0[11:0],
                      data1
                      ));
      if (data0[28:24] == 5'(source) && data0[31:29] == 3'(kind)) found = 1;
      env.write(sk_reg::errlog_pop, 0);
    end
    if (status[8]) env.write(sk_reg::errlog_status, 32'h100);
  endtask

  // -------------------------------------------------------------------------
  // sparse_random
  // -------------------------------------------------------------------------
  // Random 3x3 layers with sparse weights: H and W 3 to 40, C 1 to 200, K 1
  // to 72, 5 to 95% of blocks stored. One layer in four takes transformed
  // dense filters instead of random 12-bit U.
  function sk_sparse_layer sparse_random_layer(string name);
    sk_sparse_layer layer;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      layer = sparse_layer(name, $urandom_range(0, 1), $urandom_range(3, 40),
                           $urandom_range(3, 40), $urandom_range(1, 200), $urandom_range(1, 72));
      if (layer.h * layer.w * layer.c * layer.k <= 3_000_000) break;
    end
    layer.occupancy_pct = $urandom_range(5, 95);
    layer.from_dense    = $urandom_range(0, 3) == 0;
    if ($urandom_range(0, 2) == 0) begin
      layer.in_pix_slack  = $urandom_range(0, 24);
      layer.in_row_slack  = $urandom_range(0, 100);
      layer.out_pix_slack = $urandom_range(0, 24);
      layer.out_row_slack = $urandom_range(0, 100);
    end
    sparse_spread(layer);
    layer.build();
    return layer;
  endfunction

  task sparse_random();
    sk_sparse_layer layer;
    sk_layer        jobs   [$];
    int unsigned    count = 5;
    int unsigned    groups = 0;
    int unsigned    chunks = 0;

    if (!sparse_build_needed("sparse_random")) return;
    void'($value$plusargs("JOBS=%d", count));
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(50, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // the first two layers cover several k-groups and several chunks
    for (int i = 0; i < count; i++) begin
      layer = sparse_random_layer($sformatf("sparse%0d", i));
      if (i == 0 && layer.group_count() < 2) begin
        layer = sparse_layer("sparse0", 1, $urandom_range(3, 12), $urandom_range(3, 12),
                             $urandom_range(65, 200), $urandom_range(65, 72));
        layer.occupancy_pct = $urandom_range(5, 95);
        sparse_spread(layer);
        layer.build();
      end
      if (i == 1 && layer.chunk_count() < 2) begin
        layer = sparse_layer("sparse1", 0, $urandom_range(5, 16), $urandom_range(5, 16),
                             $urandom_range(65, 200), $urandom_range(1, 24));
        layer.occupancy_pct = $urandom_range(5, 95);
        sparse_spread(layer);
        layer.build();
      end
      groups = (layer.group_count() > groups) ? layer.group_count() : groups;
      chunks = (layer.chunk_count() > chunks) ? layer.chunk_count() : chunks;
      env.load(layer);
      sk_report::note(layer.describe());
      jobs.push_back(layer);
    end
    sk_report::note($sformatf("up to %0d k-groups and %0d chunks per pass", groups, chunks));
    run_jobs(jobs, $urandom_range(2, 4));
  endtask

  // -------------------------------------------------------------------------
  // sparse_dense_equal
  // -------------------------------------------------------------------------
  // U = (2G) g (2G)^T of random int8 filters. The first layer stores every
  // block, the second leaves out the blocks whose U is zero (40% of the
  // (kb, cb) filter blocks are zero). Both must equal the direct
  // convolution of the filters bit for bit, and the sparse model as well.
  task sparse_dense_equal();
    sk_sparse_layer layers[2];
    bit             ended;

    if (!sparse_build_needed("sparse_dense_equal")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 100);
    sparse_ring(3);

    foreach (layers[i]) begin
      layers[i] = sparse_layer(i == 0 ? "every_block" : "zero_blocks_left_out",
                               $urandom_range(0, 1), $urandom_range(3, 24), $urandom_range(3, 24),
                               $urandom_range(1, 100), $urandom_range(1, 40));
      layers[i].from_dense       = 1;
      layers[i].occupancy_pct    = 100;
      layers[i].keep_zero_blocks = i == 0;
      layers[i].zero_block_pct   = (i == 0) ? 0 : 40;
      layers[i].expect_direct    = 1;
      layers[i].build();
      env.load(layers[i]);
      sparse_job(layers[i], sk_reg::result_ok, ended);
      if (!ended) return;
      layers[i].expect_direct = 0;
      env.scoreboard.check(layers[i]);
    end
    sk_report::check(layers[1].stored_blocks() < 16 * layers[1].occ.size(),
                     "the second layer leaves some block out");
  endtask

  // -------------------------------------------------------------------------
  // sparse_conv1
  // -------------------------------------------------------------------------
  // 1x1 layers with dense int8 weights (WFMT 0), which the sparse build runs
  // on its block lists; the first covers several chunks and k-groups
  task sparse_conv1();
    sk_layer     jobs   [$];
    int unsigned count = 4;

    void'($value$plusargs("JOBS=%d", count));
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(50, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int i = 0; i < count; i++) begin
      sk_sparse_layer layer;
      if (i == 0) begin
        layer = sparse_layer("conv1_deep", 2, $urandom_range(4, 12), $urandom_range(4, 12),
                             $urandom_range(129, 200), $urandom_range(40, 72));
      end else begin
        for (int attempt = 0; attempt < 1000; attempt++) begin
          layer = sparse_layer($sformatf("conv1_%0d", i), 2, $urandom_range(1, 40),
                               $urandom_range(1, 40), $urandom_range(1, 200), $urandom_range(1, 72));
          if (layer.h * layer.w * layer.c * layer.k <= 3_000_000) break;
        end
      end
      if ($urandom_range(0, 1) == 0) begin
        layer.in_pix_slack  = $urandom_range(0, 24);
        layer.out_pix_slack = $urandom_range(0, 24);
        layer.out_row_slack = $urandom_range(0, 100);
      end
      layer.build();
      env.load(layer);
      sk_report::note(layer.describe());
      jobs.push_back(layer);
    end
    run_jobs(jobs, 3);
  endtask

  // -------------------------------------------------------------------------
  // sparse_wfmt
  // -------------------------------------------------------------------------
  // A weight format that the build lacks for the operation fails with
  // BAD_FORMAT before any data moves: a 3x3 layer with the other build's
  // format and a 1x1 layer with WFMT 1. Valid jobs then run.
  task sparse_wfmt();
    sk_sparse_layer  bad    [2];
    sk_sparse_layer  good   [2];
    bit       [39:0] ring_end;
    bit              ended;

    sparse_ring(4);
    ring_end = env.ring_base + 40'(4 * sk_reg::desc_bytes);
    bad[0] = sparse_layer("conv3_other_format", 1, 6, 7, 12, 10);
    bad[1] = sparse_layer("conv1_wfmt1", 2, 6, 7, 12, 10);
    foreach (bad[i]) begin
      bad[i].build();
      env.load(bad[i]);
      bad[i].wfmt = (i == 1 || !env.sparse) ? sk_reg::wfmt_sparse : sk_reg::wfmt_dense;
      env.mem.clear_log();
      sparse_job(bad[i], sk_reg::result_bad_format, ended);
      if (!ended) return;
      foreach (env.mem.ar_log[j]) begin
        bit [39:0] first = env.mem.ar_log[j].addr;
        sk_report::check(first >= env.ring_base && first < ring_end, $sformatf(
                         "%s: read of 0x%010h outside the ring", bad[i].name, first));
      end
      sk_report::check(env.mem.aw_log.size() == 0, $sformatf(
                       "%s: %0d writes issued", bad[i].name, env.mem.aw_log.size()));
      env.write_check.remove(bad[i]);
    end

    good[0] = sparse_layer("conv3_after", 1, 9, 8, 20, 12);
    good[1] = sparse_layer("conv1_after", 2, 9, 8, 20, 12);
    foreach (good[i]) begin
      sparse_spread(good[i]);
      good[i].build();
      env.load(good[i]);
      sparse_job(good[i], sk_reg::result_ok, ended);
      if (!ended) return;
    end
  endtask

  // -------------------------------------------------------------------------
  // sparse_format
  // -------------------------------------------------------------------------
  // The three stream errors of the sparse weight format, each in the second
  // k-group of its layer: a GUEST bit on an empty position, an array with
  // more than 64 blocks, and a stream that ends past 2^40. The job ends with
  // BAD_WEIGHTS, writes nothing of the failing k-group or a later one, writes
  // the first k-group correctly or not at all, logs nothing and leaves
  // ERR_ADDR alone. A good job runs after each.
  function sk_sparse_layer sparse_broken(int unsigned error);
    sk_sparse_layer layer;
    int unsigned    cb;
    int unsigned    p;
    int unsigned    map;

    case (error)
      1: begin
        layer = sparse_layer("guest_on_empty", 1, 6, 6, 64, 72);
        layer.occupancy_pct = 50;
        sparse_spread(layer);
        layer.build();
        do begin
          cb  = $urandom_range(0, layer.cb_count - 1);
          p   = $urandom_range(0, 15);
          map = 8 * layer.cb_count + cb;
        end while (layer.occ[map][p]);
        layer.guest[map][p] = 1'b1;
      end
      2: begin
        // array 5 keeps all 64 blocks of position 5 of kb 1 and takes 8
        // blocks of position 4 as guest
        layer = sparse_layer("array_over_64", 1, 4, 4, 512, 16);
        layer.occupancy_pct = 20;
        sparse_spread(layer);
        layer.build();
        for (cb = 0; cb < 64; cb++) begin
          map = 64 + cb;
          layer.occ[map][5]   = 1'b1;
          layer.guest[map][5] = 1'b0;
          layer.occ[map][4]   = cb < 8;
          layer.guest[map][4] = cb < 8;
        end
      end
      default: begin
        layer = sparse_layer("past_top", 1, 6, 6, 64, 72);
        layer.occupancy_pct = 50;
        sparse_spread(layer);
        layer.build();
      end
    endcase
    void'(layer.pack());
    return layer;
  endfunction

  task sparse_format_case(int unsigned error);
    sk_sparse_layer        layer = sparse_broken(error);
    sk_sparse_layer        after;
    int unsigned           first_k = 8 * layer.group_kbs_of_layer();
    int unsigned           err_lo;
    int unsigned           err_hi;
    int unsigned           value;
    int unsigned           written = 0;
    int unsigned           wrong = 0;
    int unsigned           late = 0;
    int                    status;
    int                    expected_code[3] = '{5, 6, 7};
    bit                    ended;

    env.load(layer);
    if (error == 3) begin
      layer.wt_addr = 40'(41'h100_0000_0000 - 41'(layer.wt.size()) + 41'd32);
      env.mem.write_bytes(layer.wt_addr, layer.wt);
    end

    // the model must see the same error, and it gives the first k-group
    status = env.scoreboard.run_model(layer, layer.k);
    sk_report::check(status == expected_code[error-1], $sformatf(
                     "%s: model returned %0d, expected format error %0d",
                     layer.name,
                     status,
                     expected_code[error-1]
                     ));
    status = env.scoreboard.run_model(layer, first_k);
    sk_report::check(status == 0, $sformatf(
                     "%s: model of the first k-group returned %0d", layer.name, status));

    env.read(sk_reg::err_addr_lo, err_lo);
    env.read(sk_reg::err_addr_hi, err_hi);
    sparse_job(layer, sk_reg::result_bad_weights, ended);
    if (!ended) return;

    // outputs
    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned index = (y * layer.wo + x) * layer.k + kk;
          if (layer.write_count[index] == 0) continue;
          written++;
          if (kk >= first_k) late++;
          else if (env.mem.read_byte(pixel + 40'(kk)) != model_out[(y*layer.wo+x)*first_k+kk])
            wrong++;
        end
      end
    end
    sk_report::note($sformatf("%s: %0d output bytes written", layer.name, written));
    sk_report::check(late == 0, $sformatf(
                     "%s: %0d output bytes of the failing k-group or later written", layer.name,
                     late));
    sk_report::check(wrong == 0, $sformatf(
                     "%s: %0d output bytes of the first k-group written wrong", layer.name, wrong));
    env.write_check.remove(layer);

    // no log entry, ERR_ADDR unchanged
    env.expect_reg(sk_reg::errlog_status, 0, $sformatf("%s: ERRLOG_STATUS", layer.name));
    env.expect_reg(sk_reg::err_addr_lo, err_lo, $sformatf("%s: ERR_ADDR_LO", layer.name));
    env.expect_reg(sk_reg::err_addr_hi, err_hi, $sformatf("%s: ERR_ADDR_HI", layer.name));
    env.expect_reg(sk_reg::suspect, 0, $sformatf("%s: SUSPECT", layer.name));

    // a good job runs next
    after = sparse_layer($sformatf("after_error%0d", error), 1, 7, 9, 40, 20);
    sparse_spread(after);
    after.build();
    env.load(after);
    sparse_job(after, sk_reg::result_ok, ended);
  endtask

  task sparse_format();
    if (!sparse_build_needed("sparse_format")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 100);
    sparse_ring(4);
    for (int unsigned error = 1; error <= 3; error++) sparse_format_case(error);
  endtask

  // -------------------------------------------------------------------------
  // sparse_target
  // -------------------------------------------------------------------------
  // The 56x56x64 to 64 layer, pad 1, with 410 of its 1,024 blocks stored at
  // random places and no quota per position, against the dense build's
  // cycles for the same layer and memory latency, which +DENSE_CYCLES
  // carries from dense_target. The same blocks with every GUEST bit clear
  // are run for information.

  // Parts of the job's cycles, seen at the cluster's ports and the
  // sequencer's commit point. An idle cycle between the first and the last
  // block read is a pass gap while the cluster holds a command, a wait for
  // commit while the next pass may not start before the one two back has
  // committed, and another wait otherwise.
  typedef enum int {
    PART_LOAD,
    PART_FIRST_V,
    PART_BLOCKS,
    PART_GAPS,
    PART_COMMIT,
    PART_OTHER,
    PART_TAIL
  } target_part_e;

  int unsigned     target_parts[PART_TAIL+1];
  bit              target_watching;
  longint unsigned target_load_end;
  longint unsigned target_ended;

  task target_watch();
    longint unsigned load_end = 0;
    longint unsigned first_read = 0;
    longint unsigned last_read = 0;
    longint unsigned ended = 0;
    int unsigned     idle_since_read[PART_TAIL+1];
    int unsigned     open_cmds = 0;
    int unsigned     passes_taken = 0;
    bit              reading;
    int unsigned     ahead;

    foreach (target_parts[k]) target_parts[k] = 0;
    foreach (idle_since_read[k]) idle_since_read[k] = 0;
    while (target_watching && ended == 0) begin
      @(negedge env.sys.clk);
      reading = |sk_tb_top.u_dut.wb_rd_en;
      if (load_end == 0 && sk_tb_top.u_dut.sd_done === 1'b1) load_end = env.sys.cycle;
      if (sk_tb_top.u_dut.u_seq.done_valid === 1'b1) ended = env.sys.cycle;
      if (reading) begin
        if (first_read == 0) first_read = env.sys.cycle;
        last_read = env.sys.cycle;
        target_parts[PART_BLOCKS]++;
        foreach (idle_since_read[k]) begin
          target_parts[k] += idle_since_read[k];
          idle_since_read[k] = 0;
        end
      end else if (first_read != 0) begin
        ahead = (passes_taken - int'(sk_tb_top.u_dut.u_seq.commit_ptr))
                % (1 << $bits(sk_tb_top.u_dut.u_seq.commit_ptr));
        if (open_cmds != 0) idle_since_read[PART_GAPS]++;
        else if (ahead >= 2) idle_since_read[PART_COMMIT]++;
        else idle_since_read[PART_OTHER]++;
      end
      if (sk_tb_top.u_dut.sw_valid === 1'b1 && sk_tb_top.u_dut.sw_ready === 1'b1) begin
        open_cmds++;
        if (sk_tb_top.u_dut.sw_first === 1'b1) passes_taken++;
      end
      if (sk_tb_top.u_dut.sw_done === 1'b1 && open_cmds != 0) open_cmds--;
    end
    target_parts[PART_FIRST_V] = int'(first_read - load_end);
    target_parts[PART_TAIL]    = int'(ended - last_read);
    target_load_end            = load_end;
    target_ended               = ended;
  endtask

  task sparse_target();
    sk_sparse_layer  layers     [2];
    int unsigned     places     [$];
    int unsigned     job_cycles [2];
    int unsigned     busy_cycles[2];
    longint unsigned dense_cycles = 0;
    int              per_array  [16];
    int              most = 0;
    int              least = 64;
    real             ratio;
    bit              ended;

    if (!sparse_build_needed("sparse_target")) return;
    if (!$value$plusargs("DENSE_CYCLES=%d", dense_cycles) || dense_cycles == 0) begin
      sk_report::fail("sparse_target needs the dense build's cycles of the layer (+DENSE_CYCLES)");
      return;
    end
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    sparse_ring(3);

    for (int unsigned i = 0; i < 1024; i++) places.push_back(i);
    places.shuffle();

    foreach (layers[i]) begin
      layers[i] = sparse_layer(i == 0 ? "target_balanced" : "target_unbalanced", 1, 56, 56, 64, 64);
      layers[i].from_dense = 1;
      layers[i].occupancy_pct = 100;
      layers[i].build();
      foreach (layers[i].occ[m]) layers[i].occ[m] = 0;
      for (int unsigned b = 0; b < 410; b++) layers[i].occ[places[b]/16][places[b]%16] = 1'b1;
      if (i == 0) void'(layers[i].mark());
      else foreach (layers[i].guest[m]) layers[i].guest[m] = 0;
      void'(layers[i].pack());
      env.load(layers[i]);
      if (i == 0) begin
        target_watching = 1;
        fork
          target_watch();
        join_none
      end
      sparse_job(layers[i], sk_reg::result_ok, ended);
      target_watching = 0;
      if (!ended) return;
      env.read(sk_reg::job_cycles, job_cycles[i]);
      env.read(sk_reg::busy_cycles, busy_cycles[i]);
    end

    layers[0].group_blocks(0, per_array);
    foreach (per_array[r]) begin
      most  = (per_array[r] > most) ? per_array[r] : most;
      least = (per_array[r] < least) ? per_array[r] : least;
    end
    ratio = real'(job_cycles[0]) / real'(dense_cycles);
    target_parts[PART_LOAD] = int'(target_load_end - (target_ended - job_cycles[0]));
    $display("MEASURE sparse_target memory read latency %0d cycles, write latency %0d cycles",
             env.mem.read_latency, env.mem.write_latency);
    $display("MEASURE sparse_target 410 of 1024 blocks stored, %0d to %0d per array",
             least, most);
    $display("MEASURE sparse_target job cycles %0d, busy cycles %0d, model pass work %0d",
             job_cycles[0], busy_cycles[0], layers[0].busy_estimate());
    $display("MEASURE sparse_target dense job cycles %0d, ratio %0.3f (target 0.5 at most)",
             dense_cycles, ratio);
    $display("MEASURE sparse_target parts: k-group load %0d, first V fill %0d, block reads %0d, pass gaps %0d, wait for commit %0d, other waits %0d, last drain and write-out %0d",
             target_parts[PART_LOAD], target_parts[PART_FIRST_V], target_parts[PART_BLOCKS],
             target_parts[PART_GAPS], target_parts[PART_COMMIT], target_parts[PART_OTHER],
             target_parts[PART_TAIL]);
    $display("MEASURE sparse_target without guests: job cycles %0d, ratio %0.3f, model pass work %0d",
             job_cycles[1], real'(job_cycles[1]) / real'(dense_cycles),
             layers[1].busy_estimate());
    sk_report::check(ratio <= 0.5, $sformatf(
                     "sparse job cycles %0d are %0.3f of the dense %0d, above 0.5",
                     job_cycles[0], ratio, dense_cycles));
  endtask

  // -------------------------------------------------------------------------
  // sparse_retry
  // -------------------------------------------------------------------------
  // One transient per job, each recovered with exact outputs written once:
  // a double error in a block list word, in a weight bank word and in a guest
  // V word, and a partial-sum flip in an array. The sparse RAMs are found
  // through VPI by shape (list 64 words of 18 bits per array, bank 256 words
  // of two 104-bit codewords, V 32 words of two 104-bit codewords, home then
  // guest, narrowed by a path match in +GUEST_V), so the test names no
  // scratchpad instance.
  function void sparse_rams(int unsigned depth, int unsigned width, int unsigned other_width,
                            string match, output int found[$]);
    int count = sk_ram_scan("sk_tb_top.u_dut.u_spad");
    found.delete();
    for (int i = 0; i < count; i++) begin
      string path = sk_ram_path(i);
      bit    named = match == "";
      if (sk_ram_depth(i) != int'(depth)) continue;
      if (sk_ram_width(i) != int'(width) && sk_ram_width(i) != int'(other_width)) continue;
      for (int c = 0; c + match.len() <= path.len() && !named; c++)
      named = path.substr(c, c + match.len() - 1) == match;
      if (named) found.push_back(i);
    end
  endfunction

  // Flips bits first and first + 1 of word 0 of the RAMs once the first
  // output burst is accepted, or, with on_write, once word 0 of the first RAM
  // is next written after that
  bit sparse_stop;

  task sparse_ram_flip(int rams[$], bit on_write, int first);
    longint unsigned bursts = env.mem.aw_count;
    int              read;
    int              write;
    int              read_addr;
    int              write_addr;

    while (!sparse_stop && env.mem.aw_count == bursts) env.cycles(1);
    if (on_write) begin
      while (!sparse_stop) begin
        @(negedge env.sys.clk);
        void'(sk_ram_access(rams[0], read, write, read_addr, write_addr));
        if (write == 1 && write_addr == 0) break;
      end
    end
    @(negedge env.sys.clk);
    if (sparse_stop) return;
    foreach (rams[i]) begin
      void'(sk_ram_flip(rams[i], 0, first));
      void'(sk_ram_flip(rams[i], 0, first + 1));
      sk_report::note($sformatf("fault: flipped bits %0d and %0d of word 0 of %s at cycle %0d",
                                first, first + 1, sk_ram_path(rams[i]), env.sys.cycle));
    end
  endtask

  task sparse_retry();
    string       names  [4] = '{"list_word", "bank_word", "guest_v_word", "lane_flip"};
    int unsigned sources[4] = '{SparseSourceListRam, SparseSourceWeightRam, SparseSourceVRam, 5};
    int unsigned kinds  [4] = '{SparseKindRam, SparseKindRam, SparseKindRam, SparseKindLane};
    string       guest_match = "";
    sk_fault     fault = new(env.sys);
    bit          listed = 0;

    if (!sparse_build_needed("sparse_retry")) return;
    void'($value$plusargs("GUEST_V=%s", guest_match));
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    sparse_ring(3);

    foreach (names[i]) begin
      sk_sparse_layer layer = sparse_layer(names[i], 1, 16, 16, 32, 16);
      int             rams     [$];
      int             bits     [$];
      int             per_array[16];
      bit             ended;
      bit             found;
      int unsigned    entries;

      layer.occupancy_pct = 60;
      sparse_spread(layer);
      layer.build();

      // every array holds a block, and array 4 reads guest words of cb 0
      layer.occ[0][3]   = 1'b1;
      layer.guest[0][3] = 1'b1;
      void'(layer.pack());
      layer.group_blocks(0, per_array);
      foreach (per_array[r])
      sk_report::check(per_array[r] > 0, $sformatf("%s: array %0d holds no block", names[i], r));
      env.load(layer);

      case (i)
        0: sparse_rams(64, 18, 16 * 18, "", rams);
        1: sparse_rams(256, 208, 104, "", rams);
        2: sparse_rams(32, 208, 208, guest_match, rams);
        default: ;
      endcase
      if (i < 3 && rams.size() == 0) begin
        int count = sk_ram_scan("sk_tb_top.u_dut.u_spad");
        sk_report::fail($sformatf("%s: no RAM of that shape among the %0d under the scratchpad",
                                  names[i], count));
        for (int r = 0; r < count && !listed; r++)
        sk_report::note($sformatf("  %s: %0d words of %0d bits", sk_ram_path(r), sk_ram_depth(r),
                                  sk_ram_width(r)));
        listed = 1;
        continue;
      end
      if (i < 2) rams = '{rams[0]};

      sparse_stop = 0;
      bits.push_back(9);
      fork
        begin
          if (i < 3) begin
            sparse_ram_flip(rams, i == 2, (i == 2) ? 104 : 0);
          end else begin
            sk_fault_site site = sk_fault::pe_reg(SK_SITE_PE_PSUM, 5, 3, 4, bits);
            bit           done;
            fault.armed = 1;
            fault.deposit_when_busy(site, 3, job_bound(layer), done);
          end
        end
      join_none
      sparse_job(layer, sk_reg::result_ok, ended);
      sparse_stop = 1;
      fault.armed = 0;
      if (!ended) return;

      sparse_log_find(sources[i], kinds[i], found, entries);
      sk_report::check(found, $sformatf(
                       "%s: no log entry of source %0d and kind %0d among %0d",
                       names[i],
                       sources[i],
                       kinds[i],
                       entries
                       ));
      env.expect_reg(sk_reg::suspect, 0, $sformatf("%s: SUSPECT", names[i]));
    end
  endtask

  // -------------------------------------------------------------------------
  // sparse_reset
  // -------------------------------------------------------------------------
  // A reset while a sparse job has reads in flight (its weight stream load
  // among them) and one while it has writes in flight, each followed by an
  // access in the first cycle after rst_n rises, then a sparse job that runs
  // to its end
  task sparse_reset();
    sk_sparse_layer victim;
    sk_sparse_layer after;
    sk_layer        jobs   [$];
    bit             done;

    if (!sparse_build_needed("sparse_reset")) return;
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int on_writes = 0; on_writes < 2; on_writes++) begin
      victim = sparse_layer(on_writes ? "victim_writes" : "victim_reads", 1, 16, 16, 40, 24);
      victim.occupancy_pct = 60;
      sparse_spread(victim);
      victim.build();
      reset_into(on_writes != 0, done, victim);
      if (!done) return;
      env.write_check.remove(victim);
    end

    after = sparse_layer("after_reset", 1, 10, 11, 24, 20);
    sparse_spread(after);
    after.build();
    env.load(after);
    sk_report::note(after.describe());
    jobs.push_back(after);
    run_jobs(jobs, 3);
  endtask

  `include "sk_tests_sparse_walk.svh"
  `include "sk_tests_sparse_cost.svh"
  `include "sk_tests_sparse_space.svh"
