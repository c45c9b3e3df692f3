// ---------------------------------------------------------------------------
// sk_tests_one.svh : one layer sized from plusargs
// ---------------------------------------------------------------------------
typedef class sk_tests;

class sk_tests_one;

  // -------------------------------------------------------------------------
  // one_layer
  // -------------------------------------------------------------------------
  // Runs one packed layer, checks it against the model and prints its cycle
  // counts. +H +W +C +K +PAD size a 3x3 layer, and +OP=2 makes it a 1x1 layer
  // (+OP overrides +PAD). +RLAT and +WLAT set the memory
  // latencies, +BP=1 adds backpressure and +EXTREME=1 sets every input and
  // weight to -128, which drives interior accumulations to their largest
  // magnitude. The bias then cancels the interior sum with a unit multiplier
  // and no shift, so an interior output is 0 only when the whole 32-bit sum
  // is exact.
  static task one_layer(sk_tests tests);
    sk_env           env = tests.env;
    sk_layer         layer = new("one");
    sk_layer         jobs                [$];
    int unsigned     pad = 1;
    int unsigned     op;
    int unsigned     taps;
    int unsigned     tile_side;
    int unsigned     backpressure = 0;
    int unsigned     extreme = 0;
    int unsigned     job_cycles;
    int unsigned     busy_cycles;
    longint unsigned ideal;

    if (env.sparse) begin
      sk_report::fail("one_layer needs the dense build");
      return;
    end

    layer.h = 14;
    layer.w = 14;
    layer.c = 64;
    layer.k = 64;
    env.mem.read_latency  = 40;
    env.mem.write_latency = 40;
    void'($value$plusargs("H=%d", layer.h));
    void'($value$plusargs("W=%d", layer.w));
    void'($value$plusargs("C=%d", layer.c));
    void'($value$plusargs("K=%d", layer.k));
    void'($value$plusargs("PAD=%d", pad));
    op = (pad != 0) ? 1 : 0;
    void'($value$plusargs("OP=%d", op));
    void'($value$plusargs("RLAT=%d", env.mem.read_latency));
    void'($value$plusargs("WLAT=%d", env.mem.write_latency));
    void'($value$plusargs("BP=%d", backpressure));
    void'($value$plusargs("EXTREME=%d", extreme));
    if (backpressure != 0) env.mem.set_backpressure(50, 95);

    layer.op            = 2'(op);
    layer.relu          = 1'($urandom_range(0, 1));
    layer.irq_on_done   = 1;
    layer.in_pix_slack  = 0;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 0;
    layer.out_row_slack = 0;
    layer.build();
    taps = (op == 2) ? 1 : 9;
    tile_side = (op == 2) ? 4 : 2;
    if (extreme != 0) begin
      int unsigned block_bytes = (op == 2) ? sk_reg::dense1_block_bytes
                                           : sk_reg::dense3_block_bytes;
      foreach (layer.in_t[i]) layer.in_t[i] = 8'h80;
      for (int unsigned kk = 0; kk < layer.k; kk++) begin
        for (int unsigned cc = 0; cc < layer.c; cc++) begin
          int unsigned base = ((kk / 8) * layer.cb_count + cc / 8) * block_bytes
                            + (cc % 8) * 8 * taps + (kk % 8) * taps;
          for (int unsigned tap = 0; tap < taps; tap++) layer.wt[base+tap] = 8'h80;
        end
      end
      for (int unsigned kk = 0; kk < layer.k; kk++) begin
        int bias = -int'(layer.c * taps * 16384);
        for (int b = 0; b < 4; b++) begin
          layer.par[kk*sk_reg::param_bytes+b]   = 8'(bias >> (8 * b));
          layer.par[kk*sk_reg::param_bytes+4+b] = (b == 0) ? 8'd1 : 8'd0;
        end
        layer.par[kk*sk_reg::param_bytes+8] = 8'd0;
      end
    end
    env.load(layer);
    sk_report::note(layer.describe());
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    jobs.push_back(layer);
    tests.run_jobs(jobs, 2);

    // busy cycles of a layer without partial sub-blocks
    ideal = ((longint'(layer.ho) + tile_side - 1) / tile_side)
          * ((longint'(layer.wo) + tile_side - 1) / tile_side)
          * longint'(layer.kb_count) * longint'(layer.cb_count);
    env.read(sk_reg::job_cycles, job_cycles);
    env.read(sk_reg::busy_cycles, busy_cycles);
    $display("MEASURE one_layer %0dx%0dx%0d to %0d op %0d, latency %0d/%0d: job cycles %0d, busy cycles %0d, ideal %0d",
             layer.h, layer.w, layer.c, layer.k, op, env.mem.read_latency,
             env.mem.write_latency, job_cycles, busy_cycles, ideal);
    $display("MEASURE one_layer utilization %0.1f%% (busy over job cycles)",
             (job_cycles == 0) ? 0.0 : 100.0 * busy_cycles / job_cycles);
    sk_report::check(job_cycles != 0, "JOB_CYCLES is zero");
  endtask

endclass
