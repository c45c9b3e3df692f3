// ---------------------------------------------------------------------------
// sk_tests_layers.svh : deep-layer, dimension-limit and rate tests
// ---------------------------------------------------------------------------
typedef class sk_tests;

class sk_tests_layers;
  sk_tests host;
  sk_env   env;

  function new(sk_tests tests);
    host = tests;
    env  = tests.env;
  endfunction

  static task dispatch(sk_tests tests, string name, output bit found);
    sk_tests_layers layer_tests = new(tests);
    layer_tests.run(name, found);
  endtask

  task run(string name, output bit found);
    found = 1'b1;
    case (name)
      "deep_channels": deep_channels();
      "region_bounds": region_bounds();
      "deep_extremes": deep_extremes();
      "dim_limits":    dim_limits();
      "thin_layers":   thin_layers();
      "wide_random":   wide_random();
      "rate_c256":     rate(28, 256, 256);
      "rate_c512":     rate(14, 512, 512);
      "rate_c2048":    rate(14, 2048, 64);
      default:         found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Layers and jobs
  // -------------------------------------------------------------------------
  // slack: 0 packed, 1 random pixel and row slack
  function sk_layer shaped(string name, int unsigned op, int unsigned h, int unsigned w,
                           int unsigned c, int unsigned k, int unsigned slack);
    sk_layer layer = new(name);
    layer.op            = 2'(op);
    layer.h             = h;
    layer.w             = w;
    layer.c             = c;
    layer.k             = k;
    layer.relu          = 1'($urandom_range(0, 1));
    layer.irq_on_done   = 1'b0;
    layer.in_pix_slack  = 0;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 0;
    layer.out_row_slack = 0;
    if (slack != 0) begin
      layer.in_pix_slack  = $urandom_range(0, 1) ? $urandom_range(1, 40) : 0;
      layer.in_row_slack  = $urandom_range(0, 100);
      layer.out_pix_slack = $urandom_range(0, 1) ? $urandom_range(1, 40) : 0;
      layer.out_row_slack = $urandom_range(0, 100);
    end
    layer.build();
    return layer;
  endfunction

  // Layer with one more tile column and row than its region shape holds, so
  // the edge regions and their last sub-blocks are partial. Odd output sizes
  // also leave the edge tiles partial.
  function sk_layer past_region(string name, int unsigned op, int unsigned c, int unsigned k);
    int unsigned columns;
    int unsigned rows;
    int unsigned h;
    int unsigned w;

    sk_layer::region_shape((c + 7) / 8, columns, rows);
    w = 2 * (columns + 1) - 1 + ((op == 0) ? 2 : 0);
    h = 2 * (rows + 1) - 1 + ((op == 0) ? 2 : 0);
    return shaped(name, op, h, w, c, k, 1);
  endfunction

  function longint unsigned ideal_busy(sk_layer layer);
    return ((longint'(layer.ho) + 1) / 2) * ((longint'(layer.wo) + 1) / 2)
         * longint'(layer.kb_count) * longint'(layer.cb_count);
  endfunction

  // Cycle bound of one job: the estimate at a ready rate of one in four plus
  // the descriptor and pipeline
  function longint unsigned bound(sk_layer layer);
    return 4 * layer.cycles_estimate() + 100_000;
  endfunction

  task memory_random();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 95);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
  endtask

  // Runs one job through the ring and checks its status, its output bytes,
  // each written once, and its busy cycles. A failed job is restarted past,
  // so that the jobs after it still run; job_cycles is 0 then.
  task run_one(sk_layer layer, output int unsigned job_cycles);
    longint unsigned begun = env.sys.cycle;
    int unsigned     status;
    int unsigned     busy_cycles;
    longint unsigned ideal = ideal_busy(layer);
    bit              reached;

    job_cycles = 0;
    env.ring_push(layer);
    env.wait_head(env.ring_tail, bound(layer), reached);
    if (!reached) return;

    env.read(sk_reg::status, status);
    if (sk_reg::result_of(status) != sk_reg::result_ok) begin
      sk_report::fail($sformatf("%s: STATUS 0x%08h, expected result OK", layer.describe(), status));
      env.restart_halted(layer);
      return;
    end
    env.check_job(layer);

    env.read(sk_reg::job_cycles, job_cycles);
    env.read(sk_reg::busy_cycles, busy_cycles);
    sk_report::check(
        64'(busy_cycles) == ideal, $sformatf(
        "%s: BUSY_CYCLES %0d, expected tiles x KB x CB = %0d", layer.name, busy_cycles, ideal));
    sk_report::note($sformatf(
                    "%s ended: %0d job cycles, %0d busy, estimate %0d, %0d testbench cycles",
                    layer.name,
                    job_cycles,
                    busy_cycles,
                    layer.cycles_estimate(),
                    env.sys.cycle - begun
                    ));
  endtask

  task run_list(sk_layer jobs[$]);
    int unsigned job_cycles;

    env.ring_setup(4);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);
    foreach (jobs[i]) begin
      env.load(jobs[i]);
      sk_report::note(jobs[i].describe());
      run_one(jobs[i], job_cycles);
    end
  endtask

  // -------------------------------------------------------------------------
  // deep_channels
  // -------------------------------------------------------------------------
  // C of 513, 520 and 2,048, each past its region shape, pad 0 and 1
  task deep_channels();
    int unsigned channels[3] = '{513, 520, 2048};
    int unsigned outputs [3] = '{19, 11, 13};
    sk_layer     jobs    [$];

    memory_random();
    foreach (channels[i]) begin
      for (int op = 0; op < 2; op++) begin
        jobs.push_back(past_region(
                       $sformatf("deep_c%0d_pad%0d", channels[i], op), op, channels[i], outputs[i]
                       ));
      end
    end
    run_list(jobs);
  endtask

  // -------------------------------------------------------------------------
  // region_bounds
  // -------------------------------------------------------------------------
  // The last C of every region shape and the first C of the next, taken from
  // the bank rule, each past its own region shape, pad 0 and 1
  task region_bounds();
    int unsigned shapes[4] [2] = '{'{8, 8}, '{8, 4}, '{4, 4}, '{4, 2}};
    sk_layer     jobs  [$];

    memory_random();
    foreach (shapes[i]) begin
      int unsigned last = 8 * sk_layer::region_cb_limit(shapes[i][0], shapes[i][1]);
      int unsigned around[2] = '{last, last + 1};
      foreach (around[j]) begin
        for (int op = 0; op < 2; op++) begin
          jobs.push_back(
              past_region(
              $sformatf("bound_c%0d_pad%0d", around[j], op), op, around[j], (j == 0) ? 13 : 21));
        end
      end
    end
    run_list(jobs);
  endtask

  // -------------------------------------------------------------------------
  // deep_extremes
  // -------------------------------------------------------------------------
  // C = 2,048 with every input -128. Output channels cycle through four
  // weight sets: all -128 (the largest accumulation, 2,048 x 9 x 16,384),
  // all 127 (the most negative), all -128 again and random extremes. The
  // parameters centre the first three on the sum of 9 taps (interior), 9
  // taps and then 6 or 4 taps (edge and corner of a pad 1 layer), with
  // multiplier 1 and shift 0, so that an accumulation off by less than 128
  // shows in the int8 output. The fourth set shifts by 24 to show the top
  // bits.
  function void extreme_payload(sk_layer layer);
    int unsigned stride = sk_reg::param_bytes;
    longint unit = longint'(layer.c) * 16_384;
    longint centre[4] = '{9 * unit, 9 * unit * 127 / 128, 6 * unit, 4 * unit};

    foreach (layer.in_t[i]) layer.in_t[i] = 8'h80;
    for (int unsigned kk = 0; kk < layer.k; kk++) begin
      for (int unsigned cc = 0; cc < layer.c; cc++) begin
        int unsigned base = ((kk / 8) * layer.cb_count + cc / 8) * sk_reg::dense3_block_bytes
                          + (cc % 8) * 72 + (kk % 8) * 9;
        for (int unsigned tap = 0; tap < 9; tap++) begin
          case (kk % 4)
            0, 2:    layer.wt[base+tap] = 8'h80;
            1:       layer.wt[base+tap] = 8'h7f;
            default: layer.wt[base+tap] = $urandom_range(0, 1) ? 8'h80 : 8'h7f;
          endcase
        end
      end
    end

    for (int unsigned kk = 0; kk < layer.k; kk++) begin
      int bias;
      int shift;
      case (kk % 4)
        0:       bias = int'(-centre[0]) + $urandom_range(0, 100);
        1:       bias = int'(centre[1]) - $urandom_range(0, 100);
        2:       bias = int'(-centre[(kk%8==2)?2 : 3]) + $urandom_range(0, 100);
        default: bias = 0;
      endcase
      shift = (kk % 4 == 3) ? 24 : 0;
      for (int b = 0; b < 4; b++) begin
        layer.par[kk*stride+b]   = 8'(bias >> (8 * b));
        layer.par[kk*stride+4+b] = (b == 0) ? 8'd1 : 8'd0;
      end
      layer.par[kk*stride+8] = 8'(shift);
    end
  endfunction

  task deep_extremes();
    sk_layer jobs[$];

    memory_random();
    jobs.push_back(shaped("extreme_pad0", 0, 6, 7, 2048, 11, 1));
    jobs.push_back(shaped("extreme_pad1", 1, 5, 6, 2048, 11, 1));
    foreach (jobs[i]) begin
      jobs[i].relu = 1'b0;
      extreme_payload(jobs[i]);
    end
    run_list(jobs);
  endtask

  // -------------------------------------------------------------------------
  // dim_limits and thin_layers
  // -------------------------------------------------------------------------
  task dim_limits();
    sk_layer jobs[$];

    memory_random();
    jobs.push_back(shaped("wide_pad1", 1, 2, 4096, 5, 9, 1));
    jobs.push_back(shaped("wide_pad0", 0, 3, 4096, 12, 3, 0));
    jobs.push_back(shaped("tall_pad1", 1, 4096, 3, 9, 5, 1));
    jobs.push_back(shaped("tall_pad0", 0, 4096, 4, 3, 10, 0));
    jobs.push_back(shaped("outputs_pad1", 1, 5, 6, 3, 4096, 1));
    jobs.push_back(shaped("outputs_pad0", 0, 4, 3, 1, 4096, 0));
    run_list(jobs);
  endtask

  // H or W of 1 and 2 with pad 1 across region shapes, and C = 1
  task thin_layers();
    int unsigned shapes[14][5] = '{
        '{1, 1, 37, 21, 13},
        '{1, 2, 29, 300, 7},
        '{1, 45, 1, 70, 17},
        '{1, 23, 2, 500, 12},
        '{1, 1, 2, 9, 3},
        '{1, 2, 1, 40, 9},
        '{1, 2, 2, 1, 1},
        '{1, 1, 1, 330, 5},
        '{1, 2, 19, 1000, 6},
        '{1, 1, 11, 2048, 3},
        '{0, 9, 10, 1, 17},
        '{1, 13, 7, 1, 3},
        '{0, 3, 41, 1, 70},
        '{1, 1, 300, 1, 8}
    };
    sk_layer jobs[$];

    memory_random();
    foreach (shapes[i]) begin
      jobs.push_back(shaped(
                     $sformatf(
                         "thin%0d", i
                     ),
                     shapes[i][0],
                     shapes[i][1],
                     shapes[i][2],
                     shapes[i][3],
                     shapes[i][4],
                     i % 2
                     ));
    end
    run_list(jobs);
  endtask

  // -------------------------------------------------------------------------
  // wide_random
  // -------------------------------------------------------------------------
  // Rings of layers drawn across the whole legal space. +C_MAX narrows C.
  task wide_random();
    sk_layer     jobs                           [$];
    int unsigned count = 12;
    int unsigned channel_max = 2048;
    int unsigned entries = $urandom_range(2, 6);

    void'($value$plusargs("JOBS=%d", count));
    void'($value$plusargs("C_MAX=%d", channel_max));
    memory_random();
    env.regs.max_ready_delay = $urandom_range(0, 2);
    sk_report::note($sformatf("ring of %0d entries, %0d jobs", entries, count));

    for (int i = 0; i < count; i++) begin
      sk_layer layer = new($sformatf("wide%0d", i));
      layer.wide       = 1'b1;
      layer.max_cycles = 50_000;
      layer.h_max      = 300;
      layer.w_max      = 300;
      layer.c_max      = channel_max;
      layer.k_max      = 4096;
      if (!layer.randomize_job()) begin
        sk_report::fail("wide_random: layer randomization failed");
        return;
      end
      env.load(layer);
      sk_report::note($sformatf("%s, estimate %0d cycles", layer.describe(), layer.cycles_estimate()
                      ));
      jobs.push_back(layer);
    end
    host.run_jobs(jobs, entries);
  endtask

  // -------------------------------------------------------------------------
  // Rate
  // -------------------------------------------------------------------------
  // One packed layer, pad 1, at the dense target's memory latency and with a
  // memory that never stalls. The requirements set no utilization target for
  // these layers, so the figures are printed and not checked.
  task rate(int unsigned size, int unsigned c, int unsigned k);
    string           name = $sformatf("rate_%0dx%0dx%0d_to_%0d", size, size, c, k);
    sk_layer         layer;
    longint unsigned ideal;
    int unsigned     job_cycles;
    real             utilization;

    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    layer                 = shaped(name, 1, size, size, c, k, 0);
    ideal                 = ideal_busy(layer);
    env.ring_setup(2);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run);
    env.load(layer);
    sk_report::note(layer.describe());
    run_one(layer, job_cycles);
    if (job_cycles == 0) begin
      $display("MEASURE %s not measured, the job did not end OK", name);
      return;
    end

    utilization = 100.0 * real'(ideal) / real'(job_cycles);
    $display("MEASURE %s memory read latency %0d cycles, write latency %0d cycles", name,
             env.mem.read_latency, env.mem.write_latency);
    $display("MEASURE %s job cycles %0d, ideal busy cycles %0d", name, job_cycles, ideal);
    $display("MEASURE %s utilization %0.1f%%", name, utilization);
  endtask
endclass
