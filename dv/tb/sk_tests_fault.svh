// ---------------------------------------------------------------------------
// sk_tests_fault.svh : fault, error and stop tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests.

  task fault_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "bus_errors":        bus_errors();
      "timeouts":          timeouts();
      "abort_reads":       abort_reads();
      "fault_last_tile":   fault_last_tile();
      "ram_double_errors": ram_double_errors();
      "edge_shapes":       edge_shapes();
      "no_hang":           no_hang();
      default:             found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // State of the fault tests
  // -------------------------------------------------------------------------
  typedef struct {
    int unsigned ntiles;
    int unsigned ty[8];
    int unsigned tx[8];
    int unsigned kb0;
    int unsigned nkb;
  } sk_pass_t;

  sk_fault               fault;
  bit                    fault_ready;

  int unsigned           res_slverr;
  int unsigned           res_decerr;
  int unsigned           res_timeout;
  int unsigned           res_aborted;
  int unsigned           res_fault;
  int unsigned           status_bus_busy;
  int unsigned           log_count_mask;
  int unsigned           log_overflow;
  int unsigned           suspect_valid;

  // bus monitor
  longint unsigned       bus_last_activity;
  longint unsigned       bus_first_error;
  bit                    bus_error_seen;
  bit              [1:0] bus_first_resp;
  int unsigned           bus_error_beats;

  // job end
  longint unsigned       job_begun;
  longint unsigned       job_end_cycle;
  int unsigned           end_reads;
  int unsigned           end_writes;

  // deposit outcome
  bit                    flip_done;
  int                    flip_outcome;
  int unsigned           flip_writes;

  // abort issued by a side process
  bit                    abort_busy;
  bit                    abort_sent;
  longint unsigned       abort_cycle;

  task fault_setup();
    if (fault_ready) return;
    fault_ready     = 1;
    fault           = new(env.sys);
    res_slverr      = sk_reg::get("SK_RESULT_BUS_SLVERR");
    res_decerr      = sk_reg::get("SK_RESULT_BUS_DECERR");
    res_timeout     = sk_reg::get("SK_RESULT_TIMEOUT");
    res_aborted     = sk_reg::get("SK_RESULT_ABORTED");
    res_fault       = sk_reg::get("SK_RESULT_FAULT");
    status_bus_busy = sk_reg::get("SK_STATUS_BUS_BUSY");
    log_count_mask  = sk_reg::get("SK_ERRLOG_COUNT_MASK");
    log_overflow    = sk_reg::get("SK_ERRLOG_OVERFLOW");
    suspect_valid   = sk_reg::get("SK_SUSPECT_VALID");
    fork
      bus_monitor();
    join_none
    env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
    env.ring_setup(4);
  endtask

  // Last cycle with any AXI4 handshake, beat or response, and the first
  // error response since bus_clear
  task bus_monitor();
    virtual sk_axi_if bus = env.mem.vif;
    forever begin
      @(posedge bus.clk);
      if (bus.rst_n !== 1'b1) continue;
      if ((bus.arvalid && bus.arready) || (bus.awvalid && bus.awready) || (bus.wvalid && bus.wready)
          || (bus.rvalid && bus.rready) || (bus.bvalid && bus.bready))
        bus_last_activity = env.sys.cycle;
      if (bus.rvalid && bus.rready && bus.rresp != 2'b00) note_bus_error(bus.rresp);
      if (bus.bvalid && bus.bready && bus.bresp != 2'b00) note_bus_error(bus.bresp);
    end
  endtask

  function void note_bus_error(bit [1:0] resp);
    if (!bus_error_seen) begin
      bus_error_seen  = 1;
      bus_first_error = env.sys.cycle;
      bus_first_resp  = resp;
    end
    bus_error_beats++;
  endfunction

  function void bus_clear();
    bus_error_seen    = 0;
    bus_error_beats   = 0;
    bus_last_activity = env.sys.cycle;
  endfunction

  function string result_name(int unsigned code);
    if (code == sk_reg::result_ok) return "OK";
    if (code == res_slverr) return "BUS_SLVERR";
    if (code == res_decerr) return "BUS_DECERR";
    if (code == res_timeout) return "TIMEOUT";
    if (code == res_aborted) return "ABORTED";
    if (code == res_fault) return "FAULT";
    return $sformatf("0x%02h", code);
  endfunction

  // -------------------------------------------------------------------------
  // Pass geometry
  // -------------------------------------------------------------------------
  // Region shape from CB, k-group size and the pass order (region in
  // Z-Morton order, k-group, sub-block of up to 8 tiles in Z-Morton order)
  static function int unsigned morton_x(int unsigned index);
    int unsigned value = 0;
    for (int b = 0; b < 16; b++) value |= ((index >> (2 * b)) & 1) << b;
    return value;
  endfunction

  static function int unsigned morton_y(int unsigned index);
    int unsigned value = 0;
    for (int b = 0; b < 16; b++) value |= ((index >> (2 * b + 1)) & 1) << b;
    return value;
  endfunction

  static function void region_shape(int unsigned cb, output int unsigned width,
                                    output int unsigned height, output int unsigned bank_cols);
    if (cb <= 40) begin
      width = 8;
      height = 8;
      bank_cols = 5;
    end else if (cb <= 68) begin
      width = 8;
      height = 4;
      bank_cols = 5;
    end else if (cb <= 113) begin
      width = 4;
      height = 4;
      bank_cols = 3;
    end else if (cb <= 170) begin
      width = 4;
      height = 2;
      bank_cols = 3;
    end else begin
      width = 2;
      height = 2;
      bank_cols = 2;
    end
  endfunction

  // 1x1 regions hold 4x4-pixel tiles with no halo, so the same bank rule
  // gives other CB limits
  static function void region_shape_conv1(int unsigned cb, output int unsigned width,
                                          output int unsigned height,
                                          output int unsigned bank_cols);
    if (cb <= 16) begin
      width  = 8;
      height = 8;
    end else if (cb <= 32) begin
      width  = 8;
      height = 4;
    end else if (cb <= 64) begin
      width  = 4;
      height = 4;
    end else if (cb <= 128) begin
      width  = 4;
      height = 2;
    end else begin
      width  = 2;
      height = 2;
    end
    bank_cols = width;
  endfunction

  static function void layer_region(sk_layer layer, output int unsigned width,
                                    output int unsigned height, output int unsigned bank_cols);
    if (layer.op == 2) region_shape_conv1(layer.cb_count, width, height, bank_cols);
    else region_shape(layer.cb_count, width, height, bank_cols);
  endfunction

  // Output pixels along each side of a tile
  static function int unsigned tile_pixels(sk_layer layer);
    return (layer.op == 2) ? 4 : 2;
  endfunction

  static function int unsigned group_kbs(int unsigned cb);
    int unsigned count = 64 / cb;
    if (count > 8) count = 8;
    if (count < 1) count = 1;
    return count;
  endfunction

  function void layer_passes(sk_layer layer, output sk_pass_t passes[$]);
    int unsigned side = tile_pixels(layer);
    int unsigned ty_count = (layer.ho + side - 1) / side;
    int unsigned tx_count = (layer.wo + side - 1) / side;
    int unsigned nkb = group_kbs(layer.cb_count);
    int unsigned width;
    int unsigned height;
    int unsigned bank_cols;
    int unsigned rx_count;
    int unsigned ry_count;
    int unsigned visited = 0;
    int unsigned tile_y[$];
    int unsigned tile_x[$];

    layer_region(layer, width, height, bank_cols);
    rx_count = (tx_count + width - 1) / width;
    ry_count = (ty_count + height - 1) / height;
    passes.delete();

    for (int unsigned m = 0; visited < rx_count * ry_count; m++) begin
      int unsigned rx = morton_x(m);
      int unsigned ry = morton_y(m);
      if (rx >= rx_count || ry >= ry_count) continue;
      visited++;

      // tiles of the clipped region
      tile_y.delete();
      tile_x.delete();
      for (int unsigned place = 0; place < 64; place++) begin
        int unsigned ty = ry * height + morton_y(place);
        int unsigned tx = rx * width + morton_x(place);
        if (morton_x(place) >= width || morton_y(place) >= height) continue;
        if (ty >= ty_count || tx >= tx_count) continue;
        tile_y.push_back(ty);
        tile_x.push_back(tx);
      end

      // k-groups, then sub-blocks
      for (int unsigned kb0 = 0; kb0 < layer.kb_count; kb0 += nkb) begin
        for (int unsigned first = 0; first < tile_y.size(); first += 8) begin
          sk_pass_t pass;
          pass.ntiles = (tile_y.size() - first < 8) ? tile_y.size() - first : 8;
          for (int unsigned slot = 0; slot < 8; slot++) begin
            pass.ty[slot] = (slot < pass.ntiles) ? tile_y[first+slot] : 0;
            pass.tx[slot] = (slot < pass.ntiles) ? tile_x[first+slot] : 0;
          end
          pass.kb0 = kb0;
          pass.nkb = (layer.kb_count - kb0 < nkb) ? layer.kb_count - kb0 : nkb;
          passes.push_back(pass);
        end
      end
    end
  endfunction

  // Passes that hold the given slot and kb within their k-group
  static function int unsigned passes_with(sk_pass_t passes[$], int unsigned slot,
                                           int unsigned kb_local);
    int unsigned count = 0;
    foreach (passes[p]) if (passes[p].ntiles > slot && passes[p].nkb > kb_local) count++;
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Layers and bounds
  // -------------------------------------------------------------------------
  // slack: 0 packed, 1 random, 2 pixel strides above C and K
  function sk_layer make_layer(string name, int unsigned op, int unsigned h, int unsigned w,
                               int unsigned c, int unsigned k, int unsigned slack);
    sk_layer layer = new(name);
    layer.op            = 2'(op);
    layer.h             = h;
    layer.w             = w;
    layer.c             = c;
    layer.k             = k;
    layer.relu          = 1'($urandom_range(0, 1));
    layer.irq_on_done   = 1;
    layer.in_pix_slack  = 0;
    layer.in_row_slack  = 0;
    layer.out_pix_slack = 0;
    layer.out_row_slack = 0;
    if (slack == 1) begin
      layer.in_pix_slack  = $urandom_range(0, 1) ? $urandom_range(1, 24) : 0;
      layer.in_row_slack  = $urandom_range(0, 100);
      layer.out_pix_slack = $urandom_range(0, 1) ? $urandom_range(1, 24) : 0;
      layer.out_row_slack = $urandom_range(0, 100);
    end else if (slack == 2) begin
      layer.in_pix_slack  = $urandom_range(1, 40);
      layer.in_row_slack  = $urandom_range(0, 100);
      layer.out_pix_slack = $urandom_range(1, 40);
      layer.out_row_slack = $urandom_range(0, 100);
    end
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  function sk_layer random_layer(string name, int unsigned size_max, int unsigned channel_max);
    sk_layer layer = new(name);
    layer.h_max = size_max;
    layer.w_max = size_max;
    layer.c_max = channel_max;
    layer.k_max = channel_max;
    if (!layer.randomize_job()) begin
      sk_report::fail($sformatf("%s: layer randomization failed", name));
      return null;
    end
    layer.irq_on_done = 1;
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  // Stop bound: the answer time of 16 reads and 8 writes plus the write-out
  // of two committed passes, at the memory's latency and ready rates, with
  // one piece per output pixel and 500 cycles for the pipeline
  function longint unsigned stop_bound();
    sk_axi_mem mem = env.mem;
    longint unsigned ar = (mem.arready_pct == 0) ? 1 : mem.arready_pct;
    longint unsigned r = (mem.rvalid_pct == 0) ? 1 : mem.rvalid_pct;
    longint unsigned aw = (mem.awready_pct == 0) ? 1 : mem.awready_pct;
    longint unsigned wr = (mem.wready_pct == 0) ? 1 : mem.wready_pct;
    longint unsigned b = (mem.bvalid_pct == 0) ? 1 : mem.bvalid_pct;
    longint unsigned reads = mem.read_latency + 16 * 16 * 100 / r + 16 * 100 / ar;
    longint unsigned writes = mem.write_latency + 8 * 16 * 100 / wr + 8 * 100 / aw + 8 * 100 / b;
    longint unsigned passes = 2 * 32 * 3 * 100 / wr + 64 * 100 / aw + 64 * 100 / b
                            + 8 * (longint'(mem.write_latency) + 16);
    return reads + writes + passes + 500;
  endfunction

  // -------------------------------------------------------------------------
  // Job steps
  // -------------------------------------------------------------------------
  // Pushes one job and clears HALTED so that the queue takes it
  task start_job(sk_layer layer);
    env.mem.clear_log();
    bus_clear();
    job_begun = env.sys.cycle;
    env.ring_push(layer);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
  endtask

  // Every job has IRQ_ON_DONE and both causes enabled, so irq marks its end
  task wait_end(string what, longint unsigned limit, output bit ended);
    longint unsigned begun = env.sys.cycle;
    ended = 0;
    while (env.sys.cycle - begun < limit) begin
      if (env.sys.irq) begin
        ended         = 1;
        job_end_cycle = env.sys.cycle;
        end_reads     = env.mem.outstanding_reads();
        end_writes    = env.mem.outstanding_writes();
        return;
      end
      env.cycles(1);
    end
    sk_report::fail($sformatf("%s: no interrupt within %0d cycles", what, limit));
  endtask

  task check_end(string what, int unsigned result, bit bus_busy, int unsigned count_before);
    int unsigned value;
    bit failed = result != sk_reg::result_ok;
    int unsigned expected = (result << sk_reg::status_result_shift)
                          | (failed ? sk_reg::status_halted : 0) | (bus_busy ? status_bus_busy : 0);

    env.read(sk_reg::status, value);
    sk_report::check(value == expected, $sformatf(
                     "%s: STATUS 0x%08h (%s), expected 0x%08h (%s)",
                     what,
                     value,
                     result_name(
                         sk_reg::result_of(value)
                     ),
                     expected,
                     result_name(
                         result
                     )
                     ));
    env.expect_reg(sk_reg::irq_status, failed ? sk_reg::irq_error : sk_reg::irq_done, $sformatf(
                   "%s: IRQ_STATUS", what));
    sk_report::check(env.sys.irq == 1, $sformatf("%s: irq low at the end of the job", what));
    env.expect_reg(sk_reg::job_count, count_before + 1, $sformatf("%s: JOB_COUNT", what));
  endtask

  task read_log(output int unsigned data0[$], output int unsigned data1[$], output bit overflow);
    int unsigned status;
    int unsigned value;

    data0.delete();
    data1.delete();
    env.read(sk_reg::errlog_status, status);
    overflow = (status & log_overflow) != 0;
    for (int unsigned i = 0; i < (status & log_count_mask) && i < 16; i++) begin
      env.read(sk_reg::errlog_data0, value);
      data0.push_back(value);
      env.read(sk_reg::errlog_data1, value);
      data1.push_back(value);
      env.write(sk_reg::errlog_pop, 0);
    end
    if (overflow) env.write(sk_reg::errlog_status, log_overflow);
  endtask

  static function string log_entry(int unsigned data0, int unsigned data1);
    return $sformatf(
        "source %0d kind %0d tile (y %0d, x %0d) syndrome 0x%08h",
        (data0 >> 24) & 32'h1f,
        (data0 >> 29) & 32'h7,
        (data0 >> 12) & 32'hfff,
        data0 & 32'hfff,
        data1
    );
  endfunction

  // Leaves the block ready for the next job: faults off, interrupt causes,
  // error log and correction count cleared
  task clear_job_state();
    int unsigned data0    [$];
    int unsigned data1    [$];
    bit          overflow;

    env.mem.clear_faults();
    env.write(sk_reg::irq_status, sk_reg::irq_done | sk_reg::irq_error);
    read_log(data0, data1, overflow);
    env.write(sk_reg::corr_count, 0);
  endtask

  // Address of the first burst of the job answered with an error
  function bit first_error_burst(bit on_write, output bit [39:0] addr, output int unsigned count);
    bit found = 0;
    count = 0;
    addr  = 0;
    if (on_write) begin
      foreach (env.mem.aw_log[i]) begin
        if (env.mem.aw_log[i].resp != 2'b00) begin
          if (!found) addr = env.mem.aw_log[i].addr;
          found = 1;
          count++;
        end
      end
    end else begin
      foreach (env.mem.ar_log[i]) begin
        if (env.mem.ar_log[i].resp != 2'b00) begin
          if (!found) addr = env.mem.ar_log[i].addr;
          found = 1;
          count++;
        end
      end
    end
    return found;
  endfunction

  task check_err_addr(string what, bit [39:0] expected);
    env.expect_reg(sk_reg::err_addr_lo, expected[31:0], $sformatf("%s: ERR_ADDR_LO", what));
    env.expect_reg(sk_reg::err_addr_hi, 32'(expected[39:32]), $sformatf("%s: ERR_ADDR_HI", what));
  endtask

  // -------------------------------------------------------------------------
  // Output checks
  // -------------------------------------------------------------------------
  function bit run_model(sk_layer layer);
    int status;
    if (layer.in_t.size() > ModelTensorBytes || layer.wt.size() > ModelWeightBytes
        || layer.par.size() > ModelParamBytes || layer.ho * layer.wo * layer.k > ModelTensorBytes)
    begin
      sk_report::fail($sformatf("%s: operands exceed the model buffers", layer.name));
      return 0;
    end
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
      sk_report::fail($sformatf("%s: reference model returned %0d", layer.name, status));
      return 0;
    end
    return 1;
  endfunction

  // Outputs of a job that did not complete: every byte written holds the
  // model's value and was written once. With whole_passes, every pass is
  // written entirely or not at all and the written passes are the first ones
  // in loop order, because passes commit in order and a committed pass always
  // finishes its writes. Bytes of a write burst answered with an error count
  // as written. A failed_pass of 0 or more must have written nothing.
  function void check_partial(sk_layer layer, bit whole_passes, int failed_pass, string what,
                              output int unsigned full_passes);
    sk_pass_t           passes     [ $];
    int                 pass_of    [];
    int unsigned        total      [];
    int unsigned        written    [];
    int unsigned        covered    [];
    bit          [39:0] error_lo   [ $];
    bit          [40:0] error_hi   [ $];
    int unsigned        side;
    int unsigned        tx_count;
    int unsigned        ty_count;
    int unsigned        nkb;
    int unsigned        kg_count;
    int unsigned        mismatches;
    int unsigned        repeats;
    int unsigned        partial;
    int unsigned        late;
    int unsigned        bytes;
    bit                 gap;

    side        = tile_pixels(layer);
    tx_count    = (layer.wo + side - 1) / side;
    ty_count    = (layer.ho + side - 1) / side;
    nkb         = group_kbs(layer.cb_count);
    kg_count    = (layer.kb_count + nkb - 1) / nkb;
    mismatches  = 0;
    repeats     = 0;
    partial     = 0;
    late        = 0;
    bytes       = 0;
    gap         = 0;
    full_passes = 0;
    if (!run_model(layer)) return;
    layer_passes(layer, passes);
    pass_of = new[ty_count * tx_count * kg_count];
    foreach (pass_of[i]) pass_of[i] = -1;
    foreach (passes[p]) begin
      for (int unsigned slot = 0; slot < passes[p].ntiles; slot++)
      pass_of[(passes[p].ty[slot]*tx_count+passes[p].tx[slot])*kg_count+passes[p].kb0/nkb] = p;
    end
    total   = new[passes.size()];
    written = new[passes.size()];
    covered = new[passes.size()];
    foreach (env.mem.aw_log[i]) begin
      if (env.mem.aw_log[i].resp != 2'b00) begin
        error_lo.push_back(env.mem.aw_log[i].addr);
        error_hi.push_back(
            {1'b0, env.mem.aw_log[i].addr} + 41'((longint'(env.mem.aw_log[i].len) + 1) * 32));
      end
    end

    // every output byte
    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          int unsigned        index = (y * layer.wo + x) * layer.k + kk;
          int                 p = pass_of[((y/side)*tx_count+x/side)*kg_count+(kk/8)/nkb];
          bit          [39:0] addr = pixel + 40'(kk);
          bit                 in_error = 0;

          if (p < 0) begin
            sk_report::fail($sformatf("%s: output (y %0d, x %0d) in no pass", what, y, x));
            return;
          end
          total[p]++;
          if (layer.write_count[index] > 1) repeats++;
          if (layer.write_count[index] != 0) begin
            bytes++;
            written[p]++;
            covered[p]++;
            if (env.mem.read_byte(addr) != model_out[index]) begin
              mismatches++;
              if (mismatches <= 4)
                sk_report::note($sformatf(
                                "  %s: (y %0d, x %0d, k %0d) expected %0d seen %0d",
                                what,
                                y,
                                x,
                                kk,
                                $signed(
                                    model_out[index]
                                ),
                                $signed(
                                    env.mem.read_byte(addr)
                                )
                                ));
            end
          end else begin
            foreach (error_lo[i]) begin
              if (addr >= error_lo[i] && {1'b0, addr} < error_hi[i]) in_error = 1;
            end
            if (in_error) covered[p]++;
          end
        end
      end
    end

    // passes in loop order
    foreach (passes[p]) begin
      if (covered[p] == total[p]) begin
        full_passes++;
        if (gap) late++;
      end else if (written[p] == 0 && covered[p] == 0) begin
        gap = 1;
      end else begin
        partial++;
        if (partial <= 2)
          sk_report::note($sformatf(
                          "  %s: pass %0d (tile y %0d x %0d, kb %0d) has %0d of %0d bytes",
                          what,
                          p,
                          passes[p].ty[0],
                          passes[p].tx[0],
                          passes[p].kb0,
                          covered[p],
                          total[p]
                          ));
      end
    end

    sk_report::note($sformatf(
                    "%s: %0d output bytes written, %0d of %0d passes whole",
                    what,
                    bytes,
                    full_passes,
                    passes.size()
                    ));
    sk_report::check(mismatches == 0, $sformatf(
                     "%s: %0d written output bytes differ from the model", what, mismatches));
    sk_report::check(repeats == 0, $sformatf(
                     "%s: %0d output bytes written more than once", what, repeats));
    if (whole_passes) begin
      sk_report::check(partial == 0, $sformatf(
                       "%s: %0d passes written in part after the stop", what, partial));
      sk_report::check(late == 0, $sformatf(
                       "%s: %0d passes written after an unwritten earlier pass", what, late));
    end
    if (failed_pass >= 0 && failed_pass < passes.size())
      sk_report::check(
          written[failed_pass] == 0, $sformatf(
          "%s: the failing pass %0d wrote %0d bytes", what, failed_pass, written[failed_pass]));
  endfunction

  // A small random job must pass after an error
  task clean_job(string name);
    sk_layer     layer = random_layer(name, 12, 32);
    int unsigned count_before;
    bit          ended;

    if (layer == null) return;
    env.read(sk_reg::job_count, count_before);
    start_job(layer);
    wait_end(name, job_bound(layer), ended);
    if (!ended) return;
    check_end(name, sk_reg::result_ok, 0, count_before);
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // bus_errors
  // -------------------------------------------------------------------------
  task bus_errors();
    fault_setup();
    env.mem.read_latency  = $urandom_range(16, 60);
    env.mem.write_latency = $urandom_range(16, 60);
    env.mem.set_backpressure(70, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int target = 0; target < 3; target++) begin
      bus_error_case(target, 2'b10);
      bus_error_case(target, 2'b11);
    end
    clean_job("after_bus_errors");
  endtask

  // target 0: activation read in the last region, 1: weight read of the
  // second k-group, 2: write of a pass in the middle of the layer
  task bus_error_case(int target, bit [1:0] resp);
    string              what;
    sk_layer            layer;
    sk_pass_t           passes       [$];
    bit          [39:0] lo;
    bit          [39:0] failing;
    int unsigned        error_bursts;
    int unsigned        count_before;
    int unsigned        result;
    int unsigned        full;
    int unsigned        data0        [$];
    int unsigned        data1        [$];
    bit                 overflow;
    bit                 ended;

    result = (resp == 2'b10) ? res_slverr : res_decerr;
    case (target)
      0: begin
        layer = make_layer($sformatf("act_read_%s", result_name(result)), 1, 20, 36, 16, 16, 1);
        lo = layer.in_addr + 40'(18 * layer.in_row_stride + 34 * layer.in_pix_stride);
      end
      1: begin
        layer = make_layer($sformatf("wt_read_%s", result_name(result)), 1, 12, 12, 72, 64, 1);
        lo = layer.wt_addr + 40'(7 * layer.cb_count * sk_reg::dense3_block_bytes + 100);
      end
      default: begin
        layer = make_layer($sformatf("write_%s", result_name(result)), 1, 16, 16, 16, 16, 1);
        layer_passes(layer, passes);
        lo = layer.out_addr
           + 40'(2 * passes[passes.size()/2].ty[0] * layer.out_row_stride)
           + 40'(2 * passes[passes.size()/2].tx[0] * layer.out_pix_stride)
           + 40'(8 * passes[passes.size()/2].kb0);
      end
    endcase
    what = layer.name;

    env.read(sk_reg::job_count, count_before);
    env.mem.set_error_range(lo, lo + 1, resp, target != 2, target == 2);
    start_job(layer);
    wait_end(what, job_bound(layer), ended);
    if (!ended) return;

    // status, address and log
    check_end(what, result, 0, count_before);
    if (!first_error_burst(target == 2, failing, error_bursts)) begin
      sk_report::fail($sformatf("%s: no burst touched 0x%010h", what, lo));
      return;
    end
    sk_report::note(
        $sformatf(
        "%s: %0d bursts answered with an error, the first at 0x%010h", what, error_bursts, failing
        ));
    check_err_addr(what, failing);
    read_log(data0, data1, overflow);
    if (data0.size() == 0) begin
      sk_report::fail($sformatf("%s: error log empty", what));
    end else begin
      sk_report::note($sformatf("%s: log %s", what, log_entry(data0[0], data1[0])));
      sk_report::check(data0[0] == ((32'd6 << 29) | (32'd24 << 24)) && data1[0] == failing[31:0],
                       $sformatf(
                       "%s: first log entry %s, expected source 24 kind 6 tile 0 syndrome 0x%08h",
                       what,
                       log_entry(
                           data0[0], data1[0]
                       ),
                       failing[31:0]
                       ));
    end

    // stop time and outstanding transactions
    sk_report::check(bus_error_seen && job_end_cycle - bus_first_error <= stop_bound(), $sformatf(
                     "%s: status %0d cycles after the error response, bound %0d",
                     what,
                     job_end_cycle - bus_first_error,
                     stop_bound()
                     ));
    sk_report::check(end_reads == 0 && end_writes == 0, $sformatf(
                     "%s: %0d reads and %0d writes unanswered when the status was set",
                     what,
                     end_reads,
                     end_writes
                     ));

    check_partial(layer, 1, -1, what, full);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // timeouts
  // -------------------------------------------------------------------------
  task timeouts();
    int unsigned timeout_cycles = 2000;

    fault_setup();
    env.mem.read_latency  = $urandom_range(16, 40);
    env.mem.write_latency = $urandom_range(16, 40);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    env.write(sk_reg::timeout, timeout_cycles);

    timeout_case(0, timeout_cycles);
    timeout_case(1, timeout_cycles);
    timeout_case(2, timeout_cycles);
  endtask

  // mode 0: a dropped read burst in the first fill, cleared by a reset;
  // 1: WREADY low from the start, 2: AWREADY low after the first write
  // response; both answered later
  task timeout_case(int mode, int unsigned timeout_cycles);
    string           what;
    sk_layer         layer;
    sk_layer         next;
    int unsigned     count_before;
    int unsigned     head_after;
    int unsigned     value;
    longint unsigned idle;
    longint unsigned reads_before;
    longint unsigned responses_before;
    longint unsigned begun;
    int unsigned     data0            [$];
    int unsigned     data1            [$];
    int unsigned     full;
    bit              overflow;
    bit              ended;

    case (mode)
      0: what = "dropped_read";
      1: what = "wready_low";
      default: what = "awready_low";
    endcase
    layer = make_layer(what, 1, 16, 24, 24, 24, 1);
    env.read(sk_reg::job_count, count_before);
    if (mode == 0) env.mem.drop_read = longint'(env.mem.ar_count) + 1 + $urandom_range(0, 12);
    if (mode == 1) env.mem.hold_wready_low = 1;
    responses_before = env.mem.b_count;
    start_job(layer);

    if (mode == 2) begin
      begun = env.sys.cycle;
      while (env.mem.b_count == responses_before && env.sys.cycle - begun < 100_000) env.cycles(1);
      if (env.mem.b_count == responses_before) begin
        sk_report::fail($sformatf("%s: no write response to stall after", what));
        return;
      end
      env.mem.hold_awready_low = 1;
    end

    // timeout
    wait_end(what, job_bound(layer) + timeout_cycles, ended);
    if (!ended) return;
    check_end(what, res_timeout, 1, count_before);
    idle = job_end_cycle - bus_last_activity;
    sk_report::note($sformatf(
                    "%s: status %0d cycles after the last bus activity, %0d reads and %0d writes open",
                    what,
                    idle,
                    end_reads,
                    end_writes
                    ));
    sk_report::check(
        idle + 2 >= timeout_cycles && idle <= timeout_cycles + 64, $sformatf(
        "%s: status %0d cycles after the last bus activity, TIMEOUT %0d", what, idle, timeout_cycles
        ));
    read_log(data0, data1, overflow);
    sk_report::check(data0.size() == 0, $sformatf(
                     "%s: %0d error log entries for a timeout", what, data0.size()));
    env.read(sk_reg::ring_head, head_after);
    env.write(sk_reg::irq_status, sk_reg::irq_done | sk_reg::irq_error);

    // a new job waits while BUS_BUSY is set
    next = make_layer({what, "_next"}, 1, 8, 8, 16, 16, 1);
    reads_before = env.mem.ar_count;
    env.ring_push(next);
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
    env.cycles(3 * timeout_cycles);
    env.expect_reg(sk_reg::ring_head, head_after, $sformatf("%s: RING_HEAD while BUS_BUSY", what));
    env.expect_reg(sk_reg::status, status_bus_busy | (res_timeout << sk_reg::status_result_shift),
                   $sformatf("%s: STATUS while BUS_BUSY after RESTART", what));
    sk_report::check(env.mem.ar_count == reads_before, $sformatf(
                     "%s: %0d reads issued while BUS_BUSY", what, env.mem.ar_count - reads_before));

    // answer, or reset
    if (mode == 0) begin
      env.reset(4);
      env.regs.idle();
      env.cycles(4);
      env.expect_reg(sk_reg::status, 0, $sformatf("%s: STATUS after a reset", what));
      env.mem.clear_faults();
      check_partial(layer, 0, -1, what, full);
      env.ring_setup(4);
      env.write(sk_reg::irq_enable, sk_reg::irq_done | sk_reg::irq_error);
      env.write(sk_reg::timeout, timeout_cycles);
      count_before = 0;
      start_job(next);
    end else begin
      env.mem.clear_faults();
      begun = env.sys.cycle;
      do begin
        env.cycles(8);
        env.read(sk_reg::status, value);
      end while ((value & status_bus_busy) != 0 && env.sys.cycle - begun < 20_000);
      sk_report::check(
          (value & status_bus_busy) == 0, $sformatf(
          "%s: BUS_BUSY still set %0d cycles after the memory answered", what, env.sys.cycle - begun
          ));
      check_partial(layer, 0, -1, what, full);
      count_before++;
      bus_clear();
    end

    // the waiting job runs
    wait_end({what, "_next"}, job_bound(next), ended);
    if (!ended) return;
    check_end({what, "_next"}, sk_reg::result_ok, 0, count_before);
    env.check_job(next);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // abort_reads
  // -------------------------------------------------------------------------
  task abort_reads();
    fault_setup();
    env.mem.read_latency  = $urandom_range(60, 120);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(70, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    abort_case(0);
    abort_case(1);
    clean_job("after_abort");
  endtask

  task abort_case(bit mid_layer);
    string           what;
    sk_layer         layer;
    int unsigned     count_before;
    int unsigned     in_flight;
    int unsigned     full;
    longint unsigned reads_before;
    longint unsigned responses_before;
    longint unsigned beats_at_abort;
    longint unsigned begun;
    longint unsigned limit;
    bit              ready;
    bit              ended;

    if (mid_layer) begin
      what  = "abort_mid_layer";
      layer = make_layer(what, 1, 34, 34, 16, 16, 1);
    end else begin
      what  = "abort_first_fill";
      layer = make_layer(what, 1, 20, 20, 16, 16, 1);
    end
    limit = job_bound(layer);
    ready = 0;
    env.read(sk_reg::job_count, count_before);
    reads_before     = env.mem.ar_count;
    responses_before = env.mem.b_count;
    start_job(layer);

    // reads in flight: past the descriptor in the first fill, or once a
    // pass has had a write answered
    begun = env.sys.cycle;
    while (!ready && env.sys.cycle - begun < limit) begin
      env.cycles(1);
      if (env.mem.outstanding_reads() != 0) begin
        if (mid_layer) ready = env.mem.b_count > responses_before;
        else ready = env.mem.ar_count > reads_before + 2;
      end
    end
    if (!ready) begin
      sk_report::fail($sformatf("%s: no reads in flight to abort into", what));
      return;
    end
    in_flight      = env.mem.outstanding_reads();
    beats_at_abort = env.mem.r_beats;
    abort_cycle    = env.sys.cycle;
    env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);

    wait_end(what, limit, ended);
    if (!ended) return;
    check_end(what, res_aborted, 0, count_before);
    sk_report::note($sformatf(
                    "%s: %0d reads in flight at the abort, status %0d cycles later",
                    what,
                    in_flight,
                    job_end_cycle - abort_cycle
                    ));
    sk_report::check(job_end_cycle - abort_cycle <= stop_bound(), $sformatf(
                     "%s: status %0d cycles after ABORT, bound %0d",
                     what,
                     job_end_cycle - abort_cycle,
                     stop_bound()
                     ));
    sk_report::check(end_reads == 0 && end_writes == 0, $sformatf(
                     "%s: %0d reads and %0d writes unanswered when the status was set",
                     what,
                     end_reads,
                     end_writes
                     ));
    sk_report::check(env.mem.r_beats > beats_at_abort, $sformatf(
                     "%s: no read data accepted after the abort", what));
    if (!mid_layer)
      sk_report::check(
          env.mem.aw_log.size() == 0, $sformatf(
          "%s: %0d writes issued before any pass could commit", what, env.mem.aw_log.size()));

    check_partial(layer, 1, -1, what, full);
    if (mid_layer)
      sk_report::check(full != 0, $sformatf("%s: no whole pass written before the abort", what));
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // Deposits recovered by retry
  // -------------------------------------------------------------------------
  // A retry of the pass recovers the fault, so the job must end OK with
  // exact output and the detection must be logged with its source and kind.
  // trigger 0: after the count-th write of the word, 1: after its count-th
  // read, 2: in a PE once count passes have left the accumulate stage. A
  // logged tile may lie up to span - 1 tiles below and right of the one
  // given, for a word that several tile windows read.
  task fault_job(sk_layer layer, sk_fault_site site, int trigger, int unsigned count,
                 int unsigned source, int unsigned kind, int tile_y, int tile_x,
                 int unsigned syndromes[$], int failed_pass, bit need_writes,
                 int unsigned span = 1);
    string           what;
    longint unsigned bound;
    int unsigned     count_before;
    int unsigned     status;
    int unsigned     result;
    int unsigned     corrected;
    int unsigned     suspect;
    int unsigned     data0        [$];
    int unsigned     data1        [$];
    int unsigned     full;
    bit              overflow;
    bit              ended;
    bit              logged;

    what   = $sformatf("%s in %s", site.name, layer.name);
    bound  = job_bound(layer);
    logged = 0;
    env.read(sk_reg::job_count, count_before);
    flip_done    = 0;
    flip_outcome = 0;
    flip_writes  = 0;
    fault.armed  = 1;
    fork
      begin
        bit done;
        if (trigger == 2) begin
          fault.wait_passes(count, bound, done);
          if (done) fault.deposit_when_busy(site, 4, bound, done);
        end else begin
          fault.deposit_after(site, trigger == 0, count, bound, done);
        end
        if (done) begin
          flip_done   = 1;
          flip_writes = env.mem.outstanding_writes();
          if (site.is_ram()) fault.watch_read(site, bound, flip_outcome);
          else flip_outcome = 1;
        end
      end
    join_none
    start_job(layer);
    wait_end(what, bound, ended);
    fault.armed = 0;
    env.cycles(2);
    if (!ended) return;

    // the deposit took effect
    sk_report::check(flip_done, $sformatf("%s: the deposit never fired", what));
    sk_report::check(!flip_done || flip_outcome == 1, $sformatf(
                     "%s: flipped word %s before any read",
                     what,
                     (flip_outcome == 2) ? "overwritten" : "never touched"
                     ));
    if (need_writes)
      sk_report::check(!flip_done || flip_writes != 0, $sformatf(
                       "%s: no writes outstanding at the deposit", what));

    // what the design does
    env.read(sk_reg::status, status);
    result = sk_reg::result_of(status);
    env.read(sk_reg::corr_count, corrected);
    env.read(sk_reg::suspect, suspect);
    read_log(data0, data1, overflow);
    sk_report::note($sformatf(
                    "%s: result %s, SUSPECT 0x%08h, CORR_COUNT %0d, %0d log entries, %0d writes open at the deposit",
                    what,
                    result_name(
                        result
                    ),
                    suspect,
                    corrected,
                    data0.size(),
                    flip_writes
                    ));
    foreach (data0[i]) begin
      sk_report::note($sformatf("%s: log %s", what, log_entry(data0[i], data1[i])));
      if (((data0[i] >> 24) & 32'h1f) == source && ((data0[i] >> 29) & 32'h7) == kind) begin
        logged = 1;
        if (tile_y >= 0)
          sk_report::check(((data0[i] >> 12) & 32'hfff) - tile_y < span &&
                               (data0[i] & 32'hfff) - tile_x < span,
                           $sformatf(
                           "%s: logged tile (y %0d, x %0d), expected (y %0d, x %0d)",
                           what,
                           (data0[i] >> 12) & 32'hfff,
                           data0[i] & 32'hfff,
                           tile_y,
                           tile_x
                           ));
        if (syndromes.size() != 0)
          sk_report::check(
              data1[i] inside {syndromes}, $sformatf(
              "%s: logged syndrome 0x%08h, expected 0x%08h", what, data1[i], syndromes[0]));
      end
    end
    sk_report::check(logged, $sformatf(
                     "%s: no log entry with source %0d and kind %0d", what, source, kind));
    if (site.is_ram())
      sk_report::check(corrected == 0, $sformatf(
                       "%s: CORR_COUNT %0d after a double error", what, corrected));
    env.expect_reg(sk_reg::job_count, count_before + 1, $sformatf("%s: JOB_COUNT", what));

    // recovered by retry
    sk_report::check(
        result == sk_reg::result_ok, $sformatf(
        "%s: result %s, expected OK after a retry of the pass", what, result_name(result)));
    if (result == sk_reg::result_ok) begin
      env.expect_reg(sk_reg::irq_status, sk_reg::irq_done, $sformatf("%s: IRQ_STATUS", what));
      sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                       "%s: SUSPECT 0x%08h after a transient", what, suspect));
      env.check_job(layer);
    end else begin
      sk_report::check((status & sk_reg::status_halted) != 0, $sformatf(
                       "%s: HALTED clear after %s", what, result_name(result)));
      env.expect_reg(sk_reg::irq_status, sk_reg::irq_error, $sformatf("%s: IRQ_STATUS", what));
      check_partial(layer, 1, failed_pass, what, full);
    end
    clear_job_state();
  endtask

  // RAM double error: bank or array in bits 31:24, codeword 0 (the bits of
  // every deposit here sit in the lowest codeword), word address in 15:0
  static function void ram_syndrome(sk_fault_site site, output int unsigned syndromes[$]);
    bit banked = site.kind == SK_SITE_ACT || site.kind == SK_SITE_V || site.kind == SK_SITE_ACC;
    syndromes.delete();
    syndromes.push_back(((banked ? site.unit : 0) << 24) | site.addr);
  endfunction

  // First pass whose tile windows hold input pixel (iy, ix), pad 1
  static function int first_reader(sk_pass_t passes[$], int iy, int ix);
    foreach (passes[p]) begin
      for (int slot = 0; slot < passes[p].ntiles; slot++) begin
        int y0 = 2 * int'(passes[p].ty[slot]) - 1;
        int x0 = 2 * int'(passes[p].tx[slot]) - 1;
        if (iy >= y0 && iy <= y0 + 3 && ix >= x0 && ix <= x0 + 3) return p;
      end
    end
    return -1;
  endfunction

  // Two distinct bit positions below limit
  static function void bit_pair(int unsigned limit, output int bits[$]);
    int first = $urandom_range(0, limit - 1);
    int second = $urandom_range(0, limit - 2);
    if (second >= first) second++;
    bits.delete();
    bits.push_back(first);
    bits.push_back(second);
  endfunction

  // -------------------------------------------------------------------------
  // fault_last_tile
  // -------------------------------------------------------------------------
  // Four passes of 8 tiles, with write responses slow enough that the third
  // pass still has writes open while the last one drains
  task fault_last_tile();
    sk_layer      layer;
    sk_pass_t     passes   [$];
    sk_pass_t     last;
    sk_fault_site site;
    int           bits     [$];
    int unsigned  slot;
    int unsigned  kb;
    int unsigned  array;
    int           row;
    int           col;
    int unsigned  syndromes[$];

    fault_setup();
    env.mem.read_latency  = 30;
    env.mem.write_latency = 400;
    env.mem.set_backpressure(85, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // staging word of the last tile
    layer = make_layer("last_tile_stg", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    last = passes[$];
    slot = last.ntiles - 1;
    kb   = $urandom_range(0, last.nkb - 1);
    bit_pair(32, bits);
    site = sk_fault::ram_word(SK_SITE_STG, 0, -1, int'(slot * 8 + kb), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb), 20, 5, last.ty[slot], last.tx[slot],
              syndromes, passes.size() - 1, 1);

    // accumulator word of the last tile, after its last update
    layer = make_layer("last_tile_acc", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    last  = passes[$];
    slot  = last.ntiles - 1;
    kb    = $urandom_range(0, last.nkb - 1);
    array = $urandom_range(0, 15);
    bit_pair(32, bits);
    site = sk_fault::ram_word(SK_SITE_ACC, int'(array), -1, int'(slot * 8 + kb), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb) * layer.cb_count, 19, 5, last.ty[slot],
              last.tx[slot], syndromes, passes.size() - 1, 1);

    // partial sum of a PE during the last accumulate
    layer = make_layer("last_tile_psum", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    array = $urandom_range(0, 15);
    row   = $urandom_range(0, 2);
    case (row)
      0: begin
        row = 0;
        col = 0;
      end
      1: begin
        row = 3;
        col = 4;
      end
      default: begin
        row = 7;
        col = 8;
      end
    endcase
    bits.delete();
    bits.push_back($urandom_range(0, 20));
    site = sk_fault::pe_reg(SK_SITE_PE_PSUM, int'(array), row, col, bits);
    syndromes = '{32'h1 << bits[0], -(32'h1 << bits[0])};
    fault_job(layer, site, 2, passes.size() - 1, array, 0, -1, -1, syndromes, passes.size() - 1, 1);
  endtask

  // -------------------------------------------------------------------------
  // ram_double_errors
  // -------------------------------------------------------------------------
  // One double error per RAM, in a word that a pass has still to read. The
  // layer is one region of 4 passes with CB 3 and KB 3 in one k-group.
  task ram_double_errors();
    sk_layer      layer;
    sk_pass_t     passes    [$];
    sk_pass_t     last;
    sk_fault_site site;
    int           bits      [$];
    int unsigned  width;
    int unsigned  height;
    int unsigned  bank_cols;
    int unsigned  slot;
    int unsigned  kb;
    int unsigned  cb;
    int unsigned  array;
    int unsigned  ly;
    int unsigned  lx;
    int unsigned  syndromes [$];
    int           reader;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(80, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // activation word of a pixel in the last sub-block, after the fill
    layer = make_layer("ram_act", 1, 8, 16, 20, 20, 1);
    region_shape(layer.cb_count, width, height, bank_cols);
    cb = $urandom_range(0, layer.cb_count - 1);
    ly = $urandom_range(5, 8);  // input rows 4 to 7 with the pad
    lx = $urandom_range(10, 16);  // input columns 9 to 15
    bit_pair(72, bits);
    site = sk_fault::ram_word(
        SK_SITE_ACT,
        int'(4 * (ly % 4) + (lx + cb) % 4),
        -1,
        int'(((ly / 4) * bank_cols + lx / 4) * layer.cb_count + cb),
        bits
    );
    layer_passes(layer, passes);
    reader = first_reader(passes, int'(ly) - 1, int'(lx) - 1);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, 1, 16, 5, (ly - 2) / 2, (lx - 2) / 2, syndromes, reader, 0, 2);

    // V word of the last pass
    layer = make_layer("ram_v", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    last  = passes[$];
    slot  = $urandom_range(0, last.ntiles - 1);
    cb    = $urandom_range(0, layer.cb_count - 1);
    array = $urandom_range(0, 15);
    bit_pair(104, bits);
    site = sk_fault::ram_word(SK_SITE_V, int'(array), -1, int'(cb * 8 + slot), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, 0), 17, 5, last.ty[slot], last.tx[slot],
              syndromes, passes.size() - 1, 0);

    // weight row, before the last pass reads it
    layer = make_layer("ram_wt", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    kb = $urandom_range(0, layer.kb_count - 1);
    cb = $urandom_range(0, layer.cb_count - 1);
    bit_pair(64, bits);
    site = sk_fault::ram_word(SK_SITE_WT, 0, -1,
                              int'((kb * layer.cb_count + cb) * 8 + $urandom_range(0, 7)), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 1, passes.size() - 1, 18, 5, passes[$].ty[0], passes[$].tx[0], syndromes,
              passes.size() - 1, 0);

    // accumulator word after its last update, before the drain
    layer = make_layer("ram_acc", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    last  = passes[$];
    slot  = $urandom_range(0, last.ntiles - 1);
    kb    = $urandom_range(0, last.nkb - 1);
    array = $urandom_range(0, 15);
    bit_pair(32, bits);
    site = sk_fault::ram_word(SK_SITE_ACC, int'(array), -1, int'(slot * 8 + kb), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb) * layer.cb_count, 19, 5, last.ty[slot],
              last.tx[slot], syndromes, passes.size() - 1, 0);

    // staging word of the last pass, before its check
    layer = make_layer("ram_stg", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    last = passes[$];
    slot = $urandom_range(0, last.ntiles - 1);
    kb   = $urandom_range(0, last.nkb - 1);
    bit_pair(64, bits);
    site = sk_fault::ram_word(SK_SITE_STG, 0, -1, int'(slot * 8 + kb), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, passes_with(passes, slot, kb), 20, 5, last.ty[slot], last.tx[slot],
              syndromes, passes.size() - 1, 0);

    // parameter word after the fill
    layer = make_layer("ram_par", 1, 8, 16, 20, 20, 1);
    layer_passes(layer, passes);
    bit_pair(70, bits);
    site = sk_fault::ram_word(SK_SITE_PAR, 0, -1, $urandom_range(0, layer.kb_count - 1), bits);
    ram_syndrome(site, syndromes);
    fault_job(layer, site, 0, 1, 21, 5, passes[0].ty[0], passes[0].tx[0], syndromes, 0, 0);
  endtask

  // -------------------------------------------------------------------------
  // edge_shapes
  // -------------------------------------------------------------------------
  task edge_shapes();
    int unsigned shapes[14][5] = '{
        '{1, 1, 1, 1, 1},
        '{0, 3, 3, 7, 7},
        '{1, 17, 9, 9, 9},
        '{1, 1, 31, 1, 65},
        '{1, 33, 2, 255, 7},
        '{1, 4, 5, 257, 9},
        '{0, 5, 4, 512, 9},
        '{1, 2, 2, 512, 1},
        '{1, 6, 7, 40, 200},
        '{1, 9, 11, 65, 1},
        '{0, 19, 21, 7, 65},
        '{1, 3, 3, 1, 200},
        '{1, 5, 1, 9, 1},
        '{0, 3, 17, 9, 7}
    };
    sk_layer jobs[$];

    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    // pixel strides above C and K on most shapes, packed on every fourth
    foreach (shapes[i]) begin
      jobs.push_back(make_layer(
                     $sformatf(
                         "edge%0d", i
                     ),
                     shapes[i][0],
                     shapes[i][1],
                     shapes[i][2],
                     shapes[i][3],
                     shapes[i][4],
                     (i % 4 == 3) ? 0 : 2
                     ));
    end
    run_jobs(jobs, 3);
  endtask

  // -------------------------------------------------------------------------
  // no_hang
  // -------------------------------------------------------------------------
  // Random jobs with one random event each: none, a read error in the input,
  // weights or parameters, a write error, or ABORT at a random time. The
  // expected result follows the first event that reaches the block.
  task no_hang();
    int unsigned count = 12;

    fault_setup();
    void'($value$plusargs("JOBS=%d", count));
    env.mem.read_latency  = $urandom_range(8, 60);
    env.mem.write_latency = $urandom_range(8, 60);
    env.mem.set_backpressure(60, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    for (int i = 0; i < count; i++) no_hang_job(i);
  endtask

  task no_hang_job(int index);
    sk_layer                layer;
    string                  event_name;
    int unsigned            event_kind;
    bit              [ 1:0] resp;
    bit              [39:0] lo;
    bit              [39:0] failing;
    int unsigned            error_bursts;
    int unsigned            count_before;
    int unsigned            status;
    int unsigned            result;
    int unsigned            full;
    int unsigned            allowed      [$];
    longint unsigned        stop_at;
    longint unsigned        delay;
    bit                     ok_result;
    bit                     error_in_job;
    bit                     abort_in_job;
    bit                     stopped;
    bit                     ended;

    layer = random_layer($sformatf("hang%0d", index), 20, 48);
    if (layer == null) return;
    event_kind = $urandom_range(0, 3);
    resp       = $urandom_range(0, 1) ? 2'b10 : 2'b11;

    // event
    case (event_kind)
      1: begin
        int unsigned tensor = $urandom_range(0, 2);
        case (tensor)
          0: lo = layer.in_addr + 40'($urandom_range(0, 32'(layer.in_span - 1)));
          1: lo = layer.wt_addr + 40'($urandom_range(0, layer.wt.size() - 1));
          default: lo = layer.par_addr + 40'($urandom_range(0, layer.par.size() - 1));
        endcase
        env.mem.set_error_range(lo, lo + 40'($urandom_range(1, 64)), resp, 1, 0);
        event_name = $sformatf("read %s at 0x%010h", resp == 2'b10 ? "SLVERR" : "DECERR", lo);
      end
      2: begin
        lo = layer.out_addr + 40'($urandom_range(0, 32'(layer.out_span - 1)));
        env.mem.set_error_range(lo, lo + 1, resp, 0, 1);
        event_name = $sformatf("write %s at 0x%010h", resp == 2'b10 ? "SLVERR" : "DECERR", lo);
      end
      3: begin
        delay = $urandom_range(20, 4000);
        event_name = $sformatf("ABORT after %0d cycles", delay);
      end
      default: event_name = "no event";
    endcase
    sk_report::note($sformatf("%s: %s", layer.name, event_name));

    env.read(sk_reg::job_count, count_before);
    abort_sent = 0;
    abort_busy = event_kind == 3;
    start_job(layer);
    if (event_kind == 3) begin
      fork
        begin
          env.cycles(delay);
          if (!env.sys.irq) begin
            abort_cycle = env.sys.cycle;
            abort_sent  = 1;
            env.write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_abort);
          end
          abort_busy = 0;
        end
      join_none
    end
    wait_end(layer.name, job_bound(layer), ended);
    while (abort_busy) env.cycles(1);
    if (!ended) return;

    // results the events allow; events within 16 cycles of each other or of
    // the end can go either way
    error_in_job = bus_error_seen && bus_first_error <= job_end_cycle;
    abort_in_job = abort_sent && abort_cycle < job_end_cycle;
    stopped = 0;
    stop_at = job_begun;
    if (error_in_job) begin
      stopped = 1;
      stop_at = bus_first_error;
    end
    if (abort_in_job && (!stopped || abort_cycle < stop_at)) begin
      stopped = 1;
      stop_at = abort_cycle;
    end
    if (!stopped || (abort_in_job && !error_in_job && job_end_cycle <= abort_cycle + 16))
      allowed.push_back(sk_reg::result_ok);
    if (error_in_job && (!abort_in_job || bus_first_error <= abort_cycle + 16))
      allowed.push_back((bus_first_resp == 2'b10) ? res_slverr : res_decerr);
    if (abort_in_job && (!error_in_job || abort_cycle <= bus_first_error + 16))
      allowed.push_back(res_aborted);

    env.read(sk_reg::status, status);
    result = sk_reg::result_of(status);
    ok_result = 0;
    foreach (allowed[i]) if (allowed[i] == result) ok_result = 1;
    sk_report::note($sformatf(
                    "%s: result %s, status %0d cycles after the %s",
                    layer.name,
                    result_name(
                        result
                    ),
                    job_end_cycle - stop_at,
                    stopped ? "stop" : "start"
                    ));
    sk_report::check(ok_result, $sformatf(
                     "%s: result %s after %s", layer.name, result_name(result), event_name));
    sk_report::check(job_end_cycle - stop_at <= (stopped ? stop_bound() : job_bound(layer)),
                     $sformatf(
                     "%s: status %0d cycles after %s",
                     layer.name,
                     job_end_cycle - stop_at,
                     stopped ? "the stop" : "the start"
                     ));
    check_end(layer.name, result, 0, count_before);
    sk_report::check(end_reads == 0 && end_writes == 0, $sformatf(
                     "%s: %0d reads and %0d writes unanswered when the status was set",
                     layer.name,
                     end_reads,
                     end_writes
                     ));

    // outputs and error address
    if (result == sk_reg::result_ok) begin
      env.check_job(layer);
    end else begin
      if (result == res_slverr || result == res_decerr) begin
        void'(first_error_burst(event_kind == 2, failing, error_bursts));
        check_err_addr(layer.name, failing);
      end
      check_partial(layer, 1, -1, layer.name, full);
    end
    clear_job_state();
  endtask
