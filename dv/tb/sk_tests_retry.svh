// ---------------------------------------------------------------------------
// sk_tests_retry.svh : tile-pass retry, retry bound and recovery cost tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the fault tests.

  task retry_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "retry_third_failure": retry_third_failure();
      "retry_weight_dbe":    retry_weight_dbe();
      "retry_stages":        retry_stages();
      "retry_target":        retry_target();
      "retry_stream":        retry_stream();
      "retry_chunks":        retry_chunks();
      "retry_dropped_update": retry_dropped_update();
      "retry_dropped_first": retry_dropped_first();
      "retry_bound":         retry_bound();
      default:               found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Deposits and observation
  // -------------------------------------------------------------------------
  int unsigned retry_flips;
  int unsigned retry_writes_open[$];

  task wait_rewind(longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_seq.rewind === 1'b1) begin
        done = 1;
        return;
      end
    end
  endtask

  // Waits until the cluster takes an item of the pass whose ring record is
  // slot; passes take records in loop order from 0 at the start of a job
  task wait_issue(int unsigned slot, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.cl_in_valid === 1'b1 && int'(sk_tb_top.u_dut.cl_in_pass) == slot) begin
        done = 1;
        return;
      end
    end
  endtask

  // Flips one bit of the V word that the input transform writes next; the
  // sum check reads the same register
  task flip_v_write(int unsigned index, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_xform.u_in.vb_wr_en === 1'b1) begin
        sk_tb_top.u_dut.u_xform.u_in.vb_wr_data_reg[index] <=
            ~sk_tb_top.u_dut.u_xform.u_in.vb_wr_data_reg[index];
        sk_report::note($sformatf("fault: flipped V write bit %0d at cycle %0d", index,
                                  env.sys.cycle));
        done = 1;
        return;
      end
    end
  endtask

  // A partial sum in a random reachable PE of a random array
  function sk_fault_site random_psum(output int unsigned array, output int unsigned bit_index);
    int rows[3] = '{0, 3, 7};
    int cols[3] = '{0, 4, 8};
    int pick = $urandom_range(0, 2);
    int bits[$];
    array     = $urandom_range(0, 15);
    bit_index = $urandom_range(0, 20);
    bits.push_back(int'(bit_index));
    return sk_fault::pe_reg(SK_SITE_PE_PSUM, int'(array), rows[pick], cols[pick], bits);
  endfunction

  // Reads and prints the error log
  task retry_log(string what, output int unsigned data0[$]);
    int unsigned data1    [$];
    bit          overflow;

    read_log(data0, data1, overflow);
    foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    sk_report::check(!overflow, $sformatf("%s: error log overflow", what));
  endtask

  // Log entries with the given source and kind
  static function int unsigned log_count(int unsigned data0[$], int unsigned source,
                                         int unsigned kind);
    int unsigned count = 0;
    foreach (data0[i])
      if (((data0[i] >> 24) & 32'h1f) == source && ((data0[i] >> 29) & 32'h7) == kind) count++;
    return count;
  endfunction

  // Ends the job, or fails after the bound
  task retry_wait(string what, sk_layer layer, output bit ended);
    wait_end(what, job_bound(layer), ended);
    fault.armed = 0;
    env.cycles(2);
  endtask

  // -------------------------------------------------------------------------
  // retry_third_failure
  // -------------------------------------------------------------------------
  // The same partial sum is flipped in the last pass on its first run and on
  // both reruns, with write responses slow enough that earlier passes still
  // have writes open. The third failure stops the job with FAULT and the
  // array as suspect. Passes committed before the stop are written whole and
  // once, in loop order, and the last pass writes nothing. The flip waits 20
  // busy cycles after the last pass's first item, longer than the array, so
  // it lands in that pass and not in an earlier one that runs again with it.
  task retry_third_failure();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    string           what;
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0       [$];
    int unsigned     full;
    longint unsigned bound;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = 30;
    env.mem.write_latency = 1200;
    env.mem.set_backpressure(85, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    layer = make_layer("third_failure", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    site  = random_psum(array, bit_index);
    what  = $sformatf("%s in %s", site.describe(), layer.name);
    bound = job_bound(layer);

    env.read(sk_reg::job_count, count_before);
    retry_flips = 0;
    retry_writes_open.delete();
    fault.armed = 1;
    fork
      begin
        bit done = 1;
        for (int attempt = 0; attempt < 3 && done; attempt++) begin
          if (attempt > 0) wait_rewind(bound, done);
          if (done) wait_issue((passes.size() - 1) % 16, bound, done);
          if (done) fault.deposit_when_busy(site, 20, bound, done);
          if (done) begin
            retry_flips++;
            retry_writes_open.push_back(env.mem.outstanding_writes());
          end
        end
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(retry_flips == 3, $sformatf("%s: %0d of 3 flips made", what, retry_flips));
    foreach (retry_writes_open[i])
      sk_report::note($sformatf("%s: flip %0d with %0d writes open", what, i, retry_writes_open[i]));
    sk_report::check(retry_writes_open.size() == 3 && retry_writes_open[2] != 0, $sformatf(
                     "%s: no writes open at the third failure", what));

    check_end(what, res_fault, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check(suspect == (suspect_valid | array), $sformatf(
                     "%s: SUSPECT 0x%08h, expected 0x%08h", what, suspect, suspect_valid | array));
    // every failure of the three runs is logged, and a run can log the same
    // accumulator word more than once before the issue stops
    retry_log(what, data0);
    sk_report::check(data0.size() >= 3 && log_count(data0, array, 0) == data0.size(), $sformatf(
                     "%s: %0d log entries, %0d lane failures of array %0d, expected all and 3 or more",
                     what,
                     data0.size(),
                     log_count(
                         data0, array, 0
                     ),
                     array
                     ));
    foreach (data0[i]) begin
      bit in_last = 0;
      for (int unsigned slot = 0; slot < passes[$].ntiles; slot++)
        if (((data0[i] >> 12) & 32'hfff) == passes[$].ty[slot] &&
            (data0[i] & 32'hfff) == passes[$].tx[slot]) in_last = 1;
      sk_report::check(in_last, $sformatf("%s: log entry %0d outside the last pass", what, i));
    end
    check_partial(layer, 1, passes.size() - 1, what, full);
    sk_report::check(full >= 1 && full < passes.size(), $sformatf(
                     "%s: %0d of %0d passes written", what, full, passes.size()));
    clear_job_state();
    clean_job("after_third_failure");
  endtask

  // -------------------------------------------------------------------------
  // retry_weight_dbe
  // -------------------------------------------------------------------------
  // A partial sum flip in the second pass starts a retry. As the sequencer
  // rewinds, a double error is put in a weight row that the rerun reads, so
  // the rerun fails again, the failing (kb, cb) block is refetched in place
  // and the third run completes the job exactly.
  task retry_weight_dbe();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    sk_fault_site    weight;
    string           what;
    int              bits        [$];
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     corrected;
    int unsigned     data0       [$];
    int unsigned     kb;
    int unsigned     cb;
    int unsigned     row;
    longint unsigned wt_bytes;
    longint unsigned block_bytes;
    longint unsigned bound;
    bit              weight_done;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    layer = make_layer("wt_during_retry", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    site = random_psum(array, bit_index);
    kb   = $urandom_range(0, layer.kb_count - 1);
    cb   = $urandom_range(0, layer.cb_count - 1);
    row  = (kb * layer.cb_count + cb) * 8 + $urandom_range(0, 7);
    bit_pair(64, bits);
    weight = sk_fault::ram_word(SK_SITE_WT, 0, 0, int'(row), bits);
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
    env.read(sk_reg::corr_count, corrected);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after two recovered failures", what, suspect));
    sk_report::check(corrected == 0, $sformatf("%s: CORR_COUNT %0d", what, corrected));

    // one lane failure and one weight double error, each logged
    retry_log(what, data0);
    sk_report::check(log_count(data0, array, 0) >= 1, $sformatf(
                     "%s: no lane failure of array %0d logged", what, array));
    sk_report::check(log_count(data0, 18, 5) >= 1, $sformatf(
                     "%s: no weight double error logged", what));

    // the failing block was read twice, and the rest of the k-group once
    wt_bytes = weight_bytes_read(layer, 0, layer.wt.size());
    block_bytes = weight_bytes_read(layer, (kb * layer.cb_count + cb) * 576, 576);
    sk_report::note($sformatf("%s: %0d weight bytes read for %0d bytes of weights", what,
                              wt_bytes, layer.wt.size()));
    sk_report::check(block_bytes >= 2 * 576, $sformatf(
                     "%s: block (kb %0d, cb %0d) not refetched (%0d bytes read)", what, kb, cb,
                     block_bytes));
    sk_report::check(wt_bytes < 2 * longint'(layer.wt.size()), $sformatf(
                     "%s: %0d weight bytes read, more than the failing block refetched", what,
                     wt_bytes));
    env.check_job(layer);
    clear_job_state();
  endtask

  // Bytes of the weight buffer range [offset, offset + size) covered by read
  // bursts
  function longint unsigned weight_bytes_read(sk_layer layer, longint unsigned offset,
                                              longint unsigned size);
    longint unsigned first = longint'(layer.wt_addr) + offset;
    longint unsigned last = first + size;
    longint unsigned total = 0;
    foreach (env.mem.ar_log[i]) begin
      longint unsigned lo = longint'(env.mem.ar_log[i].addr);
      longint unsigned hi = lo + 32 * (longint'(env.mem.ar_log[i].len) + 1);
      if (lo < first) lo = first;
      if (hi > last) hi = last;
      if (hi > lo) total += hi - lo;
    end
    return total;
  endfunction

  // -------------------------------------------------------------------------
  // retry_stream
  // -------------------------------------------------------------------------
  // Layers with C above 512 stream their weight rows for every pass, so a
  // rerun pass streams its rows again. Two jobs: a partial sum flip in the
  // second pass, after which the rerun passes must read their rows once
  // more, and a double error put in a streamed weight row after its first
  // write, which the first pass reads, so the pass is charged and the rerun
  // streams a good copy. Both must complete exactly and recover.
  task retry_stream();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    string           what;
    int              bits        [$];
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0       [$];
    int unsigned     row;
    longint unsigned clean_bytes;
    longint unsigned wt_bytes;
    longint unsigned bound;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int job = 0; job < 2; job++) begin
      layer = make_layer(job == 0 ? "stream_psum" : "stream_wt_dbe", 1, 6, 6 + job, 520 + 80 * job,
                         16 - 3 * job, job);
      layer_passes(layer, passes);
      bound = job_bound(layer);
      clean_bytes = longint'(passes.size()) * layer.cb_count * 576;
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      fault.armed = 1;
      if (job == 0) begin
        site = random_psum(array, bit_index);
        fork
          begin
            bit done;
            fault.wait_passes(1, bound, done);
            if (done) fault.deposit_when_busy(site, 4, bound, done);
            if (done) retry_flips++;
          end
        join_none
      end else begin
        row = $urandom_range(0, 8 * 64 - 1);
        bit_pair(64, bits);
        site = sk_fault::ram_word(SK_SITE_WT, 0, -1, int'(row), bits);
        fork
          begin
            bit done;
            fault.deposit_after(site, 1, 1, bound, done);
            if (done) retry_flips++;
          end
        join_none
      end
      what = $sformatf("%s in %s", site.describe(), layer.name);

      start_job(layer);
      retry_wait(what, layer, ended);
      if (!ended) return;
      sk_report::check(retry_flips == 1, $sformatf("%s: the deposit never fired", what));
      check_end(what, sk_reg::result_ok, 0, count_before);
      env.read(sk_reg::suspect, suspect);
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h after a transient", what, suspect));
      retry_log(what, data0);
      if (job == 0)
        sk_report::check(log_count(data0, array, 0) >= 1, $sformatf(
                         "%s: no lane failure of array %0d logged", what, array));
      else
        sk_report::check(log_count(data0, 18, 5) >= 1, $sformatf(
                         "%s: no weight double error logged", what));

      // a rerun pass streams all its rows again
      wt_bytes = weight_bytes_read(layer, 0, layer.wt.size());
      sk_report::note($sformatf("%s: %0d weight bytes read, %0d for %0d passes without a rerun",
                                what, wt_bytes, clean_bytes, passes.size()));
      sk_report::check(wt_bytes >= clean_bytes + layer.cb_count * 576, $sformatf(
                       "%s: %0d weight bytes read, no pass streamed its rows again", what,
                       wt_bytes));
      env.check_job(layer);
      clear_job_state();
    end
  endtask

  // -------------------------------------------------------------------------
  // retry_stages, retry_target
  // -------------------------------------------------------------------------
  // One transient per stage of a pass and one activation double error that
  // needs a refetch, each in its own job. Each job must be exact, and its
  // cycle count against a clean run of the same layer is printed and held to
  // two passes plus one refetch. The memory never stalls, so only the fault
  // changes the count. The refetch of a 4 x 4 patch is bounded by the read
  // latency, its beats and 16 cycles for the fill.
  //   retry_stages  12x12x64 to 64 (one region, five passes), faults in the
  //                 third pass or so
  //   retry_target  56x56x64 to 64, the dense target layer (16 regions, 98
  //                 passes), faults about 40 passes in
  task retry_stages();
    recovery_cost("retry_stages", "stage", 12, 1, 3);
  endtask

  task retry_target();
    recovery_cost("retry_target", "target", 56, 40, 20);
  endtask

  // skip: passes done before the V fill and accumulate faults; stg_count:
  // writes of the chosen staging word in half 0 before its flip
  task recovery_cost(string test, string prefix, int unsigned size, int unsigned skip,
                     int unsigned stg_count);
    sk_layer         layer;
    sk_pass_t        passes      [$];
    string           stages      [4] = '{"v_fill", "accumulate", "drain", "act_refetch"};
    int unsigned     clean_cycles;
    int unsigned     job_cycles;
    int unsigned     count_before;
    int unsigned     pass_cycles;
    int unsigned     refetch_cycles;
    int unsigned     data0       [$];
    int unsigned     suspect;
    int unsigned     sources     [4] = '{22, 0, 20, 16};
    int unsigned     kinds       [4] = '{2, 0, 5, 5};
    longint          added;
    longint unsigned bound;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    env.mem.set_backpressure(100, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // clean run
    layer = make_layer($sformatf("%s_clean", prefix), 1, size, size, 64, 64, 0);
    layer_passes(layer, passes);
    pass_cycles    = 8 * layer.cb_count * group_kbs(layer.cb_count);
    refetch_cycles = env.mem.read_latency + 16 * ((layer.c + 31) / 32) + 16;
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    check_end(layer.name, sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    env.read(sk_reg::job_cycles, clean_cycles);
    clear_job_state();
    $display("MEASURE %s clean job %0d cycles, %0d passes of %0d array cycles", test, clean_cycles,
             passes.size(), pass_cycles);

    foreach (stages[s]) begin
      string        what;
      sk_fault_site site;
      int unsigned  array;
      int unsigned  bit_index;

      layer = make_layer($sformatf("%s_%s", prefix, stages[s]), 1, size, size, 64, 64, 0);
      what  = $sformatf("%s transient in %s", stages[s], layer.name);
      bound = job_bound(layer);
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      fault.armed = 1;
      case (s)
        // a V bit of the word written for one array and channel, once the
        // skipped passes have accumulated
        0: begin
          int unsigned word_bits = 96;  // one array's V word: 8 channels of 12 bits
          bit_index = $urandom_range(0, 15) * word_bits + $urandom_range(0, 7) * 12 +
                      $urandom_range(0, 10);
          fork
            begin
              bit done;
              fault.wait_passes(skip - (skip > 1 ? 1 : 0), bound, done);
              if (done) flip_v_write(bit_index, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end

        // a partial sum in the pass after the skipped ones
        1: begin
          site = random_psum(array, bit_index);
          sources[1] = array;
          fork
            begin
              bit done;
              fault.wait_passes(skip + 1, bound, done);
              if (done) fault.deposit_when_busy(site, 4, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end

        // a staging word, before the check of its pass
        2: begin
          int bits[$];
          int unsigned slot = $urandom_range(0, 7);
          int unsigned kb = $urandom_range(0, 7);
          bit_pair(64, bits);
          site = sk_fault::ram_word(SK_SITE_STG, 0, -1, int'(slot * 8 + kb), bits);
          fork
            begin
              bit done;
              fault.deposit_after(site, 1, stg_count, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end

        // an activation word read by a later pass of the first region, after
        // the region fill
        default: begin
          int bits[$];
          int unsigned width;
          int unsigned height;
          int unsigned bank_cols;
          int unsigned cb = $urandom_range(0, layer.cb_count - 1);
          int unsigned ly = $urandom_range(9, 12);
          int unsigned lx = $urandom_range(1, 12);
          region_shape(layer.cb_count, width, height, bank_cols);
          bit_pair(72, bits);
          site = sk_fault::ram_word(
              SK_SITE_ACT,
              int'(4 * (ly % 4) + (lx + cb) % 4),
              -1,
              int'(((ly / 4) * bank_cols + lx / 4) * layer.cb_count + cb),
              bits
          );
          fork
            begin
              bit done;
              fault.deposit_after(site, 1, 1, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end
      endcase

      start_job(layer);
      retry_wait(what, layer, ended);
      if (!ended) return;
      sk_report::check(retry_flips == 1, $sformatf("%s: the deposit never fired", what));
      check_end(what, sk_reg::result_ok, 0, count_before);
      env.read(sk_reg::suspect, suspect);
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h after a transient", what, suspect));
      retry_log(what, data0);
      sk_report::check(log_count(data0, sources[s], kinds[s]) >= 1, $sformatf(
                       "%s: no log entry with source %0d and kind %0d", what, sources[s], kinds[s]));
      env.check_job(layer);
      env.read(sk_reg::job_cycles, job_cycles);
      clear_job_state();

      added = longint'(job_cycles) - longint'(clean_cycles);
      bound = 2 * pass_cycles + refetch_cycles;
      $display("MEASURE %s %s: %0d cycles, %0d added (limit %0d: two passes of %0d and one refetch of %0d)",
               test, stages[s], job_cycles, added, bound, pass_cycles, refetch_cycles);
      sk_report::check(added <= longint'(bound), $sformatf(
                       "%s: %0d cycles added, above %0d", what, added, bound));
    end
  endtask
