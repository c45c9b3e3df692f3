// ---------------------------------------------------------------------------
// sk_tests_sparse_cost.svh : sparse recovery cost on the target layer
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  // -------------------------------------------------------------------------
  // sparse_recovery_cost
  // -------------------------------------------------------------------------
  // The sparse target layer (56x56x64 to 64, pad 1, 410 of 1,024 blocks at
  // random places, balanced marks) runs clean and then once per fault: a V
  // write transient in V fill, a partial-sum flip in accumulate, a staging
  // double error in drain, and double errors in a weight bank word and in a
  // block list entry, each about 40 passes in. Every job runs the same
  // weights and inputs at the same addresses, and the memory never stalls,
  // so only the fault changes the cycle count. Added cycles must stay
  // within two sparse passes (4 cycles per block of the busiest array) and
  // one refetch, bounded as in the dense build by the read latency, the
  // beats of a 64-channel patch and 16 cycles.
  task sparse_recovery_cost();
    sk_sparse_layer  layer;
    int unsigned     places      [$];
    int              per_array   [16];
    string           stages      [5] = '{"v_fill", "accumulate", "drain", "bank_double",
                                         "list_double"};
    int              sources     [5] = '{22, -1, 20, SparseSourceWeightRam, SparseSourceListRam};
    int unsigned     kinds       [5] = '{2, SparseKindLane, SparseKindRam, SparseKindRam,
                                         SparseKindRam};
    int unsigned     skip = 40;
    int unsigned     most = 0;
    int unsigned     clean_cycles;
    int unsigned     job_cycles;
    int unsigned     count_before;
    int unsigned     pass_cycles;
    int unsigned     refetch_cycles;
    longint          added;
    longint unsigned bound;
    bit              ended;

    if (!sparse_build_needed("sparse_recovery_cost")) return;
    fault_setup();
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    env.mem.set_backpressure(100, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int unsigned i = 0; i < 1024; i++) places.push_back(i);
    places.shuffle();
    layer = sparse_layer("cost", 1, 56, 56, 64, 64);
    layer.from_dense = 1;
    layer.occupancy_pct = 100;
    layer.build();
    foreach (layer.occ[m]) layer.occ[m] = 0;
    for (int unsigned b = 0; b < 410; b++) layer.occ[places[b]/16][places[b]%16] = 1'b1;
    void'(layer.mark());
    void'(layer.pack());
    layer.group_blocks(0, per_array);
    foreach (per_array[r]) most = (per_array[r] > most) ? per_array[r] : most;
    pass_cycles    = 4 * most;
    refetch_cycles = env.mem.read_latency + 16 * ((layer.c + 31) / 32) + 16;
    env.load(layer);
    bound = job_bound(layer);

    // clean run
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end("clean", bound, ended);
    if (!ended) return;
    check_end("clean", sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    env.read(sk_reg::job_cycles, clean_cycles);
    clear_job_state();
    $display("MEASURE sparse_recovery_cost clean job %0d cycles, 196 passes of %0d array cycles",
             clean_cycles, pass_cycles);

    foreach (stages[s]) begin
      string what = $sformatf("%s in the sparse target layer", stages[s]);
      int    array = $urandom_range(0, 15);

      while (per_array[array] < 4) array = (array + 1) % 16;
      env.write_check.remove(layer);
      env.write_check.add(layer);
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      fault.armed = 1;
      sparse_watch = 1;
      fork
        begin
          bit done;
          case (s)
            // one V bit of one array and channel, as the input transform
            // writes it
            0: begin
              int unsigned index = array * 96 + $urandom_range(0, 7) * 12 + $urandom_range(0, 10);
              fault.wait_passes(skip, bound, done);
              if (done) flip_v_write(index, bound, done);
            end

            1: begin
              int           bits[$] = '{$urandom_range(0, 20)};
              sk_fault_site site = sk_fault::pe_reg(SK_SITE_PE_PSUM, array, 3, 4, bits);
              fault.wait_passes(skip + 1, bound, done);
              if (done) fault.deposit_when_busy(site, 4, bound, done);
            end

            // two bits of a staging word on its skip-th write, before the
            // read-back check of its pass
            2: begin
              int           bits[$];
              int           first = $urandom_range(0, 62);
              sk_fault_site site;
              bits = '{first, first + 1};
              site = sk_fault::ram_word(SK_SITE_STG, 0, -1,
                                        int'($urandom_range(0, 3) * 8 + $urandom_range(0, 7)),
                                        bits);
              fault.deposit_after(site, 1, skip, bound, done);
            end

            // a bank word or a list entry that the next pass reads
            default: begin
              int ram = (s == 3) ? sparse_ram(".u_wb", "g_array", array, 0)
                                 : sparse_ram(".u_bl", "g_array", array, 0);
              int length;
              fault.wait_passes(skip, bound, done);
              length = sparse_list_length(array);
              if (done && ram >= 0 && length > 0)
                sparse_double(ram, (s == 3) ? $urandom_range(0, 4 * length - 1)
                                            : $urandom_range(0, length - 1), what);
              else done = 0;
            end
          endcase
          if (done) retry_flips++;
        end
      join_none

      start_job(layer);
      retry_wait(what, layer, ended);
      sparse_watch = 0;
      if (!ended) return;
      sk_report::check(retry_flips == 1, $sformatf("%s: the fault never fired", what));
      check_end(what, sk_reg::result_ok, 0, count_before);
      sparse_expect_log(what, sources[s], kinds[s]);
      env.check_job(layer);
      env.read(sk_reg::job_cycles, job_cycles);
      clear_job_state();

      added = longint'(job_cycles) - longint'(clean_cycles);
      bound = 2 * pass_cycles + refetch_cycles;
      $display("MEASURE sparse_recovery_cost %s: %0d cycles, %0d added (limit %0d: two passes of %0d and one refetch of %0d)",
               stages[s], job_cycles, added, bound, pass_cycles, refetch_cycles);
      sk_report::check(added <= longint'(bound), $sformatf(
                       "%s: %0d cycles added, above %0d", what, added, bound));
      bound = job_bound(layer);
    end
  endtask
