// ---------------------------------------------------------------------------
// sk_tests_queue.svh : job queue and register tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  task queue_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "ring_wrap": ring_wrap();
      "irq_status": irq_status();
      "error_log": error_log();
      "queue_meet": queue_meet();
      "header_sync": header_sync();
      default: found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Shared state of the queue tests
  // -------------------------------------------------------------------------
  typedef struct {
    int unsigned status_busy;
    int unsigned status_bus_busy;
    int unsigned result_slverr;
    int unsigned result_decerr;
    int unsigned result_timeout;
    int unsigned result_aborted;
    int unsigned result_fault;
    int unsigned suspect_valid;
    int unsigned errlog_count;
    int unsigned errlog_overflow;
  } queue_codes_t;

  // One RAM word that is flipped each time the design writes it
  typedef struct {
    int unsigned   ram;
    int unsigned   addr;
    logic [1023:0] mask;
    logic [1023:0] seen0;
    logic [1023:0] seen1;
    int unsigned   writes;
    int unsigned   skip;
    int unsigned   half;
  } queue_flip_t;

  typedef struct {
    string       name;
    int unsigned offset;
    int unsigned reset;
    bit          rw;
    int unsigned rw_mask;
  } queue_reg_t;

  localparam int unsigned QueueActRam = 0;
  localparam int unsigned QueueWeightRam = 1;
  localparam int unsigned QueueStagingRam = 2;

  // Error log sources and kinds
  localparam int unsigned QueueSourceAct = 16;
  localparam int unsigned QueueSourceWeight = 18;
  localparam int unsigned QueueSourceStaging = 20;
  localparam int unsigned QueueSourceBus = 24;
  localparam int unsigned QueueKindRam = 5;
  localparam int unsigned QueueKindBus = 6;

  queue_codes_t        queue_code;
  queue_flip_t         queue_flips        [$];
  bit                  queue_watching;
  int unsigned         queue_ended;
  int unsigned         queue_irq_rises;
  bit                  queue_irq_counting;
  bit                  queue_reading;
  int unsigned         queue_log_reads    [$];
  bit           [39:0] queue_areas        [$];
  int unsigned         queue_area_sizes   [$];

  // -------------------------------------------------------------------------
  // Setup and layers
  // -------------------------------------------------------------------------
  task queue_setup(int unsigned entries);
    queue_code.status_busy     = sk_reg::get("SK_STATUS_BUSY");
    queue_code.status_bus_busy = sk_reg::get("SK_STATUS_BUS_BUSY");
    queue_code.result_slverr   = sk_reg::get("SK_RESULT_BUS_SLVERR");
    queue_code.result_decerr   = sk_reg::get("SK_RESULT_BUS_DECERR");
    queue_code.result_timeout  = sk_reg::get("SK_RESULT_TIMEOUT");
    queue_code.result_aborted  = sk_reg::get("SK_RESULT_ABORTED");
    queue_code.result_fault    = sk_reg::get("SK_RESULT_FAULT");
    queue_code.suspect_valid   = sk_reg::get("SK_SUSPECT_VALID");
    queue_code.errlog_count    = sk_reg::get("SK_ERRLOG_COUNT_MASK");
    queue_code.errlog_overflow = sk_reg::get("SK_ERRLOG_OVERFLOW");

    if (env.sparse) sk_report::fail("the queue tests need the dense build");
    queue_ended = 0;
    env.ring_setup(entries);
    queue_areas.delete();
    queue_area_sizes.delete();
    queue_areas.push_back(env.ring_base);
    queue_area_sizes.push_back(entries);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);
    if (!queue_irq_counting) begin
      queue_irq_counting = 1;
      fork
        queue_count_irq();
      join_none
    end
  endtask

  task queue_count_irq();
    logic last = env.sys.irq;
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.irq === 1'b1 && last !== 1'b1) queue_irq_rises++;
      last = env.sys.irq;
    end
  endtask

  // A placed and loaded layer of the given shape
  function sk_layer queue_layer(string name, int unsigned op, int unsigned h, int unsigned w,
                                int unsigned c, int unsigned k, bit irq_on_done);
    sk_layer layer = new(name);
    layer.op            = 2'(op);
    layer.h             = h;
    layer.w             = w;
    layer.c             = c;
    layer.k             = k;
    layer.relu          = 1'($urandom_range(0, 1));
    layer.irq_on_done   = irq_on_done;
    layer.in_pix_slack  = $urandom_range(0, 1) * $urandom_range(1, 9);
    layer.in_row_slack  = $urandom_range(0, 1) * $urandom_range(1, 40);
    layer.out_pix_slack = $urandom_range(0, 1) * $urandom_range(1, 9);
    layer.out_row_slack = $urandom_range(0, 1) * $urandom_range(1, 40);
    layer.build();
    env.load(layer);
    return layer;
  endfunction

  function sk_layer queue_random_layer(string name, int unsigned size_max, bit irq_on_done);
    sk_layer layer = new(name);
    layer.h_max = size_max;
    layer.w_max = size_max;
    layer.c_max = 24;
    layer.k_max = 24;
    if (!layer.randomize_job()) begin
      sk_report::fail($sformatf("%s: layer randomization failed", name));
      return queue_layer(name, 1, 4, 4, 8, 8, irq_on_done);
    end
    layer.irq_on_done = irq_on_done;
    env.load(layer);
    return layer;
  endfunction

  // 4x8 pixels with pad 1, C 24 and K 16: one region, one sub-block of 8
  // tiles, one k-group, so the job is a single pass
  function sk_layer queue_pass_layer(string name, bit irq_on_done);
    return queue_layer(name, 1, 4, 8, 24, 16, irq_on_done);
  endfunction

  // A layer long enough for a register write to land while it runs
  function sk_layer queue_long_layer(string name, bit irq_on_done);
    return queue_layer(name, 1, 16, 16, 32, 32, irq_on_done);
  endfunction

  // -------------------------------------------------------------------------
  // Jobs
  // -------------------------------------------------------------------------
  function int unsigned queue_status(int unsigned result);
    int unsigned value = result << sk_reg::status_result_shift;
    if (result != sk_reg::result_ok) value |= sk_reg::status_halted;
    return value;
  endfunction

  task queue_push(sk_layer layer);
    int unsigned words[16];
    layer.descriptor(words);
    env.ring_push_words(words);
  endtask

  // The layer's descriptor, or for a failing result the same with H 0
  task queue_push_result(sk_layer layer, int unsigned result);
    int unsigned words[16];
    layer.descriptor(words);
    if (result != sk_reg::result_ok) words[sk_reg::desc_size_hw] = sk_regs_size_hw(0, layer.w);
    env.ring_push_words(words);
  endtask

  // Waits for the job at the head to end and checks the queue registers
  task queue_finish(sk_layer layer, int unsigned result, string what, output bit ended);
    env.wait_head(env.ring_tail, job_bound(layer), ended);
    if (!ended) return;
    queue_ended++;
    // BUS_BUSY can stay set after a timeout
    env.expect_reg(sk_reg::status, queue_status(result), {what, ": STATUS"},
                   (result == queue_code.result_timeout) ? ~queue_code.status_bus_busy : ~0);
    env.expect_reg(sk_reg::job_count, queue_ended, {what, ": JOB_COUNT"});
    env.expect_reg(sk_reg::ring_head, env.ring_tail, {what, ": RING_HEAD"});
    if (result == sk_reg::result_ok) env.check_job(layer);
    else env.write_check.remove(layer);
  endtask

  task queue_run(sk_layer layer, int unsigned result, string what, output bit ended);
    queue_push(layer);
    queue_finish(layer, result, what, ended);
  endtask

  // Waits until the job in progress has data reads in flight
  task queue_wait_traffic(longint unsigned reads_before, string what, output bit seen);
    longint unsigned begun = env.sys.cycle;
    seen = 0;
    while (env.sys.cycle - begun < 20_000) begin
      if (env.mem.ar_count > reads_before + 1) begin
        seen = 1;
        return;
      end
      env.cycles(1);
    end
    sk_report::fail({what, ": no data read within 20000 cycles"});
  endtask

  // Waits for a read beat with SLVERR or DECERR
  task queue_wait_error_beat(string what, output bit seen);
    longint unsigned begun = env.sys.cycle;
    seen = 0;
    while (env.sys.cycle - begun < 50_000) begin
      @(posedge env.sys.clk);
      if (env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rresp != 2'b00) begin
        seen = 1;
        return;
      end
    end
    sk_report::fail({what, ": no read error beat within 50000 cycles"});
  endtask

  // Nothing is fetched or ended for the given number of cycles
  task queue_expect_idle(string what, int unsigned count, int unsigned head);
    longint unsigned reads_before = env.mem.ar_count;
    env.cycles(count);
    sk_report::check(env.mem.ar_count == reads_before, $sformatf(
                     "%s: %0d reads issued", what, env.mem.ar_count - reads_before));
    env.expect_reg(sk_reg::ring_head, head, {what, ": RING_HEAD"});
    env.expect_reg(sk_reg::job_count, queue_ended, {what, ": JOB_COUNT"});
    env.expect_reg(sk_reg::status, 0, {what, ": STATUS.BUSY"}, queue_code.status_busy);
  endtask

  // IRQ_STATUS as expected and the pin at |(IRQ_STATUS & IRQ_ENABLE)
  task queue_expect_irq(string what, int unsigned expected);
    int unsigned enable;
    env.expect_reg(sk_reg::irq_status, expected, {what, ": IRQ_STATUS"});
    env.read(sk_reg::irq_enable, enable);
    check_irq_pin((expected & enable) != 0, what);
  endtask

  task queue_restart(string what);
    env.write(sk_reg::irq_status, sk_reg::irq_error);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    env.expect_reg(sk_reg::status, 0, {what, ": HALTED after RESTART"}, sk_reg::status_halted);
  endtask

  // SLVERR or DECERR on the first weight line, which the weight fill reads
  // in exactly one burst
  function void queue_weight_error(sk_layer layer, bit [1:0] resp);
    env.mem.set_error_range(layer.wt_addr, layer.wt_addr + 40'd32, resp, 1, 0);
  endfunction

  function int unsigned queue_entry(int unsigned kind, int unsigned source, int unsigned tile_y,
                                    int unsigned tile_x);
    return (kind << 29) | (source << 24) | (tile_y << 12) | tile_x;
  endfunction

  task queue_expect_entry(string what, int unsigned data0, int unsigned data1);
    env.expect_reg(sk_reg::errlog_data0, data0, {what, ": ERRLOG_DATA0"});
    env.expect_reg(sk_reg::errlog_data1, data1, {what, ": ERRLOG_DATA1"});
  endtask

  // -------------------------------------------------------------------------
  // Scratchpad word flips
  // -------------------------------------------------------------------------
  // Activation bank 5 holds both activation words used here: pixel (0, 0)
  // cb 0 at address 0 and pixel (0, 7) cb 1 at address 7 of a pass layer
  // (bank 4 (ly mod 4) + (lx + cb) mod 4, address ((ly div 4) 5 + lx div 4)
  // CB + cb, with ly = y + 1 and lx = x + 1).
  function logic [1023:0] queue_ram_read(int unsigned ram, int unsigned half, int unsigned addr);
    case (ram * 2 + half)
      0:
      return 1024'($root.sk_tb_top.u_dut.u_spad.g_act[5].u_bank.g_one_port.g_half[0].u_ram.mem[addr]);
      1:
      return 1024'($root.sk_tb_top.u_dut.u_spad.g_act[5].u_bank.g_one_port.g_half[1].u_ram.mem[addr]);
      2: return 1024'($root.sk_tb_top.u_dut.u_spad.u_wt.g_one_port.g_half[0].u_ram.mem[addr]);
      3: return 1024'($root.sk_tb_top.u_dut.u_spad.u_wt.g_one_port.g_half[1].u_ram.mem[addr]);
      4: return 1024'($root.sk_tb_top.u_dut.u_spad.u_stg.g_one_port.g_half[0].u_ram.mem[addr]);
      default:
      return 1024'($root.sk_tb_top.u_dut.u_spad.u_stg.g_one_port.g_half[1].u_ram.mem[addr]);
    endcase
  endfunction

  function void queue_ram_write(int unsigned ram, int unsigned half, int unsigned addr,
                                logic [1023:0] word);
    case (ram * 2 + half)
      0: $root.sk_tb_top.u_dut.u_spad.g_act[5].u_bank.g_one_port.g_half[0].u_ram.mem[addr] = word;
      1: $root.sk_tb_top.u_dut.u_spad.g_act[5].u_bank.g_one_port.g_half[1].u_ram.mem[addr] = word;
      2: $root.sk_tb_top.u_dut.u_spad.u_wt.g_one_port.g_half[0].u_ram.mem[addr] = word;
      3: $root.sk_tb_top.u_dut.u_spad.u_wt.g_one_port.g_half[1].u_ram.mem[addr] = word;
      4: $root.sk_tb_top.u_dut.u_spad.u_stg.g_one_port.g_half[0].u_ram.mem[addr] = word;
      default: $root.sk_tb_top.u_dut.u_spad.u_stg.g_one_port.g_half[1].u_ram.mem[addr] = word;
    endcase
  endfunction

  // Bits 0 and 1 lie in the first SECDED codeword of every RAM word, so two
  // flips make a double error and one flip a single error.
  function void queue_flip_add(int unsigned ram, int unsigned addr, int unsigned bits,
                               int unsigned skip = 0);
    queue_flip_t flip;
    flip.ram    = ram;
    flip.addr   = addr;
    flip.mask   = (bits == 2) ? 1024'h3 : 1024'h1;
    flip.writes = 0;
    flip.skip   = skip;
    flip.half   = 0;
    queue_flips.push_back(flip);
  endfunction

  // A write shows as a change of the stored word; the flip goes in at the
  // next falling edge, before any read of the word can sample it.
  task queue_watch();
    while (queue_watching) begin
      @(negedge env.sys.clk);
      foreach (queue_flips[i]) begin
        for (int unsigned half = 0; half < 2; half++) begin
          logic [1023:0] word = queue_ram_read(queue_flips[i].ram, half, queue_flips[i].addr);
          logic [1023:0] seen = (half == 0) ? queue_flips[i].seen0 : queue_flips[i].seen1;
          if (word !== seen) begin
            queue_flips[i].writes++;
            if (queue_flips[i].writes > queue_flips[i].skip) begin
              word ^= queue_flips[i].mask;
              queue_ram_write(queue_flips[i].ram, half, queue_flips[i].addr, word);
              queue_flips[i].half = half;
            end
            if (half == 0) queue_flips[i].seen0 = word;
            else queue_flips[i].seen1 = word;
          end
        end
      end
    end
  endtask

  task queue_flip_start();
    foreach (queue_flips[i]) begin
      queue_flips[i].seen0  = queue_ram_read(queue_flips[i].ram, 0, queue_flips[i].addr);
      queue_flips[i].seen1  = queue_ram_read(queue_flips[i].ram, 1, queue_flips[i].addr);
      queue_flips[i].writes = 0;
    end
    queue_watching = 1;
    fork
      queue_watch();
    join_none
  endtask

  task queue_flip_stop(string what);
    queue_watching = 0;
    env.cycles(2);
    foreach (queue_flips[i]) begin
      sk_report::note($sformatf(
                      "%s: RAM %0d word %0d flipped %0d times, last in half %0d",
                      what,
                      queue_flips[i].ram,
                      queue_flips[i].addr,
                      queue_flips[i].writes,
                      queue_flips[i].half
                      ));
      sk_report::check(queue_flips[i].writes > queue_flips[i].skip, $sformatf(
                       "%s: RAM %0d word %0d was not written often enough for the flip to go in",
                       what,
                       queue_flips[i].ram,
                       queue_flips[i].addr
                       ));
    end
    queue_flips.delete();
  endtask

  // -------------------------------------------------------------------------
  // ring_wrap
  // -------------------------------------------------------------------------
  function bit queue_in_ring(bit [39:0] addr);
    foreach (queue_areas[i]) begin
      if (addr >= queue_areas[i] && addr < queue_areas[i] + 40'(queue_area_sizes[i] * 64)) return 1;
    end
    return 0;
  endfunction

  // Moves the ring to a new area; the old area keeps BAD_OP descriptors in
  // the slots of jobs still waiting, so a fetch from it cannot pass unseen
  task queue_move_ring(int unsigned entries, bit copy_slots, int unsigned first_waiting,
                       int unsigned waiting);
    bit [39:0] old_base = env.ring_base;
    bit [39:0] new_base = env.map.alloc(entries * sk_reg::desc_bytes, 64);

    if (copy_slots) begin
      for (int unsigned b = 0; b < entries * sk_reg::desc_bytes; b++)
      env.mem.write_byte(new_base + 40'(b), env.mem.read_byte(old_base + 40'(b)));
      for (int unsigned i = 0; i < waiting; i++) begin
        bit [39:0] slot = old_base + 40'(((first_waiting + i) % entries) * sk_reg::desc_bytes);
        env.mem.write_word(slot + 40'(4 * sk_reg::desc_config), sk_regs_config(3, 0, 0, 0));
      end
    end
    env.write(sk_reg::ring_base_lo, new_base[31:0]);
    env.write(sk_reg::ring_base_hi, 32'(new_base[39:32]));
    if (entries != env.ring_entries) env.write(sk_reg::ring_size, entries);
    env.ring_base    = new_base;
    env.ring_entries = entries;
    queue_areas.push_back(new_base);
    queue_area_sizes.push_back(entries);
  endtask

  // One ring size: more jobs than entries, refilled as the head moves
  task ring_phase(int unsigned size, int unsigned count);
    sk_layer                jobs                                   [$];
    int unsigned            results                                [$];
    bit              [39:0] slots                                  [$];
    bit              [39:0] fetched                                [$];
    int unsigned            submitted = 0;
    int unsigned            completed = 0;
    int unsigned            busy_pushes = 0;
    int unsigned            head = env.ring_tail;
    int unsigned            value;
    longint unsigned        started;
    bit                     moved = 0;
    string                  phase = $sformatf("ring of %0d", size);

    // jobs: in the ring of 5, job 1 is long (the ring moves under it) and
    // job 3 has a bad descriptor with jobs waiting behind it
    for (int unsigned i = 0; i < count; i++) begin
      string name = $sformatf("ring%0d_job%0d", size, i);
      if (size == 5 && i == 1) jobs.push_back(queue_long_layer(name, 1));
      else jobs.push_back(queue_random_layer(name, 10, 1'($urandom_range(0, 1))));
      results.push_back((size == 5 && i == 3) ? sk_reg::result_bad_size : sk_reg::result_ok);
      sk_report::note(jobs[i].describe());
    end
    env.mem.clear_log();

    // a full ring written with RUN clear
    if (size == 5) begin
      env.write(sk_reg::ctrl, 0);
      while (submitted < size - 1) begin
        slots.push_back(env.slot_addr(env.ring_tail));
        queue_push_result(jobs[submitted], results[submitted]);
        submitted++;
      end
      env.expect_reg(sk_reg::ring_tail, (head + size - 1) % size, {phase, ": RING_TAIL when full"});
      queue_expect_idle({phase, ": full ring with RUN clear"}, 200, head);
      env.write(sk_reg::ctrl, sk_reg::ctrl_run);
    end

    started = env.sys.cycle;
    while (completed < count) begin
      int unsigned ended;
      int unsigned head_again;
      int unsigned status;
      int unsigned job_count;
      int unsigned irq_pending;
      int unsigned expect_irq = 0;
      int unsigned last;

      // refill
      while (submitted < count && submitted - completed < size - 1) begin
        env.read(sk_reg::status, value);
        if ((value & queue_code.status_busy) != 0) busy_pushes++;
        slots.push_back(env.slot_addr(env.ring_tail));
        queue_push_result(jobs[submitted], results[submitted]);
        submitted++;
      end

      // RING_BASE written while the long job runs
      if (size == 5 && completed == 1 && !moved) begin
        longint unsigned begun = env.sys.cycle;
        do begin
          env.read(sk_reg::status, value);
        end while ((value & queue_code.status_busy) == 0 && env.sys.cycle - begun < 5000);
        queue_move_ring(size, 1, (head + 1) % size, submitted - completed - 1);
        for (int unsigned j = completed + 1; j < submitted; j++)
        slots[j] = env.ring_base + 40'(((head + j - completed) % size) * sk_reg::desc_bytes);
        env.expect_reg(sk_reg::ring_head, head, {
                       phase, ": RING_BASE written while the long job runs"});
        moved = 1;
      end

      // head, status and count, read again until they belong to one state
      env.read(sk_reg::ring_head, value);
      ended = (value + size - head) % size;
      if (ended == 0) begin
        if (env.sys.cycle - started > job_bound(jobs[completed])) begin
          sk_report::fail(
              $sformatf(
              "%s still running after %0d cycles", jobs[completed].name, job_bound(jobs[completed])
              ));
          return;
        end
        env.cycles($urandom_range(4, 24));
        continue;
      end
      env.read(sk_reg::status, status);
      env.read(sk_reg::job_count, job_count);
      env.read(sk_reg::irq_status, irq_pending);
      env.read(sk_reg::ring_head, head_again);
      if (head_again != value) continue;
      if ((irq_pending & sk_reg::irq_done) != 0) env.write(sk_reg::irq_status, sk_reg::irq_done);
      if (completed + ended > submitted) begin
        sk_report::fail($sformatf("%s: RING_HEAD moved to %0d past the tail", phase, value));
        return;
      end

      last = completed + ended - 1;
      for (int unsigned i = completed; i <= last; i++) begin
        if (results[i] == sk_reg::result_ok && jobs[i].irq_on_done) expect_irq |= sk_reg::irq_done;
      end
      if (results[last] != sk_reg::result_ok) expect_irq |= sk_reg::irq_error;
      queue_ended += ended;
      sk_report::check(sk_reg::result_of(status
                       ) == results[last] && ((status & sk_reg::status_halted) != 0) ==
                           (results[last] != sk_reg::result_ok),
                       $sformatf(
                       "%s: STATUS 0x%08h, expected result 0x%02h",
                       jobs[last].name,
                       status,
                       results[last]
                       ));
      sk_report::check(job_count == queue_ended, $sformatf(
                       "%s: JOB_COUNT %0d, expected %0d", jobs[last].name, job_count, queue_ended));
      sk_report::check(
          irq_pending == expect_irq, $sformatf(
          "%s: IRQ_STATUS 0x%08h, expected 0x%08h", jobs[last].name, irq_pending, expect_irq));
      for (int unsigned i = completed; i <= last; i++) begin
        if (results[i] == sk_reg::result_ok) env.check_job(jobs[i]);
        else env.write_check.remove(jobs[i]);
        sk_report::note($sformatf("%s ended at cycle %0d", jobs[i].name, env.sys.cycle));
      end
      head = value;
      completed += ended;
      started = env.sys.cycle;

      // the halted queue leaves the waiting jobs alone until RESTART
      if (results[last] != sk_reg::result_ok) begin
        string name = jobs[last].name;
        queue_expect_idle({name, ": halted with jobs waiting"}, 300, head);
        queue_restart(name);
      end
    end

    // every job fetched once, from its own slot, in ring order
    foreach (env.mem.ar_log[i]) begin
      if (queue_in_ring(env.mem.ar_log[i].addr)) fetched.push_back(env.mem.ar_log[i].addr);
    end
    sk_report::check(fetched.size() == slots.size(), $sformatf(
                     "%s: %0d descriptor fetches for %0d jobs", phase, fetched.size(), slots.size()
                     ));
    foreach (slots[i]) begin
      if (i < fetched.size())
        sk_report::check(
            fetched[i] == slots[i], $sformatf(
            "%s: fetch %0d from 0x%010h, expected 0x%010h", phase, i, fetched[i], slots[i]));
    end
    if (size > 2)
      sk_report::check(busy_pushes != 0, {phase, ": no RING_TAIL write landed during a job"});
    sk_report::note($sformatf("%s: %0d of %0d tail writes during a job", phase, busy_pushes, count
                    ));

    // the drained ring starts nothing
    queue_expect_idle({phase, ": empty ring"}, 300, head);
    env.expect_reg(sk_reg::status, 0, {phase, ": STATUS at the end"});
  endtask

  task ring_wrap();
    int unsigned sizes[3] = '{2, 3, 5};

    queue_setup(sizes[0]);
    env.mem.read_latency  = $urandom_range(20, 50);
    env.mem.write_latency = $urandom_range(8, 50);
    env.mem.set_backpressure(70, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    queue_expect_idle("empty ring after setup", 300, 0);
    foreach (sizes[s]) begin
      // RING_SIZE and RING_BASE change while the queue is idle and empty; the
      // head carries over and stays below the new size
      if (s != 0) queue_move_ring(sizes[s], 0, 0, 0);
      env.expect_reg(sk_reg::ring_size, sizes[s], $sformatf("RING_SIZE %0d", sizes[s]));
      ring_phase(sizes[s], 2 * sizes[s] + 1);
    end
  endtask

  // -------------------------------------------------------------------------
  // irq_status
  // -------------------------------------------------------------------------
  // Starts a job that fails in the given way and waits for its end
  task queue_fail_job(int unsigned how, string name, output int unsigned result, output bit ended);
    sk_layer     layer;
    int unsigned words [16];
    bit          seen;

    ended = 0;
    case (how)
      0: begin
        layer = queue_layer(name, 1, 4, 4, 8, 8, 1);
        layer.descriptor(words);
        words[sk_reg::desc_config] = sk_regs_config(3, layer.wfmt, 0, 1);
        result = sk_reg::result_bad_op;
        env.ring_push_words(words);
      end
      1: begin
        layer = queue_layer(name, 1, 6, 6, 16, 16, 1);
        queue_weight_error(layer, 2'b10);
        result = queue_code.result_slverr;
        queue_push(layer);
      end
      2: begin
        layer = queue_layer(name, 1, 6, 6, 16, 16, 1);
        env.mem.set_error_range({layer.out_addr[39:5], 5'd0}, {layer.out_addr[39:5], 5'd0} + 40'd32,
                                2'b11, 0, 1);
        result = queue_code.result_decerr;
        queue_push(layer);
      end
      3: begin
        longint unsigned reads_before = env.mem.ar_count;
        layer  = queue_long_layer(name, 1);
        result = queue_code.result_aborted;
        queue_push(layer);
        queue_wait_traffic(reads_before, name, seen);
        if (!seen) return;
        env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
      end
      default: begin
        layer  = queue_pass_layer(name, 1);
        result = queue_code.result_fault;
        queue_flip_add(QueueActRam, 7, 2);
        queue_flip_start();
        queue_push(layer);
      end
    endcase
    queue_finish(layer, result, name, ended);
    if (how == 4) queue_flip_stop(name);
    env.mem.clear_faults();
  endtask

  task irq_status();
    sk_layer     layer;
    sk_layer     waiting;
    sk_layer     jobs    [$];
    string       names   [5] = '{"bad_op", "read_slverr", "write_decerr", "aborted", "ram_fault"};
    int unsigned result;
    int unsigned rises;
    int unsigned head;
    bit          ended;

    queue_setup(8);
    env.mem.read_latency  = $urandom_range(10, 40);
    env.mem.write_latency = $urandom_range(10, 40);
    env.mem.set_backpressure(70, 100);
    env.write(sk_reg::irq_enable, 0);

    // DONE masked, then enabled
    layer = queue_random_layer("done_masked", 8, 1);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;
    queue_expect_irq("DONE pending with enables clear", sk_reg::irq_done);
    sk_report::check(queue_irq_rises == 0, "irq rose with enables clear");
    env.write(sk_reg::irq_enable, sk_reg::irq_error);
    check_irq_pin(0, "DONE pending with only ERROR enabled");
    env.write(sk_reg::irq_enable, sk_reg::irq_done);
    check_irq_pin(1, "DONE pending and enabled");

    // W1C: zeros, other bits and reserved bits leave DONE set
    env.write(sk_reg::irq_status, 0);
    queue_expect_irq("after a write of 0", sk_reg::irq_done);
    env.write(sk_reg::irq_status, sk_reg::irq_error);
    queue_expect_irq("after a write of ERROR", sk_reg::irq_done);
    env.write(sk_reg::irq_status, ~(sk_reg::irq_done | sk_reg::irq_error));
    queue_expect_irq("after a write of the reserved bits", sk_reg::irq_done);
    env.write(sk_reg::irq_status, sk_reg::irq_done, 4'b1110);
    queue_expect_irq("after a write of DONE with byte 0 strobe clear", sk_reg::irq_done);
    env.write(sk_reg::irq_status, sk_reg::irq_done);
    queue_expect_irq("after a write of DONE", 0);
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);

    // no DONE without IRQ_ON_DONE
    rises = queue_irq_rises;
    layer = queue_random_layer("silent", 8, 0);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;
    queue_expect_irq("job without IRQ_ON_DONE", 0);
    sk_report::check(queue_irq_rises == rises, "irq rose for a job without IRQ_ON_DONE");

    // every kind of failure raises ERROR alone and halts the queue
    foreach (names[how]) begin
      // a string array element passed straight to a task with timing
      // crashes this Verilator version, so the name is copied first
      string name = names[how];

      queue_fail_job(how, name, result, ended);
      if (!ended) return;
      queue_expect_irq({name, ", IRQ_ON_DONE set"}, sk_reg::irq_error);
      env.write(sk_reg::irq_enable, sk_reg::irq_done);
      check_irq_pin(0, {name, ": ERROR masked"});
      env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
      check_irq_pin(1, {name, ": ERROR enabled again"});

      // a job waiting behind the failure
      head = env.ring_tail;
      waiting = queue_random_layer({name, "_next"}, 8, 1);
      queue_push(waiting);
      queue_expect_idle({name, ": halted"}, 200, head);

      if (how % 2 == 0) begin
        // ERROR cleared first: HALTED stays until RESTART
        env.write(sk_reg::irq_status, sk_reg::irq_error);
        queue_expect_irq({name, ": ERROR cleared"}, 0);
        env.write(sk_reg::ctrl, sk_reg::ctrl_run);
        queue_expect_idle({name, ": ERROR cleared, RUN written"}, 200, head);
        env.expect_reg(sk_reg::status, queue_status(result), {name, ": STATUS before RESTART"},
                       ~queue_code.status_bus_busy);
        env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
        queue_finish(waiting, sk_reg::result_ok, waiting.name, ended);
        if (!ended) return;
        queue_expect_irq(waiting.name, sk_reg::irq_done);
      end else begin
        // RESTART first: ERROR stays pending while the next job runs
        env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
        check_irq_pin(1, {name, ": ERROR pending after RESTART"});
        queue_finish(waiting, sk_reg::result_ok, waiting.name, ended);
        if (!ended) return;
        queue_expect_irq(waiting.name, sk_reg::irq_done | sk_reg::irq_error);
      end
      env.write(sk_reg::irq_status, sk_reg::irq_done | sk_reg::irq_error);
      queue_expect_irq({waiting.name, ": both cleared"}, 0);
    end

    // RESTART while not halted changes nothing
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    env.expect_reg(sk_reg::status, 0, "RESTART while not halted");

    // RUN cleared during a job: that job ends, the next ones wait for RUN
    begin
      longint unsigned reads_before = env.mem.ar_count;
      bit              seen;

      head = env.ring_tail;
      jobs.push_back(queue_long_layer("run_cleared", 0));
      jobs.push_back(queue_random_layer("after_run0", 8, 0));
      jobs.push_back(queue_random_layer("after_run1", 8, 0));
      foreach (jobs[i]) queue_push(jobs[i]);
      queue_wait_traffic(reads_before, "run_cleared", seen);
      if (!seen) return;
      env.write(sk_reg::ctrl, 0);
      env.expect_reg(sk_reg::ring_head, head, "RUN cleared while the first job runs");
      env.wait_head((head + 1) % env.ring_entries, job_bound(jobs[0]), ended);
      if (!ended) return;
      queue_ended++;
      env.expect_reg(sk_reg::status, 0, "STATUS after the job that ran with RUN cleared");
      env.check_job(jobs[0]);
      queue_expect_idle("RUN clear with two jobs waiting", 2000, (head + 1) % env.ring_entries);
      env.expect_reg(sk_reg::ctrl, 0, "CTRL with RUN clear");
      env.write(sk_reg::ctrl, sk_reg::ctrl_run);
      env.wait_head(env.ring_tail, job_bound(jobs[1]) + job_bound(jobs[2]), ended);
      if (!ended) return;
      queue_ended += 2;
      env.expect_reg(sk_reg::job_count, queue_ended, "JOB_COUNT after RUN set again");
      env.check_job(jobs[1]);
      env.check_job(jobs[2]);
      queue_expect_irq("jobs without IRQ_ON_DONE", 0);
    end
  endtask

  // -------------------------------------------------------------------------
  // error_log
  // -------------------------------------------------------------------------
  // Output columns below x_end written once with the model's values, the
  // others never written
  function void queue_check_columns(sk_layer layer, int unsigned x_end, string what);
    int status;
    int unsigned wrong = 0;
    int unsigned missing = 0;
    int unsigned extra = 0;

    foreach (layer.in_t[i]) model_in[i] = layer.in_t[i];
    foreach (layer.wt[i]) model_wt[i] = layer.wt[i];
    foreach (layer.par[i]) model_par[i] = layer.par[i];
    status = sk_model_layer_dpi(
        32'(layer.op),
        32'(layer.relu),
        layer.h,
        layer.w,
        layer.c,
        layer.k,
        model_in,
        model_wt,
        model_par,
        model_out
    );
    if (status != 0) begin
      sk_report::fail($sformatf("%s: reference model returned %0d", what, status));
      return;
    end

    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned index = (y * layer.wo + x) * layer.k + kk;
          if (x >= x_end) extra += (layer.write_count[index] != 0);
          else if (layer.write_count[index] != 1) missing++;
          else wrong += (env.mem.read_byte(pixel + 40'(kk)) != model_out[index]);
        end
      end
    end
    sk_report::check(missing == 0 && wrong == 0, $sformatf(
                     "%s: committed columns 0 to %0d: %0d bytes not written once, %0d differ from the model",
                     what,
                     x_end - 1,
                     missing,
                     wrong
                     ));
    sk_report::check(extra == 0, $sformatf(
                     "%s: %0d bytes written from the pass that failed", what, extra));
  endfunction

  task error_log();
    sk_layer layer;
    bit [39:0] addresses[$];
    int unsigned ram_kinds[4] = '{QueueActRam, QueueWeightRam, QueueStagingRam, QueueStagingRam};
    int unsigned words[4] = '{7, 35, 8, 8};
    int unsigned sources[4] = '{
        QueueSourceAct,
        QueueSourceWeight,
        QueueSourceStaging,
        QueueSourceStaging
    };
    // an activation double error is logged with the tile whose window read
    // the word, the others with the first tile of the pass
    int unsigned tile_x[4] = '{3, 0, 1, 5};
    // the syndrome of a RAM double error holds the bank in bits 31:24 and the
    // word address in bits 15:0; the flips are in bank 5 of the activation RAM
    // and in codeword 0 of every word
    int unsigned banks[4] = '{5, 0, 0, 0};
    string names[4] = '{
        "activation word of pixel (0, 7) cb 1",
        "weight row of kb 1, cb 1, ci 3",
        "staging word of slot 1, kb 0",
        "staging word of slot 1, kb 0 in the second pass"
    };
    int unsigned bus_entry = queue_entry(QueueKindBus, QueueSourceBus, 0, 0);
    longint unsigned writes_before;
    bit ended;

    queue_setup(4);
    env.mem.read_latency  = $urandom_range(10, 40);
    env.mem.write_latency = $urandom_range(10, 40);
    env.mem.set_backpressure(70, 100);

    // single-bit flips are corrected and counted
    layer = queue_pass_layer("corrected", 0);
    queue_flip_add(QueueActRam, 0, 1);
    queue_flip_add(QueueWeightRam, 35, 1);
    queue_flip_start();
    queue_run(layer, sk_reg::result_ok, "two single-bit flips", ended);
    queue_flip_stop("two single-bit flips");
    if (!ended) return;
    env.expect_reg(sk_reg::corr_count, 2, "CORR_COUNT after two single-bit flips");
    env.expect_reg(sk_reg::corr_count, 2, "CORR_COUNT read a second time");
    env.expect_reg(sk_reg::errlog_status, 0, "ERRLOG_STATUS after corrected errors");
    env.expect_reg(sk_reg::suspect, 0, "SUSPECT after corrected errors");
    queue_expect_irq("corrected errors", 0);
    env.write(sk_reg::corr_count, $urandom);
    env.expect_reg(sk_reg::corr_count, 0, "CORR_COUNT after a write");

    // double-bit flips put back after every write of the word fail the pass
    // on every run, so its third failure stops the job with FAULT; only
    // passes committed before the fault are written, and every failure is
    // logged
    foreach (ram_kinds[i]) begin
      int unsigned level;
      string what = $sformatf("double error in the %s", names[i]);
      bit second_pass = i == 3;

      // the second-pass case runs 4x16 pixels, two passes of 8 tiles each,
      // and flips the word when the second pass writes it
      if (second_pass) layer = queue_layer($sformatf("fault%0d", i), 1, 4, 16, 24, 16, 1);
      else layer = queue_pass_layer($sformatf("fault%0d", i), 1);
      writes_before = env.mem.aw_count;
      queue_flip_add(ram_kinds[i], words[i], 2, second_pass);
      queue_flip_start();
      queue_run(layer, queue_code.result_fault, what, ended);
      queue_flip_stop(what);
      if (!ended) return;
      if (second_pass) begin
        queue_check_columns(layer, 8, what);
      end else begin
        sk_report::check(env.mem.aw_count == writes_before, $sformatf(
                         "%s: %0d write bursts from a pass that never committed",
                         what,
                         env.mem.aw_count - writes_before
                         ));
      end
      env.read(sk_reg::errlog_status, level);
      sk_report::check(level == 3, $sformatf(
                       "%s: ERRLOG_STATUS 0x%08h, expected 3 entries", what, level));
      queue_expect_entry(what, queue_entry(QueueKindRam, sources[i], 0, tile_x[i]),
                         (banks[i] << 24) | words[i]);
      env.expect_reg(sk_reg::suspect, queue_code.suspect_valid | sources[i], {what, ": SUSPECT"});
      queue_expect_irq(what, sk_reg::irq_error);
      repeat (level & queue_code.errlog_count) env.write(sk_reg::errlog_pop, $urandom);
      env.expect_reg(sk_reg::errlog_status, 0, {what, ": ERRLOG_STATUS after ERRLOG_POP"});
      queue_restart(what);
    end

    // a pop of the empty log changes nothing
    env.write(sk_reg::errlog_pop, 0);
    env.expect_reg(sk_reg::errlog_status, 0, "ERRLOG_STATUS after a pop of the empty log");

    // 17 bus errors: 16 kept in order, the last dropped with OVERFLOW
    for (int unsigned j = 0; j < 17; j++) begin
      string             what = $sformatf("bus error %0d", j);
      bit          [1:0] resp = (j % 2 == 0) ? 2'b10 : 2'b11;
      int unsigned       level = (j < 16) ? j + 1 : 16;

      layer = queue_layer($sformatf("bus%0d", j), 1, 2, 2, 8, 8, 0);
      addresses.push_back(layer.wt_addr);
      queue_weight_error(layer, resp);
      queue_run(layer, (resp == 2'b10) ? queue_code.result_slverr : queue_code.result_decerr, what,
                ended);
      env.mem.clear_faults();
      if (!ended) return;
      env.expect_reg(sk_reg::err_addr_lo, layer.wt_addr[31:0], {what, ": ERR_ADDR_LO"});
      env.expect_reg(sk_reg::err_addr_hi, 32'(layer.wt_addr[39:32]), {what, ": ERR_ADDR_HI"});
      env.expect_reg(sk_reg::errlog_status, level | ((j == 16) ? queue_code.errlog_overflow : 0), {
                     what, ": ERRLOG_STATUS"});
      queue_expect_entry({what, ", oldest entry"}, bus_entry, addresses[0][31:0]);
      queue_expect_irq(what, sk_reg::irq_error);
      queue_restart(what);
    end

    // OVERFLOW clears on a write of 1 to its own bit only
    env.write(sk_reg::errlog_status, 0);
    env.expect_reg(sk_reg::errlog_status, 16 | queue_code.errlog_overflow,
                   "ERRLOG_STATUS after a write of 0");
    env.write(sk_reg::errlog_status, queue_code.errlog_count);
    env.expect_reg(sk_reg::errlog_status, 16 | queue_code.errlog_overflow,
                   "ERRLOG_STATUS after a write to the fill level");
    env.write(sk_reg::errlog_status, queue_code.errlog_overflow);
    env.expect_reg(sk_reg::errlog_status, 16, "ERRLOG_STATUS after a W1C of OVERFLOW");

    // entries leave in the order they came
    for (int unsigned j = 0; j < 16; j++) begin
      string what = $sformatf("entry %0d", j);
      env.expect_reg(sk_reg::errlog_status, 16 - j, {what, ": ERRLOG_STATUS"});
      queue_expect_entry(what, bus_entry, addresses[j][31:0]);
      env.write(sk_reg::errlog_pop, 1);
    end
    env.expect_reg(sk_reg::errlog_status, 0, "ERRLOG_STATUS after 16 pops");
    env.write(sk_reg::errlog_pop, 1);
    env.expect_reg(sk_reg::errlog_status, 0, "ERRLOG_STATUS after a pop of the empty log");

    // the queue runs clean again
    layer = queue_random_layer("after_errors", 10, 0);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;
    env.expect_reg(sk_reg::errlog_status, 0, "ERRLOG_STATUS after a clean job");
    env.expect_reg(sk_reg::corr_count, 0, "CORR_COUNT after a clean job");
  endtask

  // -------------------------------------------------------------------------
  // queue_meet
  // -------------------------------------------------------------------------
  // IRQ_ENABLE and TIMEOUT written while a job runs
  task meet_register_writes(output bit ok);
    sk_layer         layer;
    longint unsigned reads_before;
    longint unsigned begun;
    int unsigned     value;
    int unsigned     log_level;
    bit              seen;
    bit              ended;

    ok = 0;
    env.write(sk_reg::irq_enable, 0);
    layer = queue_long_layer("enable_mid_job", 1);
    reads_before = env.mem.ar_count;
    queue_push(layer);
    queue_wait_traffic(reads_before, layer.name, seen);
    if (!seen) return;
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.expect_reg(sk_reg::ring_head, (env.ring_tail + env.ring_entries - 1) % env.ring_entries,
                   "IRQ_ENABLE written while the job runs");
    check_irq_pin(0, "IRQ_ENABLE written during a job, nothing pending");
    queue_finish(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;
    queue_expect_irq(layer.name, sk_reg::irq_done);
    env.write(sk_reg::irq_status, sk_reg::irq_done);

    // a lower TIMEOUT applies to the job in progress
    env.read(sk_reg::errlog_status, log_level);
    env.mem.read_latency = 120;
    layer = queue_long_layer("timeout_mid_job", 1);
    reads_before = env.mem.ar_count;
    queue_push(layer);
    queue_wait_traffic(reads_before, layer.name, seen);
    if (!seen) return;
    env.write(sk_reg::timeout, 24);
    queue_finish(layer, queue_code.result_timeout, layer.name, ended);
    if (!ended) return;
    begun = env.sys.cycle;
    do begin
      env.read(sk_reg::status, value);
    end while ((value & queue_code.status_bus_busy) != 0 && env.sys.cycle - begun < 20_000);
    sk_report::check((value & queue_code.status_bus_busy) == 0,
                     "BUS_BUSY still set 20000 cycles after the timeout");
    env.expect_reg(sk_reg::errlog_status, log_level, "ERRLOG_STATUS after a timeout");
    queue_expect_irq(layer.name, sk_reg::irq_error);
    env.write(sk_reg::timeout, sk_reg::timeout_reset);
    env.mem.read_latency = 30;
    queue_restart(layer.name);

    layer = queue_random_layer("after_timeout", 10, 0);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    ok = ended;
  endtask

  // ABORT while idle, while halted, twice in one job and during a stop
  task meet_abort(output bit ok);
    sk_layer         layer;
    longint unsigned reads_before;
    int unsigned     status;
    int unsigned     head;
    int unsigned     log_level;
    bit              seen;
    bit              ended;

    ok = 0;
    env.write(sk_reg::irq_status, sk_reg::irq_done | sk_reg::irq_error);
    env.read(sk_reg::status, status);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    queue_expect_idle("ABORT while idle", 100, env.ring_tail);
    env.expect_reg(sk_reg::status, status, "STATUS after ABORT while idle");
    queue_expect_irq("ABORT while idle", 0);
    layer = queue_random_layer("after_idle_abort", 10, 0);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;

    // two ABORT writes in one job give one status
    layer = queue_long_layer("abort_twice", 0);
    reads_before = env.mem.ar_count;
    queue_push(layer);
    queue_wait_traffic(reads_before, layer.name, seen);
    if (!seen) return;
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    queue_finish(layer, queue_code.result_aborted, layer.name, ended);
    if (!ended) return;
    queue_expect_idle("after two ABORT writes", 300, env.ring_tail);
    queue_expect_irq(layer.name, sk_reg::irq_error);

    // ABORT while halted
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    queue_expect_idle("ABORT while halted", 100, env.ring_tail);
    env.expect_reg(sk_reg::status, queue_status(queue_code.result_aborted),
                   "STATUS after ABORT while halted");
    queue_restart("ABORT while halted");
    layer = queue_random_layer("after_abort", 10, 0);
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    if (!ended) return;

    // ABORT during the stop of a bus error: the bus error stays the result
    env.read(sk_reg::errlog_status, log_level);
    env.mem.read_latency = 300;
    layer = queue_long_layer("abort_in_stop", 0);
    queue_weight_error(layer, 2'b10);
    head = env.ring_tail;
    queue_push(layer);
    queue_wait_error_beat(layer.name, seen);
    if (!seen) return;
    env.cycles(20);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
    env.expect_reg(sk_reg::ring_head, head, "ABORT written during the stop");
    queue_finish(layer, queue_code.result_slverr, layer.name, ended);
    env.mem.clear_faults();
    env.mem.read_latency = 30;
    if (!ended) return;
    queue_expect_idle("after ABORT during a stop", 300, env.ring_tail);
    env.expect_reg(sk_reg::errlog_status, log_level + 1, "ERRLOG_STATUS after ABORT during a stop");
    queue_expect_irq(layer.name, sk_reg::irq_error);
    queue_restart(layer.name);
    ok = 1;
  endtask

  // RING_TAIL written at swept delays from the descriptor fetch
  task meet_tail_fetch(output bit ok);
    int unsigned delays[] = '{
        0,
        1,
        2,
        3,
        4,
        6,
        9,
        14,
        20,
        27,
        29,
        30,
        31,
        32,
        33,
        34,
        36,
        40,
        48,
        60,
        80
    };
    sk_layer jobs[$];
    bit [39:0] slots[$];
    bit [39:0] fetched[$];
    int unsigned seen_log;
    longint unsigned fetch_cycle;
    longint unsigned late;
    int unsigned missed = 0;
    bit ended;

    ok = 0;
    env.mem.read_latency = 30;
    for (int unsigned i = 0; i <= delays.size(); i++) begin
      jobs.push_back(queue_layer($sformatf("tail%0d", i), 1, 2, 4, 8, 8, 0));
    end
    env.mem.clear_log();
    seen_log = 0;
    slots.push_back(env.slot_addr(env.ring_tail));
    queue_push(jobs[0]);

    foreach (delays[i]) begin
      longint unsigned begun = env.sys.cycle;
      bit              found = 0;

      // the fetch of job i, found in the memory log
      while (!found && env.sys.cycle - begun < 50_000) begin
        while (seen_log < env.mem.ar_log.size() && !found) begin
          if (queue_in_ring(env.mem.ar_log[seen_log].addr)) begin
            found       = 1;
            fetch_cycle = env.mem.ar_log[seen_log].cycle;
          end
          seen_log++;
        end
        if (!found) env.cycles(1);
      end
      if (!found) begin
        sk_report::fail($sformatf("tail%0d: no descriptor fetch", i));
        return;
      end

      // the tail write, once with an unchanged value first
      while (env.mem.cycle < fetch_cycle + delays[i]) env.cycles(1);
      late = env.mem.cycle - fetch_cycle - delays[i];
      if (late > 1) missed++;
      if (i % 2 == 1) env.write(sk_reg::ring_tail, env.ring_tail);
      slots.push_back(env.slot_addr(env.ring_tail));
      queue_push(jobs[i+1]);
    end
    if (missed != 0) sk_report::note($sformatf("%0d tail writes later than planned", missed));

    env.wait_head(env.ring_tail, 50_000, ended);
    if (!ended) return;
    queue_ended += jobs.size();
    env.expect_reg(sk_reg::job_count, queue_ended, "JOB_COUNT after the tail writes");
    env.expect_reg(sk_reg::status, 0, "STATUS after the tail writes");
    foreach (jobs[i]) env.check_job(jobs[i]);
    foreach (env.mem.ar_log[i]) begin
      if (queue_in_ring(env.mem.ar_log[i].addr)) fetched.push_back(env.mem.ar_log[i].addr);
    end
    sk_report::check(fetched.size() == slots.size(), $sformatf(
                     "%0d descriptor fetches for %0d jobs", fetched.size(), slots.size()));
    foreach (slots[i]) begin
      if (i < fetched.size())
        sk_report::check(fetched[i] == slots[i], $sformatf(
                         "fetch %0d from 0x%010h, expected 0x%010h", i, fetched[i], slots[i]));
    end
    ok = 1;
  endtask

  // Reads ERRLOG_STATUS, DATA0 and DATA1 back to back until told to stop
  task queue_read_log();
    while (queue_reading) begin
      int unsigned value;
      env.read(sk_reg::errlog_status, value);
      queue_log_reads.push_back(value);
      env.read(sk_reg::errlog_data0, value);
      queue_log_reads.push_back(value);
      env.read(sk_reg::errlog_data1, value);
      queue_log_reads.push_back(value);
    end
  endtask

  // Error log reads and pops around the push of a bus error entry
  task meet_errlog(output bit ok);
    int unsigned delays[] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 14, 17, 21, 26, 32, 40, 50};
    int unsigned bus_entry = queue_entry(QueueKindBus, QueueSourceBus, 0, 0);
    bit [39:0] oldest;
    sk_layer layer;
    int unsigned level;
    bit seen;
    bit ended;

    ok = 0;
    env.mem.read_latency = 30;

    // one entry in the log to start from
    while (1) begin
      env.read(sk_reg::errlog_status, level);
      if ((level & queue_code.errlog_count) == 0) break;
      env.write(sk_reg::errlog_pop, 1);
    end
    layer = queue_layer("log_first", 1, 2, 2, 8, 8, 0);
    queue_weight_error(layer, 2'b10);
    queue_run(layer, queue_code.result_slverr, layer.name, ended);
    env.mem.clear_faults();
    if (!ended) return;
    queue_restart(layer.name);
    oldest = layer.wt_addr;

    // reads while an entry is pushed see the oldest entry and a level of 1 or 2
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned head;
      int unsigned reads;

      layer = queue_layer($sformatf("log_read%0d", round), 1, 2, 2, 8, 8, 0);
      queue_weight_error(layer, 2'b10);
      queue_push(layer);
      head = env.ring_tail;
      env.cycles(round);
      queue_log_reads.delete();
      queue_reading = 1;
      fork
        queue_read_log();
      join_none
      env.wait_head(head, job_bound(layer), ended);
      env.cycles(10);
      queue_reading = 0;
      env.cycles(30);
      env.mem.clear_faults();
      if (!ended) return;
      queue_ended++;
      env.write_check.remove(layer);

      reads = queue_log_reads.size() / 3;
      for (int unsigned i = 0; i < reads; i++) begin
        int unsigned level = queue_log_reads[3*i];
        int unsigned data0 = queue_log_reads[3*i+1];
        int unsigned data1 = queue_log_reads[3*i+2];
        sk_report::check(
            level == 1 || level == 2, $sformatf(
            "%s: ERRLOG_STATUS read %0d as 0x%08h during the push", layer.name, i, level));
        if (i > 0)
          sk_report::check(
              level >= queue_log_reads[3*i-3], $sformatf(
              "%s: ERRLOG_STATUS fell from %0d to %0d", layer.name, queue_log_reads[3*i-3], level));
        sk_report::check(
            data0 == bus_entry && data1 == oldest[31:0], $sformatf(
            "%s: oldest entry read as 0x%08h 0x%08h during the push", layer.name, data0, data1));
      end
      sk_report::check(reads != 0 && queue_log_reads[0] == 1, $sformatf(
                       "%s: the reads began after the push", layer.name));
      sk_report::check(reads != 0 && queue_log_reads[3*reads-3] == 2, $sformatf(
                       "%s: ERRLOG_STATUS did not reach 2", layer.name));
      env.write(sk_reg::errlog_pop, 1);
      queue_expect_entry({layer.name, ", after the pop"}, bus_entry, layer.wt_addr[31:0]);
      oldest = layer.wt_addr;
      queue_restart(layer.name);
    end

    // a pop near the push: the new entry is kept whatever the order
    foreach (delays[i]) begin
      string what;
      layer = queue_layer($sformatf("log_pop%0d", i), 1, 2, 2, 8, 8, 0);
      what  = $sformatf("%s, pop %0d cycles after the error beat", layer.name, delays[i]);
      queue_weight_error(layer, 2'b10);
      queue_push(layer);
      queue_wait_error_beat(layer.name, seen);
      if (!seen) return;
      env.cycles(delays[i]);
      env.write(sk_reg::errlog_pop, 1);
      queue_finish(layer, queue_code.result_slverr, what, ended);
      env.mem.clear_faults();
      if (!ended) return;
      env.expect_reg(sk_reg::errlog_status, 1, {what, ": ERRLOG_STATUS"});
      queue_expect_entry(what, bus_entry, layer.wt_addr[31:0]);
      queue_restart(what);
    end
    ok = 1;
  endtask

  task queue_meet();
    sk_layer layer;
    bit      ok;
    bit      ended;

    queue_setup(4);
    env.mem.read_latency  = 30;
    env.mem.write_latency = $urandom_range(10, 40);
    env.mem.set_backpressure(80, 100);

    meet_register_writes(ok);
    if (ok) meet_abort(ok);
    if (ok) meet_tail_fetch(ok);
    if (ok) meet_errlog(ok);
    if (!ok) return;

    // RESTART while a job runs is ignored
    layer = queue_random_layer("restart_mid_job", 10, 0);
    queue_push(layer);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    queue_finish(layer, sk_reg::result_ok, layer.name, ended);
  endtask

  // -------------------------------------------------------------------------
  // header_sync
  // -------------------------------------------------------------------------
  // Register map as interface specification section 3.1 gives it
  function void queue_spec_map(output queue_reg_t map[$]);
    map = '{
        '{"ID", 'h000, 'h534B_0100, 0, 0},
        '{"BUILD", 'h004, env.expected_build(), 0, 0},
        '{"CTRL", 'h008, 0, 1, 'h1},
        '{"STATUS", 'h00C, 0, 0, 0},
        '{"RING_BASE_LO", 'h010, 0, 1, 'hFFFF_FFC0},
        '{"RING_BASE_HI", 'h014, 0, 1, 'hFF},
        '{"RING_SIZE", 'h018, 0, 1, 'hFFFF_FFFF},
        '{"RING_HEAD", 'h01C, 0, 0, 0},
        '{"RING_TAIL", 'h020, 0, 1, 'hFFFF_FFFF},
        '{"IRQ_STATUS", 'h024, 0, 0, 0},
        '{"IRQ_ENABLE", 'h028, 0, 1, 'h3},
        '{"TIMEOUT", 'h02C, 'h0001_0000, 1, 'hFFFF_FFFF},
        '{"CORR_COUNT", 'h030, 0, 0, 0},
        '{"SUSPECT", 'h034, 0, 0, 0},
        '{"ERR_ADDR_LO", 'h038, 0, 0, 0},
        '{"ERR_ADDR_HI", 'h03C, 0, 0, 0},
        '{"JOB_CYCLES", 'h040, 0, 0, 0},
        '{"BUSY_CYCLES", 'h044, 0, 0, 0},
        '{"JOB_COUNT", 'h048, 0, 0, 0},
        '{"ERRLOG_STATUS", 'h050, 0, 0, 0},
        '{"ERRLOG_DATA0", 'h054, 0, 0, 0},
        '{"ERRLOG_DATA1", 'h058, 0, 0, 0},
        '{"ERRLOG_POP", 'h05C, 0, 0, 0}
    };
  endfunction

  function int unsigned queue_number(string text);
    while (text.len() > 0 && (text[text.len()-1] == "u" || text[text.len()-1] == "U"))
    text = text.substr(0, text.len() - 2);
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
      return text.substr(2, text.len() - 1).atohex();
    return text.atoi();
  endfunction

  // Register offsets as written in the header text, by register name
  task queue_read_header(output int unsigned offsets[string], output bit ok);
    string path = "include/sk_regs.h";
    string line;
    string name;
    string text;
    int    file;

    ok = 0;
    void'($value$plusargs("REGS_HEADER=%s", path));
    file = $fopen(path, "r");
    if (file == 0) begin
      sk_report::fail({"cannot open the register header ", path});
      return;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      if ($sscanf(
              line, "#define %s %s", name, text
          ) == 2 && name.len() > 7 && name.substr(
              0, 6
          ) == "SK_REG_")
        offsets[name.substr(7, name.len()-1)] = queue_number(text);
    end
    $fclose(file);
    ok = 1;
  endtask

  // Every word of the register space: header registers as expected, the
  // rest zero
  task queue_sweep(string what, int unsigned offsets[string], int unsigned expected[string],
                   int unsigned dont_care[string]);
    int unsigned value;
    string       names     [int unsigned];
    int unsigned stray = 0;

    foreach (offsets[name]) names[offsets[name]] = name;
    for (int unsigned offset = 0; offset < 'h1000; offset += 4) begin
      env.read(offset, value);
      if (names.exists(offset)) begin
        string name = names[offset];
        if (!dont_care.exists(name))
          sk_report::check(value == expected[name], $sformatf(
                           "%s: %s at 0x%03h read 0x%08h, expected 0x%08h",
                           what,
                           name,
                           offset,
                           value,
                           expected[name]
                           ));
      end else if (value != 0) begin
        stray++;
        sk_report::fail($sformatf(
                        "%s: offset 0x%03h, in no header register, read 0x%08h", what, offset, value
                        ));
      end
    end
    sk_report::check(stray == 0, $sformatf("%s: %0d offsets outside the header answer", what, stray
                     ));
  endtask

  // Header constants against the specification's values
  function void queue_header_constants();
    queue_reg_t constants[$];

    constants = '{
        '{"SK_ID_VALUE", 0, 'h534B_0100, 0, 0},
        '{"SK_TIMEOUT_RESET", 0, 'h0001_0000, 0, 0},
        '{"SK_CTRL_RUN", 0, 'h1, 0, 0},
        '{"SK_CTRL_ABORT", 0, 'h2, 0, 0},
        '{"SK_CTRL_RESTART", 0, 'h4, 0, 0},
        '{"SK_STATUS_BUSY", 0, 'h1, 0, 0},
        '{"SK_STATUS_HALTED", 0, 'h2, 0, 0},
        '{"SK_STATUS_BUS_BUSY", 0, 'h4, 0, 0},
        '{"SK_STATUS_RESULT_SHIFT", 0, 8, 0, 0},
        '{"SK_STATUS_RESULT_MASK", 0, 'hFF00, 0, 0},
        '{"SK_IRQ_DONE", 0, 'h1, 0, 0},
        '{"SK_IRQ_ERROR", 0, 'h2, 0, 0},
        '{"SK_SUSPECT_SOURCE_MASK", 0, 'h1F, 0, 0},
        '{"SK_SUSPECT_VALID", 0, 'h8000_0000, 0, 0},
        '{"SK_ERRLOG_COUNT_MASK", 0, 'hFF, 0, 0},
        '{"SK_ERRLOG_OVERFLOW", 0, 'h100, 0, 0},
        '{"SK_RESULT_OK", 0, 'h00, 0, 0},
        '{"SK_RESULT_BAD_OP", 0, 'h01, 0, 0},
        '{"SK_RESULT_BAD_FORMAT", 0, 'h02, 0, 0},
        '{"SK_RESULT_BAD_SIZE", 0, 'h03, 0, 0},
        '{"SK_RESULT_BAD_ALIGN", 0, 'h04, 0, 0},
        '{"SK_RESULT_BAD_STRIDE", 0, 'h05, 0, 0},
        '{"SK_RESULT_UNSUPPORTED", 0, 'h06, 0, 0},
        '{"SK_RESULT_BAD_WEIGHTS", 0, 'h07, 0, 0},
        '{"SK_RESULT_DESC_BUS_ERROR", 0, 'h10, 0, 0},
        '{"SK_RESULT_BUS_SLVERR", 0, 'h11, 0, 0},
        '{"SK_RESULT_BUS_DECERR", 0, 'h12, 0, 0},
        '{"SK_RESULT_TIMEOUT", 0, 'h13, 0, 0},
        '{"SK_RESULT_ABORTED", 0, 'h14, 0, 0},
        '{"SK_RESULT_FAULT", 0, 'h20, 0, 0},
        '{"SK_DESC_BYTES", 0, 64, 0, 0},
        '{"SK_DESC_WORDS", 0, 16, 0, 0},
        '{"SK_DESC_CONFIG", 0, 0, 0, 0},
        '{"SK_DESC_SIZE_HW", 0, 1, 0, 0},
        '{"SK_DESC_SIZE_CK", 0, 2, 0, 0},
        '{"SK_DESC_IN_ADDR", 0, 3, 0, 0},
        '{"SK_DESC_OUT_ADDR", 0, 4, 0, 0},
        '{"SK_DESC_WT_ADDR", 0, 5, 0, 0},
        '{"SK_DESC_PAR_ADDR", 0, 6, 0, 0},
        '{"SK_DESC_ADDR_HI", 0, 7, 0, 0},
        '{"SK_DESC_IN_PIX_STRIDE", 0, 8, 0, 0},
        '{"SK_DESC_IN_ROW_STRIDE", 0, 9, 0, 0},
        '{"SK_DESC_OUT_PIX_STRIDE", 0, 10, 0, 0},
        '{"SK_DESC_OUT_ROW_STRIDE", 0, 11, 0, 0},
        '{"SK_OP_CONV3_PAD0", 0, 0, 0, 0},
        '{"SK_OP_CONV3_PAD1", 0, 1, 0, 0},
        '{"SK_OP_CONV1", 0, 2, 0, 0},
        '{"SK_WFMT_DENSE", 0, 0, 0, 0},
        '{"SK_WFMT_SPARSE", 0, 1, 0, 0},
        '{"SK_CONFIG_RELU", 0, 'h100, 0, 0},
        '{"SK_CONFIG_IRQ_ON_DONE", 0, 'h200, 0, 0},
        '{"SK_DENSE3_BLOCK_BYTES", 0, 576, 0, 0},
        '{"SK_DENSE1_BLOCK_BYTES", 0, 64, 0, 0},
        '{"SK_PARAM_BYTES", 0, 16, 0, 0}
    };
    foreach (constants[i]) begin
      longint value = sk_regs_value(constants[i].name);
      sk_report::check(value == longint'(constants[i].reset), $sformatf(
                       "header %s is 0x%0h, the specification gives 0x%0h",
                       constants[i].name,
                       value,
                       constants[i].reset
                       ));
    end

    // descriptor packing
    sk_report::check(sk_regs_config(2, 1, 1, 1) == 32'h0000_0312, "header SK_CONFIG packing");
    sk_report::check(sk_regs_size_hw(4096, 4095) == 32'h0FFF_1000, "header SK_SIZE_HW packing");
    sk_report::check(sk_regs_size_ck(2048, 4096) == 32'h1000_0800, "header SK_SIZE_CK packing");
    sk_report::check(sk_regs_addr_hi(8'h12, 8'h34, 8'h56, 8'h78) == 32'h7856_3412,
                     "header SK_ADDR_HI packing");
  endfunction

  task header_sync();
    queue_reg_t         spec     [$];
    int unsigned        offsets  [string];
    int unsigned        expected [string];
    int unsigned        dont_care[string];
    sk_layer            layer;
    bit          [39:0] bus_addr;
    int unsigned        value;
    bit                 ok;
    bit                 ended;

    queue_spec_map(spec);
    queue_read_header(offsets, ok);
    if (!ok) return;
    queue_header_constants();

    // the header and the specification list the same registers
    sk_report::check(offsets.size() == spec.size(), $sformatf(
                     "header has %0d registers, the specification %0d", offsets.size(), spec.size()
                     ));
    foreach (spec[i]) begin
      if (!offsets.exists(spec[i].name)) begin
        sk_report::fail({"header lacks SK_REG_", spec[i].name});
        continue;
      end
      sk_report::check(offsets[spec[i].name] == spec[i].offset, $sformatf(
                       "header SK_REG_%s is 0x%03h, the specification gives 0x%03h",
                       spec[i].name,
                       offsets[spec[i].name],
                       spec[i].offset
                       ));
      sk_report::check(sk_regs_value({"SK_REG_", spec[i].name}) == longint'(offsets[spec[i].name]),
                       {"testbench offset of SK_REG_", spec[i].name, " differs from the header"});
      expected[spec[i].name] = spec[i].reset;
    end
    foreach (offsets[name]) begin
      bit listed = 0;
      foreach (spec[i]) listed |= spec[i].name == name;
      if (!listed) sk_report::fail({"header SK_REG_", name, " is not in the specification"});
    end

    // reset values at the header offsets, zero everywhere else
    queue_sweep("after reset", offsets, expected, dont_care);
    sk_report::check(env.sys.irq == 0, "irq low after reset");

    // distinct values in the read-write registers, with RUN clear
    foreach (spec[i]) begin
      if (spec[i].rw && spec[i].name != "CTRL") begin
        do value = $urandom & spec[i].rw_mask; while (value == 0 || value == spec[i].reset);
        env.write(spec[i].offset, value);
        expected[spec[i].name] = value;
      end
    end
    queue_sweep("after writes to the read-write registers", offsets, expected, dont_care);

    // every status register away from its reset value: a job with a
    // corrected error, a bus error, then a RAM fault
    env.reset(4);
    env.regs.idle();
    env.cycles(4);
    queue_setup(4);
    env.mem.read_latency = 20;

    layer = queue_pass_layer("header_clean", 1);
    queue_flip_add(QueueActRam, 0, 1);
    queue_flip_start();
    queue_run(layer, sk_reg::result_ok, layer.name, ended);
    queue_flip_stop(layer.name);
    if (!ended) return;
    env.read(sk_reg::job_cycles, value);
    sk_report::check(value != 0, "JOB_CYCLES is 0 after a job");
    env.expect_reg(sk_reg::busy_cycles, 8 * 2 * 3, "BUSY_CYCLES of one full pass of 8 tiles");

    layer = queue_layer("header_bus", 1, 2, 2, 8, 8, 0);
    bus_addr = layer.wt_addr;
    queue_weight_error(layer, 2'b11);
    queue_run(layer, queue_code.result_decerr, layer.name, ended);
    env.mem.clear_faults();
    if (!ended) return;
    queue_restart(layer.name);

    layer = queue_pass_layer("header_fault", 0);
    queue_flip_add(QueueActRam, 7, 2);
    queue_flip_start();
    queue_run(layer, queue_code.result_fault, layer.name, ended);
    queue_flip_stop(layer.name);
    if (!ended) return;

    expected["CTRL"]          = sk_reg::ctrl_run;
    expected["STATUS"]        = queue_status(queue_code.result_fault);
    expected["RING_BASE_LO"]  = env.ring_base[31:0];
    expected["RING_BASE_HI"]  = 32'(env.ring_base[39:32]);
    expected["RING_SIZE"]     = 4;
    expected["RING_HEAD"]     = 3;
    expected["RING_TAIL"]     = 3;
    expected["IRQ_STATUS"]    = sk_reg::irq_done | sk_reg::irq_error;
    expected["IRQ_ENABLE"]    = sk_reg::irq_done | sk_reg::irq_error;
    expected["TIMEOUT"]       = sk_reg::timeout_reset;
    expected["CORR_COUNT"]    = 1;
    expected["SUSPECT"]       = queue_code.suspect_valid | QueueSourceAct;
    expected["ERR_ADDR_LO"]   = bus_addr[31:0];
    expected["ERR_ADDR_HI"]   = 32'(bus_addr[39:32]);
    expected["JOB_COUNT"]     = 3;
    expected["ERRLOG_STATUS"] = 4;  // the bus error and three failures of the pass
    expected["ERRLOG_DATA0"]  = queue_entry(QueueKindBus, QueueSourceBus, 0, 0);
    expected["ERRLOG_DATA1"]  = bus_addr[31:0];
    dont_care["JOB_CYCLES"]   = 1;
    dont_care["BUSY_CYCLES"]  = 1;
    queue_sweep("after a clean job, a bus error and a RAM fault", offsets, expected, dont_care);

    // and a reset brings every one back
    env.reset(4);
    env.regs.idle();
    env.cycles(4);
    dont_care.delete();
    foreach (spec[i]) expected[spec[i].name] = spec[i].reset;
    queue_sweep("after a second reset", offsets, expected, dont_care);
  endtask
