// ---------------------------------------------------------------------------
// sk_tests_conv1.svh : 1x1 layer tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the retry tests.

  task conv1_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "conv1_random": conv1_random();
      "conv1_clean":  conv1_clean();
      "conv1_limits": conv1_limits();
      "conv1_retry":  conv1_retry();
      "conv1_rate":   conv1_rate();
      default:        found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // 1x1 geometry
  // -------------------------------------------------------------------------
  // CB ranges of the five region shapes of a 1x1 layer: 8X8, 8X4, 4X4, 4X2
  // and 2X2
  static function void conv1_cb_range(int unsigned shape, output int unsigned low,
                                      output int unsigned high);
    int unsigned limits[6] = '{0, 16, 32, 64, 128, 256};
    low  = limits[shape] + 1;
    high = limits[shape+1];
  endfunction

  static function longint unsigned conv1_tiles(sk_layer layer);
    return ((longint'(layer.h) + 3) / 4) * ((longint'(layer.w) + 3) / 4);
  endfunction

  // One busy cycle per (tile, weight block) pair
  static function longint unsigned conv1_busy(sk_layer layer);
    return conv1_tiles(layer) * longint'(layer.kb_count) * longint'(layer.cb_count);
  endfunction

  // Rough job length: 8 array cycles per block of every pass, the input
  // read, and one write piece per pixel and k-group, added rather than
  // overlapped
  function longint unsigned conv1_cycles(sk_layer layer);
    sk_pass_t        passes[$];
    longint unsigned nkb = group_kbs(layer.cb_count);
    longint unsigned groups = (layer.kb_count + nkb - 1) / nkb;
    longint unsigned cycles = 3000;

    layer_passes(layer, passes);
    foreach (passes[p]) cycles += 8 * longint'(passes[p].nkb) * layer.cb_count + 120;
    cycles += longint'(layer.h) * layer.w * ((layer.c + 31) / 32 + 1) * 2;
    cycles += longint'(layer.h) * layer.w * groups * 6;
    return cycles;
  endfunction

  // -------------------------------------------------------------------------
  // Layers
  // -------------------------------------------------------------------------
  // A random 1x1 layer whose C falls in the CB range of the given region
  // shape, mostly not a multiple of 8. H and W favour 1 to 3 and odd sizes,
  // and K above 64 gives several k-groups. Sizes are redrawn until the job
  // fits max_cycles.
  function sk_layer conv1_random_layer(string name, int unsigned shape,
                                       longint unsigned max_cycles);
    sk_layer     layer;
    int unsigned cb_low;
    int unsigned cb_high;
    int unsigned c;
    int unsigned h;
    int unsigned w;
    int unsigned k;
    int unsigned slack = $urandom_range(0, 2);

    conv1_cb_range(shape, cb_low, cb_high);
    c = 8 * $urandom_range(cb_low, cb_high);
    if ($urandom_range(0, 3) != 0) c -= $urandom_range(1, 7);
    for (int attempt = 0; attempt < 200; attempt++) begin
      case ($urandom_range(0, 3))
        0:       h = $urandom_range(1, 3);
        1:       h = 2 * $urandom_range(2, 19) + 1;
        default: h = $urandom_range(4, (shape < 2) ? 48 : 20);
      endcase
      case ($urandom_range(0, 3))
        0:       w = $urandom_range(1, 3);
        1:       w = 2 * $urandom_range(2, 19) + 1;
        default: w = $urandom_range(4, (shape < 2) ? 48 : 20);
      endcase
      k = ($urandom_range(0, 9) < 4) ? $urandom_range(65, 200) : $urandom_range(1, 64);
      layer = new(name);
      layer.op            = 2'd2;
      layer.h             = h;
      layer.w             = w;
      layer.c             = c;
      layer.k             = k;
      layer.ho            = h;
      layer.wo            = w;
      layer.cb_count      = (c + 7) / 8;
      layer.kb_count      = (k + 7) / 8;
      layer.in_pix_slack  = 0;
      layer.in_row_slack  = 0;
      layer.out_pix_slack = 0;
      layer.out_row_slack = 0;
      if (conv1_cycles(layer) <= max_cycles) break;
    end
    return make_layer(name, 2, h, w, c, k, slack);
  endfunction

  // Inputs and weights of only -128 and 127, so the transform input, its sum
  // check and the accumulations reach their widest values
  function void conv1_extreme(sk_layer layer);
    foreach (layer.in_t[i]) layer.in_t[i] = $urandom_range(0, 1) ? 8'h80 : 8'h7f;
    for (int unsigned kk = 0; kk < layer.k; kk++) begin
      for (int unsigned cc = 0; cc < layer.c; cc++) begin
        int unsigned addr = ((kk / 8) * layer.cb_count + cc / 8) * sk_reg::dense1_block_bytes
                          + (cc % 8) * 8 + kk % 8;
        layer.wt[addr] = $urandom_range(0, 1) ? 8'h80 : 8'h7f;
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // One job at a time
  // -------------------------------------------------------------------------
  // Runs one loaded job and checks that it ends with the given result. A
  // job that ends OK is checked against the model and the write-once
  // checker, and its busy cycles against tiles x KB x CB; job_cycles is 0
  // otherwise. With clear, the interrupt causes, the error log and
  // CORR_COUNT are cleared at the end, so that the next job's end is seen.
  task conv1_job(sk_layer layer, int unsigned result, output int unsigned job_cycles,
                 input bit clear = 1);
    int unsigned count_before;
    int unsigned busy_cycles;
    int unsigned status;
    bit          ended;

    job_cycles = 0;
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    env.read(sk_reg::status, status);
    check_end(layer.name, result, 0, count_before);
    if (result != sk_reg::result_ok || sk_reg::result_of(status) != sk_reg::result_ok) begin
      env.write_check.remove(layer);
      if (clear) clear_job_state();
      return;
    end

    env.check_job(layer);
    env.read(sk_reg::job_cycles, job_cycles);
    env.read(sk_reg::busy_cycles, busy_cycles);
    sk_report::check(
        64'(busy_cycles) == conv1_busy(layer), $sformatf(
        "%s: BUSY_CYCLES %0d, expected tiles x KB x CB = %0d", layer.name, busy_cycles,
        conv1_busy(layer)));
    sk_report::note($sformatf("%s ended: %0d job cycles, %0d busy, estimate %0d", layer.name,
                              job_cycles, busy_cycles, conv1_cycles(layer)));
    if (clear) clear_job_state();
  endtask

  task conv1_memory();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
  endtask

  // -------------------------------------------------------------------------
  // conv1_random
  // -------------------------------------------------------------------------
  // Rings of random 1x1 layers against the model and the write-once checker.
  // The jobs cycle through the five region shapes, so every seed reaches C
  // above 512 (streamed weights).
  task conv1_random();
    sk_layer     jobs                           [$];
    int unsigned count = 8;
    int unsigned entries = $urandom_range(2, 5);
    int unsigned first_shape = $urandom_range(0, 4);

    if (env.sparse) begin
      sk_report::fail("conv1_random needs the dense build");
      return;
    end
    void'($value$plusargs("JOBS=%d", count));
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(50, 95);
    env.regs.max_ready_delay = $urandom_range(0, 2);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    sk_report::note($sformatf("ring of %0d entries, %0d jobs", entries, count));

    for (int unsigned i = 0; i < count; i++) begin
      sk_layer layer = conv1_random_layer($sformatf("conv1_%0d", i), (first_shape + i) % 5, 40_000);
      sk_report::note($sformatf("%s estimate %0d cycles", layer.name, conv1_cycles(layer)));
      jobs.push_back(layer);
    end
    run_jobs(jobs, entries);
  endtask

  // -------------------------------------------------------------------------
  // conv1_clean
  // -------------------------------------------------------------------------
  // Random 1x1 jobs without faults must end OK with no detection at all: an
  // empty error log, CORR_COUNT 0 and no suspect. Whole 4x4 tiles put pixels
  // in every row of every tile, which a wrong input sum check (s with a -1
  // term) fails, and one job in three uses only -128 and 127 (DR-6).
  task conv1_clean();
    int unsigned count = 8;

    if (env.sparse) begin
      sk_report::fail("conv1_clean needs the dense build");
      return;
    end
    void'($value$plusargs("JOBS=%d", count));
    fault_setup();
    conv1_memory();

    for (int unsigned i = 0; i < count; i++) begin
      sk_layer     layer;
      int unsigned data0       [$];
      int unsigned data1       [$];
      int unsigned corrected;
      int unsigned suspect;
      int unsigned job_cycles;
      bit          overflow;

      if (i % 2 == 0) begin
        layer = make_layer($sformatf("clean_%0d", i), 2, 4 * $urandom_range(1, 8),
                           4 * $urandom_range(1, 8), $urandom_range(1, 200),
                           $urandom_range(1, 100), $urandom_range(0, 2));
      end else begin
        layer = conv1_random_layer($sformatf("clean_%0d", i), $urandom_range(0, 4), 30_000);
      end
      // loaded again at a new place with the extreme payload
      if (i % 3 == 1) begin
        env.write_check.remove(layer);
        conv1_extreme(layer);
        env.load(layer);
      end
      env.write(sk_reg::corr_count, 0);
      conv1_job(layer, sk_reg::result_ok, job_cycles, 0);

      env.read(sk_reg::corr_count, corrected);
      env.read(sk_reg::suspect, suspect);
      read_log(data0, data1, overflow);
      foreach (data0[j])
        sk_report::note($sformatf("%s: log %s", layer.name, log_entry(data0[j], data1[j])));
      sk_report::check(data0.size() == 0 && !overflow, $sformatf(
                       "%s: %0d error log entries on a job without faults", layer.name,
                       data0.size()));
      sk_report::check(corrected == 0, $sformatf(
                       "%s: CORR_COUNT %0d on a job without faults", layer.name, corrected));
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h on a job without faults", layer.name, suspect));
      clear_job_state();
    end
  endtask

  // -------------------------------------------------------------------------
  // conv1_limits
  // -------------------------------------------------------------------------
  // Descriptor corners of 1x1 layers, each job under about 100,000 cycles
  task conv1_limits();
    sk_layer         ring         [$];
    sk_layer         layer;
    int unsigned     words        [16];
    int unsigned     count_before;
    int unsigned     job_cycles;
    int unsigned     value;
    bit              reached;
    bit              ended;
    bit [39:0]       ring_end;

    if (env.sparse) begin
      sk_report::fail("conv1_limits needs the dense build");
      return;
    end
    fault_setup();
    conv1_memory();

    // a 1x1 job between two 3x3 jobs in one ring
    ring.push_back(make_layer("ring_pad1", 1, 11, 9, 21, 19, 1));
    ring.push_back(make_layer("ring_conv1", 2, 13, 7, 37, 75, 1));
    ring.push_back(make_layer("ring_pad0", 0, 7, 10, 13, 11, 1));
    env.mem.clear_log();
    bus_clear();
    env.read(sk_reg::job_count, count_before);
    foreach (ring[i]) env.ring_push(ring[i]);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    env.wait_head(env.ring_tail, job_bound(ring[0]) + job_bound(ring[1]) + job_bound(ring[2]),
                  reached);
    if (!reached) return;
    env.read(sk_reg::status, value);
    sk_report::check(value == (sk_reg::result_ok << sk_reg::status_result_shift), $sformatf(
                     "ring of 3x3, 1x1 and 3x3 jobs: STATUS 0x%08h", value));
    env.expect_reg(sk_reg::job_count, count_before + 3, "JOB_COUNT after the ring");
    foreach (ring[i]) env.check_job(ring[i]);
    clear_job_state();

    // sizes at the limits
    layer = make_layer("one_pixel", 2, 1, 1, 5, 3, 0);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("one_pixel_deep", 2, 1, 1, 2048, 9, 1);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("wide_h1", 2, 1, 4096, 5, 9, 0);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("wide_h2", 2, 2, 4096, 12, 3, 0);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("deep_c2048", 2, 5, 6, 2048, 13, 1);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("outputs_k4096", 2, 3, 2, 3, 4096, 0);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    layer = make_layer("outputs_k4096_c1", 2, 1, 1, 1, 4096, 1);
    conv1_job(layer, sk_reg::result_ok, job_cycles);

    // OP 2 with the sparse format: BAD_FORMAT before any data read
    layer = make_layer("sparse_format", 2, 6, 6, 16, 16, 0);
    layer.wfmt = sk_reg::wfmt_sparse;
    layer.descriptor(words);
    env.write_check.remove(layer);
    env.read(sk_reg::job_count, count_before);
    env.mem.clear_log();
    bus_clear();
    env.ring_push_words(words);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    wait_end(layer.name, 20_000, ended);
    if (!ended) return;
    check_end(layer.name, sk_reg::result_bad_format, 0, count_before);
    ring_end = env.ring_base + 40'(env.ring_entries * sk_reg::desc_bytes);
    foreach (env.mem.ar_log[i]) begin
      bit [39:0] first = env.mem.ar_log[i].addr;
      bit [40:0] last = {1'b0, first} + 41'((longint'(env.mem.ar_log[i].len) + 1) * 32);
      sk_report::check(first >= env.ring_base && last <= {1'b0, ring_end}, $sformatf(
                       "%s: read of 0x%010h, %0d beats, outside the ring", layer.name, first,
                       env.mem.ar_log[i].len + 1));
    end
    sk_report::check(env.mem.aw_log.size() == 0, $sformatf(
                     "%s: %0d writes issued", layer.name, env.mem.aw_log.size()));
    clear_job_state();

    // the queue runs a 1x1 job after the failed one
    layer = make_layer("after_format", 2, 7, 5, 9, 17, 1);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
  endtask

  // -------------------------------------------------------------------------
  // conv1_retry
  // -------------------------------------------------------------------------
  // Double errors in the activation, V, weight, accumulator and staging RAMs,
  // a partial sum flip that breaks the lane relation, and a weight double
  // error read by the rerun of a pass, each on its own
  // 16x32x20 to 20 1x1 job (one 8X8 region, four passes of 8 tiles, one
  // k-group). Each must be logged with its source and recovered with exact
  // output. Write responses take 400 cycles, so the staging and partial sum
  // faults land in the last pass while the third pass still has writes
  // outstanding (DR-2).
  task conv1_retry();
    sk_layer      layer;
    sk_pass_t     passes   [$];
    sk_pass_t     last;
    sk_fault_site site;
    int           bits     [$];
    int unsigned  syndromes[$];
    int unsigned  width;
    int unsigned  height;
    int unsigned  bank_cols;
    int unsigned  slot;
    int unsigned  kb;
    int unsigned  cb;
    int unsigned  dy;
    int unsigned  array;
    int unsigned  iy;
    int unsigned  ix;
    int           reader;
    int           row;
    int           col;
    longint unsigned block_bytes;
    longint unsigned wt_bytes;

    if (env.sparse) begin
      sk_report::fail("conv1_retry needs the dense build");
      return;
    end
    fault_setup();
    env.mem.read_latency  = 30;
    env.mem.write_latency = 400;
    env.mem.set_backpressure(85, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // activation word of a pixel that only the last pass reads
    layer = make_layer("c1_ram_act", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    layer_region(layer, width, height, bank_cols);
    cb = $urandom_range(0, layer.cb_count - 1);
    iy = $urandom_range(8, 15);
    ix = $urandom_range(16, 31);
    bit_pair(72, bits);
    site = sk_fault::ram_word(SK_SITE_ACT, int'(4 * (iy % 4) + (ix + cb) % 4), -1,
                              int'(((iy / 4) * bank_cols + ix / 4) * layer.cb_count + cb), bits);
    reader = -1;
    foreach (passes[p])
      for (int unsigned s = 0; s < passes[p].ntiles; s++)
        if (reader < 0 && passes[p].ty[s] == iy / 4 && passes[p].tx[s] == ix / 4) reader = p;
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, 1, 16, 5, iy / 4, ix / 4, syndromes, reader, 0);

    // V word of the last pass
    layer = make_layer("c1_ram_v", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    last  = passes[$];
    slot  = $urandom_range(0, last.ntiles - 1);
    cb    = $urandom_range(0, layer.cb_count - 1);
    array = $urandom_range(0, 15);
    bit_pair(104, bits);
    site = sk_fault::ram_word(SK_SITE_V, int'(array), -1, int'(cb * 8 + slot), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, 0), 17, 5, last.ty[slot], last.tx[slot],
              syndromes, passes.size() - 1, 0);

    // weight row before the last pass reads it; the 64-byte block that
    // holds it is read again
    layer = make_layer("c1_ram_wt", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    kb = $urandom_range(0, layer.kb_count - 1);
    cb = $urandom_range(0, layer.cb_count - 1);
    bit_pair(64, bits);
    site = sk_fault::ram_word(SK_SITE_WT, 0, -1,
                              int'((kb * layer.cb_count + cb) * 8 + $urandom_range(0, 7)), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 1, passes.size() - 1, 18, 5, passes[$].ty[0], passes[$].tx[0],
              syndromes, passes.size() - 1, 0);
    block_bytes = weight_bytes_read(layer, (kb * layer.cb_count + cb) * 64, 64);
    wt_bytes = weight_bytes_read(layer, 0, layer.wt.size());
    sk_report::check(block_bytes >= 2 * 64, $sformatf(
                     "c1_ram_wt: block (kb %0d, cb %0d) not read again (%0d bytes read)", kb, cb,
                     block_bytes));
    sk_report::note($sformatf("c1_ram_wt: %0d weight bytes read for %0d bytes of weights",
                              wt_bytes, layer.wt.size()));

    // accumulator word after its last update, before the drain
    layer = make_layer("c1_ram_acc", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    last  = passes[$];
    slot  = $urandom_range(0, last.ntiles - 1);
    kb    = $urandom_range(0, last.nkb - 1);
    array = $urandom_range(0, 15);
    bit_pair(32, bits);
    site = sk_fault::ram_word(SK_SITE_ACC, int'(array), -1, int'(slot * 8 + kb), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb) * layer.cb_count, 19, 5,
              last.ty[slot], last.tx[slot], syndromes, passes.size() - 1, 0);

    // staging word of one tile row of the last pass, before its check, with
    // the third pass's writes outstanding
    layer = make_layer("c1_ram_stg", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    last = passes[$];
    slot = $urandom_range(0, last.ntiles - 1);
    kb   = $urandom_range(0, last.nkb - 1);
    dy   = $urandom_range(0, 3);
    bit_pair(32, bits);
    site = sk_fault::ram_word(SK_SITE_STG, 0, -1, int'((slot * 8 + kb) * 4 + dy), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb), 20, 5, last.ty[slot], last.tx[slot],
              syndromes, passes.size() - 1, 1);

    // partial sum during the last accumulate, with writes outstanding
    layer = make_layer("c1_psum", 2, 16, 32, 20, 20, 1);
    layer_passes(layer, passes);
    array = $urandom_range(0, 15);
    case ($urandom_range(0, 2))
      0: begin
        row = 0;
        col = 0;
      end
      1: begin
        row = 3;
        col = 4;
      end
      default: begin
        row = 7;
        col = 8;
      end
    endcase
    bits.delete();
    bits.push_back($urandom_range(0, 20));
    site = sk_fault::pe_reg(SK_SITE_PE_PSUM, int'(array), row, col, bits);
    syndromes = '{32'h1 << bits[0], -(32'h1 << bits[0])};
    fault_job(layer, site, 2, passes.size() - 1, array, 0, -1, -1, syndromes, passes.size() - 1,
              1);

    conv1_weight_during_retry();
  endtask

  // A partial sum flip in the second pass starts a retry, and as the
  // sequencer rewinds a double error is put in a weight row that the rerun
  // reads. The rerun fails again, the 64-byte block is read again and the
  // third run completes the job exactly.
  task conv1_weight_during_retry();
    sk_layer         layer;
    sk_fault_site    site;
    sk_fault_site    weight;
    string           what;
    int              bits        [$];
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0       [$];
    int unsigned     kb;
    int unsigned     cb;
    longint unsigned block_bytes;
    longint unsigned bound;
    bit              weight_done;
    bit              ended;

    layer  = make_layer("c1_wt_during_retry", 2, 16, 32, 20, 20, 1);
    site   = random_psum(array, bit_index);
    kb     = $urandom_range(0, layer.kb_count - 1);
    cb     = $urandom_range(0, layer.cb_count - 1);
    bit_pair(64, bits);
    weight = sk_fault::ram_word(SK_SITE_WT, 0, 0,
                                int'((kb * layer.cb_count + cb) * 8 + $urandom_range(0, 7)), bits);
    what   = $sformatf("%s, then %s, in %s", site.describe(), weight.describe(), layer.name);
    bound  = job_bound(layer);

    env.read(sk_reg::job_count, count_before);
    retry_flips = 0;
    weight_done = 0;
    fault.armed = 1;
    fork
      begin
        bit done;
        fault.wait_passes(1, bound, done);
        if (done) fault.deposit_when_busy(site, 4, bound, done);
        if (done) retry_flips++;
        if (done) wait_rewind(bound, done);
        if (done) begin
          fault.flip(weight);
          weight_done = 1;
        end
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(retry_flips == 1 && weight_done, $sformatf(
                     "%s: the deposits did not both fire", what));
    check_end(what, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after two recovered failures", what, suspect));
    retry_log(what, data0);
    sk_report::check(log_count(data0, array, 0) >= 1, $sformatf(
                     "%s: no lane failure of array %0d logged", what, array));
    sk_report::check(log_count(data0, 18, 5) >= 1, $sformatf(
                     "%s: no weight double error logged", what));
    block_bytes = weight_bytes_read(layer, (kb * layer.cb_count + cb) * 64, 64);
    sk_report::check(block_bytes >= 2 * 64, $sformatf(
                     "%s: block (kb %0d, cb %0d) not read again (%0d bytes read)", what, kb, cb,
                     block_bytes));
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // conv1_rate
  // -------------------------------------------------------------------------
  // The 56x56x64 to 64 1x1 layer, packed, at memory latency 40 with a memory
  // that never stalls. The requirements set no target for it, so the
  // figures are printed and only the output and the busy cycles are checked.
  task conv1_rate();
    sk_layer         layer;
    int unsigned     job_cycles;
    int unsigned     busy_cycles;

    if (env.sparse) begin
      sk_report::fail("conv1_rate needs the dense build");
      return;
    end
    fault_setup();
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    layer = make_layer("conv1_56x56x64_to_64", 2, 56, 56, 64, 64, 0);
    conv1_job(layer, sk_reg::result_ok, job_cycles);
    if (job_cycles == 0) begin
      $display("MEASURE conv1_rate not measured, the job did not end OK");
      return;
    end
    $display("MEASURE conv1_rate memory read latency %0d cycles, write latency %0d cycles",
             env.mem.read_latency, env.mem.write_latency);
    env.read(sk_reg::busy_cycles, busy_cycles);
    $display("MEASURE conv1_rate job cycles %0d, busy cycles %0d, ideal %0d", job_cycles,
             busy_cycles, conv1_busy(layer));
    $display("MEASURE conv1_rate utilization %0.1f%% (busy over job cycles, information, no target)",
             100.0 * real'(busy_cycles) / real'(job_cycles));
  endtask
