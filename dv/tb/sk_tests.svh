// ---------------------------------------------------------------------------
// sk_tests.svh : top-level tests
// ---------------------------------------------------------------------------
typedef struct {
  string         name;
  int unsigned   offset;
  int unsigned   reset;
  string access;
  int unsigned   rw_mask;
} sk_reg_spec_t;

class sk_tests;
  sk_env env;

  function new(sk_env environment);
    env = environment;
  endfunction

  task run(string name);
    case (name)
      "regs_reset":    regs_reset();
      "desc_errors":   desc_errors();
      "dense_random":  dense_random();
      "dense_target":  dense_target();
      "reset_mid":     reset_mid();
      "act_fill_rate": act_fill_rate();
      "one_layer":     sk_tests_one::one_layer(this);
      "":              sk_report::fail("no test given with +TEST");
      default: begin
        bit found;
        queue_tests(name, found);
        if (!found) fault_tests(name, found);
        if (!found) retry_tests(name, found);
        if (!found) conv1_tests(name, found);
        if (!found) detect_tests(name, found);
        if (!found) hang_tests(name, found);
        if (!found) state_tests(name, found);
        if (!found) sparse_tests(name, found);
        if (!found) spad_tests(name, found);
        if (!found) bus_tests(name, found);
        if (!found) sk_tests_mut::run(this, name, found);
        if (!found) sk_campaign::dispatch(env, name, found);
        if (!found) sk_tests_layers::dispatch(this, name, found);
        if (!found) sk_report::fail($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  `include "sk_tests_queue.svh"
  `include "sk_tests_fault.svh"
  `include "sk_tests_retry.svh"
  `include "sk_tests_conv1.svh"
  `include "sk_tests_detect.svh"
  `include "sk_tests_hang.svh"
  `include "sk_tests_state.svh"
  `include "sk_tests_sparse.svh"
  `include "sk_tests_spad.svh"
  `include "sk_tests_bus.svh"

  // -------------------------------------------------------------------------
  // Shared steps
  // -------------------------------------------------------------------------
  function void register_table(output sk_reg_spec_t table_out[$]);
    table_out = '{
        '{"ID", sk_reg::id, sk_reg::id_value, "RO", 0},
        '{"BUILD", sk_reg::build, env.expected_build(), "RO", 0},
        '{"CTRL", sk_reg::ctrl, 0, "RW", sk_reg::ctrl_run},
        '{"STATUS", sk_reg::status, 0, "RO", 0},
        '{"RING_BASE_LO", sk_reg::ring_base_lo, 0, "RW", 32'hffff_ffc0},
        '{"RING_BASE_HI", sk_reg::ring_base_hi, 0, "RW", 32'h0000_00ff},
        '{"RING_SIZE", sk_reg::ring_size, 0, "RW", 32'hffff_ffff},
        '{"RING_HEAD", sk_reg::ring_head, 0, "RO", 0},
        '{"RING_TAIL", sk_reg::ring_tail, 0, "RW", 32'hffff_ffff},
        '{"IRQ_STATUS", sk_reg::irq_status, 0, "W1C", 0},
        '{"IRQ_ENABLE", sk_reg::irq_enable, 0, "RW", sk_reg::irq_done | sk_reg::irq_error},
        '{"TIMEOUT", sk_reg::timeout, sk_reg::timeout_reset, "RW", 32'hffff_ffff},
        '{"CORR_COUNT", sk_reg::corr_count, 0, "RC", 0},
        '{"SUSPECT", sk_reg::suspect, 0, "RO", 0},
        '{"ERR_ADDR_LO", sk_reg::err_addr_lo, 0, "RO", 0},
        '{"ERR_ADDR_HI", sk_reg::err_addr_hi, 0, "RO", 0},
        '{"JOB_CYCLES", sk_reg::job_cycles, 0, "RO", 0},
        '{"BUSY_CYCLES", sk_reg::busy_cycles, 0, "RO", 0},
        '{"JOB_COUNT", sk_reg::job_count, 0, "RO", 0},
        '{"ERRLOG_STATUS", sk_reg::errlog_status, 0, "W1C", 0},
        '{"ERRLOG_DATA0", sk_reg::errlog_data0, 0, "RO", 0},
        '{"ERRLOG_DATA1", sk_reg::errlog_data1, 0, "RO", 0},
        '{"ERRLOG_POP", sk_reg::errlog_pop, 0, "WO", 0}
    };
  endfunction

  task check_reset_values(string when, string skip = "");
    sk_reg_spec_t regs[$];
    register_table(regs);
    foreach (regs[i]) begin
      if (regs[i].name != skip)
        env.expect_reg(regs[i].offset, regs[i].reset, $sformatf("%s %s", when, regs[i].name));
    end
  endtask

  task check_irq_pin(bit expected, string what);
    env.cycles(3);
    sk_report::check(env.sys.irq == expected, $sformatf(
                     "%s: irq %0d, expected %0d", what, env.sys.irq, expected));
  endtask

  // Cycle bound for one job: generous against the fetch, compute and write-out
  function longint unsigned job_bound(sk_layer layer);
    longint unsigned busy = ((longint'(layer.ho) + 1) / 2) * ((longint'(layer.wo) + 1) / 2)
                          * longint'(layer.kb_count) * longint'(layer.cb_count);
    return 50_000 + 8 * busy + (layer.in_span + layer.out_span + longint'(layer.wt.size())) / 4;
  endfunction

  // Runs the layers through a ring of the given size, refilling it as the
  // head advances, and checks each job as it ends
  task run_jobs(sk_layer jobs[$], int unsigned entries);
    int unsigned     submitted = 0;
    int unsigned     completed = 0;
    int unsigned     head = 0;
    int unsigned     value;
    longint unsigned started;
    longint unsigned bound;
    string           last;
    bit              ok;

    env.ring_setup(entries);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    while (submitted < jobs.size() && submitted < entries - 1) begin
      env.ring_push(jobs[submitted]);
      submitted++;
    end
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);

    started = env.sys.cycle;
    while (completed < jobs.size()) begin
      int unsigned ended;
      bit          expect_done = 0;

      // wait for the head to move
      env.read(sk_reg::ring_head, value);
      ended = (value + entries - head) % entries;
      if (ended == 0) begin
        bound = job_bound(jobs[completed]);
        if (env.sys.cycle - started > bound) begin
          sk_report::fail($sformatf("%s still running after %0d cycles", jobs[completed].name, bound
                          ));
          return;
        end
        env.cycles($urandom_range(4, 24));
        continue;
      end
      if (completed + ended > submitted) begin
        sk_report::fail($sformatf("RING_HEAD moved to %0d past the tail", value));
        return;
      end

      // status and interrupt
      last = jobs[completed+ended-1].name;
      for (int unsigned i = completed; i < completed + ended; i++) begin
        expect_done |= jobs[i].irq_on_done;
      end
      env.read(sk_reg::status, value);
      ok = sk_reg::result_of(value) == sk_reg::result_ok && (value & sk_reg::status_halted) == 0;
      sk_report::check(ok, $sformatf("%s: STATUS 0x%08h, expected result OK", last, value));
      env.read(sk_reg::irq_status, value);
      ok = value == (expect_done ? sk_reg::irq_done : 0);
      sk_report::check(ok, $sformatf(
                       "%s: IRQ_STATUS 0x%08h, expected DONE %0d", last, value, expect_done));
      ok = env.sys.irq == expect_done;
      sk_report::check(ok, $sformatf("%s: irq %0d, expected %0d", last, env.sys.irq, expect_done));
      if (expect_done) env.write(sk_reg::irq_status, sk_reg::irq_done);

      // outputs
      for (int unsigned i = completed; i < completed + ended; i++) begin
        env.check_job(jobs[i]);
        sk_report::note($sformatf("%s ended at cycle %0d", jobs[i].name, env.sys.cycle));
      end
      head = (head + ended) % entries;
      completed += ended;
      started = env.sys.cycle;

      // refill the ring
      while (submitted < jobs.size() && submitted - completed < entries - 1) begin
        env.ring_push(jobs[submitted]);
        submitted++;
      end
    end

    env.expect_reg(sk_reg::job_count, jobs.size(), "JOB_COUNT after the ring");
    env.expect_reg(sk_reg::status, sk_reg::result_ok << sk_reg::status_result_shift,
                   "STATUS after the ring");
  endtask

  // -------------------------------------------------------------------------
  // regs_reset
  // -------------------------------------------------------------------------
  task regs_reset();
    sk_reg_spec_t regs       [$];
    int unsigned  patterns   [$];
    int unsigned  unmapped   [$];
    int unsigned  read_value;
    bit           raised;

    register_table(regs);
    check_reset_values("reset value of");
    sk_report::check(env.sys.irq == 0, "irq low after reset");

    // read-only registers and clear-type registers at zero ignore writes
    foreach (regs[i]) begin
      if (regs[i].access != "RW") begin
        env.write(regs[i].offset, 32'hffff_ffff);
        env.expect_reg(regs[i].offset, regs[i].reset, $sformatf(
                       "%s after a write of all ones", regs[i].name));
      end
    end

    // read-write fields
    patterns = '{32'hffff_ffff, 32'h5a5a_5a5a, 32'ha5a5_a5a5, $urandom, 32'h0000_0000};
    foreach (regs[i]) begin
      if (regs[i].access == "RW") begin
        foreach (patterns[p]) begin
          env.write(regs[i].offset, patterns[p]);
          env.expect_reg(regs[i].offset, patterns[p] & regs[i].rw_mask, $sformatf(
                         "%s after a write of 0x%08h", regs[i].name, patterns[p]));
        end
      end
    end
    env.write(sk_reg::timeout, sk_reg::timeout_reset);

    // CTRL: ABORT and RESTART are write-only
    env.write(sk_reg::ctrl, sk_reg::ctrl_abort | sk_reg::ctrl_restart);
    env.expect_reg(sk_reg::ctrl, 0, "CTRL after ABORT and RESTART");
    env.expect_reg(sk_reg::status, 0, "STATUS after ABORT and RESTART with no job");

    // byte strobes
    env.write(sk_reg::timeout, 32'h1122_3344);
    env.write(sk_reg::timeout, 32'haabb_ccdd, 4'b0101);
    env.expect_reg(sk_reg::timeout, 32'h11bb_33dd, "TIMEOUT after a write with strobes 0101");
    env.write(sk_reg::ring_base_lo, 32'hffff_ffff, 4'b1000);
    env.expect_reg(sk_reg::ring_base_lo, 32'hff00_0000, "RING_BASE_LO after a write of byte 3");
    env.write(sk_reg::ring_base_lo, 32'h0, 4'b0000);
    env.expect_reg(sk_reg::ring_base_lo, 32'hff00_0000,
                   "RING_BASE_LO after a write with no strobe");

    // address bits 1:0 are ignored
    env.expect_reg(sk_reg::id + 2, sk_reg::id_value, "ID read at offset + 2");
    env.write(sk_reg::timeout + 3, 32'h0bad_cafe);
    env.expect_reg(sk_reg::timeout, 32'h0bad_cafe, "TIMEOUT written at offset + 3");

    // addresses without a register
    unmapped = '{32'h04c, 32'h060, 32'h100, 32'h7fc, 32'hffc};
    foreach (unmapped[i]) begin
      env.write(unmapped[i], 32'hffff_ffff);
      env.expect_reg(unmapped[i], 0, $sformatf("unmapped offset 0x%03h", unmapped[i]));
    end
    env.expect_reg(sk_reg::timeout, 32'h0bad_cafe, "TIMEOUT after writes to unmapped offsets");

    // a read and a write offered together: a read accepted with the write or
    // after it sees the new value
    for (int round = 0; round < 4; round++) begin
      int unsigned fresh = $urandom;
      int unsigned old_value;
      env.read(sk_reg::timeout, old_value);
      fork
        env.write(sk_reg::timeout, fresh);
        env.read(sk_reg::timeout, read_value);
      join
      if (env.regs.last_ar_accept >= env.regs.last_write_accept)
        sk_report::check(
            read_value == fresh, $sformatf(
            "TIMEOUT read with or after a write: 0x%08h, expected 0x%08h", read_value, fresh));
      else
        sk_report::check(
            read_value == old_value, $sformatf(
            "TIMEOUT read before a write: 0x%08h, expected 0x%08h", read_value, old_value));
    end

    // interrupt enable alone raises nothing
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);
    env.wait_irq(100, raised);
    sk_report::check(!raised, "irq stays low with enables set and no job");
    env.expect_reg(sk_reg::ring_head, 0, "RING_HEAD with RUN set and an empty ring");

    // a second reset restores everything
    env.write(sk_reg::ring_size, 3);
    env.write(sk_reg::ring_base_lo, 32'h0000_1000);
    env.write(sk_reg::ring_base_hi, 32'h0000_0012);
    env.reset(4);
    env.regs.idle();
    env.cycles(4);
    check_reset_values("reset value after a second reset of");
  endtask

  // -------------------------------------------------------------------------
  // desc_errors
  // -------------------------------------------------------------------------
  // Builds the descriptor of check case index from a valid layer; returns 0
  // past the last case
  function bit error_case(int index, sk_layer base, output string name, output int unsigned result,
                          output int unsigned words[16], output bit [1:0] bus_error);
    int unsigned wfmt = base.wfmt;
    int unsigned other_wfmt = env.sparse ? sk_reg::wfmt_dense : sk_reg::wfmt_sparse;
    int unsigned op = 32'(base.op);
    int unsigned h = base.h;
    int unsigned w = base.w;
    int unsigned c = base.c;
    int unsigned k = base.k;

    base.descriptor(words);
    bus_error = 2'b00;
    case (index)
      0: begin
        name = "OP 3";
        op = 3;
        result = sk_reg::result_bad_op;
      end
      1: begin
        name = "OP 3 with H 0 and an odd weight address";
        op = 3;
        h = 0;
        words[sk_reg::desc_wt_addr] += 1;
        result = sk_reg::result_bad_op;
      end
      2: begin
        name   = "weight format of the other build";
        wfmt   = other_wfmt;
        result = sk_reg::result_bad_format;
      end
      3: begin
        name   = "WFMT 2";
        wfmt   = 2;
        result = sk_reg::result_bad_format;
      end
      4: begin
        name = "WFMT 3 with C 0";
        wfmt = 3;
        c = 0;
        result = sk_reg::result_bad_format;
      end
      5: begin
        name = "WFMT 1 with OP 2";
        op = 2;
        wfmt = sk_reg::wfmt_sparse;
        result = sk_reg::result_bad_format;
      end
      6: begin
        name = "H 0";
        h = 0;
        result = sk_reg::result_bad_size;
      end
      7: begin
        name = "H 4097";
        h = 4097;
        result = sk_reg::result_bad_size;
      end
      8: begin
        name = "W 0";
        w = 0;
        result = sk_reg::result_bad_size;
      end
      9: begin
        name = "W 4097";
        w = 4097;
        words[sk_reg::desc_in_row_stride] = 4097 * base.in_pix_stride;
        words[sk_reg::desc_out_row_stride] = 4097 * base.out_pix_stride;
        result = sk_reg::result_bad_size;
      end
      10: begin
        name = "C 0";
        c = 0;
        result = sk_reg::result_bad_size;
      end
      11: begin
        name = "C 2049";
        c = 2049;
        words[sk_reg::desc_in_pix_stride] = 2049;
        words[sk_reg::desc_in_row_stride] = 2049 * base.w;
        result = sk_reg::result_bad_size;
      end
      12: begin
        name = "K 0";
        k = 0;
        result = sk_reg::result_bad_size;
      end
      13: begin
        name = "K 4097";
        k = 4097;
        words[sk_reg::desc_out_pix_stride] = 4097;
        words[sk_reg::desc_out_row_stride] = 4097 * base.w;
        result = sk_reg::result_bad_size;
      end
      14: begin
        name = "OP 0 with H 2";
        op = 0;
        h = 2;
        result = sk_reg::result_bad_size;
      end
      15: begin
        name = "OP 0 with W 2";
        op = 0;
        w = 2;
        result = sk_reg::result_bad_size;
      end
      16: begin
        name = "H 0 with an odd parameter address";
        h = 0;
        words[sk_reg::desc_par_addr] += 1;
        result = sk_reg::result_bad_size;
      end
      17: begin
        name = "WT_ADDR 16 bytes off";
        words[sk_reg::desc_wt_addr] += 16;
        result = sk_reg::result_bad_align;
      end
      18: begin
        name = "PAR_ADDR 1 byte off";
        words[sk_reg::desc_par_addr] += 1;
        result = sk_reg::result_bad_align;
      end
      19: begin
        name = "PAR_ADDR 8 bytes off with IN_PIX_STRIDE 0";
        words[sk_reg::desc_par_addr] += 8;
        words[sk_reg::desc_in_pix_stride] = 0;
        result = sk_reg::result_bad_align;
      end
      20: begin
        name = "IN_PIX_STRIDE C - 1";
        words[sk_reg::desc_in_pix_stride] = base.c - 1;
        result = sk_reg::result_bad_stride;
      end
      21: begin
        name = "OUT_PIX_STRIDE K - 1";
        words[sk_reg::desc_out_pix_stride] = base.k - 1;
        result = sk_reg::result_bad_stride;
      end
      22: begin
        name = "IN_ROW_STRIDE W x IN_PIX_STRIDE - 1";
        words[sk_reg::desc_in_row_stride] = base.w * base.in_pix_stride - 1;
        result = sk_reg::result_bad_stride;
      end
      23: begin
        name = "OUT_ROW_STRIDE Wo x OUT_PIX_STRIDE - 1";
        words[sk_reg::desc_out_row_stride] = base.wo * base.out_pix_stride - 1;
        result = sk_reg::result_bad_stride;
      end
      24: begin
        name = "OP 0 with OUT_ROW_STRIDE (W - 2) x OUT_PIX_STRIDE - 1";
        op = 0;
        words[sk_reg::desc_out_row_stride] = (base.w - 2) * base.out_pix_stride - 1;
        result = sk_reg::result_bad_stride;
      end
      25: begin
        name = "C 513 with IN_PIX_STRIDE below C";
        c = 513;
        result = sk_reg::result_bad_stride;
      end
      26: begin
        name = "OP 2 with OUT_ROW_STRIDE W x OUT_PIX_STRIDE - 1";
        op = 2;
        wfmt = sk_reg::wfmt_dense;
        words[sk_reg::desc_out_row_stride] = base.w * base.out_pix_stride - 1;
        result = sk_reg::result_bad_stride;
      end
      27: begin
        name = "descriptor read with SLVERR";
        bus_error = 2'b10;
        result = sk_reg::result_desc_bus_error;
      end
      28: begin
        name = "descriptor read with DECERR";
        bus_error = 2'b11;
        result = sk_reg::result_desc_bus_error;
      end
      default: return 0;
    endcase

    words[sk_reg::desc_config]  = sk_regs_config(op, wfmt, 32'(base.relu), 1);
    words[sk_reg::desc_size_hw] = sk_regs_size_hw(h, w);
    words[sk_reg::desc_size_ck] = sk_regs_size_ck(c, k);
    return 1;
  endfunction

  task desc_errors();
    sk_layer            base = new("desc_base");
    sk_layer            valid;
    string              name;
    int unsigned        result;
    int unsigned        last_result;
    int unsigned        words                   [16];
    bit          [ 1:0] bus_error;
    int unsigned        value;
    int unsigned        entries = 4;
    int                 index = 0;
    bit                 reached;
    bit          [39:0] slot;
    bit          [39:0] ring_end;

    base.op            = 1;
    base.h             = 6;
    base.w             = 5;
    base.c             = 12;
    base.k             = 10;
    base.relu          = 1;
    base.in_pix_slack  = 3;
    base.in_row_slack  = 7;
    base.out_pix_slack = 2;
    base.out_row_slack = 5;
    base.build();
    base.wfmt = env.sparse ? sk_reg::wfmt_sparse : sk_reg::wfmt_dense;
    base.place(env.map);

    env.mem.set_backpressure(60, 100);
    env.ring_setup(entries);
    ring_end = env.ring_base + 40'(entries * sk_reg::desc_bytes);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);

    void'(error_case(0, base, name, result, words, bus_error));
    env.mem.clear_log();
    env.ring_push_words(words);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);

    while (1) begin
      slot = env.slot_addr(index % entries);
      env.wait_head((index + 1) % entries, 20_000, reached);
      if (!reached) return;
      env.mem.clear_faults();

      // job result
      env.read(sk_reg::status, value);
      sk_report::check(
          value == ((result << sk_reg::status_result_shift) | sk_reg::status_halted), $sformatf(
          "%s: STATUS 0x%08h, expected result 0x%02h and HALTED only", name, value, result));
      env.expect_reg(sk_reg::job_count, index + 1, $sformatf("%s: JOB_COUNT", name));
      env.expect_reg(sk_reg::irq_status, sk_reg::irq_error, $sformatf("%s: IRQ_STATUS", name));
      sk_report::check(env.sys.irq == 1, $sformatf("%s: irq high on the error", name));
      if (bus_error != 0) begin
        env.expect_reg(sk_reg::err_addr_lo, slot[31:0], $sformatf("%s: ERR_ADDR_LO", name));
        env.expect_reg(sk_reg::err_addr_hi, 32'(slot[39:32]), $sformatf("%s: ERR_ADDR_HI", name));
      end

      // no data moved
      foreach (env.mem.ar_log[i]) begin
        bit [39:0] first = env.mem.ar_log[i].addr;
        bit [40:0] last = {1'b0, first} + 41'((longint'(env.mem.ar_log[i].len) + 1) * 32);
        sk_report::check(first >= env.ring_base && last <= {1'b0, ring_end}, $sformatf(
                         "%s: read of 0x%010h, %0d beats, outside the ring",
                         name,
                         first,
                         env.mem.ar_log[i].len + 1
                         ));
      end
      sk_report::check(env.mem.aw_log.size() == 0, $sformatf(
                       "%s: %0d writes issued", name, env.mem.aw_log.size()));

      // interrupt masking and clearing
      if (index == 0) begin
        env.write(sk_reg::irq_enable, sk_reg::irq_done);
        check_irq_pin(0, "ERROR pending but masked");
        env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
        check_irq_pin(1, "ERROR pending and enabled again");
        env.write(sk_reg::irq_status, sk_reg::irq_done);
        env.expect_reg(sk_reg::irq_status, sk_reg::irq_error, "IRQ_STATUS after a W1C of DONE");
      end
      env.write(sk_reg::irq_status, sk_reg::irq_error);
      env.expect_reg(sk_reg::irq_status, 0, $sformatf("%s: IRQ_STATUS after a W1C of ERROR", name));
      check_irq_pin(0, $sformatf("%s: after the W1C", name));

      // the halted queue takes no job until RESTART
      last_result = result;
      index++;
      if (!error_case(index, base, name, result, words, bus_error)) break;
      env.mem.clear_log();
      slot = env.slot_addr(index % entries);
      env.ring_push_words(words);
      if (bus_error != 0) env.mem.set_error_range(slot, slot + 64, bus_error, 1, 0);
      env.cycles(150);
      env.expect_reg(sk_reg::ring_head, index % entries, $sformatf(
                     "RING_HEAD while halted, before %s", name));
      env.expect_reg(sk_reg::status, sk_reg::status_halted, $sformatf(
                     "STATUS.HALTED before %s", name), sk_reg::status_halted);
      sk_report::check(env.mem.ar_log.size() == 0, $sformatf(
                       "%0d reads while halted, before %s", env.mem.ar_log.size(), name));
      env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    end

    // RESTART with an empty ring clears HALTED and starts nothing
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    env.cycles(50);
    env.expect_reg(sk_reg::status, last_result << sk_reg::status_result_shift,
                   "STATUS after RESTART with an empty ring");
    env.expect_reg(sk_reg::ctrl, sk_reg::ctrl_run, "CTRL after RESTART");

    // the queue runs a valid layer again
    if (!env.sparse) begin
      valid = new("desc_valid");
      valid.h_max = 8;
      valid.w_max = 8;
      valid.c_max = 24;
      valid.k_max = 24;
      if (!valid.randomize_job()) begin
        sk_report::fail("desc_errors: layer randomization failed");
        return;
      end
      valid.irq_on_done = 1;
      env.load(valid);
      env.mem.clear_log();
      env.ring_push(valid);
      env.wait_head((index + 1) % entries, job_bound(valid), reached);
      if (!reached) return;
      env.read(sk_reg::status, value);
      sk_report::check(value == (sk_reg::result_ok << sk_reg::status_result_shift), $sformatf(
                       "valid job after the errors: STATUS 0x%08h", value));
      env.expect_reg(sk_reg::irq_status, sk_reg::irq_done, "IRQ_STATUS after the valid job");
      check_irq_pin(1, "valid job with IRQ_ON_DONE");
      env.check_job(valid);
    end
  endtask

  // -------------------------------------------------------------------------
  // dense_random
  // -------------------------------------------------------------------------
  task dense_random();
    sk_layer     jobs                           [$];
    int unsigned count = 6;
    int unsigned entries = $urandom_range(2, 5);

    if (env.sparse) begin
      sk_report::fail("dense_random needs the dense build");
      return;
    end
    void'($value$plusargs("JOBS=%d", count));

    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(50, 95);
    env.regs.max_ready_delay = $urandom_range(0, 2);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    sk_report::note($sformatf("ring of %0d entries, %0d jobs", entries, count));

    for (int i = 0; i < count; i++) begin
      sk_layer layer = new($sformatf("job%0d", i));
      if (!layer.randomize_job()) begin
        sk_report::fail("dense_random: layer randomization failed");
        return;
      end
      env.load(layer);
      sk_report::note(layer.describe());
      jobs.push_back(layer);
    end
    run_jobs(jobs, entries);
  endtask

  // -------------------------------------------------------------------------
  // dense_target
  // -------------------------------------------------------------------------
  task dense_target();
    sk_layer     layer = new("target");
    sk_layer     jobs                  [$];
    int unsigned job_cycles;
    int unsigned busy_cycles;
    int unsigned ideal = 50_176;
    real         utilization;

    if (env.sparse) begin
      sk_report::fail("dense_target needs the dense build");
      return;
    end

    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    layer.op              = 1;
    layer.h               = 56;
    layer.w               = 56;
    layer.c               = 64;
    layer.k               = 64;
    layer.relu            = 1'($urandom_range(0, 1));
    layer.irq_on_done     = 1;
    layer.in_pix_slack    = 0;
    layer.in_row_slack    = 0;
    layer.out_pix_slack   = 0;
    layer.out_row_slack   = 0;
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    jobs.push_back(layer);
    run_jobs(jobs, 2);

    env.read(sk_reg::job_cycles, job_cycles);
    env.read(sk_reg::busy_cycles, busy_cycles);
    utilization = (job_cycles == 0) ? 0.0 : 100.0 * ideal / job_cycles;
    $display("MEASURE dense_target memory read latency %0d cycles, write latency %0d cycles",
             env.mem.read_latency, env.mem.write_latency);
    $display("MEASURE dense_target job cycles %0d, busy cycles %0d, ideal %0d", job_cycles,
             busy_cycles, ideal);
    $display("MEASURE dense_target utilization %0.1f%% (target 85%%)", utilization);
    sk_report::check(busy_cycles == ideal, $sformatf(
                     "BUSY_CYCLES %0d, expected %0d", busy_cycles, ideal));
    sk_report::check(utilization >= 85.0, $sformatf(
                     "utilization %0.1f%% below the 85%% target", utilization));
  endtask

  // -------------------------------------------------------------------------
  // reset_mid
  // -------------------------------------------------------------------------
  // Starts a job, resets in the middle of the given traffic, offers an access
  // in the first cycle after rst_n rises and checks the reset state; 0 when
  // the traffic never came. The victim is a random dense layer unless one is
  // given.
  task reset_into(bit on_writes, output bit done, input sk_layer given = null);
    sk_layer         victim = given;
    longint unsigned start;
    longint unsigned bound;
    longint unsigned reads_before;
    int unsigned     head;
    bit              in_flight;

    done = 0;
    if (victim == null) begin
      victim       = new(on_writes ? "victim_writes" : "victim_reads");
      victim.h_min = 12;
      victim.h_max = 20;
      victim.w_min = 12;
      victim.w_max = 20;
      victim.c_min = 16;
      victim.c_max = 40;
      victim.k_min = 16;
      victim.k_max = 40;
      if (!victim.randomize_job()) begin
        sk_report::fail("reset_mid: layer randomization failed");
        return;
      end
    end
    env.load(victim);
    sk_report::note(victim.describe());
    env.ring_setup(4);
    env.ring_push(victim);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);

    // wait for data reads or writes in flight, past the descriptor fetch
    reads_before = env.mem.ar_count;
    start = env.sys.cycle;
    bound = job_bound(victim);
    in_flight = 0;
    while (!in_flight && env.sys.cycle - start < bound) begin
      env.cycles(1);
      if (on_writes) in_flight = env.mem.outstanding_writes() != 0;
      else in_flight = env.mem.outstanding_reads() != 0 && env.mem.ar_count > reads_before + 1;
    end
    if (!in_flight) begin
      sk_report::fail($sformatf("%s: no traffic to reset into", victim.name));
      return;
    end
    env.cycles($urandom_range(0, 5));
    sk_report::note($sformatf(
                    "reset with %0d reads and %0d writes outstanding",
                    env.mem.outstanding_reads(),
                    env.mem.outstanding_writes()
                    ));

    // reset, then an access offered in the first cycle after rst_n rises
    env.reset($urandom_range(1, 6));
    fork
      env.read(sk_reg::ring_head, head);
      env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    join
    sk_report::check(
        env.regs.last_ar_wait >= 3, $sformatf(
        "read after reset accepted on edge %0d, expected 3 or later", env.regs.last_ar_wait));
    sk_report::check(
        env.regs.last_aw_wait >= 3, $sformatf(
        "write after reset accepted on edge %0d, expected 3 or later", env.regs.last_aw_wait));
    sk_report::check(head == 0, $sformatf("RING_HEAD %0d in the first read after reset", head));
    env.expect_reg(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error,
                   "IRQ_ENABLE written in the first cycle after reset");
    check_reset_values("after the reset,", "IRQ_ENABLE");

    // nothing moves until software programs the ring again
    reads_before = env.mem.ar_count;
    env.cycles(100);
    sk_report::check(env.mem.ar_count == reads_before, "no reads after the reset");
    done = 1;
  endtask

  task reset_mid();
    sk_layer after = new("after_reset");
    sk_layer jobs                                       [$];
    string   reset_on;
    bit      first_on_writes = 1'($urandom_range(0, 1));
    bit      done;

    if (env.sparse) begin
      sk_report::fail("reset_mid needs the dense build");
      return;
    end

    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // a reset into reads and one into writes, or only the one that
    // +RESET_ON=reads or +RESET_ON=writes names
    if ($value$plusargs("RESET_ON=%s", reset_on)) begin
      reset_into(reset_on == "writes", done);
    end else begin
      reset_into(first_on_writes, done);
      if (done) reset_into(!first_on_writes, done);
    end
    if (!done) return;

    // a full job runs after the resets
    after.h_max = 12;
    after.w_max = 12;
    after.c_max = 32;
    after.k_max = 32;
    if (!after.randomize_job()) begin
      sk_report::fail("reset_mid: layer randomization failed");
      return;
    end
    env.load(after);
    sk_report::note(after.describe());
    jobs.push_back(after);
    run_jobs(jobs, 3);
  endtask
  // -------------------------------------------------------------------------
  // Activation fill rate: a 16x16x64 layer reads its one region and its
  // weights before any write. With a memory that never stalls, the read data
  // channel must carry a beat in nearly every cycle of that phase, so the
  // bank writes of the fill keep up with the bus.
  // -------------------------------------------------------------------------
  task act_fill_rate();
    sk_layer          layer = new("fill");
    sk_layer          jobs                [$];
    virtual sk_axi_if bus = env.mem.vif;
    longint unsigned  first_cycle = 0;
    longint unsigned  last_cycle = 0;
    int unsigned      beats = 0;
    int unsigned      bursts = 0;
    bit               writing = 1'b0;
    bit               finished = 1'b0;
    real              fraction;

    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    env.mem.set_backpressure(100, 100);
    layer.op            = 1;
    layer.h             = 16;
    layer.w             = 16;
    layer.c             = 64;
    layer.k             = 64;
    layer.relu          = 1'b0;
    layer.irq_on_done   = 1;
    layer.in_pix_slack  = 0;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 0;
    layer.out_row_slack = 0;
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    jobs.push_back(layer);

    // The first burst is the descriptor; count the fills after it, up to the
    // first write address.
    fork
      begin
        while (!finished) begin
          @(posedge env.sys.clk);
          if (bus.awvalid) writing = 1'b1;
          if (!writing && bus.rvalid && bus.rready) begin
            if (bursts >= 1) begin
              if (beats == 0) first_cycle = env.sys.cycle;
              beats++;
              last_cycle = env.sys.cycle;
            end
            if (bus.rlast) bursts++;
          end
        end
      end
    join_none
    run_jobs(jobs, 2);
    finished = 1'b1;

    fraction = (beats == 0) ? 0.0 : real'(beats) / real'(last_cycle - first_cycle + 1);
    $display("MEASURE act_fill_rate read beats %0d in %0d cycles, %0.1f bytes per cycle (bus 32)",
             beats, last_cycle - first_cycle + 1, 32.0 * fraction);
    // activation 512 beats (plus one per row when the base is unaligned),
    // weights 1,152, parameters 32
    sk_report::check(beats >= 512 + 1152 + 32 && beats <= 512 + 16 + 1152 + 32, $sformatf(
                     "%0d read beats before the first write", beats));
    sk_report::check(fraction >= 0.9, $sformatf(
                     "read data took %0.1f bytes per cycle, below 90%% of the bus", 32.0 * fraction
                     ));
  endtask

endclass
