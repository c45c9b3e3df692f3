// ---------------------------------------------------------------------------
// sk_tests_bus.svh : slow, silent and held memory answers
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the sparse tests.

  task bus_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "slow_memory_deep":    slow_memory_deep();
      "slow_memory_sparse":  slow_memory_sparse();
      "timeout_split_write": timeout_split_write();
      "write_owed_stall":    write_owed_stall();
      "timeout_lower":       timeout_stall(0);
      "timeout_raise":       timeout_stall(1);
      default:               found = 1'b0;
    endcase
  endtask

  localparam int unsigned BusTimeoutMax = 32'hffff_ffff;
  localparam real BusSlowRate = 0.045;

  longint unsigned bus_owed_end;
  longint unsigned bus_silent_from;
  bit              bus_owed_done;

  // -------------------------------------------------------------------------
  // Shared steps
  // -------------------------------------------------------------------------
  // A packed layer in the weight format of the build
  function sk_sparse_layer bus_layer(string name, int unsigned op, int unsigned h, int unsigned w,
                                     int unsigned c, int unsigned k, int out_page_offset = -1);
    sk_sparse_layer layer = sparse_layer(name, op, h, w, c, k);
    layer.out_page_offset = out_page_offset;
    sparse_spread(layer);
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  // Sparse 3x3 layer from dense filters with 60% of its 8x8 blocks zero at
  // random places
  function sk_sparse_layer bus_sparse_layer(string name, int unsigned h, int unsigned w,
                                            int unsigned c, int unsigned k);
    sk_sparse_layer layer = sparse_layer(name, 1, h, w, c, k);
    int unsigned    places[$];
    int unsigned    stored;

    layer.from_dense    = 1;
    layer.occupancy_pct = 100;
    layer.build();
    foreach (layer.occ[m]) layer.occ[m] = 0;
    for (int unsigned i = 0; i < layer.occ.size() * 16; i++) places.push_back(i);
    places.shuffle();
    stored = (places.size() * 2 + 4) / 5;
    for (int unsigned b = 0; b < stored; b++) layer.occ[places[b]/16][places[b]%16] = 1'b1;
    void'(layer.mark());
    void'(layer.pack());
    env.load(layer);
    sk_report::note($sformatf("%s, %0d of %0d blocks stored", layer.describe(), stored,
                              places.size()));
    return layer;
  endfunction

  function bit bus_in_range(bit [39:0] addr, bit [39:0] base, longint unsigned size);
    return longint'(addr) + 32 > longint'(base) && longint'(addr) < longint'(base) + size;
  endfunction

  function bit bus_of_layer(bit [39:0] addr, sk_layer layer);
    return bus_in_range(addr, layer.in_addr, layer.in_span)
        || bus_in_range(addr, layer.out_addr, layer.out_span)
        || bus_in_range(addr, layer.wt_addr, layer.wt.size())
        || bus_in_range(addr, layer.par_addr, layer.par.size());
  endfunction

  // Sets bus_owed_end to the first memory cycle from now on in which the
  // memory owes no answer to an address offered up to the status
  task bus_watch_owed(longint unsigned status_cycle, longint unsigned limit);
    bus_owed_done = 0;
    fork
      begin
        longint unsigned begun;
        begun = env.mem.cycle;
        while (env.mem.owed(status_cycle) != 0 && env.mem.cycle - begun < limit)
          @(posedge env.sys.clk);
        bus_owed_end  = env.mem.cycle;
        bus_owed_done = env.mem.owed(status_cycle) == 0;
      end
    join_none
  endtask

  // Reads STATUS until BUS_BUSY clears. Every read that finds it clear while
  // the memory still owes an answer to an address offered up to the status
  // fails, so BUS_BUSY must cover the answers owed from the status on.
  task bus_busy_follow(string what, longint unsigned status_cycle, longint unsigned limit,
                       output bit cleared);
    longint unsigned begun = env.sys.cycle;
    int unsigned     value;
    int unsigned     owed;
    int unsigned     busy_reads = 0;

    cleared = 0;
    while (env.sys.cycle - begun < limit) begin
      env.read(sk_reg::status, value);
      owed = env.mem.owed(status_cycle);
      if ((value & status_bus_busy) == 0) begin
        sk_report::check(owed == 0, $sformatf(
                         "%s: STATUS 0x%08h with BUS_BUSY clear while %0d answers are owed",
                         what, value, owed));
        sk_report::note($sformatf("%s: BUS_BUSY read set %0d times, clear at cycle %0d", what,
                                  busy_reads, env.sys.cycle));
        cleared = 1;
        return;
      end
      busy_reads++;
      env.cycles(2);
    end
    sk_report::fail($sformatf("%s: BUS_BUSY still set after %0d cycles", what, limit));
  endtask

  // No address of the layer offered after its status, and no W beat after
  // it but for addresses offered before it
  function void bus_check_after(string what, sk_layer layer, longint unsigned status_cycle);
    int unsigned late = 0;
    foreach (env.mem.handshakes[i]) begin
      sk_axi_handshake_t entry = env.mem.handshakes[i];
      if (entry.burst_offered <= status_cycle || !bus_of_layer(entry.addr, layer)) continue;
      late++;
      if (late <= 4)
        sk_report::note($sformatf(
                        "  %s: %s at 0x%010h offered in cycle %0d, accepted in %0d, status in %0d",
                        what, entry.channel.name(), entry.addr, entry.offered, entry.accepted,
                        status_cycle));
    end
    sk_report::check(late == 0, $sformatf(
                     "%s: %0d handshakes of the job after its status", what, late));
  endfunction

  // No address offered after the status while the job is still owed an
  // answer, whoever offers it
  function void bus_check_held(string what, longint unsigned status_cycle,
                               longint unsigned owed_end);
    int unsigned early = 0;
    foreach (env.mem.handshakes[i]) begin
      sk_axi_handshake_t entry = env.mem.handshakes[i];
      if (entry.channel == SK_AXI_W || entry.offered <= status_cycle || entry.offered >= owed_end)
        continue;
      early++;
      if (early <= 4)
        sk_report::note($sformatf(
                        "  %s: %s at 0x%010h offered in cycle %0d, answers owed until %0d",
                        what, entry.channel.name(), entry.addr, entry.offered, owed_end));
    end
    sk_report::check(early == 0, $sformatf(
                     "%s: %0d addresses offered after the status while answers were owed",
                     what, early));
  endfunction

  // Bytes written by a job that did not complete hold the model's values,
  // none written twice
  function void bus_check_written(string what, sk_layer layer);
    int unsigned written = 0;
    int unsigned wrong = 0;
    int unsigned repeats = 0;

    if (env.scoreboard.run_model(layer, layer.k) != 0) begin
      sk_report::fail($sformatf("%s: reference model failed", what));
      return;
    end
    foreach (layer.write_count[i]) begin
      bit [39:0] addr;
      if (layer.write_count[i] == 0) continue;
      written++;
      if (layer.write_count[i] > 1) repeats++;
      addr = layer.out_addr + 40'(longint'(i / (layer.wo * layer.k)) * layer.out_row_stride)
           + 40'(longint'((i / layer.k) % layer.wo) * layer.out_pix_stride) + 40'(i % layer.k);
      if (env.mem.read_byte(addr) != model_out[i]) wrong++;
    end
    sk_report::note($sformatf("%s: %0d of %0d output bytes written", what, written,
                              layer.write_count.size()));
    sk_report::check(wrong == 0 && repeats == 0, $sformatf(
                     "%s: %0d written bytes differ from the model, %0d written twice", what,
                     wrong, repeats));
  endfunction

  // OK, nothing logged or corrected, no suspect, exact and written once
  task bus_check_clean(string what, sk_layer layer, int unsigned count_before);
    int unsigned data0   [$];
    int unsigned data1   [$];
    int unsigned value;
    bit          overflow;

    check_end(what, sk_reg::result_ok, 0, count_before);
    read_log(data0, data1, overflow);
    foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    sk_report::check(data0.size() == 0 && !overflow, $sformatf(
                     "%s: %0d error log entries, expected none", what, data0.size()));
    env.read(sk_reg::corr_count, value);
    sk_report::check(value == 0, $sformatf("%s: CORR_COUNT %0d, expected 0", what, value));
    env.read(sk_reg::suspect, value);
    sk_report::check((value & suspect_valid) == 0, $sformatf("%s: SUSPECT 0x%08h", what, value));
    env.check_job(layer);
  endtask

  // -------------------------------------------------------------------------
  // slow_memory_deep, slow_memory_sparse
  // -------------------------------------------------------------------------
  // A memory that takes every address at once and presents each read beat
  // with a chance of 0.045 per cycle, TIMEOUT at its maximum. A slow memory
  // that answers is never a timeout nor a fault (Interface Specification,
  // section 6.4): every job must end OK and exact, with an empty error log.
  task bus_slow_memory();
    env.mem.read_latency  = 1;
    env.mem.write_latency = 1;
    env.mem.set_backpressure(100, 100);
    env.mem.rvalid_rate = BusSlowRate;
    env.write(sk_reg::timeout, BusTimeoutMax);
    sk_report::note($sformatf("memory: %s, read beat chance %0.3f per cycle", env.mem.describe(),
                              env.mem.rvalid_rate));
  endtask

  // Dense 8x8x2,048 to 8, pad 1: each of its four passes streams 4,608
  // weight beats and fills a 2x2 region of up to 2,304 beats
  task slow_memory_deep();
    sk_layer         layer;
    int unsigned     count_before;
    int unsigned     job_cycles;
    longint unsigned beats_before;
    bit              ended;

    if (env.sparse) begin
      sk_report::fail("slow_memory_deep needs the dense build");
      return;
    end
    fault_setup();
    bus_slow_memory();
    layer = make_layer("slow_deep", 1, 8, 8, 2048, 8, 0);
    env.read(sk_reg::job_count, count_before);
    beats_before = env.mem.r_beats;
    start_job(layer);
    wait_end(layer.name, 1_500_000, ended);
    if (!ended) return;
    env.read(sk_reg::job_cycles, job_cycles);
    $display("MEASURE slow_memory_deep job cycles %0d, %0d read beats", job_cycles,
             env.mem.r_beats - beats_before);
    bus_check_clean(layer.name, layer, count_before);
  endtask

  // Sparse 8x8x64 to 64, pad 1, 60% of the blocks zero: the k-group load
  // through the slow memory, then with a fast memory that falls silent for
  // 20,000 cycles after the first weight address. Neither may log, reload
  // the k-group (each weight byte is read once) or change the output.
  task slow_memory_sparse();
    sk_sparse_layer  layer;
    int unsigned     count_before;
    int unsigned     job_cycles;
    longint unsigned wt_bytes;
    bit              ended;

    if (!sparse_build_needed("slow_memory_sparse")) return;
    fault_setup();

    for (int round = 0; round < 2; round++) begin
      string what;

      what = (round == 0) ? "slow_load" : "silent_load";
      if (round == 0) begin
        bus_slow_memory();
      end else begin
        env.mem.rvalid_rate   = 1.0;
        env.mem.read_latency  = 20;
        env.mem.write_latency = 20;
        sk_report::note($sformatf("memory: %s, silent for 20,000 cycles in the load",
                                  env.mem.describe()));
      end
      layer = bus_sparse_layer(what, 8, 8, 64, 64);
      env.read(sk_reg::job_count, count_before);
      bus_silent_from = 0;
      if (round == 1) begin
        fork
          begin
            bit seen;
            seen = 0;
            while (!seen) begin
              @(posedge env.sys.clk);
              foreach (env.mem.ar_log[i])
                if (bus_in_range(env.mem.ar_log[i].addr, layer.wt_addr, layer.wt.size())) seen = 1;
            end
            env.mem.silence(20_000);
            bus_silent_from = env.sys.cycle;
          end
        join_none
      end
      start_job(layer);
      wait_end(what, 500_000, ended);
      if (!ended) return;
      if (round == 1)
        sk_report::check(bus_silent_from != 0 && job_end_cycle > bus_silent_from + 20_000, $sformatf(
                         "%s: the silent period did not fall in the job", what));
      env.read(sk_reg::job_cycles, job_cycles);
      wt_bytes = weight_bytes_read(layer, 0, layer.wt.size());
      $display("MEASURE slow_memory_sparse %s: job cycles %0d, %0d of %0d weight bytes read",
               what, job_cycles, wt_bytes, layer.wt.size());
      sk_report::check(wt_bytes <= longint'(layer.wt.size()) + 64 * layer.kb_count, $sformatf(
                       "%s: %0d weight bytes read for %0d, so the k-group was loaded again", what,
                       wt_bytes, layer.wt.size()));
      bus_check_clean(what, layer, count_before);
      clear_job_state();
    end
  endtask

  // -------------------------------------------------------------------------
  // timeout_split_write
  // -------------------------------------------------------------------------
  // 1x1 12x10x18 to 59 with its packed output at page offset 0xAE6, so
  // pixels 22 and 91 cross a 4 KB boundary and go out as two bursts each.
  // TIMEOUT is 150, and the memory holds every write response after the
  // third write burst of the job and releases them 20 cycles after the
  // status. In each of four rounds the job must end TIMEOUT, offer no
  // address of its own after the status (an AW already accepted may still
  // get its data), keep BUS_BUSY set while any answer is owed, and write
  // only correct bytes once. A clean job follows.
  task timeout_split_write();
    sk_sparse_layer layer;
    int unsigned    count_before;
    int unsigned    data0         [$];
    int unsigned    data1         [$];
    bit             overflow;
    bit             ended;
    bit             cleared;

    fault_setup();
    env.mem.set_backpressure(100, 100);
    env.mem.log_handshakes = 1;
    env.write(sk_reg::timeout, 150);

    for (int round = 0; round < 4; round++) begin
      string           what;
      longint unsigned status_cycle;

      what = $sformatf("split_timeout_%0d", round);
      env.mem.read_latency  = $urandom_range(10, 40);
      env.mem.write_latency = $urandom_range(10, 40);
      sk_report::note($sformatf("memory: %s", env.mem.describe()));
      layer = bus_layer(what, 2, 12, 10, 18, 59, 32'hAE6);
      env.read(sk_reg::job_count, count_before);
      env.mem.hold_b_from = longint'(env.mem.aw_count) + 3;
      start_job(layer);
      wait_end(what, job_bound(layer), ended);
      if (!ended) return;
      status_cycle = env.mem.cycle;
      bus_watch_owed(status_cycle, 50_000);
      fork
        begin
          while (env.mem.cycle < status_cycle + 20) @(posedge env.sys.clk);
          env.mem.hold_b_from = -1;
        end
      join_none

      bus_busy_follow(what, status_cycle, 50_000, cleared);
      if (!cleared) return;
      env.cycles(500);
      sk_report::check(bus_owed_done, $sformatf("%s: answers still owed", what));
      check_end(what, res_timeout, 0, count_before);
      bus_check_after(what, layer, status_cycle);
      bus_check_written(what, layer);
      read_log(data0, data1, overflow);
      sk_report::check(data0.size() == 0, $sformatf(
                       "%s: %0d error log entries for a timeout", what, data0.size()));
      clear_job_state();
    end

    // a later job with answers at once
    env.write(sk_reg::timeout, sk_reg::timeout_reset);
    layer = bus_layer("split_after", 2, 12, 10, 18, 59, 32'hAE6);
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    bus_check_clean(layer.name, layer, count_before);
  endtask

  // -------------------------------------------------------------------------
  // write_owed_stall
  // -------------------------------------------------------------------------
  // 3x3 12x12x8 to 48, pad 1, TIMEOUT at its maximum. Once 4 write bursts
  // of the job have been issued with a response outstanding, the memory
  // falls silent for 140,000 cycles, past the job progress bound of 131,072
  // cycles. A bus wait is left to TIMEOUT (Interface Specification, section
  // 6.4), so in the first case the job waits for the memory and ends OK and
  // exact. In the second case ABORT is written once the memory is silent,
  // and the stop waits for the answers owed and ends ABORTED. Neither result
  // may be set while the job is owed an answer (section 6.1). A second job
  // is submitted as soon as the first one's status is seen. Nothing of the
  // first job may follow its status, BUS_BUSY must cover any answer still
  // owed, the second job must offer no address before those answers have
  // come, and it must end OK and exact.
  task write_owed_stall();
    for (int round = 0; round < 2; round++) write_owed_case(round == 1);
  endtask

  task write_owed_case(bit abort_in_stall);
    string           what;
    sk_sparse_layer  first;
    sk_sparse_layer  second;
    int unsigned     count_before;
    int unsigned     value;
    int unsigned     owed;
    int unsigned     result;
    int unsigned     expected;
    int unsigned     data0        [$];
    int unsigned     data1        [$];
    longint unsigned aw_base;
    longint unsigned status_cycle;
    bit              overflow;
    bit              ended;
    bit              cleared;

    what     = abort_in_stall ? "owed_abort" : "owed_wait";
    expected = abort_in_stall ? res_aborted : sk_reg::result_ok;
    fault_setup();
    env.mem.read_latency  = 20;
    env.mem.write_latency = 20;
    env.mem.set_backpressure(100, 100);
    env.mem.log_handshakes = 1;
    env.write(sk_reg::timeout, BusTimeoutMax);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    first  = bus_layer({what, "_first"}, 1, 12, 12, 8, 48);
    second = bus_layer({what, "_second"}, 1, 12, 12, 8, 48);
    env.read(sk_reg::job_count, count_before);
    aw_base         = env.mem.aw_count;
    bus_silent_from = 0;
    fork
      begin
        while (env.mem.aw_count < aw_base + 4 || env.mem.outstanding_writes() == 0)
          @(posedge env.sys.clk);
        env.mem.silence(140_000);
        bus_silent_from = env.mem.cycle;
        sk_report::note($sformatf("memory silent from cycle %0d, %0d writes owed", bus_silent_from,
                                  env.mem.outstanding_writes()));
      end
    join_none
    start_job(first);
    if (abort_in_stall) begin
      while (bus_silent_from == 0 && env.sys.cycle - job_begun < 100_000) env.cycles(1);
      env.cycles(16);
      env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    end
    wait_end(first.name, 400_000, ended);
    if (!ended) return;
    status_cycle = env.mem.cycle;
    bus_watch_owed(status_cycle, 300_000);

    // the first job's status, then the second job at once
    env.read(sk_reg::status, value);
    owed   = env.mem.owed(status_cycle);
    result = sk_reg::result_of(value);
    sk_report::note($sformatf("%s: STATUS 0x%08h (%s) in cycle %0d, %0d answers owed", first.name,
                              value, result_name(result), status_cycle, owed));
    sk_report::check(owed == 0 || (value & status_bus_busy) != 0, $sformatf(
                     "%s: BUS_BUSY clear at the status with %0d answers owed", first.name, owed));
    sk_report::check(bus_silent_from != 0 && status_cycle > bus_silent_from, $sformatf(
                     "%s: status in cycle %0d, before the silent period", first.name, status_cycle));
    sk_report::check(result == expected, $sformatf(
                     "%s: result %s, expected %s once the memory answers", first.name,
                     result_name(result), result_name(expected)));
    sk_report::check(result == res_timeout || owed == 0, $sformatf(
                     "%s: status %s set with %0d answers owed", first.name, result_name(result),
                     owed));
    env.write(sk_reg::irq_status, sk_reg::irq_done | sk_reg::irq_error);
    env.ring_push(second);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    bus_busy_follow(first.name, status_cycle, 300_000, cleared);
    if (!cleared) return;
    wait_end(second.name, 300_000, ended);
    if (!ended) return;

    // the first job
    if (result == sk_reg::result_ok) env.check_job(first);
    else bus_check_written(first.name, first);
    sk_report::check(bus_owed_done, $sformatf("%s: answers still owed", first.name));
    bus_check_after(first.name, first, status_cycle);
    bus_check_held(second.name, status_cycle, bus_owed_end);

    // the second job
    check_end(second.name, sk_reg::result_ok, 0, count_before + 1);
    env.check_job(second);
    read_log(data0, data1, overflow);
    foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    sk_report::check(data0.size() == 0, $sformatf(
                     "%s: %0d error log entries, expected none", what, data0.size()));
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // timeout_lower, timeout_raise
  // -------------------------------------------------------------------------
  // 3x3 8x8x16 to 16, pad 1. Once the first data read address is accepted
  // the memory falls silent. A write to TIMEOUT takes effect in the next
  // cycle, also for the job in progress (Interface Specification, section
  // 3.3), so the timeout follows the new value from then on.
  //   lower  TIMEOUT 100,000, lowered to 10 once the stall has lasted 64
  //          cycles: TIMEOUT at once, within 16 cycles of the write's
  //          response
  //   raise  TIMEOUT 3,000, raised to 100,000 60 cycles into the stall: no
  //          timeout before 100,000 cycles without progress, and one
  //          within 64 cycles after
  // Both end TIMEOUT with BUS_BUSY set and an empty log; once the memory
  // answers again BUS_BUSY clears, nothing of the job follows its status,
  // and a later job runs clean.
  task timeout_stall(bit raise);
    string           what = raise ? "timeout_raise" : "timeout_lower";
    int unsigned     first_value = raise ? 3_000 : 100_000;
    int unsigned     new_value = raise ? 100_000 : 10;
    int unsigned     lead = raise ? 60 : 64;
    sk_sparse_layer  layer;
    sk_sparse_layer  next;
    bit       [39:0] slot;
    int unsigned     count_before;
    int unsigned     data0        [$];
    int unsigned     data1        [$];
    longint unsigned written_at;
    longint unsigned stall_from;
    longint unsigned idle;
    longint unsigned status_cycle;
    bit              overflow;
    bit              seen;
    bit              ended;
    bit              cleared;

    fault_setup();
    env.mem.read_latency  = 20;
    env.mem.write_latency = 20;
    env.mem.set_backpressure(100, 100);
    env.mem.log_handshakes = 1;
    env.write(sk_reg::timeout, first_value);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    layer = bus_layer(what, 1, 8, 8, 16, 16);
    env.read(sk_reg::job_count, count_before);
    slot = env.slot_addr(env.ring_tail);
    start_job(layer);

    // silent from the first data read
    seen = 0;
    while (!seen && env.sys.cycle - job_begun < 20_000) begin
      @(posedge env.sys.clk);
      foreach (env.mem.ar_log[i])
        if (!bus_in_range(env.mem.ar_log[i].addr, slot, sk_reg::desc_bytes)) seen = 1;
    end
    if (!seen) begin
      sk_report::fail($sformatf("%s: no data read", what));
      return;
    end
    env.mem.silence(64'hffff_ffff_ffff);
    while (env.sys.cycle - bus_last_activity < lead) env.cycles(1);
    stall_from = bus_last_activity;
    sk_report::check(env.sys.irq == 0, $sformatf("%s: job ended before TIMEOUT was written", what));
    env.write(sk_reg::timeout, new_value);
    written_at = env.sys.cycle;
    sk_report::note($sformatf("%s: TIMEOUT %0d written %0d cycles into the stall", what, new_value,
                              written_at - stall_from));

    wait_end(what, raise ? 120_000 : 2_000, ended);
    if (!ended) return;
    status_cycle = env.mem.cycle;
    idle = job_end_cycle - stall_from;
    $display("MEASURE %s status %0d cycles into the stall, %0d after the TIMEOUT write", what, idle,
             job_end_cycle - written_at);
    if (raise)
      sk_report::check(idle + 2 >= new_value && idle <= new_value + 64, $sformatf(
                       "%s: status %0d cycles into the stall, TIMEOUT raised to %0d", what, idle,
                       new_value));
    else
      sk_report::check(job_end_cycle - written_at <= 16, $sformatf(
                       "%s: status %0d cycles after TIMEOUT was lowered to %0d, %0d into the stall",
                       what, job_end_cycle - written_at, new_value, idle));
    check_end(what, res_timeout, 1, count_before);
    read_log(data0, data1, overflow);
    sk_report::check(data0.size() == 0, $sformatf(
                     "%s: %0d error log entries for a timeout", what, data0.size()));

    // the memory answers again
    env.mem.silent_until = 0;
    bus_busy_follow(what, status_cycle, 20_000, cleared);
    if (!cleared) return;
    env.cycles(200);
    bus_check_after(what, layer, status_cycle);
    bus_check_written(what, layer);
    clear_job_state();

    env.write(sk_reg::timeout, sk_reg::timeout_reset);
    next = bus_layer({what, "_next"}, 1, 8, 8, 16, 16);
    start_job(next);
    wait_end(next.name, job_bound(next), ended);
    if (!ended) return;
    bus_check_clean(next.name, next, count_before + 1);
  endtask
