// ---------------------------------------------------------------------------
// sk_tests_sparse_space.svh : sparse layers across the legal space
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  // -------------------------------------------------------------------------
  // Shared steps
  // -------------------------------------------------------------------------
  // Occupancy drawn per cb: empty, full or a random share, the mix set by
  // the percentages given
  function void sparse_draw_occupancy(sk_sparse_layer layer, int unsigned empty_pct,
                                      int unsigned full_pct, int unsigned share_max);
    for (int unsigned cb = 0; cb < layer.cb_count; cb++) begin
      int unsigned pick = $urandom_range(0, 99);
      int unsigned share = $urandom_range(0, share_max);
      for (int unsigned kb = 0; kb < layer.kb_count; kb++) begin
        int unsigned map = kb * layer.cb_count + cb;
        for (int p = 0; p < 16; p++)
        layer.occ[map][p] = (pick < empty_pct) ? 1'b0
                          : (pick < empty_pct + full_pct) ? 1'b1
                          : ($urandom_range(0, 99) < share);
      end
    end
  endfunction

  // Drops random blocks of the positions that load an array past 64 in
  // some k-group, then marks and packs the weights
  function void sparse_fit(sk_sparse_layer layer, bit random_marks = 0);
    for (int round = 0; round < 4096; round++) begin
      int counts[$];
      int worst = 0;
      int at = -1;
      if (random_marks) begin
        foreach (layer.guest[m]) layer.guest[m] = layer.occ[m] & 16'($urandom);
      end else begin
        void'(layer.mark());
      end
      if (!layer.array_blocks(counts)) return;
      for (int unsigned group = 0; group < layer.group_count(); group++) begin
        for (int r = 0; r < 16; r++) begin
          int sum = 0;
          for (int unsigned chunk = 0; chunk < layer.chunk_count(); chunk++)
          sum += counts[(group*layer.chunk_count()+chunk)*16+r];
          if (sum > worst) begin
            worst = sum;
            at    = int'(group) * 16 + r;
          end
        end
      end
      if (worst <= 64) break;

      // clear one stored block of position r or r - 1 in that k-group
      for (int attempt = 0; attempt < 10000; attempt++) begin
        int unsigned nkb = layer.group_kbs_of_layer();
        int unsigned kb = (at / 16) * nkb + $urandom_range(0, nkb - 1);
        int unsigned cb = $urandom_range(0, layer.cb_count - 1);
        int          p = (at % 16 + $urandom_range(0, 1) * 15) % 16;
        if (kb >= layer.kb_count || !layer.occ[kb*layer.cb_count+cb][p]) continue;
        layer.occ[kb*layer.cb_count+cb][p] = 1'b0;
        break;
      end
    end
    void'(layer.pack());
  endfunction

  function sk_sparse_layer sparse_space_layer(string name, int unsigned op, int unsigned h,
                                              int unsigned w, int unsigned c, int unsigned k,
                                              int unsigned empty_pct, int unsigned full_pct,
                                              int unsigned share_max, bit random_marks = 0);
    sk_sparse_layer layer = sparse_layer(name, op, h, w, c, k);
    layer.occupancy_pct = 50;
    layer.from_dense    = $urandom_range(0, 3) == 0;
    if ($urandom_range(0, 1) == 0) begin
      layer.in_pix_slack  = $urandom_range(0, 24);
      layer.in_row_slack  = $urandom_range(0, 100);
      layer.out_pix_slack = $urandom_range(0, 24);
      layer.out_row_slack = $urandom_range(0, 100);
    end
    sparse_spread(layer);
    layer.build();
    if (op != 2) begin
      sparse_draw_occupancy(layer, empty_pct, full_pct, share_max);
      sparse_fit(layer, random_marks);
    end
    env.load(layer);
    if (random_marks && op != 2)
      sk_report::note({layer.describe(), ", then marks drawn at random"});
    else sk_report::note(layer.describe());
    return layer;
  endfunction

  // Drawn over the legal space, each size on a log scale: C to 2,048 (512
  // for 1x1), K to 4,096, H and W to 300. The sizes are halved until the
  // layer's (tile, block) work and its 16 x C x K weights fit the budgets,
  // which keep the run within a few minutes.
  localparam longint unsigned SpaceWorkBudget = 6_000;
  localparam int unsigned SpaceDrawnLayers = 6;
  localparam longint unsigned SpaceWeightBudget = 1 << 19;

  static function int unsigned draw_log(int unsigned low, int unsigned high);
    int unsigned top = 0;
    int unsigned octave;
    int unsigned value;
    while ((1 << (top + 1)) <= high) top++;
    octave = $urandom_range(0, top);
    value  = $urandom_range(1 << octave, (2 << octave) - 1);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function sk_sparse_layer sparse_space_draw(string name);
    int unsigned     op = ($urandom_range(0, 3) == 0) ? 2 : $urandom_range(0, 1);
    int unsigned     low = (op == 0) ? 3 : 1;
    int unsigned     c = draw_log(1, (op == 2) ? 512 : 2048);
    int unsigned     k = draw_log(1, 4096);
    int unsigned     h = draw_log(low, 300);
    int unsigned     w = draw_log(low, 300);
    int unsigned     side = (op == 2) ? 4 : 2;
    longint unsigned work;

    while (16 * longint'(c) * longint'(k) > SpaceWeightBudget) begin
      if (k > c) k = k / 2;
      else c = c / 2;
    end
    forever begin
      longint unsigned rows = (longint'(h) + side - 1) / side;
      longint unsigned columns = (longint'(w) + side - 1) / side;
      work = rows * columns * ((longint'(k) + 7) / 8) * ((longint'(c) + 7) / 8);
      if (work <= SpaceWorkBudget) break;
      if (h > low && (h >= w || w <= low)) h = (h / 2 < low) ? low : h / 2;
      else if (w > low) w = (w / 2 < low) ? low : w / 2;
      else if (k > 1) k = k / 2;
      else c = c / 2;
    end
    return sparse_space_layer(name, op, h, w, c, k, $urandom_range(0, 40), $urandom_range(0, 40),
                              $urandom_range(0, 100), $urandom_range(0, 1));
  endfunction

  // -------------------------------------------------------------------------
  // sparse_space
  // -------------------------------------------------------------------------
  // Layers at the corners of the legal space, with small H and W so that
  // the run stays short: C up to 2,048, K up to 4,096, a tall layer, no
  // block at all, every block, and 1x1 layers at C = 512 and K = 4,096.
  // Occupancy is drawn per cb (empty, full or random), the marks come from
  // the balancer, and blocks are dropped where an array would pass 64 in
  // a k-group. A wide layer and a deep one take marks drawn at random,
  // which change only the timing, and the rest of the run is layers drawn
  // over the whole space. Exact against the model. Then one job per format
  // error of the sparse weight stream at large C and K, each ending with
  // BAD_WEIGHTS, and a 1x1 layer with C above 512, which the sparse build
  // rejects the same way.
  task sparse_space();
    sk_layer jobs[$];
    bit      ended;

    if (!sparse_build_needed("sparse_space")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    jobs.push_back(sparse_space_layer("c2048", 1, $urandom_range(3, 5), $urandom_range(3, 5),
                                      $urandom_range(1800, 2048), $urandom_range(9, 17), 70, 12,
                                      30));
    jobs.push_back(sparse_space_layer("k4096", 0, 3, $urandom_range(3, 4), $urandom_range(1, 16),
                                      4096, 10, 30, 100));
    jobs.push_back(sparse_space_layer("c700", 1, $urandom_range(4, 9), $urandom_range(4, 9),
                                      $urandom_range(513, 700), $urandom_range(64, 180), 50, 10,
                                      60));
    jobs.push_back(sparse_space_layer("tall", $urandom_range(0, 1), $urandom_range(200, 300),
                                      $urandom_range(3, 5), $urandom_range(1, 9),
                                      $urandom_range(1, 9), 20, 20, 100));
    jobs.push_back(sparse_space_layer("no_block", 1, $urandom_range(5, 12), $urandom_range(5, 12),
                                      $urandom_range(1, 200), $urandom_range(1, 40), 100, 0, 0));
    jobs.push_back(sparse_space_layer("every_block", $urandom_range(0, 1), $urandom_range(5, 12),
                                      $urandom_range(5, 12), $urandom_range(57, 64),
                                      $urandom_range(1, 64), 0, 100, 0));
    jobs.push_back(sparse_space_layer("conv1_c512", 2, $urandom_range(3, 6), $urandom_range(3, 6),
                                      512, $urandom_range(100, 300), 0, 0, 0));
    jobs.push_back(sparse_space_layer("conv1_k4096", 2, $urandom_range(1, 3), $urandom_range(1, 3),
                                      $urandom_range(1, 7), 4096, 0, 0, 0));
    jobs.push_back(sparse_space_layer("wide", $urandom_range(0, 1), $urandom_range(3, 5),
                                      $urandom_range(200, 300), $urandom_range(1, 9),
                                      $urandom_range(1, 9), 20, 20, 100, 1));
    jobs.push_back(sparse_space_layer("c1024_marks", 1, $urandom_range(3, 6), $urandom_range(3, 6),
                                      $urandom_range(900, 1024), $urandom_range(9, 24), 40, 20, 60,
                                      1));
    for (int unsigned i = 0; i < SpaceDrawnLayers; i++)
    jobs.push_back(sparse_space_draw($sformatf("drawn%0d", i)));
    run_jobs(jobs, 4);

    sparse_ring(3);
    for (int unsigned error = 1; error <= 3; error++) sparse_space_error(error);
    begin
      sk_sparse_layer layer = sparse_space_layer("conv1_c600", 2, 4, 4, $urandom_range(513, 2048),
                                                 $urandom_range(1, 40), 0, 0, 0);
      sparse_job(layer, sk_reg::result_bad_weights, ended);
      env.write_check.remove(layer);
    end
  endtask

  // The three stream errors of a deep layer, the first two in its second
  // k-group and the third in its last stream, which alone ends past the top
  // of the address space. Outputs of the k-groups before the failing one
  // are either written exactly or not at all, nothing later is written, and
  // the log, ERR_ADDR and SUSPECT keep their values.
  task sparse_space_error(int unsigned error);
    sk_sparse_layer layer;
    int             status;
    int             codes        [3] = '{5, 6, 7};
    int unsigned    map;
    int unsigned    nkb;
    int unsigned    first_k;
    int unsigned    err_lo;
    int unsigned    err_hi;
    int unsigned    suspect;
    int unsigned    written = 0;
    int unsigned    wrong = 0;
    int unsigned    late = 0;
    bit             ended;

    layer = sparse_space_layer($sformatf("format_error%0d", error), 1, 4, 4,
                               $urandom_range(1100, 2048), $urandom_range(9, 60), 60, 5, 20);
    env.write_check.remove(layer);
    nkb = layer.group_kbs_of_layer();
    first_k = (error == 3) ? 8 * nkb * ((layer.kb_count - 1) / nkb) : 8 * nkb;
    case (error)
      1: begin
        do map = layer.cb_count + $urandom_range(0, layer.cb_count - 1);
        while (layer.occ[map] == 16'hffff);
        for (int p = 0; p < 16; p++) begin
          if (!layer.occ[map][p]) begin
            layer.guest[map][p] = 1'b1;
            break;
          end
        end
      end
      2: begin
        // position 9 of 130 cbs of kb 1: 65 or more on array 9 or 10
        for (int unsigned cb = 0; cb < 130; cb++) begin
          layer.occ[layer.cb_count+cb][9]   = 1'b1;
          layer.guest[layer.cb_count+cb][9] = 1'b0;
        end
      end
      default: ;
    endcase
    void'(layer.pack());
    env.load(layer);
    if (error == 3) begin
      layer.wt_addr = 40'(41'h100_0000_0000 - 41'(layer.wt.size()) + 41'd32);
      env.mem.write_bytes(layer.wt_addr, layer.wt);
    end
    env.write_check.remove(layer);
    env.write_check.add(layer);
    status = env.scoreboard.run_model(layer, layer.k);
    sk_report::check(status == codes[error-1], $sformatf(
                     "%s: model returned %0d, expected format error %0d", layer.name, status,
                     codes[error-1]));
    status = env.scoreboard.run_model(layer, first_k);
    sk_report::check(status == 0, $sformatf(
                     "%s: model of the k-groups before the failing one returned %0d", layer.name,
                     status));

    env.read(sk_reg::err_addr_lo, err_lo);
    env.read(sk_reg::err_addr_hi, err_hi);
    env.read(sk_reg::suspect, suspect);
    sparse_job(layer, sk_reg::result_bad_weights, ended);
    if (!ended) return;

    // outputs, against the model of the k-groups before the failing one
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
    sk_report::note($sformatf("%s: failing k-group starts at channel %0d, %0d output bytes written",
                              layer.name, first_k, written));
    sk_report::check(late == 0, $sformatf(
                     "%s: %0d output bytes of the failing k-group or later written", layer.name,
                     late));
    sk_report::check(wrong == 0, $sformatf(
                     "%s: %0d output bytes of earlier k-groups written wrong", layer.name, wrong));
    env.write_check.remove(layer);
    env.expect_reg(sk_reg::errlog_status, 0, $sformatf("%s: ERRLOG_STATUS", layer.name));
    env.expect_reg(sk_reg::err_addr_lo, err_lo, $sformatf("%s: ERR_ADDR_LO", layer.name));
    env.expect_reg(sk_reg::err_addr_hi, err_hi, $sformatf("%s: ERR_ADDR_HI", layer.name));
    env.expect_reg(sk_reg::suspect, suspect, $sformatf("%s: SUSPECT", layer.name));
  endtask

  // -------------------------------------------------------------------------
  // sparse_space_long
  // -------------------------------------------------------------------------
  // Longer corners, outside CI: H and W of a few hundred with a few
  // channels, 56x56 at C = 1,024, and 12x12 at C = 2,048 and at K = 512,
  // with C x K kept within the testbench's staging of 2^21 weights
  task sparse_space_long();
    sk_layer jobs[$];

    if (!sparse_build_needed("sparse_space_long")) return;
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    jobs.push_back(sparse_space_layer("wide", 1, $urandom_range(200, 300), $urandom_range(200, 300),
                                      $urandom_range(1, 16), $urandom_range(1, 24), 20, 20, 100));
    jobs.push_back(sparse_space_layer("deep56", 1, 56, 56, 1024, $urandom_range(8, 24), 60, 10,
                                      30));
    jobs.push_back(sparse_space_layer("c2048", 1, 12, 12, 2048, 56, 75, 10, 20));
    jobs.push_back(sparse_space_layer("c240_k512", 1, 12, 12, 240, 512, 30, 10, 60));
    jobs.push_back(sparse_space_layer("conv1_wide", 2, $urandom_range(100, 300),
                                      $urandom_range(100, 300), $urandom_range(100, 512),
                                      $urandom_range(8, 64), 0, 0, 0));
    run_jobs(jobs, 3);
  endtask

  // -------------------------------------------------------------------------
  // sparse_conv1_limits
  // -------------------------------------------------------------------------
  // The 1x1 size limits of conv1_limits on the sparse build: one pixel at
  // C = 5 and at C = 2,048, rows of 4,096 pixels, 5x6 at C = 2,048, and
  // K = 4,096. The limits are the requirements' for every build, so every
  // job is expected to end OK and match the model.
  task sparse_conv1_limits();
    int unsigned sizes[7][4] = '{
        '{1, 1, 5, 3},
        '{1, 1, 2048, 9},
        '{1, 4096, 5, 9},
        '{2, 4096, 12, 3},
        '{5, 6, 2048, 13},
        '{3, 2, 3, 4096},
        '{1, 1, 1, 4096}
    };
    int unsigned job_cycles;
    bit          ended;

    if (!sparse_build_needed("sparse_conv1_limits")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sparse_ring(3);
    foreach (sizes[i]) begin
      sk_sparse_layer layer = sparse_space_layer($sformatf("conv1_limit%0d", i), 2, sizes[i][0],
                                                 sizes[i][1], sizes[i][2], sizes[i][3], 0, 0, 0);
      sparse_job(layer, sk_reg::result_ok, ended);
      if (!ended) return;
      env.read(sk_reg::job_cycles, job_cycles);
      sk_report::note($sformatf("%s ended: %0d job cycles", layer.name, job_cycles));
    end
  endtask
