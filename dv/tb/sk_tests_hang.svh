// ---------------------------------------------------------------------------
// sk_tests_hang.svh : flips that must never leave a job without an end
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the detection tests.

  task hang_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "flip_no_hang": flip_no_hang();
      "flip_completion": flip_completion();
      default:        found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Deposits
  // -------------------------------------------------------------------------
  // The swap tag of array 6, row 6: column 3 is a data PE, column 8 the
  // checksum column
  `define SK_HANG_PE(j) sk_tb_top.u_dut.u_cluster.g_array[6].u_array.g_row[6].g_col[j].u_pe

  localparam int unsigned HangArray = 6;

  function bit hang_swap(bit checksum);
    return checksum ? `SK_HANG_PE(8).v_swap_reg : `SK_HANG_PE(3).v_swap_reg;
  endfunction

  // Inverts the swap tag on the falling edge where it holds value for the
  // (skip + 1)th time, so that a swap pulse is cleared (value 1) or one is
  // made (value 0). A pass's first item can meet the previous pass's last
  // pulse still on its way along the row, so a flip meant for one pass skips
  // the first pulse.
  task hang_flip_swap(bit checksum, bit value, int unsigned skip, longint unsigned limit,
                      output bit done);
    longint unsigned begun = env.sys.cycle;
    int unsigned     seen = 0;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (hang_swap(checksum) === value && seen++ == skip) begin
        if (checksum) `SK_HANG_PE(8).v_swap_reg <= ~value;
        else `SK_HANG_PE(3).v_swap_reg <= ~value;
        sk_report::note($sformatf(
                        "fault: swap tag of array %0d PE (6, %0d) %0b to %0b at cycle %0d",
                        HangArray,
                        checksum ? 8 : 3,
                        value,
                        ~value,
                        env.sys.cycle
                        ));
        done = 1;
        return;
      end
    end
  endtask

  // Inverts one bit of the chunk's cb count held by the input transform, on
  // the first falling edge of a V fill that has issued its first window
  task hang_flip_ncb(int unsigned bit_index, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_xform.u_in.issue_reg === 1'b1) begin
        sk_tb_top.u_dut.u_xform.u_in.ncb_reg[bit_index] <=
            ~sk_tb_top.u_dut.u_xform.u_in.ncb_reg[bit_index];
        sk_report::note($sformatf(
                        "fault: input transform cb count 0x%0h, bit %0d flipped at cycle %0d",
                        sk_tb_top.u_dut.u_xform.u_in.ncb_reg,
                        bit_index,
                        env.sys.cycle
                        ));
        done = 1;
        return;
      end
    end
  endtask

  // Cycle of the first error log push after the given cycle
  task hang_wait_log(longint unsigned limit, output longint unsigned seen);
    longint unsigned begun = env.sys.cycle;
    seen = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.log_valid === 1'b1) begin
        seen = env.sys.cycle;
        return;
      end
    end
  endtask

  // Reads the error log. A swap flip fails every item of its block, and of
  // each run, so the log can overflow; that is noted, not failed.
  task hang_log(string what, output int unsigned data0[$]);
    int unsigned data1    [$];
    bit          overflow;

    read_log(data0, data1, overflow);
    foreach (data0[i])
      sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
    if (overflow) sk_report::note($sformatf("%s: error log overflow", what));
  endtask

  // -------------------------------------------------------------------------
  // flip_no_hang
  // -------------------------------------------------------------------------
  // One small layer with a cb count of 2, run clean and then once per case.
  // Every job must end within the job bound, and a job that stops must end
  // within the stop bound of its third failure. The recovery cost limit is
  // held by retry_stages on passes of 512 cycles; the passes here are 32
  // cycles, so the added cycles are printed only.
  //   checksum_swap  the swap tag of a checksum-column PE, cleared in pass 0
  //                  and made in pass 2: OK and exact
  //   data_swap      the swap tag of a data PE cleared in pass 1: the row's
  //                  later columns keep the old weights, the lane relation
  //                  fails and the rerun is exact
  //   xform_ncb_0    bit 1 of the input transform's cb count in a V fill of
  //                  pass 1, so the count reads 0: the command check fails
  //                  and the rerun is exact
  //   xform_ncb_10   bit 3 of the same count, so it reads 10: as above
  //   data_swap_x3   the data PE flip in every run of the last pass: FAULT
  //                  with the array as suspect, earlier passes written whole.
  //                  It runs last because SUSPECT keeps its value until reset.
  task flip_no_hang();
    sk_layer layer;
    sk_pass_t passes[$];
    string cases[5] = '{
        "checksum_swap",
        "data_swap",
        "xform_ncb_0",
        "xform_ncb_10",
        "data_swap_x3"
    };
    int unsigned clean_cycles;
    int unsigned job_cycles;
    int unsigned count_before;
    int unsigned suspect;
    int unsigned data0[$];
    int unsigned full;
    longint unsigned third_cycle;
    longint unsigned bound;
    bit ended;

    fault_setup();
    env.mem.read_latency  = 20;
    env.mem.write_latency = 20;
    env.mem.set_backpressure(100, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // clean run
    layer = make_layer("hang_clean", 1, 12, 12, 16, 16, 0);
    layer_passes(layer, passes);
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    check_end(layer.name, sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    env.read(sk_reg::job_cycles, clean_cycles);
    clear_job_state();
    $display("MEASURE flip_no_hang clean job %0d cycles, %0d passes", clean_cycles, passes.size());

    foreach (cases[c]) begin
      string       what;
      bit          ncb_case;
      int unsigned ncb_bit;

      // the forked deposits take only plain values, never the case names
      ncb_case = cases[c] == "xform_ncb_0" || cases[c] == "xform_ncb_10";
      ncb_bit  = (cases[c] == "xform_ncb_0") ? 1 : 3;
      layer    = make_layer($sformatf("hang_%s", cases[c]), 1, 12, 12, 16, 16, 0);
      layer_passes(layer, passes);
      what  = $sformatf("%s in %s", cases[c], layer.name);
      bound = job_bound(layer);
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      third_cycle = 0;
      fault.armed = 1;
      case (cases[c])
        "checksum_swap": begin
          fork
            begin
              bit done;
              wait_issue(0, bound, done);
              if (done) hang_flip_swap(1, 1, 1, bound, done);
              if (done) retry_flips++;
              if (done) wait_issue(2, bound, done);
              if (done) hang_flip_swap(1, 0, 0, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end

        "data_swap": begin
          fork
            begin
              bit done;
              wait_issue(1, bound, done);
              if (done) hang_flip_swap(0, 1, 1, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end

        "data_swap_x3": begin
          fork
            begin
              bit done = 1;
              for (int attempt = 0; attempt < 3 && done; attempt++) begin
                if (attempt > 0) wait_rewind(bound, done);
                if (done) wait_issue((passes.size() - 1) % 16, bound, done);
                if (done) hang_flip_swap(0, 1, 1, bound, done);
                if (done) retry_flips++;
              end
              if (done) hang_wait_log(bound, third_cycle);
            end
          join_none
        end

        default: begin
          fork
            begin
              bit done;
              wait_issue(0, bound, done);
              if (done) hang_flip_ncb(ncb_bit, bound, done);
              if (done) retry_flips++;
            end
          join_none
        end
      endcase

      // A count flip makes the transform write outside its chunk, which the
      // unit checker rejects by construction. This simulator switches every
      // assertion at once, so they stay off until the job has ended.
      if (ncb_case) $assertoff;
      start_job(layer);
      retry_wait(what, layer, ended);
      $asserton;
      if (!ended) return;

      if (cases[c] == "data_swap_x3") begin
        sk_report::check(retry_flips == 3, $sformatf("%s: %0d of 3 flips made", what, retry_flips));
        sk_report::check(third_cycle != 0, $sformatf("%s: no log entry after the third flip", what
                         ));
        if (third_cycle != 0) begin
          $display(
              "MEASURE flip_no_hang %s: job end %0d cycles after the third failure (stop bound %0d)",
              cases[c], job_end_cycle - third_cycle, stop_bound());
          sk_report::check(job_end_cycle - third_cycle <= stop_bound(), $sformatf(
                           "%s: job end %0d cycles after the third failure, above the stop bound %0d",
                           what,
                           job_end_cycle - third_cycle,
                           stop_bound()
                           ));
        end
        check_end(what, res_fault, 0, count_before);
        env.read(sk_reg::suspect, suspect);
        sk_report::check(
            suspect == (suspect_valid | HangArray), $sformatf(
            "%s: SUSPECT 0x%08h, expected 0x%08h", what, suspect, suspect_valid | HangArray));
        hang_log(what, data0);
        sk_report::check(log_count(data0, HangArray, 0) >= 3, $sformatf(
                         "%s: %0d lane failures of array %0d logged, expected 3 or more",
                         what,
                         log_count(
                             data0, HangArray, 0
                         ),
                         HangArray
                         ));
        check_partial(layer, 1, passes.size() - 1, what, full);
        sk_report::check(full >= 1 && full < passes.size(), $sformatf(
                         "%s: %0d of %0d passes written", what, full, passes.size()));
        clear_job_state();
        continue;
      end

      sk_report::check(retry_flips == ((cases[c] == "checksum_swap") ? 2 : 1), $sformatf(
                       "%s: %0d flips made", what, retry_flips));
      check_end(what, sk_reg::result_ok, 0, count_before);
      env.read(sk_reg::suspect, suspect);
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h after a transient", what, suspect));
      hang_log(what, data0);
      if (cases[c] == "data_swap")
        sk_report::check(log_count(data0, HangArray, 0) >= 1, $sformatf(
                         "%s: no lane failure of array %0d logged", what, HangArray));
      if (ncb_case)
        sk_report::check(log_count(data0, 22, 7) >= 1, $sformatf(
                         "%s: no input transform command failure logged", what));
      env.check_job(layer);
      env.read(sk_reg::job_cycles, job_cycles);
      clear_job_state();
      $display("MEASURE flip_no_hang %s: %0d cycles, %0d added, %0d log entries", cases[c],
               job_cycles, longint'(job_cycles) - longint'(clean_cycles), data0.size());
    end
  endtask

  // -------------------------------------------------------------------------
  // flip_completion
  // -------------------------------------------------------------------------
  // Flips that lose the end of a V fill or a drain. The sequencer must see
  // that the answer has not come within its progress bound of 1,024 cycles
  // (Unit Specification, section 3.4), fail the pass with source
  // 26 and kind 7, and recover. One layer with one chunk per pass, run clean
  // and then once per case:
  //   issue_last_fill  the input transform's issue state cleared in the V
  //                    fill of the last pass, which no fill follows: OK and
  //                    exact, a progress failure logged
  //   last_marker      the input transform's last-window marker cleared in
  //                    the V fill of pass 2: OK and exact
  //   drain_idle       the output unit's state moved from drain to idle in
  //                    the drain of pass 2: OK and exact, a progress failure
  //                    logged, the drain repeated
  //   drain_wait       the output unit's state moved from idle to its wait
  //                    state between drains. Either the unit's own wait
  //                    bound ends it and the job ends OK and exact, or each
  //                    drain command waits out the bound, and the third
  //                    stops the job with FAULT and source 26 as suspect.
  //                    It runs last, because a locked output unit stays
  //                    locked until reset.
  localparam int unsigned DoneBound = 1024;
  localparam int unsigned SourceSeq = 26;
  localparam int unsigned KindCheck = 7;

  // Waits for the count-th handshake of the V fill (drain 0) or drain
  // (drain 1) command of the job
  task hang_wait_command(bit drain, int unsigned count, longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;
    int unsigned     seen = 0;
    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (drain ? (sk_tb_top.u_dut.dr_valid === 1'b1 && sk_tb_top.u_dut.dr_ready === 1'b1)
                : (sk_tb_top.u_dut.vf_valid === 1'b1 && sk_tb_top.u_dut.vf_ready === 1'b1))
        seen++;
      if (seen == count) begin
        done = 1;
        return;
      end
    end
  endtask

  // Waits for a condition on the unit's state and deposits the new value.
  // what: 0 issue state cleared while windows issue, 1 last-window marker
  // cleared, 2 drain to idle, 3 idle to wait with no drain waiting.
  task hang_flip_state(int unsigned what, longint unsigned limit, output bit done,
                       output longint unsigned flipped);
    longint unsigned begun = env.sys.cycle;
    int unsigned     held = 0;
    done    = 0;
    flipped = 0;
    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      case (what)
        0: begin
          if (sk_tb_top.u_dut.u_xform.u_in.issue_reg === 1'b1 && held++ == 3) begin
            sk_tb_top.u_dut.u_xform.u_in.issue_reg <= 1'b0;
            done = 1;
          end
        end
        1: begin
          if (sk_tb_top.u_dut.u_xform.u_in.last_pipe_reg != '0) begin
            sk_tb_top.u_dut.u_xform.u_in.last_pipe_reg <= '0;
            done = 1;
          end
        end
        2: begin
          if (sk_tb_top.u_dut.u_out.state_reg === 3'd1 && held++ == 10) begin
            sk_tb_top.u_dut.u_out.state_reg <= 3'd0;
            done = 1;
          end
        end
        default: begin
          if (sk_tb_top.u_dut.u_out.state_reg === 3'd0 && sk_tb_top.u_dut.dr_valid === 1'b0) begin
            sk_tb_top.u_dut.u_out.state_reg <= 3'd2;
            done = 1;
          end
        end
      endcase
      if (done) begin
        flipped = env.sys.cycle;
        sk_report::note($sformatf("fault: completion flip %0d at cycle %0d", what, flipped));
        return;
      end
    end
  endtask

  task flip_completion();
    sk_layer layer;
    sk_pass_t passes[$];
    string cases[4] = '{"issue_last_fill", "last_marker", "drain_idle", "drain_wait"};
    int unsigned clean_cycles;
    int unsigned job_cycles;
    int unsigned count_before;
    int unsigned suspect;
    int unsigned data0[$];
    int unsigned full;
    longint unsigned flip_cycle;
    longint unsigned bound;
    bit ended;

    fault_setup();
    env.mem.read_latency  = 20;
    env.mem.write_latency = 20;
    env.mem.set_backpressure(100, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    layer = make_layer("completion_clean", 1, 12, 12, 16, 16, 0);
    layer_passes(layer, passes);
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(layer.name, job_bound(layer), ended);
    if (!ended) return;
    check_end(layer.name, sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    env.read(sk_reg::job_cycles, clean_cycles);
    clear_job_state();
    $display("MEASURE flip_completion clean job %0d cycles, %0d passes", clean_cycles,
             passes.size());

    foreach (cases[c]) begin
      string       what;
      int unsigned kind_of_flip;
      int unsigned command;
      bit          drain;

      kind_of_flip = c;
      drain = c >= 2;
      command = (c == 0) ? passes.size() : 3;
      layer = make_layer($sformatf("completion_%s", cases[c]), 1, 12, 12, 16, 16, 0);
      what  = $sformatf("%s in %s", cases[c], layer.name);
      bound = job_bound(layer);
      env.read(sk_reg::job_count, count_before);
      retry_flips = 0;
      flip_cycle  = 0;
      fault.armed = 1;
      fork
        begin
          bit done;
          longint unsigned at;
          if (kind_of_flip == 3) begin
            hang_wait_command(1, 2, bound, done);
            if (done) wait (sk_tb_top.u_dut.dr_done === 1'b1);
          end else begin
            hang_wait_command(drain, command, bound, done);
          end
          if (done) hang_flip_state(kind_of_flip, bound, done, at);
          if (done) begin
            retry_flips++;
            flip_cycle = at;
          end
        end
      join_none

      // A cut fill writes fewer V words than its command, which the unit
      // checkers reject by construction, so they stay off until the job ends
      $assertoff;
      start_job(layer);
      retry_wait(what, layer, ended);
      $asserton;
      if (!ended) return;
      sk_report::check(retry_flips == 1, $sformatf("%s: the flip was not made", what));
      hang_log(what, data0);

      // The output unit's own wait bound can end the drain_wait state
      // before any drain meets it; the job then ends OK and exact.
      if (cases[c] == "drain_wait") begin
        int unsigned status;
        env.read(sk_reg::status, status);
        if (sk_reg::result_of(status) == sk_reg::result_ok) begin
          check_end(what, sk_reg::result_ok, 0, count_before);
          env.check_job(layer);
          $display("MEASURE flip_completion %s: ended OK, %0d log entries", cases[c],
                   data0.size());
          clear_job_state();
          continue;
        end
        check_end(what, res_fault, 0, count_before);
        env.read(sk_reg::suspect, suspect);
        sk_report::check(suspect == (suspect_valid | SourceSeq), $sformatf(
                         "%s: SUSPECT 0x%08h, expected 0x%08h", what, suspect,
                         suspect_valid | SourceSeq));
        sk_report::check(log_count(data0, SourceSeq, KindCheck) >= 3, $sformatf(
                         "%s: %0d progress failures logged, expected 3", what,
                         log_count(data0, SourceSeq, KindCheck)));
        if (flip_cycle != 0) begin
          $display("MEASURE flip_completion %s: job end %0d cycles after the flip (bound %0d)",
                   cases[c], job_end_cycle - flip_cycle, 3 * DoneBound + stop_bound());
          sk_report::check(job_end_cycle - flip_cycle <= 3 * DoneBound + stop_bound(), $sformatf(
                           "%s: job end %0d cycles after the flip, above %0d", what,
                           job_end_cycle - flip_cycle, 3 * DoneBound + stop_bound()));
        end
        check_partial(layer, 1, -1, what, full);
        sk_report::check(full >= 2 && full < passes.size(), $sformatf(
                         "%s: %0d of %0d passes written", what, full, passes.size()));
        clear_job_state();
        continue;
      end

      check_end(what, sk_reg::result_ok, 0, count_before);
      env.read(sk_reg::suspect, suspect);
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h after a transient", what, suspect));
      if (cases[c] != "last_marker")
        sk_report::check(log_count(data0, SourceSeq, KindCheck) >= 1, $sformatf(
                         "%s: no progress failure logged", what));
      else
        sk_report::check(data0.size() >= 1, $sformatf("%s: no failure logged", what));
      env.check_job(layer);
      env.read(sk_reg::job_cycles, job_cycles);
      clear_job_state();
      $display("MEASURE flip_completion %s: %0d cycles, %0d added, %0d log entries", cases[c],
               job_cycles, longint'(job_cycles) - longint'(clean_cycles), data0.size());
    end
  endtask

  `undef SK_HANG_PE
