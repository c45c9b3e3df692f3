// ---------------------------------------------------------------------------
// sk_tests_retry_pass.svh : retries of multi-chunk passes and the retry bound
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the retry tests.

`define SK_RP_ACC sk_tb_top.u_dut.u_cluster.u_acc_stage

  // -------------------------------------------------------------------------
  // Recovery watch
  // -------------------------------------------------------------------------
  int unsigned pass_rewinds;
  int unsigned pass_repeats;
  int unsigned refill_cb0    [$];
  int unsigned refill_ty     [$];
  int unsigned refill_tx     [$];

  // Counts rewinds and drain repeats, and keeps the first V fill taken after
  // each rewind
  task watch_recovery();
    bit after_rewind = 0;
    pass_rewinds = 0;
    pass_repeats = 0;
    refill_cb0.delete();
    refill_ty.delete();
    refill_tx.delete();
    while (fault.armed) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_seq.rewind === 1'b1) begin
        pass_rewinds++;
        after_rewind = 1;
      end
      if (sk_tb_top.u_dut.u_seq.u_pass.dr_repeat === 1'b1) pass_repeats++;
      if (after_rewind && sk_tb_top.u_dut.vf_valid === 1'b1 && sk_tb_top.u_dut.vf_ready === 1'b1)
      begin
        refill_cb0.push_back(int'(sk_tb_top.u_dut.vf_cb0));
        refill_ty.push_back(int'(sk_tb_top.u_dut.vf_tile_y[11:0]));
        refill_tx.push_back(int'(sk_tb_top.u_dut.vf_tile_x[11:0]));
        after_rewind = 0;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Pass and chunk triggers
  // -------------------------------------------------------------------------
  // Chunk sizes of the dense build: CB split into ceil(CB / 8) chunks that
  // differ by at most one cb, the larger ones first
  static function int unsigned cbs_before_chunk(int unsigned cb_count, int unsigned chunk);
    int unsigned chunks = (cb_count + 7) / 8;
    int unsigned size = cb_count / chunks;
    int unsigned larger = cb_count - chunks * size;
    int unsigned total = 0;
    for (int unsigned j = 0; j < chunk; j++) total += (j < larger) ? size + 1 : size;
    return total;
  endfunction

  // Waits until the cluster has taken count items of the pass whose ring
  // record is record
  task wait_items(int unsigned record, int unsigned count, longint unsigned limit,
                  output bit done);
    longint unsigned begun = env.sys.cycle;
    int unsigned     seen = 0;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.cl_in_valid === 1'b1 && int'(sk_tb_top.u_dut.cl_in_pass) == record)
        seen++;
      if (seen >= count) begin
        done = 1;
        return;
      end
    end
  endtask

  // Sparse build: waits until the arrays run the chunk command of the given
  // pass record and chunk. A command taken while another is open starts at
  // that one's done. Call with no command open (job start or rewind).
  task wait_command(int unsigned record, int unsigned chunk, longint unsigned limit,
                    output bit done);
    longint unsigned begun = env.sys.cycle;
    int              open = 0;
    int              pending = -1;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.sw_done === 1'b1) begin
        if (open > 0) open--;
        if (pending > 0) pending--;
      end
      if (sk_tb_top.u_dut.sw_valid === 1'b1 && sk_tb_top.u_dut.sw_ready === 1'b1) begin
        if (pending < 0 && int'(sk_tb_top.u_dut.sw_pass) == record
            && int'(sk_tb_top.u_dut.sw_chunk) == chunk)
          pending = open;
        open++;
      end
      if (pending == 0) begin
        done = 1;
        return;
      end
    end
  endtask

  // Waits until the accumulate of the pass (number index in loop order,
  // first attempt, or the attempt after the last rewind) is one cb into the
  // given chunk, in either build
  task wait_in_chunk(sk_layer layer, sk_pass_t pass, int unsigned index, int unsigned chunk,
                     longint unsigned limit, output bit done);
    if (env.sparse) begin
      wait_command(index % 16, chunk, limit, done);
      if (done) env.cycles(20);
    end else begin
      int unsigned per_cb = pass.ntiles * pass.nkb;
      wait_items(index % 16, per_cb * (cbs_before_chunk(layer.cb_count, chunk) + 1), limit, done);
    end
  endtask

  // Waits for the V fill command of the count-th chunk (count from 1) that
  // starts at cb0, counted from the call
  task wait_fill(int unsigned cb0, int unsigned count, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    int unsigned     seen = 0;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.vf_valid === 1'b1 && sk_tb_top.u_dut.vf_ready === 1'b1
          && int'(sk_tb_top.u_dut.vf_cb0) == cb0) begin
        seen++;
        if (seen == count) begin
          done = 1;
          return;
        end
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Layers and checks
  // -------------------------------------------------------------------------
  // A 3x3 layer, pad 1, with random strides in the dense build and every
  // block stored in the sparse build, so that every array has blocks in
  // every chunk and no guest blocks
  function sk_layer pass_layer(string name, int unsigned size, int unsigned c, int unsigned k);
    sk_sparse_layer layer;
    if (!env.sparse) return make_layer(name, 1, size, size, c, k, 1);
    layer = sparse_layer(name, 1, size, size, c, k);
    layer.from_dense    = 1;
    layer.occupancy_pct = 100;
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  // Outputs of a stopped job in either build: every byte written holds the
  // model's value and was written once, and some bytes were not written
  function void check_written(sk_layer layer, string what);
    int unsigned written = 0;
    int unsigned mismatches = 0;
    int unsigned repeats = 0;
    int unsigned total = layer.ho * layer.wo * layer.k;

    if (env.scoreboard.run_model(layer, layer.k) != 0) begin
      sk_report::fail($sformatf("%s: the reference model failed", what));
      return;
    end
    for (int unsigned y = 0; y < layer.ho; y++)
      for (int unsigned x = 0; x < layer.wo; x++)
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned index = (y * layer.wo + x) * layer.k + kk;
          bit [39:0] addr = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                          + 40'(longint'(x) * layer.out_pix_stride) + 40'(kk);
          if (layer.write_count[index] == 0) continue;
          written++;
          if (layer.write_count[index] > 1) repeats++;
          if (env.mem.read_byte(addr) != model_out[index]) mismatches++;
        end
    sk_report::note($sformatf("%s: %0d of %0d output bytes written", what, written, total));
    sk_report::check(mismatches == 0 && repeats == 0, $sformatf(
                     "%s: %0d written bytes differ from the model, %0d written more than once",
                     what, mismatches, repeats));
    sk_report::check(written < total, $sformatf("%s: every output byte written after a stop",
                                                what));
  endfunction

  // Reads and prints the error log. A lane failure is logged again by every
  // later write of its accumulator word until the issue stops, and in the
  // sparse build the arrays finish the chunk commands they hold, so the log
  // may overflow; the entries kept must still be those expected.
  task pass_log(string what, output int unsigned data0[$]);
    int unsigned data1    [$];
    bit          overflow;

    read_log(data0, data1, overflow);
    foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    if (overflow) sk_report::note($sformatf("%s: error log overflow", what));
  endtask

  static function bit in_pass(sk_pass_t pass, int unsigned data0);
    for (int unsigned slot = 0; slot < pass.ntiles; slot++)
      if (((data0 >> 12) & 32'hfff) == pass.ty[slot] && (data0 & 32'hfff) == pass.tx[slot])
        return 1;
    return 0;
  endfunction

  // Log entries with the given kind and a source in [low, high]
  static function int unsigned kind_count(int unsigned data0[$], int unsigned low,
                                          int unsigned high, int unsigned kind);
    int unsigned count = 0;
    foreach (data0[i]) begin
      int unsigned source = (data0[i] >> 24) & 32'h1f;
      if (source >= low && source <= high && ((data0[i] >> 29) & 32'h7) == kind) count++;
    end
    return count;
  endfunction

  // SUSPECT keeps its value until reset, so a recovered job must leave it
  // as it was before the job
  int unsigned suspect_before;

  task note_suspect();
    env.read(sk_reg::suspect, suspect_before);
  endtask

  // Job end of a recovered job: OK and SUSPECT unchanged
  task check_recovered(string what, sk_layer layer, int unsigned count_before);
    int unsigned suspect;
    check_end(what, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check(suspect == suspect_before, $sformatf(
                     "%s: SUSPECT 0x%08h after a recovered failure, 0x%08h before the job", what,
                     suspect, suspect_before));
  endtask

  // Sources a lane or V parity failure of an array site can carry: its own
  // position, and in the sparse build the position before, whose guest
  // blocks the array computes
  function int unsigned site_low(int unsigned array);
    return (env.sparse && array == 0) ? 0 : (env.sparse ? array - 1 : array);
  endfunction

  // -------------------------------------------------------------------------
  // retry_chunks (DR-13)
  // -------------------------------------------------------------------------
  // 16x16x192 to 80, pad 1: three chunks of 8 cbs per pass, so the V halves
  // hold chunk 0 and chunk 2 in turn, and five k-groups. Two jobs, each
  // with one fault in chunk 2 of a pass early in the layer:
  //   lane       a partial sum flipped while the arrays work on chunk 2
  //   v_parity   the parity bit of one channel flipped in a V word of chunk
  //              2 on its way to the V encoder, so it is stored with good
  //              ECC and fails V parity wherever it is read
  // A rerun that restarted accumulate from the held V half would meet chunk
  // 2's V with chunk 0's weights, or read the bad word again on every
  // attempt. Each job must end OK and exact after one rewind, whose first V
  // fill starts at cb 0, with the failure logged by its array.
  task retry_chunks();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    chunk_job(0);
    chunk_job(1);
  endtask

  task chunk_job(bit parity);
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    string           what;
    int unsigned     index;
    int unsigned     array;
    int unsigned     channel;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     data0       [$];
    int unsigned     kind;
    longint unsigned bound;
    bit              ended;

    layer = pass_layer(parity ? "chunk_v_parity" : "chunk_lane", 16, 192, 80);
    layer_passes(layer, passes);
    index = $urandom_range(1, 6);
    bound = job_bound(layer);
    if (parity) begin
      array     = $urandom_range(0, 15);
      channel   = $urandom_range(0, 7);
      bit_index = array * 96 + channel * 12 + 11;
      kind      = 1;
      what      = $sformatf("V parity of array %0d channel %0d in chunk 2 of pass %0d of %s", array,
                            channel, index, layer.name);
    end else begin
      site = random_psum(array, bit_index);
      kind = 0;
      what = $sformatf("%s in chunk 2 of pass %0d of %s", site.describe(), index, layer.name);
    end

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        if (parity) begin
          // the transform takes a command while the last window of the one
          // before is read, and its first V write comes 9 cycles later
          wait_fill(16, index + 1, bound, done);
          if (done) env.cycles(9);
          if (done) flip_v_write(bit_index, bound, done);
        end else begin
          wait_in_chunk(layer, passes[index], index, 2, bound, done);
          if (done) fault.deposit_when_busy(site, env.sparse ? 4 : 20, bound, done);
        end
        if (done) retry_flips++;
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(retry_flips == 1, $sformatf("%s: the fault never fired", what));
    check_recovered(what, layer, count_before);
    pass_log(what, data0);
    sk_report::check(data0.size() >= 1 && kind_count(data0, site_low(array), array, kind)
                     == data0.size(), $sformatf(
                     "%s: %0d log entries, %0d of kind %0d from array %0d, expected all and 1 or more",
                     what, data0.size(), kind_count(data0, site_low(array), array, kind), kind,
                     array));
    if (!env.sparse)
      foreach (data0[i])
        sk_report::check(in_pass(passes[index], data0[i]), $sformatf(
                         "%s: log entry %0d names a tile outside pass %0d", what, i, index));

    // one rewind, and V refilled from chunk 0 of the commit point
    sk_report::check(pass_rewinds == 1 && pass_repeats == 0, $sformatf(
                     "%s: %0d rewinds and %0d drain repeats, expected 1 and 0", what, pass_rewinds,
                     pass_repeats));
    if (refill_cb0.size() == 0) begin
      sk_report::fail($sformatf("%s: no V fill after the rewind", what));
    end else begin
      sk_report::note($sformatf("%s: first V fill after the rewind at cb %0d, tile (%0d, %0d)",
                                what, refill_cb0[0], refill_ty[0], refill_tx[0]));
      sk_report::check(refill_cb0[0] == 0, $sformatf(
                       "%s: the rerun refilled V from cb %0d, not from chunk 0", what,
                       refill_cb0[0]));
      if (!env.sparse)
        sk_report::check((refill_ty[0] == passes[index].ty[0] && refill_tx[0] == passes[index].tx[0])
                         || (refill_ty[0] == passes[index-1].ty[0]
                             && refill_tx[0] == passes[index-1].tx[0]), $sformatf(
                         "%s: the rerun started at tile (%0d, %0d), not at pass %0d or the one before",
                         what, refill_ty[0], refill_tx[0], index));
    end
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // retry_dropped_update (DR-15)
  // -------------------------------------------------------------------------
  // 16x16x192 to 80, pad 1 (three chunks, five k-groups). One item of a
  // pass early in the layer has its valid bit cleared in the accumulate
  // stage while the arrays work on chunk 1 or 2, neither the first nor the
  // last item of its pass, so its accumulator words miss one update in all
  // nine lanes (dense build: all 16 arrays; sparse build: one array). The
  // lane relation still holds, and the drain finds the update count one
  // short (syndrome CB - 1). The pass must be rerun, not the drain repeated:
  // one rewind, no drain repeat, only update count entries, OK and exact.
  task retry_dropped_update();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    dropped_job(1);
    dropped_job(2);
  endtask

  // Clears the valid bit of the next item of the pass record that is not
  // its pass's last, and holds its first cb or not as first asks, at the
  // first stage of the dense accumulate stage
  task drop_dense(int unsigned record, bit first, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (`SK_RP_ACC.tag_valid_reg[1] === 1'b1 && `SK_RP_ACC.tag_first_reg[1] === first
          && `SK_RP_ACC.tag_last_reg[1] === 1'b0 && int'(`SK_RP_ACC.tag_pass_reg[1]) == record)
      begin
        `SK_RP_ACC.tag_valid_reg[1] <= 1'b0;
        sk_report::note($sformatf("fault: cleared the accumulate valid of slot address %0d at cycle %0d",
                                  `SK_RP_ACC.tag_addr_reg[1], env.sys.cycle));
        done = 1;
        return;
      end
    end
  endtask

  // Sparse build: clears one array's valid bit at the first stage of the
  // accumulate stage, reached through VPI. The bit is inverted and put back
  // at once when it was clear, so only a valid item is dropped.
  task drop_sparse(int unsigned array, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    string           scope = "sk_tb_top.u_dut.u_cluster.u_acc_stage";
    string           stage = "item_valid_reg[1]";
    int              first = sk_flip_scan(scope, "item_valid_reg");
    int              index = -1;

    done = 0;
    if (first >= 0)
      for (int i = first; i < sk_flip_count(); i++) begin
        string name = sk_flip_name(i);
        if (name.len() >= stage.len() && name.substr(name.len() - stage.len(), name.len() - 1)
            == stage)
          index = i;
      end
    if (index < 0) begin
      sk_report::fail($sformatf("retry_dropped_update: no %s under %s", stage, scope));
      return;
    end

    while (fault.armed && env.sys.cycle - begun < limit) begin
      int old;
      @(negedge env.sys.clk);
      old = sk_flip_bit(index, int'(array));
      if (old == 1) begin
        sk_report::note($sformatf("fault: cleared %s bit %0d at cycle %0d", sk_flip_name(index),
                                  array, env.sys.cycle));
        done = 1;
        return;
      end
      if (old == 0) void'(sk_flip_bit(index, int'(array)));
    end
  endtask

  task dropped_job(int unsigned chunk);
    sk_layer         layer;
    sk_pass_t        passes      [$];
    string           what;
    int unsigned     index;
    int unsigned     array;
    int unsigned     count_before;
    int unsigned     data0       [$];
    int unsigned     data1       [$];
    int unsigned     counted;
    longint unsigned bound;
    bit              overflow;
    bit              ended;

    layer = pass_layer($sformatf("dropped_chunk%0d", chunk), 16, 192, 80);
    layer_passes(layer, passes);
    index = $urandom_range(1, 6);
    array = $urandom_range(0, 15);
    bound = job_bound(layer);
    what  = env.sparse ? $sformatf("dropped update of array %0d in chunk %0d of pass %0d of %s",
                                   array, chunk, index, layer.name)
                       : $sformatf("dropped update in chunk %0d of pass %0d of %s", chunk, index,
                                   layer.name);

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        wait_in_chunk(layer, passes[index], index, chunk, bound, done);
        // the accumulate stage is about 25 cycles behind the cluster input
        // and the sparse walkers
        if (done) env.cycles(env.sparse ? 25 : 40);
        if (done) begin
          // the cluster checker sees an item without its write, which is
          // the fault itself; this simulator switches every assertion at
          // once, so the job is judged by its status, log and output
          $assertoff;
          if (env.sparse) drop_sparse(array, bound, done);
          else drop_dense(index % 16, 0, bound, done);
        end
        if (done) retry_flips++;
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    $asserton;
    if (!ended) return;

    sk_report::check(retry_flips == 1, $sformatf("%s: the fault never fired", what));
    check_recovered(what, layer, count_before);

    // update count entries alone, with the count one short; the dense drain
    // reports the lowest position of an item
    read_log(data0, data1, overflow);
    foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    sk_report::check(!overflow, $sformatf("%s: error log overflow", what));
    counted = env.sparse ? kind_count(data0, array, array, 4) : kind_count(data0, 0, 0, 4);
    sk_report::check(data0.size() >= 1 && counted == data0.size(), $sformatf(
                     "%s: %0d log entries, %0d update count failures of source %0d, expected all and 1 or more",
                     what, data0.size(), counted, env.sparse ? array : 0));
    foreach (data1[i])
      sk_report::check(data1[i] == layer.cb_count - 1, $sformatf(
                       "%s: log entry %0d has count %0d, expected %0d", what, i, data1[i],
                       layer.cb_count - 1));
    if (!env.sparse)
      foreach (data0[i])
        sk_report::check(in_pass(passes[index], data0[i]), $sformatf(
                         "%s: log entry %0d names a tile outside pass %0d", what, i, index));
    sk_report::check(pass_rewinds == 1 && pass_repeats == 0, $sformatf(
                     "%s: %0d rewinds and %0d drain repeats, expected 1 rewind and no repeat",
                     what, pass_rewinds, pass_repeats));
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // retry_dropped_first (DR-15)
  // -------------------------------------------------------------------------
  // 16x16x8 to 80, pad 1: one cb, so every accumulator word of a pass takes
  // exactly one update, its first, written without a read, and the drain
  // expects a count of 1. One such update is dropped (all 16 arrays in the
  // dense build, one array in the sparse build) in a pass whose accumulator
  // half was used two passes before, so the word left there holds a count
  // of 1 and meets the lane relation. The dropped update must still be
  // found and recovered: a log entry, a rewind, OK and exact output.
  task retry_dropped_first();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    string           what;
    int unsigned     index;
    int unsigned     array;
    int unsigned     count_before;
    int unsigned     data0       [$];
    longint unsigned bound;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    layer = pass_layer("dropped_first", 16, 8, 80);
    layer_passes(layer, passes);
    index = $urandom_range(2, 6);
    array = $urandom_range(0, 15);
    bound = job_bound(layer);
    what  = env.sparse ? $sformatf("dropped first update of array %0d in pass %0d of %s", array,
                                   index, layer.name)
                       : $sformatf("dropped first update in pass %0d of %s", index, layer.name);

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        if (env.sparse) begin
          wait_command(index % 16, 0, bound, done);
          if (done) env.cycles(30);
        end else begin
          wait_items(index % 16, 16, bound, done);
        end
        if (done) begin
          $assertoff;
          if (env.sparse) drop_sparse(array, bound, done);
          else drop_dense(index % 16, 1, bound, done);
        end
        if (done) retry_flips++;
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    $asserton;
    if (!ended) return;

    sk_report::check(retry_flips == 1, $sformatf("%s: the fault never fired", what));
    check_recovered(what, layer, count_before);
    pass_log(what, data0);
    sk_report::check(data0.size() >= 1, $sformatf("%s: no log entry", what));
    sk_report::check(pass_rewinds >= 1, $sformatf("%s: no rewind", what));
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // retry_bound (DR-16)
  // -------------------------------------------------------------------------
  // Failure counts per pass, in three jobs:
  //   two_each     12x12x160 to 72 (three chunks, three k-groups): a partial
  //                sum flip in a later chunk of one pass on two attempts,
  //                then in the next pass on two attempts. Four rewinds, OK
  //                and exact, because no pass fails a third time
  //   third        the same layer, one pass failing on three attempts:
  //                FAULT, SUSPECT names the array, two rewinds, three or
  //                more lane entries of that pass, the passes before it
  //                written whole and once, it and the later ones not at all
  //   in_flight    16x16x64 to 128 (two k-groups): three passes in flight
  //                fail in one attempt, the oldest by a lane failure in its
  //                last block, the next by a V double error read by its
  //                first block and the youngest by an input-transform
  //                failure in its V fill. One count would reach three; one
  //                count per pass gives one each, so one rewind, OK and exact
  // The sparse build runs the first two, with every block stored, and
  // checks the bytes written after the stop without the dense pass order.
  // Its in-flight job is not built, because its V double error would need
  // the merged home and guest V words found through VPI.
  task retry_bound();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    bound_two_each();
    bound_third();
    if (!env.sparse) bound_in_flight();
  endtask

  // Random pass of 8 tiles whose next pass also has 8 tiles
  function int unsigned full_pair(sk_pass_t passes[$]);
    int unsigned picks[$];
    if (env.sparse) return $urandom_range(1, 12);
    for (int unsigned p = 1; p + 1 < passes.size() && p < 14; p++)
      if (passes[p].ntiles == 8 && passes[p+1].ntiles == 8) picks.push_back(p);
    return picks[$urandom_range(0, picks.size() - 1)];
  endfunction

  // Fails pass index on count attempts in a row, each by a partial sum flip
  // in a random later chunk; the first attempt must not have begun yet
  task fail_attempts(sk_layer layer, sk_pass_t passes[$], int unsigned index, int unsigned count,
                     sk_fault_site site, longint unsigned limit, output bit done);
    done = 1;
    for (int unsigned attempt = 0; attempt < count && done; attempt++) begin
      int unsigned chunk = $urandom_range(1, (layer.cb_count + 7) / 8 - 1);
      wait_in_chunk(layer, passes[index], index, chunk, limit, done);
      if (done) fault.deposit_when_busy(site, env.sparse ? 4 : 20, limit, done);
      if (done) begin
        retry_flips++;
        sk_report::note($sformatf("fault: pass %0d attempt %0d, chunk %0d", index, attempt + 1,
                                  chunk));
      end
      if (done && attempt + 1 < count) wait_rewind(limit, done);
    end
  endtask

  task bound_two_each();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    string           what;
    int unsigned     index;
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     data0       [$];
    longint unsigned bound;
    bit              ended;

    layer = pass_layer("bound_two_each", 12, 160, 72);
    layer_passes(layer, passes);
    index = full_pair(passes);
    site  = random_psum(array, bit_index);
    bound = job_bound(layer);
    what  = $sformatf("%s twice in pass %0d and twice in pass %0d of %s", site.describe(), index,
                      index + 1, layer.name);

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        fail_attempts(layer, passes, index, 2, site, bound, done);
        if (done) wait_rewind(bound, done);
        if (done) fail_attempts(layer, passes, index + 1, 2, site, bound, done);
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(retry_flips == 4, $sformatf("%s: %0d of 4 flips made", what, retry_flips));
    check_recovered(what, layer, count_before);
    pass_log(what, data0);
    sk_report::check(log_count(data0, array, 0) == data0.size() && data0.size() >= 4, $sformatf(
                     "%s: %0d log entries, %0d lane failures of array %0d, expected all and 4 or more",
                     what, data0.size(), log_count(data0, array, 0), array));
    if (!env.sparse)
      foreach (data0[i])
        sk_report::check(in_pass(passes[index], data0[i]) || in_pass(passes[index+1], data0[i]),
                       $sformatf("%s: log entry %0d outside passes %0d and %0d", what, i, index,
                                 index + 1));
    sk_report::check(pass_rewinds == 4, $sformatf("%s: %0d rewinds, expected 4", what,
                                                  pass_rewinds));
    env.check_job(layer);
    clear_job_state();
  endtask

  task bound_third();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    site;
    string           what;
    int unsigned     index;
    int unsigned     array;
    int unsigned     bit_index;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0       [$];
    int unsigned     full;
    longint unsigned bound;
    bit              ended;

    layer = pass_layer("bound_third", 12, 160, 72);
    layer_passes(layer, passes);
    index = full_pair(passes);
    site  = random_psum(array, bit_index);
    bound = job_bound(layer);
    what  = $sformatf("%s three times in pass %0d of %s", site.describe(), index, layer.name);

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        fail_attempts(layer, passes, index, 3, site, bound, done);
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(retry_flips == 3, $sformatf("%s: %0d of 3 flips made", what, retry_flips));
    check_end(what, res_fault, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check(suspect == (suspect_valid | array), $sformatf(
                     "%s: SUSPECT 0x%08h, expected 0x%08h", what, suspect, suspect_valid | array));
    pass_log(what, data0);
    sk_report::check(data0.size() >= 3 && log_count(data0, array, 0) == data0.size(), $sformatf(
                     "%s: %0d log entries, %0d lane failures of array %0d, expected all and 3 or more",
                     what, data0.size(), log_count(data0, array, 0), array));
    sk_report::check(pass_rewinds == 2, $sformatf("%s: %0d rewinds, expected 2", what,
                                                  pass_rewinds));
    if (env.sparse) begin
      check_written(layer, what);
    end else begin
      foreach (data0[i])
        sk_report::check(in_pass(passes[index], data0[i]), $sformatf(
                         "%s: log entry %0d outside pass %0d", what, i, index));
      check_partial(layer, 1, index, what, full);
      sk_report::check(full == index, $sformatf(
                       "%s: %0d passes written whole, expected the %0d before the failing one",
                       what, full, index));
    end
    clear_job_state();
  endtask

  task bound_in_flight();
    sk_layer         layer;
    sk_pass_t        passes      [$];
    sk_fault_site    lane;
    sk_fault_site    v_word;
    string           what;
    int              bits        [$];
    int              lane_bits   [$];
    int unsigned     index;
    int unsigned     array;
    int unsigned     v_array;
    int unsigned     v_bit;
    int unsigned     count_before;
    int unsigned     data0       [$];
    longint unsigned bound;
    bit              lane_done;
    bit              v_done;
    bit              fill_done;
    bit              ended;

    layer = pass_layer("bound_in_flight", 16, 64, 128);
    layer_passes(layer, passes);
    index   = $urandom_range(5, 7);
    // the last PE of the checksum column sees an item about 15 cycles after
    // the cluster input, so at the trigger it still holds pass index
    array   = $urandom_range(0, 15);
    lane_bits.push_back($urandom_range(0, 20));
    lane    = sk_fault::pe_reg(SK_SITE_PE_PSUM, int'(array), 7, 8, lane_bits);
    v_array = $urandom_range(0, 15);
    bit_pair(96, bits);
    v_word  = sk_fault::ram_word(SK_SITE_V, int'(v_array), -1, $urandom_range(0, 1), bits);
    v_bit   = $urandom_range(0, 15) * 96 + $urandom_range(0, 7) * 12 + $urandom_range(0, 10);
    bound   = job_bound(layer);
    what    = $sformatf("passes %0d to %0d in flight of %s", index, index + 2, layer.name);

    env.read(sk_reg::job_count, count_before);
    note_suspect();
    retry_flips = 0;
    lane_done   = 0;
    v_done      = 0;
    fill_done   = 0;
    fault.armed = 1;
    fork
      watch_recovery();
      begin
        bit done;
        // the V fill of pass index + 2 is taken once pass index has released
        // its V half, at its last block; pass index + 1 has its V filled
        wait_fill(0, index + 3, bound, done);
        if (done) begin
          v_word.half = int'(!sk_tb_top.u_dut.vf_v_half);
          fork
            begin
              fault.deposit_when_busy(lane, 1, 4, lane_done);
            end
            begin
              fault.flip(v_word);
              v_done = 1;
            end
            begin
              flip_v_write(v_bit, 40, fill_done);
            end
          join
        end
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(lane_done && v_done && fill_done, $sformatf(
                     "%s: flips made: lane %0d, V word %0d, V write %0d", what, lane_done, v_done,
                     fill_done));
    check_recovered(what, layer, count_before);
    pass_log(what, data0);
    sk_report::check(pass_rewinds == 1, $sformatf("%s: %0d rewinds, expected 1", what,
                                                  pass_rewinds));
    begin
      int unsigned lanes = 0;
      int unsigned v_errors = 0;
      int unsigned fills = 0;
      foreach (data0[i]) begin
        int unsigned source = (data0[i] >> 24) & 32'h1f;
        int unsigned kind = (data0[i] >> 29) & 32'h7;
        if (source == array && kind == 0 && in_pass(passes[index], data0[i])) lanes++;
        else if (source == 17 && kind == 5 && in_pass(passes[index+1], data0[i])) v_errors++;
        // the bad V word also reaches its array with bad parity
        else if (source == v_array && kind == 1 && in_pass(passes[index+1], data0[i])) continue;
        else if (source == 22 && kind == 2 && in_pass(passes[index+2], data0[i])) fills++;
        else
          sk_report::fail($sformatf("%s: log entry %0d is none of the three failures", what, i));
      end
      sk_report::check(lanes >= 1 && v_errors >= 1 && fills >= 1, $sformatf(
                       "%s: %0d lane, %0d V double error and %0d input transform entries, expected one or more of each",
                       what, lanes, v_errors, fills));
    end
    env.check_job(layer);
    clear_job_state();
  endtask

`undef SK_RP_ACC
