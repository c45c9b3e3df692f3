// ---------------------------------------------------------------------------
// tb_seq_sparse.svh : sparse build cases of the sequencer testbench
// ---------------------------------------------------------------------------

  localparam int SD_LAT_MAX = 120;  // decoder: load taken to sd_done
  localparam int SW_LAT_MAX = 40;  // list walkers: chunk taken to sw_done
  localparam int SW_V_READ = 4;  // chunk taken to its first V read at the earliest

  // ===========================================================================
  // Expected work of a sparse layer
  // ===========================================================================
  // K-group outermost, then regions in Z-Morton order, then the aligned 2x2
  // squares of a region in Z-Morton order, each square with a tile being one
  // pass. Chunk j of a pass holds cbs 8 j to 8 j + 7.
  typedef struct {
    int kb0;
    int nkb;
    int first_pass;
  } kgroup_t;

  typedef struct {
    int pass_idx;
    int chunk;
  } chunk_t;

  kgroup_t sp_kgroups[$];
  int sp_pass_kgroup[$];
  int sp_chunks;

  function automatic void build_sparse(int h, int w, int op, int c, int k);
    bit conv1 = (op == 2);
    int pad = (op == 1) ? 1 : 0;
    int ho = (op == 0) ? h - 2 : h;
    int wo = (op == 0) ? w - 2 : w;
    int ty = conv1 ? ceil_div(ho, 4) : ceil_div(ho, 2);
    int tx = conv1 ? ceil_div(wo, 4) : ceil_div(wo, 2);
    int cb = ceil_div(c, 8);
    int kb = ceil_div(k, 8);
    int nkb = group_kbs(cb);
    int w_log, h_log, ry, rx, side_w, side_h, y, x;
    passes.delete();
    region_fills.delete();
    sp_kgroups.delete();
    sp_pass_kgroup.delete();
    layer_cb = cb;
    layer_op = op;
    sp_chunks = ceil_div(cb, 8);
    region_shape(cb, conv1, w_log, h_log, layer_bank_cols);
    side_w = 1 << w_log;
    side_h = 1 << h_log;
    ry = ceil_div(ty, side_h);
    rx = ceil_div(tx, side_w);
    for (int kb0 = 0; kb0 < kb; kb0 += nkb) begin
      kgroup_t g;
      g.kb0 = kb0;
      g.nkb = (kb - kb0 < nkb) ? kb - kb0 : nkb;
      g.first_pass = passes.size();
      sp_kgroups.push_back(g);
      for (int code = 0, found = 0; found < ry * rx; code++) begin
        int rgy, rgx, ty0, tx0, th, tw;
        z_decode(code, rgy, rgx);
        if (rgy >= ry || rgx >= rx) continue;
        found++;
        ty0 = rgy * side_h;
        tx0 = rgx * side_w;
        th  = (ty - ty0 < side_h) ? ty - ty0 : side_h;
        tw  = (tx - tx0 < side_w) ? tx - tx0 : side_w;
        if (conv1) region_fills.push_back('{4 * ty0, 4 * tx0, 4 * th, 4 * tw, 0, 0});
        else region_fills.push_back('{2 * ty0 - pad, 2 * tx0 - pad, 2 * th + 2, 2 * tw + 2, 0, 0});
        for (int square = 0; square < 16; square++) begin
          pass_t p;
          p.ntiles = 0;
          p.region_ty0 = ty0;
          p.region_tx0 = tx0;
          p.kb0 = g.kb0;
          p.nkb = g.nkb;
          for (int t = 4 * square; t < 4 * square + 4; t++) begin
            z_decode(t, y, x);
            if (y >= th || x >= tw) continue;
            p.ty[p.ntiles] = ty0 + y;
            p.tx[p.ntiles] = tx0 + x;
            p.ntiles++;
          end
          if (p.ntiles != 0) begin
            passes.push_back(p);
            sp_pass_kgroup.push_back(sp_kgroups.size() - 1);
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Decoder and list walker stubs
  // ===========================================================================
  // The decoder answers a load after a random delay, with sd_err on the load
  // named by sd_err_load and no answer at all to the load named by
  // sd_drop_load (loads of a job count from 0). A flush drops the load.
  // The load named by sd_slow_load, or the next reload while sd_slow_reload
  // is set, takes sd_slow_cycles, reading the bus throughout if sd_slow_bus
  // is set and writing banks off the bus otherwise. Other loads read the
  // bus while they run, and a dropped load does not.
  //
  // The list walkers hold one running and one waiting command, as the
  // cluster does: sw_ready is low while a command waits, and the waiting
  // command starts when the running one ends. A command runs for a random
  // time and is answered with sw_done and its tag, and the last chunk of a
  // pass gives cl_pass_done CL_LAT cycles after its sw_done. A command taken
  // while sw_drop is set is discarded and never answered.
  logic sd_busy;
  int sd_timer;
  int sd_slow_load;
  bit sd_slow_reload;
  int sd_slow_cycles;
  bit sd_slow_bus;
  bit sd_read_now;
  bit sd_again_now;
  bit sd_slow_now;
  longint sd_slow_end_cycle;
  longint sd_reload_cycle;
  int sd_err_load;
  int sd_drop_load;
  int sd_loads;
  bit sd_err_now;
  bit sd_drop_now;
  bit sw_drop;
  longint sw_drop_cycle;
  int sw_answered;
  int sw_waits;
  logic sw_run;
  int sw_timer;
  logic sw_run_last;
  logic sw_run_half;
  logic sw_run_tag;
  logic sw_wait;
  logic sw_wait_last;
  logic sw_wait_half;
  logic sw_wait_tag;
  logic sw_done_last;
  wire sw_busy = sw_run || sw_wait;

  // A load that the decoder still runs writes banks and lists
  wire sd_writing = sd_busy && !sd_drop_now;

  assign sd_bus = sd_busy && sd_read_now;
  longint sw_last_done[2];
  logic [CL_LAT:1] sp_last_pipe;

  always @(posedge clk) begin
    if (rst) begin
      sd_busy  <= 1'b0;
      sd_done  <= 1'b0;
      sd_err   <= 1'b0;
      sd_ready <= 1'b0;
      sd_loads <= 0;
    end else begin
      sd_done  <= 1'b0;
      sd_err   <= 1'b0;
      sd_ready <= (!sd_busy || sd_drop_now) && !(sd_valid && sd_ready) &&
          ($urandom_range(99) < ready_pct);
      if (job_valid && job_ready) sd_loads <= 0;
      if (sd_valid && sd_ready) begin
        bit slow;
        slow = sd_again ? sd_slow_reload : (sd_loads == sd_slow_load);
        if (sd_again) begin
          sd_slow_reload  = 1'b0;
          sd_reload_cycle = cycle;
        end
        sd_busy     <= 1'b1;
        sd_timer    <= slow ? sd_slow_cycles : $urandom_range(SD_LAT_MAX, 8);
        sd_err_now   = !sd_again && (sd_loads == sd_err_load);
        sd_drop_now  = !sd_again && (sd_loads == sd_drop_load);
        sd_read_now  = !sd_drop_now && (!slow || sd_slow_bus);
        sd_again_now = sd_again;
        sd_slow_now  = slow;
        if (!sd_again) sd_loads <= sd_loads + 1;
      end else if (sd_busy && dma_stop) begin
        sd_busy <= 1'b0;
      end else if (sd_busy) begin
        if (sd_timer == 0) begin
          sd_busy <= sd_drop_now;
          sd_done <= !sd_drop_now;
          sd_err  <= sd_err_now;
          if (sd_slow_now) sd_slow_end_cycle = cycle + 1;
          if (sd_drop_now) sd_timer <= JOB_LIMIT;
        end else begin
          sd_timer <= sd_timer - 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    bit take;
    bit finish;
    bit start;
    bit wait_next;
    if (rst) begin
      sw_run       <= 1'b0;
      sw_wait      <= 1'b0;
      sw_done      <= 1'b0;
      sw_done_tag  <= 1'b0;
      sw_done_last <= 1'b0;
      sw_ready     <= 1'b0;
      sp_last_pipe <= '0;
      sp_pass_done <= 1'b0;
      sw_last_done = '{-100, -100};
    end else begin
      take   = sw_valid && sw_ready;
      finish = sw_run && sw_timer == 0;
      start  = sw_wait && (!sw_run || finish);

      sw_done      <= finish;
      sw_done_last <= finish && sw_run_last;
      sp_last_pipe <= {sp_last_pipe[CL_LAT-1:1], sw_done && sw_done_last};
      sp_pass_done <= sp_last_pipe[CL_LAT-1];
      if (finish) begin
        sw_done_tag <= sw_run_tag;
        sw_last_done[sw_run_half] = cycle + 1;
        sw_answered++;
      end

      if (start) begin
        sw_run      <= 1'b1;
        sw_timer    <= $urandom_range(SW_LAT_MAX, 4);
        sw_run_last <= sw_wait_last;
        sw_run_half <= sw_wait_half;
        sw_run_tag  <= sw_wait_tag;
      end else if (finish) begin
        sw_run <= 1'b0;
      end else if (sw_run) begin
        sw_timer <= sw_timer - 1;
      end

      wait_next = sw_wait && !start;
      if (take && sw_drop) begin
        sw_drop = 1'b0;
        sw_drop_cycle = cycle;
      end else if (take) begin
        if (sw_run && !finish) sw_waits++;
        wait_next    = 1'b1;
        sw_wait_last <= sw_last;
        sw_wait_half <= sw_v_half;
        sw_wait_tag  <= sw_tag;
      end
      sw_wait  <= wait_next;
      sw_ready <= !wait_next && !take && ($urandom_range(99) < ready_pct);
    end
  end

  // ===========================================================================
  // Sparse monitor
  // ===========================================================================
  // Every command is compared with the expected work of its position. After
  // a rewind the V fills, chunks and drains start again at the commit point.
  // A drain commits its pass when it ends with no stop seen and no failure
  // put in that pass since its last V fill.
  typedef struct {
    int kb0;
    int nkb;
    bit first;
    bit again;
  } load_t;

  load_t sp_load_log[$];
  chunk_t sp_chunk_log[$];
  int sp_on;
  int sp_af_next;
  int sp_wf_next;
  int sp_vf_pass;
  int sp_vf_chunk;
  int sp_sw_pass;
  int sp_sw_chunk;
  int sp_dr_next;
  int sp_dr_cur;
  int sp_commits;
  int sp_writes;
  int sp_retired;
  int sp_loads_done;
  bit sp_load_open;
  int sp_params_done;
  int sp_rewinds;
  int sp_fills[$];
  bit sp_fail[$];
  bit sp_stopped;
  int sp_commits_at_stop;
  longint sp_cause_cycle;
  logic [1:0] sp_fill_half[$];
  logic [7:0] sp_status;
  logic sp_suspect_valid;
  logic [SK_SRC_W-1:0] sp_suspect_src;
  logic [SK_ADDR_W-1:0] sp_err_addr_seen;
  log_t sp_logs[$];

  wire sp_stop_now = bus_err_valid || job_abort || bus_timeout ||
      (sd_done && sd_err) || (fault_now && expect_fault_stop);

  always @(posedge clk) begin
    if (rst || SPARSE == 0) begin
      sp_on <= 0;
    end else if (job_valid && job_ready) begin
      sp_on         <= 1;
      sp_af_next    <= 0;
      sp_wf_next    <= 0;
      sp_vf_pass    <= 0;
      sp_vf_chunk   <= 0;
      sp_sw_pass    <= 0;
      sp_sw_chunk   <= 0;
      sp_dr_next    <= 0;
      sp_commits    <= 0;
      sp_writes     <= 0;
      sp_retired    <= 0;
      sp_loads_done <= 0;
      sp_load_open = 1'b0;
      sp_params_done <= 0;
      sp_rewinds    <= 0;
      sp_stopped    <= 1'b0;
      sp_fills.delete();
      sp_fail.delete();
      sp_fill_half.delete();
      for (int i = 0; i < passes.size(); i++) begin
        sp_fills.push_back(0);
        sp_fail.push_back(1'b0);
        sp_fill_half.push_back(2'b00);
      end
      sp_load_log.delete();
      sp_chunk_log.delete();
      sp_logs.delete();
      fail_pending = 1'b0;
    end else if (sp_on != 0) begin
      if (sp_stop_now && !sp_stopped) begin
        sp_stopped <= 1'b1;
        sp_cause_cycle <= cycle;
        sp_commits_at_stop <= sp_commits + ((dr_done && !sp_fail[sp_dr_cur]) ? 1 : 0);
      end

      // Region fills: every region once per k-group, in order
      if (af_valid && af_ready) begin
        fill_t f;
        f = '{int'($signed(af_iy0)), int'($signed(af_ix0)), int'(af_rows), int'(af_cols),
              int'(af_ly0), int'(af_lx0)};
        check(sp_af_next < region_fills.size() && f == region_fills[sp_af_next], $sformatf(
              "sparse region fill %0d: origin (%0d, %0d), %0d x %0d, local (%0d, %0d)",
              sp_af_next, f.iy0, f.ix0, f.rows, f.cols, f.ly0, f.lx0));
        sp_af_next <= sp_af_next + 1;
      end

      // Parameter fills, one per k-group, rows never filled
      if (wf_valid && wf_ready) begin
        check(sp_wf_next < sp_kgroups.size() && wf_kb0 == sp_kgroups[sp_wf_next].kb0 &&
                  wf_nkb == sp_kgroups[sp_wf_next].nkb && !wf_rows && wf_par && wf_ncb == 0 &&
                  wf_cb0 == 0 && wf_row0 == 0 && wf_half == sp_wf_next[0],
              $sformatf("sparse parameter fill %0d: kb0 %0d, nkb %0d, rows %0b, par %0b",
                        sp_wf_next, wf_kb0, wf_nkb, wf_rows, wf_par));
        sp_wf_next <= sp_wf_next + 1;
      end
      if (wf_done) sp_params_done <= sp_params_done + 1;

      // Decoder loads: k-group g only after every pass of k-group g - 1 has
      // committed; a reload names the k-group loaded last
      if (sd_valid && sd_ready) begin
        int g;
        load_t l;
        l = '{int'(sd_kb0), int'(sd_nkb), sd_first, sd_again};
        if (sd_again) begin
          int last;
          last = -1;
          foreach (sp_load_log[i]) if (!sp_load_log[i].again) last = i;
          check(last >= 0 && l.kb0 == sp_load_log[last].kb0 && l.nkb == sp_load_log[last].nkb,
                $sformatf("sparse reload: kb0 %0d, nkb %0d", l.kb0, l.nkb));
        end else begin
          int n;
          n = 0;
          foreach (sp_load_log[i]) if (!sp_load_log[i].again) n++;
          g = n;
          check(g < sp_kgroups.size() && l.kb0 == sp_kgroups[g].kb0 && l.nkb == sp_kgroups[g].nkb &&
                    l.first == (g == 0), $sformatf(
                "sparse load %0d: kb0 %0d, nkb %0d, first %0b", g, l.kb0, l.nkb, l.first));
          if (g < sp_kgroups.size()) begin
            check(sp_commits >= sp_kgroups[g].first_pass, $sformatf(
                  "sparse load %0d taken with %0d of %0d passes committed", g, sp_commits,
                  sp_kgroups[g].first_pass));
          end
        end
        sp_load_log.push_back(l);
        if (!sd_again) sp_load_open = 1'b1;
      end

      // A reload ends a load whose done was lost
      if (sd_done && !sd_err && sp_load_open) begin
        sp_loads_done <= sp_loads_done + 1;
        sp_load_open = 1'b0;
      end

      // V fills: chunk j of a pass holds cbs 8 j to 8 j + 7
      if (vf_valid && vf_ready) begin
        int p;
        int j;
        int ncb;
        p   = sp_vf_pass;
        j   = sp_vf_chunk;
        ncb = (layer_cb - 8 * j < 8) ? layer_cb - 8 * j : 8;
        check(p < passes.size() && tiles_match(vf_ntiles, vf_tile_y, vf_tile_x, passes[p]) &&
                  vf_cb0 == 8 * j && vf_ncb == ncb, $sformatf(
              "sparse V fill of pass %0d chunk %0d: cb0 %0d, ncb %0d, %0d tiles", p, j, vf_cb0,
              vf_ncb, vf_ntiles));
        watch(!(sw_run && sw_run_half == vf_v_half) && !(sw_wait && sw_wait_half == vf_v_half) &&
                  cycle >= sw_last_done[vf_v_half] + 2,
              $sformatf("V fill into half %0d while a chunk may still read it", vf_v_half));
        if (p < passes.size()) begin
          if (j == 0) begin
            sp_fills[p]++;
            sp_fail[p] = 1'b0;
          end
          sp_fill_half[p][j%2] = vf_v_half;
        end
        if (j + 1 == sp_chunks) begin
          sp_vf_pass  <= p + 1;
          sp_vf_chunk <= 0;
        end else begin
          sp_vf_chunk <= j + 1;
        end
      end

      // Chunk commands in loop order, one at a time, after the k-group's
      // loads and the chunk's V fill
      if (sw_valid && sw_ready) begin
        int p;
        int j;
        p = sp_sw_pass;
        j = sp_sw_chunk;
        check(p < passes.size() && sw_chunk == j && sw_first == (j == 0) &&
                  sw_last == (j + 1 == sp_chunks) && sw_ntiles == passes[p].ntiles &&
                  sw_pass == p[SK_PASS_W-1:0] && sw_acc_half == p[0] &&
                  (p >= passes.size() || sw_v_half == sp_fill_half[p][j%2]), $sformatf(
              "sparse chunk of pass %0d chunk %0d: chunk %0d first %0b last %0b, %0d tiles, pass %0d",
              p, j, sw_chunk, sw_first, sw_last, sw_ntiles, sw_pass));
        watch(!sw_wait, "chunk command taken while another waits");
        watch(!sd_writing, "chunk command taken while the decoder writes banks and lists");
        if (p < passes.size()) begin
          watch(sp_loads_done > sp_pass_kgroup[p] && sp_params_done > sp_pass_kgroup[p],
                $sformatf("chunk of pass %0d before its k-group was loaded", p));
        end
        watch(vf_last_write[sw_v_half] + SK_SPAD_WR_LAT <= cycle + SW_V_READ, $sformatf(
              "chunk on V half %0d taken at %0d, its fill writes until %0d", sw_v_half, cycle,
              vf_last_write[sw_v_half]));
        sp_chunk_log.push_back('{p, j});
        if (j + 1 == sp_chunks) begin
          sp_sw_pass  <= p + 1;
          sp_sw_chunk <= 0;
        end else begin
          sp_sw_chunk <= j + 1;
        end
      end

      if (dr_valid && dr_ready) begin
        check(sp_dr_next < passes.size() && dr_ntiles == passes[sp_dr_next].ntiles &&
                  dr_kb0 == passes[sp_dr_next].kb0 && dr_nkb == passes[sp_dr_next].nkb &&
                  dr_cnt_expect == 0, $sformatf("sparse drain of pass %0d fields", sp_dr_next));
        sp_dr_cur  <= sp_dr_next;
        sp_dr_next <= sp_dr_next + 1;
      end
      if (dr_done && !sp_stopped && !sp_stop_now && !sp_fail[sp_dr_cur]) begin
        check(sp_dr_cur == sp_commits, $sformatf(
              "sparse pass %0d commits before pass %0d", sp_dr_cur, sp_commits));
        sp_commits <= sp_commits + 1;
      end

      // A rewind restarts every walk at the commit point, never while a
      // reload writes the banks and lists that the rerun reads
      if (dut.rewind) begin
        watch(!(sd_writing && sd_again_now), "rewind while a reload writes banks and lists");
        sp_rewinds  <= sp_rewinds + 1;
        sp_vf_pass  <= sp_commits;
        sp_vf_chunk <= 0;
        sp_sw_pass  <= sp_commits;
        sp_sw_chunk <= 0;
        sp_dr_next  <= sp_commits;
      end

      if (wo_valid && wo_ready) begin
        check(sp_writes < sp_commits && sp_writes < passes.size() &&
                  tiles_match(wo_ntiles, wo_tile_y, wo_tile_x, passes[sp_writes]) &&
                  wo_kb0 == passes[sp_writes].kb0 && wo_nkb == passes[sp_writes].nkb, $sformatf(
              "sparse write-out %0d fields", sp_writes));
        sp_writes <= sp_writes + 1;
      end
      if (wo_retired) sp_retired <= sp_retired + 1;

      if (log_valid) sp_logs.push_back('{log_tile_y, log_tile_x, log_src, log_kind, log_syndrome});

      if (done_valid) begin
        sp_on            <= 0;
        sp_status        <= done_status;
        sp_suspect_valid <= done_suspect_valid;
        sp_suspect_src   <= done_suspect_src;
        sp_err_addr_seen <= done_err_addr;
      end
    end
  end

  // ===========================================================================
  // Sparse stimulus and checks
  // ===========================================================================
  task automatic sp_wait_done(output bit ok);
    int n = 0;
    ok = 1;
    while (sp_on != 0 || job_valid) begin
      @(negedge clk);
      n++;
      if (n > JOB_LIMIT) begin
        ok = 0;
        return;
      end
    end
  endtask

  task automatic sp_start(int h, int w, int op, int c, int k);
    logic [SK_DESC_W-1:0] d;
    build_sparse(h, w, op, c, k);
    d = '0;
    d[SK_DF_OP+:2] = 2'(op);
    d[SK_DF_WFMT+:2] = (op == 2) ? SK_WFMT_DENSE : SK_WFMT_SPARSE;
    d[SK_DF_H+:SK_DIM_W] = SK_DIM_W'(h);
    d[SK_DF_W+:SK_DIM_W] = SK_DIM_W'(w);
    d[SK_DF_C+:SK_CH_W] = SK_CH_W'(c);
    d[SK_DF_K+:SK_K_W] = SK_K_W'(k);
    `WAIT_FOR(job_ready)
    job_valid = 1'b1;
    job_desc  = d;
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  // Every pass committed, written and retired once, in order, and every
  // chunk command issued in loop order for a job with no failure
  task automatic sp_check_ok(string name, int failures);
    bit ok;
    sp_wait_done(ok);
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(sp_status == SK_RES_OK, $sformatf("%s: status %0h", name, sp_status));
    check(sp_commits == passes.size() && sp_writes == passes.size() &&
              sp_retired == passes.size(), $sformatf(
          "%s: %0d passes, commits %0d, writes %0d, retired %0d", name, passes.size(), sp_commits,
          sp_writes, sp_retired));
    check(sp_af_next == region_fills.size() && sp_wf_next == sp_kgroups.size(), $sformatf(
          "%s: %0d of %0d region fills, %0d of %0d parameter fills", name, sp_af_next,
          region_fills.size(), sp_wf_next, sp_kgroups.size()));
    check(sp_logs.size() == failures, $sformatf(
          "%s: %0d log entries for %0d failures", name, sp_logs.size(), failures));
    $display("%s: %0d passes in %0d k-groups, %0d chunk commands, %0d loads, %0d failures", name,
             passes.size(), sp_kgroups.size(), sp_chunk_log.size(), sp_load_log.size(),
             failures);
  endtask

  task automatic sp_run_clean(string name, int h, int w, int op, int c, int k);
    sp_start(h, w, op, c, k);
    sp_check_ok(name, 0);
    check(sp_chunk_log.size() == passes.size() * sp_chunks && sp_rewinds == 0, $sformatf(
          "%s: %0d chunk commands for %0d passes of %0d chunks", name, sp_chunk_log.size(),
          passes.size(), sp_chunks));
    foreach (sp_chunk_log[i]) begin
      if (sp_chunk_log[i].pass_idx != i / sp_chunks || sp_chunk_log[i].chunk != i % sp_chunks) begin
        check(0, $sformatf("%s: chunk command %0d is pass %0d chunk %0d", name, i,
                           sp_chunk_log[i].pass_idx, sp_chunk_log[i].chunk));
        break;
      end
    end
    check(sp_load_log.size() == sp_kgroups.size(), $sformatf(
          "%s: %0d loads for %0d k-groups", name, sp_load_log.size(), sp_kgroups.size()));
  endtask

  // Waits until a chunk of pass p is open at the walkers
  task automatic sp_wait_chunk(int p);
    `WAIT_FOR(sw_busy && sp_chunk_log.size() != 0 && sp_chunk_log[$].pass_idx == p &&
              !sp_fail[p])
  endtask

  // A lane report from the accumulate of pass p
  task automatic sp_fail_lane(int p, int array);
    sp_wait_chunk(p);
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    cl_err_valid    <= 1'b1;
    cl_err_src      <= SK_SRC_W'(array);
    cl_err_kind     <= SK_KIND_LANE;
    cl_err_slot     <= SK_SLOT_W'(1);
    cl_err_syndrome <= 32'h0000_0040;
    cl_err_pass     <= SK_PASS_W'(p);
    @(negedge clk);
    cl_err_valid <= 1'b0;
  endtask

  // A bank or list double error read for pass p, named by cl_rd_pass
  task automatic sp_fail_ram(int p, logic [SK_SRC_W-1:0] src);
    sp_wait_chunk(p);
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    cl_rd_pass   <= SK_PASS_W'(p);
    sp_err_valid <= 1'b1;
    sp_err_src   <= src;
    sp_err_half  <= 1'b0;
    sp_err_addr  <= {8'd5, 8'd1, 16'd9};
    @(negedge clk);
    sp_err_valid <= 1'b0;
    cl_rd_pass   <= '0;
  endtask

  task automatic sp_check_log(string name, int entry, int p, int slot, int src, int kind,
                              int syndrome);
    check(sp_logs.size() > entry, {name, ": logged"});
    if (sp_logs.size() <= entry) return;
    check(sp_logs[entry].ty == passes[p].ty[slot] && sp_logs[entry].tx == passes[p].tx[slot] &&
              sp_logs[entry].src == src && sp_logs[entry].kind == kind &&
              sp_logs[entry].syndrome == syndrome, $sformatf(
          "%s: log (%0d, %0d) src %0d kind %0d syndrome %0h", name, sp_logs[entry].ty,
          sp_logs[entry].tx, sp_logs[entry].src, sp_logs[entry].kind, sp_logs[entry].syndrome));
  endtask

  // A load that fails the format check stops the job with BAD_WEIGHTS, no
  // suspect, no log entry and no error address. Committed passes are
  // written.
  task automatic sp_bad_weights(string name, int load);
    bit ok;
    sd_err_load = load;
    sp_start(20, 20, 1, 72, 80);
    sp_wait_done(ok);
    sd_err_load = -1;
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(sp_stopped && sp_status == SK_RES_BAD_WEIGHTS && !sp_suspect_valid &&
              sp_err_addr_seen == '0 && sp_logs.size() == 0, $sformatf(
          "%s: status %0h, suspect %0b, address %0h, %0d log entries", name, sp_status,
          sp_suspect_valid, sp_err_addr_seen, sp_logs.size()));
    check(sp_writes == sp_commits_at_stop && sp_retired == sp_writes &&
              sp_commits_at_stop == ((load == 0) ? 0 : sp_kgroups[load].first_pass), $sformatf(
          "%s: committed %0d at the stop, written %0d, retired %0d", name, sp_commits_at_stop,
          sp_writes, sp_retired));
    $display("%s: stopped with %0d passes committed, %0d cycles", name, sp_commits_at_stop,
             cycle - sp_cause_cycle);
  endtask

  // A bank or list double error reloads the k-group with sd_again before the
  // rewind, and the pass runs again
  task automatic sp_bank_dbe(string name, logic [SK_SRC_W-1:0] src, int p);
    int loads;
    sp_start(20, 20, 1, 72, 80);
    sp_fail_ram(p, src);
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 0, src, SK_KIND_RAM_DBE, {8'd5, 8'd1, 16'd9});
    loads = 0;
    foreach (sp_load_log[i]) if (sp_load_log[i].again) loads++;
    check(loads == 1 && sp_rewinds == 1 && sp_fills[p] == 2, $sformatf(
          "%s: %0d reloads, %0d rewinds, pass %0d filled %0d times", name, loads, sp_rewinds, p,
          sp_fills[p]));
  endtask

  // A lane report reruns the pass from the commit point, with no reload
  task automatic sp_lane_rerun(string name, int p);
    sp_start(20, 20, 1, 72, 80);
    sp_fail_lane(p, 6);
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 1, 6, SK_KIND_LANE, 32'h40);
    check(sp_load_log.size() == sp_kgroups.size() && sp_rewinds == 1 && sp_fills[p] == 2,
          $sformatf("%s: %0d loads, %0d rewinds, pass %0d filled %0d times", name,
                    sp_load_log.size(), sp_rewinds, p, sp_fills[p]));
  endtask

  // Three failures of one pass: the third stops the job with its source as
  // suspect, and the pass is not written
  task automatic sp_third_failure(string name, int p);
    bit ok;
    sp_start(20, 20, 1, 72, 80);
    sp_fail_lane(p, 3);
    sp_fail_ram(p, SK_SRC_LIST_RAM);
    expect_fault_stop = 1'b1;
    sp_fail_lane(p, 11);
    sp_wait_done(ok);
    expect_fault_stop = 1'b0;
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(sp_status == SK_RES_FAULT && sp_suspect_valid && sp_suspect_src == 5'd11, $sformatf(
          "%s: status %0h, suspect %0b %0d", name, sp_status, sp_suspect_valid, sp_suspect_src));
    check(sp_fills[p] == 3 && sp_writes == sp_commits_at_stop && sp_writes <= p &&
              sp_retired == sp_writes && sp_logs.size() == 3, $sformatf(
          "%s: pass %0d filled %0d times, %0d written, %0d log entries", name, p, sp_fills[p],
          sp_writes, sp_logs.size()));
    $display("%s: stopped with %0d passes written", name, sp_writes);
  endtask

  // The walkers drop chunk j of pass p and answer the commands after it. The
  // done of the next command carries the other tag, so the loss is reported
  // at that done, well inside the progress bound, and is charged to pass p
  // alone. The recovery reruns from the commit point. For the last chunk of
  // a pass the next command answered is the next pass's first chunk.
  task automatic sp_lost_chunk(string name, int p, int j);
    longint lost_cycle;
    int answered;
    int taken;
    sp_start(20, 20, 1, 72, 80);
    `WAIT_FOR(sp_sw_pass == p && sp_sw_chunk == j)
    sw_drop = 1'b1;
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    `WAIT_FOR(!sw_drop)
    answered = sw_answered;
    taken = sp_chunk_log.size();
    `WAIT_FOR(dut.chunk_lost)
    lost_cycle = cycle;
    check(sp_chunk_log.size() > taken && sw_answered > answered &&
              lost_cycle - sw_drop_cycle < SK_DONE_BOUND, $sformatf(
          "%s: dropped at %0d, next command pass %0d chunk %0d answered, loss reported at %0d",
          name, sw_drop_cycle, sp_chunk_log[taken].pass_idx, sp_chunk_log[taken].chunk, lost_cycle));
    if (j + 1 == sp_chunks) begin
      check(sp_chunk_log[taken].pass_idx == p + 1 && sp_chunk_log[taken].chunk == 0, $sformatf(
            "%s: the command after the dropped one is pass %0d chunk %0d", name,
            sp_chunk_log[taken].pass_idx, sp_chunk_log[taken].chunk));
    end
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 0, SK_SRC_SEQ, SK_KIND_ADDR, 3);
    check(sp_rewinds == 1 && sp_fills[p] == 2, $sformatf(
          "%s: %0d rewinds, pass %0d filled %0d times", name, sp_rewinds, p, sp_fills[p]));
  endtask

  // The decoder never ends load n. The progress bound ends it, the first
  // pass of its k-group is charged, and the recovery reloads the k-group.
  task automatic sp_lost_load(string name, int load);
    int p;
    sd_drop_load = load;
    sp_start(20, 20, 1, 72, 80);
    p = sp_kgroups[load].first_pass;
    `WAIT_FOR(sd_busy && sd_drop_now)
    sd_drop_load = -1;
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 0, SK_SRC_SEQ, SK_KIND_ADDR, 4);
    check(sp_load_log.size() == sp_kgroups.size() + 1 && sp_load_log[load + 1].again &&
              sp_rewinds == 1, $sformatf(
          "%s: %0d loads, %0d rewinds", name, sp_load_log.size(), sp_rewinds));
  endtask

  // A V double error names its slot in address bits 1:0
  task automatic sp_v_dbe(string name, int p);
    sp_start(20, 20, 1, 72, 80);
    sp_wait_chunk(p);
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    cl_rd_pass   <= SK_PASS_W'(p);
    sp_err_valid <= 1'b1;
    sp_err_src   <= SK_SRC_V_RAM;
    sp_err_half  <= 1'b1;
    sp_err_addr  <= {8'd4, 8'd0, 16'h001d};
    @(negedge clk);
    sp_err_valid <= 1'b0;
    cl_rd_pass   <= '0;
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 1, SK_SRC_V_RAM, SK_KIND_RAM_DBE, {8'd4, 8'd0, 16'h001d});
    check(sp_rewinds == 1 && sp_load_log.size() == sp_kgroups.size(), $sformatf(
          "%s: %0d rewinds, %0d loads", name, sp_rewinds, sp_load_log.size()));
  endtask

  // An abort while the second k-group loads: the decoder is flushed, the
  // committed passes of the first k-group are written, and nothing is
  // logged
  task automatic sp_abort_in_load(string name);
    bit ok;
    sp_start(20, 20, 1, 72, 80);
    `WAIT_FOR(sd_busy && sp_load_log.size() == 2)
    job_abort <= 1'b1;
    @(negedge clk);
    job_abort <= 1'b0;
    sp_wait_done(ok);
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(sp_stopped && sp_status == SK_RES_ABORTED && !sp_suspect_valid && sp_logs.size() == 0,
          $sformatf("%s: status %0h, suspect %0b, %0d log entries", name, sp_status,
                    sp_suspect_valid, sp_logs.size()));
    check(sp_writes == sp_commits_at_stop && sp_retired == sp_writes &&
              sp_commits_at_stop == sp_kgroups[1].first_pass && !sd_busy, $sformatf(
          "%s: committed %0d at the stop, written %0d, retired %0d", name, sp_commits_at_stop,
          sp_writes, sp_retired));
    $display("%s: stopped with %0d passes written, %0d cycles", name, sp_writes,
             cycle - sp_cause_cycle);
  endtask

  // A load that waits on the bus for longer than the load bound, with the
  // memory slow but live: the bound counts none of it, so nothing is
  // logged, reloaded or rerun
  task automatic sp_slow_load(string name, int load);
    longint t0;
    int reloads;
    sd_slow_load   = load;
    sd_slow_cycles = LOAD_BOUND + 4000;
    sd_slow_bus    = 1'b1;
    sp_start(20, 20, 1, 72, 80);
    `WAIT_FOR(sd_busy && sd_loads == load + 1)
    t0 = cycle;
    `WAIT_FOR(!sd_busy)
    sd_slow_load = -1;
    check(cycle - t0 > LOAD_BOUND, $sformatf(
          "%s: load took %0d cycles, not above the bound", name, cycle - t0));
    sp_check_ok(name, 0);
    reloads = 0;
    foreach (sp_load_log[i]) if (sp_load_log[i].again) reloads++;
    check(reloads == 0 && sp_rewinds == 0, $sformatf(
          "%s: %0d reloads, %0d rewinds", name, reloads, sp_rewinds));
  endtask

  // The decoder holds load n off the bus past the load bound and then ends
  // it. The lost load is charged to the first pass of its k-group, and the
  // recovery takes the reload only from the idle decoder and rewinds after
  // the reload ends.
  task automatic sp_lost_load_wait(string name, int load);
    int p;
    longint rewind_cycle;
    sd_slow_load   = load;
    sd_slow_cycles = LOAD_BOUND + 6000;
    sd_slow_bus    = 1'b0;
    sp_start(20, 20, 1, 72, 80);
    p = sp_kgroups[load].first_pass;
    `WAIT_FOR(sd_busy && sd_loads == load + 1)
    sd_slow_load = -1;
    sp_fail[p] = 1'b1;
    fail_pending = 1'b1;
    `WAIT_FOR(dut.rewind)
    rewind_cycle = cycle;
    sp_check_ok(name, 1);
    sp_check_log(name, 0, p, 0, SK_SRC_SEQ, SK_KIND_ADDR, 4);
    check(sp_load_log.size() == sp_kgroups.size() + 1 && sp_load_log[load + 1].again &&
              sp_rewinds == 1, $sformatf(
          "%s: %0d loads, %0d rewinds", name, sp_load_log.size(), sp_rewinds));
    check(sd_reload_cycle > sd_slow_end_cycle && rewind_cycle > sd_reload_cycle, $sformatf(
          "%s: held load ended at %0d, reload taken at %0d, rewind at %0d", name,
          sd_slow_end_cycle, sd_reload_cycle, rewind_cycle));
  endtask

  // The decoder drops load n, and then holds its reload off the bus past the
  // load bound. The recovery neither rewinds nor lets a chunk read the
  // banks while the reload runs: the job stops with FAULT and the sequencer
  // as suspect, and the stop flushes the decoder.
  task automatic sp_lost_reload(string name, int load);
    bit ok;
    longint t0;
    int seq_logs;
    sd_drop_load   = load;
    sd_slow_reload = 1'b1;
    sd_slow_cycles = 3 * LOAD_BOUND;
    sd_slow_bus    = 1'b0;
    sp_start(20, 20, 1, 72, 80);
    `WAIT_FOR(sd_busy && sd_drop_now)
    sd_drop_load = -1;
    t0 = cycle;
    sp_wait_done(ok);
    sd_slow_reload = 1'b0;
    check(ok, {name, ": job ended"});
    if (!ok) return;
    seq_logs = 0;
    foreach (sp_logs[i]) if (sp_logs[i].src == SK_SRC_SEQ && sp_logs[i].syndrome == 4) seq_logs++;
    check(sp_status == SK_RES_FAULT && sp_suspect_valid && sp_suspect_src == SK_SRC_SEQ, $sformatf(
          "%s: status %0h, suspect %0b %0d", name, sp_status, sp_suspect_valid, sp_suspect_src));
    check(seq_logs == 2 && sp_logs.size() == 2 && sp_rewinds == 0 && !sd_busy, $sformatf(
          "%s: %0d load entries of %0d, %0d rewinds, decoder busy %0b", name, seq_logs,
          sp_logs.size(), sp_rewinds, sd_busy));
    check(sp_writes == sp_commits && sp_retired == sp_writes &&
              sp_commits == sp_kgroups[load].first_pass, $sformatf(
          "%s: committed %0d, written %0d, retired %0d", name, sp_commits, sp_writes, sp_retired));
    check(cycle - t0 <= 2 * LOAD_BOUND + STOP_LIMIT, $sformatf(
          "%s: job ended %0d cycles after the load was dropped", name, cycle - t0));
    $display("%s: stopped %0d cycles after the load was dropped, %0d passes written", name,
             cycle - t0, sp_writes);
  endtask

  task automatic run_sparse();
    sd_err_load    = -1;
    sd_drop_load   = -1;
    sd_slow_load   = -1;
    sd_slow_reload = 1'b0;
    sd_slow_cycles = 0;
    sd_slow_bus    = 1'b0;
    sw_drop        = 1'b0;
    sp_run_clean("sparse_two_kgroups", 20, 20, 1, 72, 80);
    sp_run_clean("sparse_partial_pad0", 9, 13, 0, 3, 70);
    sp_run_clean("sparse_conv1", 13, 9, 2, 20, 24);
    sp_run_clean("sparse_one_tile", 1, 1, 2, 5, 3);
    sp_bad_weights("sparse_bad_weights_first", 0);
    sp_run_clean("sparse_after_bad_weights", 9, 13, 0, 3, 70);
    sp_bad_weights("sparse_bad_weights_second", 1);
    sp_bank_dbe("sparse_bank_dbe", SK_SRC_WT_RAM, 3);
    sp_bank_dbe("sparse_list_dbe", SK_SRC_LIST_RAM, 30);
    sp_lane_rerun("sparse_lane_rerun", 5);
    sp_third_failure("sparse_third_failure", 2);
    sp_run_clean("sparse_after_third_failure", 9, 13, 0, 3, 70);
    sp_v_dbe("sparse_v_dbe", 7);
    sp_lost_chunk("sparse_lost_chunk", 4, 0);
    sp_lost_chunk("sparse_lost_last_chunk", 6, 1);
    sp_lost_load("sparse_lost_load", 1);
    sp_run_clean("sparse_after_lost_load", 9, 13, 0, 3, 70);
    sp_abort_in_load("sparse_abort_in_load");
    sp_run_clean("sparse_after_abort", 20, 20, 1, 72, 80);
    sp_slow_load("sparse_slow_load", 1);
    sp_lost_load_wait("sparse_lost_load_wait", 1);
    sp_run_clean("sparse_after_lost_load_wait", 9, 13, 0, 3, 70);
    sp_lost_reload("sparse_lost_reload", 1);
    sp_run_clean("sparse_after_lost_reload", 9, 13, 0, 3, 70);
    check(sw_waits > 0, "chunk commands taken while another ran");
    $display("%0d chunk commands taken while another ran", sw_waits);
  endtask
