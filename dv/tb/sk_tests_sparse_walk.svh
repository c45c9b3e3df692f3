// ---------------------------------------------------------------------------
// sk_tests_sparse_walk.svh : sparse list walker and k-group edge tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  // -------------------------------------------------------------------------
  // Sparse RAMs and events
  // -------------------------------------------------------------------------
  static function int sparse_find(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return i;
    return -1;
  endfunction

  static function int sparse_index_after(string text, string key);
    int at = sparse_find(text, {key, "["});
    int value = 0;
    if (at < 0) return -1;
    for (int i = at + key.len() + 1; i < text.len() && text[i] != "]"; i++)
    value = value * 10 + int'(text[i] - "0");
    return value;
  endfunction

  // RAM of one array and half whose path holds part, with the array index
  // in the brackets after key; -1 when none
  function int sparse_ram(string part, string key, int array, int half);
    int count = sk_ram_scan("sk_tb_top.u_dut.u_spad");
    for (int i = 0; i < count; i++) begin
      string path = sk_ram_path(i);
      int    at_half = sparse_index_after(path, "g_half");
      if (sparse_find(path, part) < 0) continue;
      if (sparse_index_after(path, key) != array) continue;
      if ((at_half < 0 ? 0 : at_half) != half) continue;
      return i;
    end
    sk_report::fail($sformatf("no RAM %s of array %0d half %0d", part, array, half));
    return -1;
  endfunction

  function int sparse_list_length(int array);
    return int'(sk_tb_top.u_dut.sd_len[7*array+:7]);
  endfunction

  // Waits for the count-th chunk command of chunk 0 taken since the call
  bit sparse_watch;

  task sparse_wait_commands(int unsigned count, longint unsigned limit, output bit done,
                            output bit acc_half);
    longint unsigned begun = env.sys.cycle;
    int unsigned     seen = 0;
    done = 0;
    acc_half = 0;
    while (sparse_watch && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.sw_valid === 1'b1 && sk_tb_top.u_dut.sw_ready === 1'b1
          && sk_tb_top.u_dut.sw_chunk == 0) begin
        seen++;
        acc_half = sk_tb_top.u_dut.sw_acc_half;
        if (seen == count) begin
          done = 1;
          return;
        end
      end
    end
  endtask

  task sparse_wait_signal(string which, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (sparse_watch && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      case (which)
        "sw_done":      done = sk_tb_top.u_dut.sw_done === 1'b1;
        "cl_pass_done": done = sk_tb_top.u_dut.cl_pass_done === 1'b1;
        default:        done = sk_tb_top.u_dut.sd_done === 1'b1;
      endcase
      if (done) return;
    end
  endtask

  // Flips bits 0 and 1 of one word and notes it. A word can hold several
  // codewords, and two random neighbours could fall in two of them and give
  // two single errors, so both bits are taken from the first.
  function void sparse_double(int ram, int addr, string what);
    int first = 0;
    void'(sk_ram_flip(ram, addr, first));
    void'(sk_ram_flip(ram, addr, first + 1));
    sk_report::note($sformatf("fault: %s, bits %0d and %0d of word %0d of %s at cycle %0d", what,
                              first, first + 1, addr, sk_ram_path(ram), env.sys.cycle));
  endfunction

  // Log entries of the job, printed, with the given source (any source
  // below 16 for -1) and kind
  task sparse_expect_log(string what, int source, int unsigned kind);
    int unsigned data0[$];
    int unsigned count = 0;
    retry_log(what, data0);
    foreach (data0[i]) begin
      int unsigned at = (data0[i] >> 24) & 32'h1f;
      if (((data0[i] >> 29) & 32'h7) != kind) continue;
      if (source < 0 ? at < 16 : at == source) count++;
    end
    sk_report::check(count > 0, $sformatf("%s: no log entry of source %0d and kind %0d", what, source,
                                          kind));
    env.expect_reg(sk_reg::suspect, 0, $sformatf("%s: SUSPECT", what));
  endtask

  // First list entry of every array in one k-group: its cb, or -1, and
  // whether it is a guest block
  function void sparse_first_entries(sk_sparse_layer layer, int unsigned group, output int cb[16],
                                     output bit guest[16]);
    int unsigned nkb = layer.group_kbs_of_layer();
    foreach (cb[r]) begin
      cb[r] = -1;
      guest[r] = 0;
    end
    for (int unsigned chunk = 0; chunk < layer.chunk_count(); chunk++)
    for (int unsigned kb = group * nkb; kb < (group + 1) * nkb && kb < layer.kb_count; kb++)
    for (int unsigned cbi = 8 * chunk; cbi < 8 * chunk + 8 && cbi < layer.cb_count; cbi++)
    for (int p = 0; p < 16; p++) begin
      int unsigned map = kb * layer.cb_count + cbi;
      int          r = layer.guest[map][p] ? (p + 1) % 16 : p;
      if (!layer.occ[map][p] || cb[r] >= 0) continue;
      cb[r] = int'(cbi);
      guest[r] = layer.guest[map][p];
    end
  endfunction

  // Arrays whose first entries of k-groups 0 and 1 name different cbs or
  // slots; the test needs most of them
  function void sparse_head_change(sk_sparse_layer layer, string what);
    int          cb0   [16];
    int          cb1   [16];
    bit          guest0[16];
    bit          guest1[16];
    int unsigned cbs = 0;
    int unsigned slots = 0;
    sparse_first_entries(layer, 0, cb0, guest0);
    sparse_first_entries(layer, 1, cb1, guest1);
    foreach (cb0[r]) begin
      if (cb0[r] >= 0 && cb1[r] >= 0 && cb0[r] != cb1[r]) cbs++;
      if (cb0[r] >= 0 && cb1[r] >= 0 && guest0[r] != guest1[r]) slots++;
    end
    sk_report::note($sformatf("%s: %0d arrays change the cb of entry 0 at the k-group change, %0d its slot",
                              what, cbs, slots));
    sk_report::check(cbs >= 12, $sformatf("%s: only %0d arrays change the cb of entry 0", what, cbs));
  endfunction

  // A 3x3 layer of two k-groups: kb 0 stores every position of cb 0 and
  // the second k-group stores nothing in cb 0 and every position of cb 1
  // in its first kb, so entry 0 of most lists names cb 0 in one k-group
  // and cb 1 or later in the other
  function sk_sparse_layer sparse_two_groups(string name, int unsigned size, int unsigned c,
                                             int unsigned k);
    sk_sparse_layer layer = sparse_layer(name, 1, size, size, c, k);
    int unsigned    nkb;
    layer.occupancy_pct = 35;
    sparse_spread(layer);
    layer.build();
    nkb = layer.group_kbs_of_layer();
    layer.occ[0] = 16'hffff;
    for (int unsigned kb = nkb; kb < 2 * nkb && kb < layer.kb_count; kb++)
    layer.occ[kb*layer.cb_count] = 16'h0000;
    layer.occ[nkb*layer.cb_count+1] = 16'hffff;
    void'(layer.mark());
    void'(layer.pack());
    return layer;
  endfunction

  // -------------------------------------------------------------------------
  // sparse_head_group
  // -------------------------------------------------------------------------
  // 16x16x64 to 128, pad 1: two k-groups of 8 kbs, with the first list
  // entries of the two k-groups on different cbs (and some on different
  // slots), so a head read ahead in the last pass of k-group 0 and used by
  // the first pass of k-group 1 gives wrong output or a failed update
  // count. Then the same with 56x56 inputs. The job must be exact.
  task sparse_head_group();
    sk_sparse_layer layer;
    bit             ended;

    if (!sparse_build_needed("sparse_head_group")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);
    layer = sparse_two_groups("head_group", 16, 64, 128);
    sparse_head_change(layer, layer.name);
    env.load(layer);
    sparse_job(layer, sk_reg::result_ok, ended);
    env.expect_reg(sk_reg::errlog_status, 0, "head_group: ERRLOG_STATUS");
  endtask

  // -------------------------------------------------------------------------
  // sparse_head_repair
  // -------------------------------------------------------------------------
  // A double error in list entry 0, 1 or 3 of one array, flipped while a
  // pass runs, so that the walker reads it ahead for the next pass; the
  // list is repaired and the head read before the repair must not be used.
  // One job per entry, each exact with the list error logged.
  task sparse_head_repair();
    int unsigned entries[3] = '{0, 1, 3};
    sparse_watch = 0;
    if (!sparse_build_needed("sparse_head_repair")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);

    foreach (entries[e]) begin
      sk_sparse_layer layer = sparse_layer($sformatf("repair_entry%0d", entries[e]), 1, 16, 16, 64,
                                           64);
      int             per_array[16];
      int             array = -1;
      int             pass = $urandom_range(3, 12);
      bit             ended;

      layer.occupancy_pct = 40;
      sparse_spread(layer);
      layer.build();
      layer.group_blocks(0, per_array);
      for (int r = 0; r < 16 && array < 0; r++) if (per_array[r] >= 8) array = r;
      env.load(layer);

      sparse_watch = 1;
      fork
        begin
          bit done;
          bit half;
          int ram = sparse_ram(".u_bl", "g_array", array, 0);
          sparse_wait_commands(pass, job_bound(layer), done, half);
          if (done) env.cycles($urandom_range(4, 4 * per_array[array] - 4));
          if (done && ram >= 0)
            sparse_double(ram, entries[e], $sformatf("list entry %0d of array %0d in pass %0d",
                                                     entries[e], array, pass - 1));
        end
      join_none
      sparse_job(layer, sk_reg::result_ok, ended);
      sparse_watch = 0;
      if (!ended) return;
      sparse_expect_log(layer.name, SparseSourceListRam, SparseKindRam);
    end
  endtask

  // -------------------------------------------------------------------------
  // sparse_head_stop
  // -------------------------------------------------------------------------
  // A job aborted in mid-pass, after its walkers have read ahead, then a
  // job with other first list entries; then the same after a FAULT stop
  // (a lane flip in every pass attempt of array 6 from one pass on). The
  // job after each stop must be exact.
  task sparse_head_stop();
    sk_sparse_layer victim;
    sk_sparse_layer after;
    bit             ended;

    if (!sparse_build_needed("sparse_head_stop")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);

    for (int stop = 0; stop < 2; stop++) begin
      int pass = $urandom_range(3, 10);

      // the victim's k-group stores every position of cb 0 in kb 0
      victim = sparse_layer(stop ? "victim_fault" : "victim_abort", 1, 16, 16, 64, 64);
      victim.occupancy_pct = 40;
      sparse_spread(victim);
      victim.build();
      victim.occ[0] = 16'hffff;
      void'(victim.mark());
      void'(victim.pack());
      env.load(victim);

      sparse_watch = 1;
      fork
        begin
          bit done;
          bit half;
          sparse_wait_commands(pass, job_bound(victim), done, half);
          if (done && stop == 0) begin
            env.cycles($urandom_range(8, 60));
            env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
            sk_report::note($sformatf("abort written at cycle %0d", env.sys.cycle));
          end
          // every pass attempt from then on meets a flip, so the first
          // pass to fail three times stops the job
          fault.armed = stop == 1;
          while (done && stop == 1) begin
            int           bits[$] = '{$urandom_range(0, 20)};
            sk_fault_site site = sk_fault::pe_reg(SK_SITE_PE_PSUM, 6, 3, 4, bits);
            fault.deposit_when_busy(site, 2, job_bound(victim), done);
            if (done) sparse_wait_commands(1, job_bound(victim), done, half);
          end
        end
      join_none
      sparse_job(victim, stop ? res_fault : res_aborted, ended);
      sparse_watch = 0;
      fault.armed = 0;
      if (!ended) return;
      env.write_check.remove(victim);
      clear_job_state();

      // the job after the stop has nothing in cb 0
      after = sparse_layer(stop ? "after_fault" : "after_abort", 1, 16, 16, 64, 64);
      after.occupancy_pct = 40;
      sparse_spread(after);
      after.build();
      foreach (after.occ[m]) if (m % after.cb_count == 0) after.occ[m] = 16'h0000;
      after.occ[1] = 16'hffff;
      void'(after.mark());
      void'(after.pack());
      env.load(after);
      sparse_job(after, sk_reg::result_ok, ended);
      if (!ended) return;
      env.expect_reg(sk_reg::errlog_status, 0, $sformatf("%s: ERRLOG_STATUS", after.name));
    end
  endtask

  // -------------------------------------------------------------------------
  // sparse_head_deep
  // -------------------------------------------------------------------------
  // 3x3 layers with C above 512: one kb per k-group, so the lists hold the
  // blocks of many chunks and the walkers read ahead across chunk ends and
  // k-group changes. The first entries of k-groups 0 and 1 name different
  // cbs, whole chunks are empty in some arrays, and no array holds more
  // than 64 blocks. Exact output.
  task sparse_head_deep();
    sk_layer jobs[$];
    int unsigned channels[2] = '{$urandom_range(513, 1100), $urandom_range(1500, 2048)};

    if (!sparse_build_needed("sparse_head_deep")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);

    foreach (channels[i]) begin
      sk_sparse_layer layer = sparse_layer($sformatf("deep%0d", i), 1, $urandom_range(3, 7),
                                           $urandom_range(3, 7), channels[i], $urandom_range(9, 20));
      int unsigned    chunks;
      layer.occupancy_pct = 2;
      sparse_spread(layer);
      layer.build();
      chunks = layer.chunk_count();

      // kb 0 starts at cb 0, kb 1 at cb 9; chunk 2 of kb 0 is empty
      for (int unsigned kb = 0; kb < layer.kb_count; kb++) begin
        for (int unsigned cb = 0; cb < layer.cb_count; cb++) begin
          int unsigned map = kb * layer.cb_count + cb;
          if (kb == 0 && cb == 0) layer.occ[map] = 16'hffff;
          if (kb == 1 && cb < 9) layer.occ[map] = 16'h0000;
          if (kb == 1 && cb == 9) layer.occ[map] = 16'hffff;
          if (kb == 0 && cb / 8 == 2) layer.occ[map] = 16'h0000;
          // dense chunks in chunk 1 of every kb, within the 64-block limit
          if (cb / 8 == 1 && cb % 2 == 0) layer.occ[map] = 16'hffff;
        end
      end
      void'(layer.mark());
      void'(layer.pack());
      sparse_head_change(layer, layer.name);
      sk_report::note($sformatf("%s: %0d chunks per pass", layer.name, chunks));
      env.load(layer);
      sk_report::note(layer.describe());
      jobs.push_back(layer);
    end
    run_jobs(jobs, 3);
  endtask

  // -------------------------------------------------------------------------
  // sparse_lane_last
  // -------------------------------------------------------------------------
  // 16x16x64 to 64, pad 1, 410 of 1,024 blocks at random places, balanced to
  // 25 or 26 per array. A partial sum of the array with the most blocks is
  // flipped in the last block of a pass, when the arrays with fewer blocks
  // have finished theirs and wait for the next pass. The pass is rerun and
  // the job is exact.
  task sparse_lane_last();
    sk_sparse_layer layer;
    int unsigned    places   [$];
    int             per_array[16];
    int             slowest = 0;
    bit             ended;

    if (!sparse_build_needed("sparse_lane_last")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);

    for (int unsigned i = 0; i < 1024; i++) places.push_back(i);
    places.shuffle();
    layer = sparse_layer("lane_last", 1, 16, 16, 64, 64);
    layer.from_dense = 1;
    layer.occupancy_pct = 100;
    layer.build();
    foreach (layer.occ[m]) layer.occ[m] = 0;
    for (int unsigned b = 0; b < 410; b++) layer.occ[places[b]/16][places[b]%16] = 1'b1;
    void'(layer.mark());
    void'(layer.pack());
    layer.group_blocks(0, per_array);
    foreach (per_array[r]) if (per_array[r] > per_array[slowest]) slowest = r;
    foreach (per_array[r])
    sk_report::check(per_array[r] + 1 >= per_array[slowest], $sformatf(
                     "array %0d holds %0d blocks, the slowest %0d", r, per_array[r],
                     per_array[slowest]));
    sk_report::note($sformatf("array %0d holds %0d blocks, the most", slowest, per_array[slowest]));
    env.load(layer);

    sparse_watch = 1;
    fault.armed  = 1;
    fork
      begin
        bit           done;
        bit           half;
        int           ram = sparse_ram(".u_wb", "g_array", slowest, 0);
        int           reads = 0;
        int           target = 4 * (per_array[slowest] - 1) + 1;
        int           bits[$] = '{$urandom_range(0, 20)};
        sk_fault_site site = sk_fault::pe_reg(SK_SITE_PE_PSUM, slowest, 3, 4, bits);

        sparse_wait_commands($urandom_range(4, 12), job_bound(layer), done, half);
        while (done && reads < target) begin
          int rd;
          int wr;
          int raddr;
          int waddr;
          @(negedge env.sys.clk);
          void'(sk_ram_access(ram, rd, wr, raddr, waddr));
          if (rd == 1) reads++;
        end
        sk_report::note($sformatf("last block of array %0d read at cycle %0d", slowest,
                                  env.sys.cycle));
        if (done) env.cycles(14);
        if (done) fault.deposit_when_busy(site, 1, 200, done);
        sk_report::check(done, "lane_last: the flip did not fire");
      end
    join_none
    sparse_job(layer, sk_reg::result_ok, ended);
    sparse_watch = 0;
    fault.armed  = 0;
    if (!ended) return;
    sparse_expect_log(layer.name, -1, SparseKindLane);
  endtask

  // -------------------------------------------------------------------------
  // sparse_acc_group
  // -------------------------------------------------------------------------
  // 16x16x64 to 128, pad 1, two k-groups. A double error in an accumulator
  // word of the last pass of k-group 0, flipped just before the drain reads
  // it, reruns that pass after k-group 1 may have begun to load. Exact
  // output, with the accumulator error logged.
  task sparse_acc_group();
    sk_sparse_layer layer;
    int             per_array[16];
    int             array = -1;
    int unsigned    passes;
    bit             ended;

    if (!sparse_build_needed("sparse_acc_group")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);

    layer = sparse_two_groups("acc_group", 16, 64, 128);
    layer.group_blocks(0, per_array);
    for (int r = $urandom_range(0, 15), n = 0; n < 16 && array < 0; n++, r = (r + 1) % 16)
    if (per_array[r] > 0) array = r;
    passes = 16;
    env.load(layer);

    sparse_watch = 1;
    fork
      begin
        bit done;
        bit half;
        int ram;
        sparse_wait_commands(passes, job_bound(layer), done, half);
        if (done) sparse_wait_signal("sw_done", job_bound(layer), done);
        if (done) env.cycles(30);
        ram = sparse_ram(".g_acc[", "g_acc", array, half);
        while (done && ram >= 0) begin
          int rd;
          int wr;
          int raddr;
          int waddr;
          @(negedge env.sys.clk);
          void'(sk_ram_access(ram, rd, wr, raddr, waddr));
          if (rd == 1) begin
            sparse_double(ram, raddr, $sformatf("drain read of array %0d, last pass of k-group 0",
                                                array));
            break;
          end
        end
      end
    join_none
    sparse_job(layer, sk_reg::result_ok, ended);
    sparse_watch = 0;
    if (!ended) return;
    sparse_expect_log(layer.name, 19, SparseKindRam);
  endtask

  // -------------------------------------------------------------------------
  // sparse_wrap
  // -------------------------------------------------------------------------
  // C = 2,048 and every input -128, so V = -512 at position 5 of every tile
  // and 0 elsewhere, with U = -2,048 at position 5 and the guest marks
  // alternating by cb, so each product is +2^20 and home and guest split
  // the lane's blocks. Storing position 5 of every cb puts 256 blocks on
  // arrays 5 and 6, beyond 64 each, so that job must end with BAD_WEIGHTS.
  // The largest legal set, 128 cbs (64 home, 64 guest), gives each lane
  // 2^30, on lane 0 alone and then on all eight lanes, whose checksum lane
  // wraps. Lane 0's bias cancels its sum, so its outputs are 0 only when
  // the sum is exact. Both must match the model and end OK.
  function sk_sparse_layer sparse_wrap_layer(string name, int unsigned cbs, int unsigned lanes);
    sk_sparse_layer layer = sparse_layer(name, 1, 4, 4, 2048, 8);
    int             bias = -(int'(cbs) * 8 * (1 << 20) / 4);

    layer.occupancy_pct = 0;
    layer.build();
    foreach (layer.in_t[i]) layer.in_t[i] = 8'h80;
    foreach (layer.occ[m]) begin
      layer.occ[m]   = (m < cbs) ? 16'h0020 : 16'h0000;
      layer.guest[m] = (m < cbs && m % 2 == 1) ? 16'h0020 : 16'h0000;
    end
    for (int unsigned kk = 0; kk < lanes; kk++)
    for (int unsigned cc = 0; cc < layer.c; cc++) layer.u[(kk*layer.c+cc)*16+5] = -16'sd2048;
    for (int b = 0; b < 4; b++) begin
      layer.par[b]   = 8'(bias >> (8 * b));
      layer.par[4+b] = (b == 0) ? 8'd1 : 8'd0;
    end
    layer.par[8] = 8'd0;
    void'(layer.pack());
    return layer;
  endfunction

  task sparse_wrap();
    sk_sparse_layer layers   [3];
    int             status;
    int             expected [3] = '{6, 0, 0};
    bit             ended;

    if (!sparse_build_needed("sparse_wrap")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(4);

    layers[0] = sparse_wrap_layer("wrap_every_cb", 256, 1);
    layers[1] = sparse_wrap_layer("wrap_lane0", 128, 1);
    layers[2] = sparse_wrap_layer("wrap_all_lanes", 128, 8);
    foreach (layers[i]) begin
      env.load(layers[i]);
      status = env.scoreboard.run_model(layers[i], layers[i].k);
      sk_report::check(status == expected[i], $sformatf(
                       "%s: model returned %0d, expected %0d", layers[i].name, status,
                       expected[i]));
      sparse_job(layers[i], (i == 0) ? sk_reg::result_bad_weights : sk_reg::result_ok, ended);
      if (!ended) return;
      if (i == 0) env.write_check.remove(layers[i]);
      for (int unsigned y = 0; y < layers[i].ho && i > 0; y++)
      for (int unsigned x = 0; x < layers[i].wo; x++) begin
        byte seen = env.mem.read_byte(layers[i].out_addr + 40'(y * layers[i].out_row_stride)
                                      + 40'(x * layers[i].out_pix_stride));
        sk_report::check(seen == 0, $sformatf("%s: lane 0 output (%0d, %0d) is %0d, not 0",
                                              layers[i].name, y, x, seen));
      end
    end
  endtask
