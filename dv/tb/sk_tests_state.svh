// ---------------------------------------------------------------------------
// sk_tests_state.svh : control state flips and deep activation refetch
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the hang tests.

  task state_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "state_flips":      state_flips();
      "act_refetch_deep": act_refetch_deep();
      default:            found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Flip sites
  // -------------------------------------------------------------------------
  // Job progress bound of the sequencer (Interface Specification, section 6.4)
  localparam int unsigned StallBound = 131072;

  localparam int unsigned FlipSeq = 0;
  localparam int unsigned FlipWalk = 1;
  localparam int unsigned FlipRetry = 2;
  localparam int unsigned FlipOut = 3;
  localparam int unsigned FlipIssue = 4;
  localparam int unsigned FlipAct = 5;
  localparam int unsigned FlipWt = 6;
  localparam int unsigned FlipWr = 7;
  localparam int unsigned FlipRegs = 8;
  localparam int unsigned FlipLoad = 9;
  localparam int unsigned FlipWalkEmit = 10;
  localparam int unsigned FlipWrDone = 11;
  localparam int unsigned FlipCount = 12;

  function int unsigned state_read(int unsigned site);
    case (site)
      FlipSeq:              return 32'(sk_tb_top.u_dut.u_seq.state_reg);
      FlipWalk, FlipWalkEmit: return 32'(sk_tb_top.u_dut.u_seq.u_walk.state_reg);
      FlipRetry, FlipLoad:  return 32'(sk_tb_top.u_dut.u_seq.u_retry.state_reg);
      FlipOut:              return 32'(sk_tb_top.u_dut.u_out.state_reg);
      FlipIssue:            return 32'(sk_tb_top.u_dut.u_xform.u_in.issue_reg);
      FlipAct:              return 32'(sk_tb_top.u_dut.u_dma.u_act.state_reg);
      FlipWt:               return 32'(sk_tb_top.u_dut.u_dma.u_wt.state_reg);
      FlipWr:               return 32'(sk_tb_top.u_dut.u_dma.u_wr.state_reg);
      FlipWrDone:           return 32'(sk_tb_top.u_dut.u_dma.u_wr.read_done_reg);
      default:              return 32'(sk_tb_top.u_dut.u_regs.state_reg);
    endcase
  endfunction

  task state_write(int unsigned site, int unsigned value);
    case (site)
      FlipSeq:              sk_tb_top.u_dut.u_seq.state_reg <= 3'(value);
      FlipWalk, FlipWalkEmit: sk_tb_top.u_dut.u_seq.u_walk.state_reg <= 2'(value);
      FlipRetry, FlipLoad:  sk_tb_top.u_dut.u_seq.u_retry.state_reg <= 4'(value);
      FlipOut:              sk_tb_top.u_dut.u_out.state_reg <= 3'(value);
      FlipIssue:            sk_tb_top.u_dut.u_xform.u_in.issue_reg <= 1'(value);
      FlipAct:              sk_tb_top.u_dut.u_dma.u_act.state_reg <= 3'(value);
      FlipWt:               sk_tb_top.u_dut.u_dma.u_wt.state_reg <= 3'(value);
      FlipWr:               sk_tb_top.u_dut.u_dma.u_wr.state_reg <= 3'(value);
      FlipWrDone:           sk_tb_top.u_dut.u_dma.u_wr.read_done_reg <= 1'(value);
      default:              sk_tb_top.u_dut.u_regs.state_reg <= 3'(value);
    endcase
  endtask

  // The unit is idle and no command waits for it
  function bit state_quiet(int unsigned site);
    case (site)
      FlipOut:   return sk_tb_top.u_dut.dr_valid === 1'b0;
      FlipIssue: return sk_tb_top.u_dut.vf_valid === 1'b0;
      FlipAct:   return sk_tb_top.u_dut.af_valid === 1'b0;
      FlipWt:    return sk_tb_top.u_dut.wf_valid === 1'b0;
      FlipWr:    return sk_tb_top.u_dut.wo_valid === 1'b0;
      FlipWrDone:
      return sk_tb_top.u_dut.wo_valid === 1'b0 && sk_tb_top.u_dut.u_dma.u_wr.state_reg == 0;
      default:   return 1'b1;
    endcase
  endfunction

  // Each site with the register it flips, the old and new value (one bit
  // apart) and whether the flip waits for the second drain of the job
  task state_site(int unsigned site, output string name, output string register,
                  output int unsigned from, output int unsigned to, output bit late);
    late = 1;
    case (site)
      FlipSeq: begin
        name = "seq_state"; register = "u_seq.state_reg"; from = 2; to = 0;
      end
      FlipWalk: begin
        name = "seq_walk"; register = "u_seq.u_walk.state_reg"; from = 2; to = 0; late = 0;
      end
      FlipRetry: begin
        name = "seq_retry"; register = "u_seq.u_retry.state_reg"; from = 0; to = 2;
      end
      FlipOut: begin
        name = "out_state"; register = "u_out.state_reg"; from = 0; to = 4;
      end
      FlipIssue: begin
        name = "xform_issue"; register = "u_xform.u_in.issue_reg"; from = 0; to = 1;
      end
      FlipAct: begin
        name = "dma_act"; register = "u_dma.u_act.state_reg"; from = 0; to = 1;
      end
      FlipWt: begin
        name = "dma_wt"; register = "u_dma.u_wt.state_reg"; from = 0; to = 1;
      end
      FlipWr: begin
        name = "dma_wr"; register = "u_dma.u_wr.state_reg"; from = 0; to = 1;
      end
      FlipRegs: begin
        name = "regs_job"; register = "u_regs.state_reg"; from = 5; to = 4;
      end
      FlipWalkEmit: begin
        name = "seq_walk_emit"; register = "u_seq.u_walk.state_reg"; from = 3; to = 1; late = 0;
      end
      FlipWrDone: begin
        name = "dma_wr_done"; register = "u_dma.u_wr.read_done_reg"; from = 0; to = 1;
      end
      default: begin
        name = "seq_retry_load"; register = "u_seq.u_retry.state_reg"; from = 0; to = 8;
      end
    endcase
  endtask

  task state_flip(int unsigned site, int unsigned from, int unsigned to, bit late,
                  longint unsigned limit, output bit done, output longint unsigned flipped);
    longint unsigned begun = env.sys.cycle;
    done    = 0;
    flipped = 0;
    if (late) begin
      hang_wait_command(1, 2, limit, done);
      if (!done) return;
      done = 0;
    end
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (state_read(site) == from && state_quiet(site)) begin
        state_write(site, to);
        done    = 1;
        flipped = env.sys.cycle;
        return;
      end
    end
  endtask

  // 3x3 layer with one region, sparse weights in the sparse build
  function sk_layer state_layer(string name);
    sk_sparse_layer layer;
    if (!env.sparse) return make_layer(name, 1, 12, 12, 16, 16, 0);
    layer = sparse_layer(name, 1, 12, 12, 16, 16);
    layer.occupancy_pct = 60;
    sparse_spread(layer);
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  function bit status_specified(int unsigned code);
    return code <= 7 || (code >= 'h10 && code <= 'h14) || code == 'h20;
  endfunction

  // Output bytes of a job that differ from the model, never written or
  // written more than once
  function string state_output(sk_layer layer, output bit exact);
    int unsigned differ = 0;
    int unsigned missing = 0;
    int unsigned repeated = 0;

    exact = 0;
    if (env.scoreboard.run_model(layer, layer.k) != 0) return "not compared, model failed";
    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned index = (y * layer.wo + x) * layer.k + kk;
          if (env.mem.read_byte(pixel + 40'(kk)) != model_out[index]) differ++;
          if (layer.write_count[index] == 0) missing++;
          else if (layer.write_count[index] > 1) repeated++;
        end
      end
    end
    exact = differ == 0 && missing == 0 && repeated == 0;
    if (exact) return "exact, written once";
    return $sformatf("%0d bytes differ, %0d never written, %0d written more than once", differ,
                     missing, repeated);
  endfunction

  // -------------------------------------------------------------------------
  // state_flips
  // -------------------------------------------------------------------------
  // Every control state register of the sequencer, its pass walk and
  // recovery, the output unit, the input transform, the DMA clients and the
  // registers' job state, and the write client's read end, is flipped once,
  // in its own job, from a value it holds in normal work to one bit away.
  // The pass walk is flipped twice, from scan to idle and from emit to
  // region. The flipped job must end within its job bound plus the stall
  // bound and the stop bound, and within the stall and stop bounds of the
  // flip, with a specified status, and is counted once. If it ends OK, its
  // output must be exact and written once; any other status is accepted.
  // Its error log may overflow, because a flipped issue register fails every
  // window of a chunk. A clean job follows each one and must end OK and
  // exact, so no flipped state outlives its job. The decoder load state of
  // the recovery is flipped in the sparse build only.
  task state_flips();
    int unsigned     count_before;
    int unsigned     count_after;
    int unsigned     status;
    int unsigned     suspect;
    int unsigned     data0       [$];
    int unsigned     data1       [$];
    bit              overflow;
    longint unsigned bound;
    longint unsigned flip_cycle;
    bit              ended;

    fault_setup();
    env.mem.read_latency  = 20;
    env.mem.write_latency = 20;
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int unsigned site = 0; site < FlipCount; site++) begin
      sk_layer     layer;
      sk_layer     clean;
      string       name;
      string       register;
      string       what;
      string       output_text;
      int unsigned from;
      int unsigned to;
      int unsigned result;
      bit          late;
      bit          exact;

      state_site(site, name, register, from, to, late);
      if (site == FlipLoad && !env.sparse) begin
        $display("MEASURE state_flips %s: %s, not run, the dense build has no decoder load",
                 name, register);
        continue;
      end

      // flipped job
      layer = state_layer($sformatf("state_%s", name));
      what  = $sformatf("%s (%s %0d to %0d) in %s", name, register, from, to, layer.name);
      bound = job_bound(layer) + StallBound + stop_bound();
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      flip_cycle  = 0;
      fault.armed = 1;
      fork
        begin
          bit done;
          longint unsigned at;
          state_flip(site, from, to, late, bound, done, at);
          if (done) begin
            retry_flips++;
            flip_cycle = at;
            sk_report::note($sformatf("fault: %s %0d to %0d at cycle %0d", register, from, to,
                                      at));
          end
        end
      join_none

      // A flipped state breaks the unit checkers' protocol rules by
      // construction, so they stay off until the job has ended
      env.write_check.tolerated = layer;
      $assertoff;
      start_job(layer);
      wait_end(what, bound, ended);
      fault.armed = 0;
      env.cycles(2);
      $asserton;
      if (!ended) return;

      sk_report::check(retry_flips == 1, $sformatf("%s: the flip was not made", what));
      sk_report::check(job_end_cycle - flip_cycle <= StallBound + stop_bound(), $sformatf(
                       "%s: ended %0d cycles after the flip, above the stall and stop bounds",
                       what, job_end_cycle - flip_cycle));
      env.read(sk_reg::status, status);
      env.read(sk_reg::suspect, suspect);
      env.read(sk_reg::job_count, count_after);
      result = sk_reg::result_of(status);
      sk_report::check(status_specified(result), $sformatf(
                       "%s: status 0x%02h is not a specified code", what, result));
      sk_report::check(count_after == count_before + 1, $sformatf(
                       "%s: JOB_COUNT moved by %0d, expected 1", what, count_after - count_before));
      read_log(data0, data1, overflow);
      foreach (data0[i]) sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
      output_text = state_output(layer, exact);
      sk_report::check(result != sk_reg::result_ok || exact, $sformatf(
                       "%s: ended OK with output %s", what, output_text));
      env.write_check.tolerated = null;
      env.write_check.remove(layer);
      clear_job_state();
      $display(
          "MEASURE state_flips %s: %s %0d to %0d, %s, suspect 0x%08h, end %0d cycles after the flip (bound %0d), %0d log entries (%s), output %s",
          name, register, from, to, result_name(result), suspect,
          (flip_cycle == 0) ? 0 : job_end_cycle - flip_cycle, bound, data0.size(),
          overflow ? "overflow" : "no overflow", output_text);

      // clean job
      clean = state_layer($sformatf("state_%s_clean", name));
      env.read(sk_reg::job_count, count_before);
      start_job(clean);
      wait_end(clean.name, job_bound(clean), ended);
      if (!ended) return;
      check_end(clean.name, sk_reg::result_ok, 0, count_before);
      env.check_job(clean);
      clear_job_state();
    end
  endtask

  // -------------------------------------------------------------------------
  // act_refetch_deep
  // -------------------------------------------------------------------------
  // An activation double error at C = 2,048: 8x8x2048 to 64, pad 1, runs in
  // 2x2 regions with one kb per k-group and its weights streamed, so a pass
  // is bound by its 256 weight blocks of 576 bytes. The job is run clean and
  // then with a double error in an activation word of the first region after
  // its fill. The refetch reads the tile's 16 pixels with every channel. The
  // added cycles are held to two passes plus one refetch.
  task act_refetch_deep();
    sk_layer      layer;
    sk_pass_t     passes      [$];
    sk_fault_site site;
    int           bits        [$];
    int unsigned  clean_cycles;
    int unsigned  job_cycles;
    int unsigned  count_before;
    int unsigned  suspect;
    int unsigned  data0       [$];
    int unsigned  width;
    int unsigned  height;
    int unsigned  bank_cols;
    int unsigned  array_cycles;
    int unsigned  fetch_cycles;
    int unsigned  pass_cycles;
    int unsigned  refetch_cycles;
    int unsigned  cb;
    int unsigned  ly;
    int unsigned  lx;
    longint       added;
    longint unsigned limit;
    bit           ended;

    fault_setup();
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    env.mem.set_backpressure(100, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // clean run
    layer = make_layer("deep_clean", 1, 8, 8, 2048, 64, 0);
    layer_passes(layer, passes);
    array_cycles   = 8 * layer.cb_count * group_kbs(layer.cb_count);
    fetch_cycles   = layer.cb_count * group_kbs(layer.cb_count) * 576 / 32;
    pass_cycles    = (fetch_cycles > array_cycles) ? fetch_cycles : array_cycles;
    refetch_cycles = env.mem.read_latency + 16 * ((layer.c + 31) / 32) + 16;
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    check_end(layer.name, sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    env.read(sk_reg::job_cycles, clean_cycles);
    clear_job_state();
    $display("MEASURE act_refetch_deep clean job %0d cycles, %0d passes of %0d cycles (%0d array cycles, %0d weight beats)",
             clean_cycles, passes.size(), pass_cycles, array_cycles, fetch_cycles);

    // a double error in a pixel of the first region's patch, off the padding
    layer = make_layer("deep_act_dbe", 1, 8, 8, 2048, 64, 0);
    limit = job_bound(layer);
    region_shape(layer.cb_count, width, height, bank_cols);
    cb = $urandom_range(0, layer.cb_count - 1);
    ly = $urandom_range(1, 2 * height + 1);
    lx = $urandom_range(1, 2 * width + 1);
    bit_pair(72, bits);
    site = sk_fault::ram_word(SK_SITE_ACT, int'(4 * (ly % 4) + (lx + cb) % 4), -1,
                              int'(((ly / 4) * bank_cols + lx / 4) * layer.cb_count + cb), bits);
    sk_report::note($sformatf("fault: activation double error at patch (%0d, %0d), cb %0d", ly,
                              lx, cb));
    env.read(sk_reg::job_count, count_before);
    retry_flips = 0;
    fault.armed = 1;
    fork
      begin
        bit done;
        fault.deposit_after(site, 1, 1, limit, done);
        if (done) retry_flips++;
      end
    join_none

    start_job(layer);
    retry_wait(layer.name, layer, ended);
    if (!ended) return;
    sk_report::check(retry_flips == 1, $sformatf("%s: the deposit never fired", layer.name));
    check_end(layer.name, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after a transient", layer.name, suspect));
    retry_log(layer.name, data0);
    sk_report::check(log_count(data0, 16, 5) >= 1, $sformatf(
                     "%s: no activation double error logged", layer.name));
    env.check_job(layer);
    env.read(sk_reg::job_cycles, job_cycles);
    clear_job_state();

    added = longint'(job_cycles) - longint'(clean_cycles);
    limit = 2 * pass_cycles + refetch_cycles;
    $display("MEASURE act_refetch_deep act_refetch: %0d cycles, %0d added (limit %0d: two passes of %0d and one refetch of %0d)",
             job_cycles, added, limit, pass_cycles, refetch_cycles);
    sk_report::check(added <= longint'(limit), $sformatf(
                     "%s: %0d cycles added, above %0d", layer.name, added, limit));
  endtask
