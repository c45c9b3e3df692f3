// ---------------------------------------------------------------------------
// sk_sparse_campaign.svh : fault campaign of the sparse build
// ---------------------------------------------------------------------------
class sk_sparse_campaign extends sk_campaign;
  localparam int unsigned SparseFlipTarget = 500;
  localparam int unsigned DeepJobEvery = 25;
  localparam int unsigned LoadJobPct = 20;

  // Cycles from a chunk command to the first slot at PE (0, 0), and to the
  // accumulate stage's first add
  localparam int unsigned WalkLead = 9;
  localparam int unsigned WalkCheckLead = 27;

  // RAMs found through VPI, by array and half; -1 where none
  int              home_v            [16] [2];
  int              guest_v           [16] [2];
  int              bank_ram          [16];
  int              list_ram          [16];
  int              list_shared;
  int              acc_ram           [16] [2];

  // blocks of every array in each k-group of the job, and in the k-group
  // of the flip being drawn or placed
  int              group_count       [] [16];
  int              group_most        [];
  int              array_count       [16];
  int              most_blocks;
  int unsigned     sw_record         [];
  int unsigned     load_kb0;
  longint unsigned load_done;

  function new(sk_env environment);
    super.new(environment);
    run_name    = "sparse_campaign";
    flip_target = SparseFlipTarget;
  endfunction

  // -------------------------------------------------------------------------
  // Classes
  // -------------------------------------------------------------------------
  // Array registers 40, walkers 6, row indices 4, decoder 4, transform
  // pipelines and their checks 14, RAM words 32; the dense weight transform
  // and its row tag are left out
  virtual function int unsigned class_share(int kind);
    case (kind)
      SK_FLIP_PE_PSUM:        return 6;
      SK_FLIP_PE_PROD:        return 4;
      SK_FLIP_PE_V0:          return 3;
      SK_FLIP_PE_V:           return 4;
      SK_FLIP_PE_W_ACTIVE:    return 4;
      SK_FLIP_PE_W_SHADOW:    return 3;
      SK_FLIP_PE_CONTROL:     return 2;
      SK_FLIP_CHECKSUM:       return 3;
      SK_FLIP_SKEW:           return 3;
      SK_FLIP_DESKEW:         return 2;
      SK_FLIP_ACC_STAGE:      return 4;
      SK_FLIP_ARRAY_CHECK:    return 2;
      SK_FLIP_WALKER:         return 6;
      SK_FLIP_ROW_INDEX:      return 4;
      SK_FLIP_DECODER:        return 4;
      SK_FLIP_XFORM_IN:       return 5;
      SK_FLIP_XFORM_IN_CHECK: return 2;
      SK_FLIP_OUT_XFORM:      return 4;
      SK_FLIP_OUT_CHECK:      return 3;
      SK_FLIP_RAM_ACT:        return 3;
      SK_FLIP_RAM_V:          return 4;
      SK_FLIP_RAM_GUEST_V:    return 5;
      SK_FLIP_RAM_WT:         return 6;
      SK_FLIP_RAM_LIST:       return 5;
      SK_FLIP_RAM_ACC:        return 6;
      SK_FLIP_RAM_STG:        return 3;
      default:                return 0;
    endcase
  endfunction

  virtual function sk_stage_e stage_of(sk_flip_class_e kind);
    if (kind == SK_FLIP_DECODER) return SK_STAGE_LOAD;
    if (kind == SK_FLIP_RAM_GUEST_V) return SK_STAGE_FILL;
    if (kind == SK_FLIP_RAM_LIST) return SK_STAGE_ACC;
    return super.stage_of(kind);
  endfunction

  virtual function bit row_index_site(string name);
    if (find(name, ".u_wt.") >= 0) return 0;
    return super.row_index_site(name);
  endfunction

  virtual function sk_flip_class_e cluster_class(string name);
    if (find(name, ".u_walk.") >= 0) return SK_FLIP_WALKER;
    return super.cluster_class(name);
  endfunction

  virtual function void place_site(sk_flip flip);
    super.place_site(flip);
    if (find(flip.site, ".u_walk.") >= 0) flip.array = index_after(flip.site, "g_walk");
  endfunction

  // -------------------------------------------------------------------------
  // Sites
  // -------------------------------------------------------------------------
  static function int half_of(string path);
    int half = index_after(path, "g_half");
    return (half < 0) ? 0 : half;
  endfunction

  // The sparse scratchpad's RAMs by their place in the hierarchy; +RAMS
  // lists every RAM under the scratchpad
  function bit scan_rams();
    int count = sk_ram_scan("sk_tb_top.u_dut.u_spad");
    bit ok = 1;

    foreach (home_v[a]) begin
      home_v[a]  = '{-1, -1};
      guest_v[a] = '{-1, -1};
      acc_ram[a] = '{-1, -1};
      bank_ram[a] = -1;
      list_ram[a] = -1;
    end
    list_shared = -1;
    for (int i = 0; i < count; i++) begin
      string path = sk_ram_path(i);
      int    half = half_of(path);
      if ($test$plusargs("RAMS"))
        $display("  ram %0d: %s, %0d words of %0d bits", i, path, sk_ram_depth(i), sk_ram_width(i));
      if (find(path, ".g_vb[") >= 0) begin
        // One RAM holds the home codeword in its low half and the guest
        // codeword in its high half
        home_v[index_after(path, "g_vb")][half]  = i;
        guest_v[index_after(path, "g_vb")][half] = i;
      end else if (find(path, ".g_acc[") >= 0) begin
        acc_ram[index_after(path, "g_acc")][half] = i;
      end else if (find(path, ".u_wb") >= 0) begin
        bank_ram[index_after(path, "g_array")] = i;
      end else if (find(path, ".u_bl") >= 0) begin
        if (index_after(path, "g_array") >= 0) list_ram[index_after(path, "g_array")] = i;
        else list_shared = i;
      end
    end
    foreach (home_v[a]) begin
      ok &= home_v[a][0] >= 0 && home_v[a][1] >= 0 && guest_v[a][0] >= 0 && guest_v[a][1] >= 0;
      ok &= acc_ram[a][0] >= 0 && acc_ram[a][1] >= 0 && bank_ram[a] >= 0;
      ok &= list_ram[a] >= 0 || list_shared >= 0;
    end
    if (!ok) sk_report::fail($sformatf("campaign: sparse RAMs not found among the %0d", count));
    return ok;
  endfunction

  virtual function bit scan_sites();
    int first = sk_flip_scan("sk_tb_top.u_dut.g_sparse.u_sparse_dec", "_reg");
    int last  = sk_flip_count();

    if (first < 0 || last == first) begin
      sk_report::fail("campaign: no public registers in the sparse decoder");
      return 0;
    end
    for (int index = first; index < last; index++) add_site(SK_FLIP_DECODER, index);
    if (!super.scan_sites()) return 0;
    return scan_rams();
  endfunction

  // -------------------------------------------------------------------------
  // Pass geometry
  // -------------------------------------------------------------------------
  // Regions and their Z order as in the dense build, with the k-groups
  // outermost. A sparse sub-block is an aligned 2x2 square of tiles
  // (regions start on even tiles), so an edge square holds only the tiles
  // that exist.
  virtual function void campaign_passes(sk_layer layer, output sk_pass_t passes[$]);
    sk_pass_t dense[$];
    sk_pass_t ordered[$];
    sk_pass_t pass;
    layer_passes(layer, dense);
    for (int unsigned kb0 = 0; kb0 < layer.kb_count; kb0 += group_kbs(layer.cb_count))
    foreach (dense[d]) if (dense[d].kb0 == kb0) ordered.push_back(dense[d]);
    dense = ordered;
    passes.delete();
    pass.ntiles = 0;
    foreach (dense[d]) begin
      for (int unsigned slot = 0; slot < dense[d].ntiles; slot++) begin
        int unsigned ty = dense[d].ty[slot];
        int unsigned tx = dense[d].tx[slot];
        if (pass.ntiles != 0
            && (pass.ntiles == 4 || pass.ty[0] / 2 != ty / 2 || pass.tx[0] / 2 != tx / 2
                || pass.kb0 != dense[d].kb0)) begin
          passes.push_back(pass);
          pass.ntiles = 0;
        end
        if (pass.ntiles == 0) begin
          foreach (pass.ty[i]) begin
            pass.ty[i] = 0;
            pass.tx[i] = 0;
          end
          pass.kb0 = dense[d].kb0;
          pass.nkb = dense[d].nkb;
        end
        pass.ty[pass.ntiles] = ty;
        pass.tx[pass.ntiles] = tx;
        pass.ntiles++;
      end
    end
    if (pass.ntiles != 0) passes.push_back(pass);
  endfunction

  // Chunks of 8 cbs, the last one partial
  virtual function void chunk_span(int unsigned chunk, output int unsigned cb0,
                                   output int unsigned ncb);
    cb0 = 8 * chunk;
    ncb = (job.cb_count - cb0 < 8) ? job.cb_count - cb0 : 8;
  endfunction

  // -------------------------------------------------------------------------
  // Monitor
  // -------------------------------------------------------------------------
  // A chunk command of a pass still in flight with the record index of the
  // command taken is its rerun; any other starts the next pass
  virtual function void sample_events();
    super.sample_events();
    if (sk_tb_top.u_dut.sw_valid && sk_tb_top.u_dut.sw_ready && sk_tb_top.u_dut.sw_chunk == 0) begin
      int pass = int'(acc_next);
      int low  = int'(drain_next) - 2;
      for (int q = int'(acc_next) - 1; q >= 0 && q >= low; q--) begin
        if (acc_start[q] != 0 && sw_record[q] == sk_tb_top.u_dut.sw_pass) pass = q;
      end
      if (pass < acc_start.size()) begin
        acc_start[pass] = env.sys.cycle;
        acc_half[pass]  = sk_tb_top.u_dut.sw_acc_half;
        sw_record[pass] = sk_tb_top.u_dut.sw_pass;
        acc_next        = pass + 1;
      end
    end
    if (sk_tb_top.u_dut.sd_valid && sk_tb_top.u_dut.sd_ready && load_start == 0
        && sk_tb_top.u_dut.sd_kb0 == load_kb0)
      load_start = env.sys.cycle;
    if (sk_tb_top.u_dut.sd_done && load_start != 0 && load_done == 0) load_done = env.sys.cycle;
  endfunction

  virtual function bit may_fire(sk_flip flip);
    return flip.stage != SK_STAGE_LOAD || load_done == 0;
  endfunction

  // -------------------------------------------------------------------------
  // Flip plan
  // -------------------------------------------------------------------------
  function void count_blocks();
    sk_sparse_layer layer;

    group_count = new[job_groups];
    group_most  = new[job_groups];
    if (!$cast(layer, job)) return;
    for (int unsigned group = 0; group < job_groups; group++) begin
      int          counts[16];
      int unsigned kbs = job.kb_count - group * job_group_kbs;
      if (kbs > job_group_kbs) kbs = job_group_kbs;
      if (job.op == 2) begin
        foreach (counts[r]) counts[r] = int'(kbs * job.cb_count);
      end else begin
        layer.group_blocks(group, counts);
      end
      group_count[group] = counts;
      group_most[group]  = 0;
      foreach (counts[r]) if (counts[r] > group_most[group]) group_most[group] = counts[r];
    end
  endfunction

  function void use_group(int pass);
    int unsigned group = job_passes[pass].kb0 / job_group_kbs;
    array_count = group_count[group];
    most_blocks = group_most[group];
  endfunction

  // Array sites are aimed at the span in which their own array takes
  // blocks, and the decoder at the k-group load
  virtual function longint unsigned draw_delay(sk_flip flip, sk_pass_t pass, output bit aimed);
    int blocks = (flip.array >= 0) ? array_count[flip.array] : most_blocks;
    int row = index_after(flip.site, "g_row");
    int col = index_after(flip.site, "g_col");
    longint unsigned lead;

    aimed = 1;
    if (flip.stage == SK_STAGE_LOAD) begin
      longint unsigned span = 4 * longint'(most_blocks) * 16
                            + longint'(pass.nkb) * (env.mem.read_latency + 20) + 40;
      return $urandom_range(0, int'(span));
    end
    if (flip.kind == SK_FLIP_RAM_WT || flip.kind == SK_FLIP_RAM_LIST)
      return $urandom_range(0, 4 * ((most_blocks > 0) ? most_blocks : 1) - 1);
    if (flip.is_ram()) return 0;
    if (flip.stage != SK_STAGE_ACC) return super.draw_delay(flip, pass, aimed);
    if (blocks == 0) begin
      aimed = 0;
      return 0;
    end
    if (flip.kind == SK_FLIP_WALKER) lead = 0;
    else if (row >= 0 && col >= 0) lead = WalkLead + longint'(row + col);
    else if (flip.kind == SK_FLIP_ACC_STAGE || flip.kind == SK_FLIP_ARRAY_CHECK) lead = WalkCheckLead;
    else lead = WalkLead;
    return lead + $urandom_range(0, 4 * blocks - 1);
  endfunction

  // One flip per pass, as in the dense campaign, or one decoder flip in the
  // load of one k-group of the job and none other, so that every wrong
  // output of the job belongs to it. That flip stands for the first pass of
  // its k-group.
  virtual function void plan_job();
    bit load_job = $urandom_range(0, 99) < LoadJobPct;
    int load_pass = 0;

    count_blocks();
    load_kb0 = $urandom_range(0, job_groups - 1) * job_group_kbs;
    while (load_pass + 1 < job_passes.size() && job_passes[load_pass].kb0 != load_kb0)
      load_pass++;
    sw_record = new[job_passes.size()];
    load_done = 0;
    job_flips.delete();
    pass_flip = new[job_passes.size()];
    for (int p = 0; p < job_passes.size(); p++) begin
      sk_flip flip;
      bit     aimed = 0;
      if (load_job && p != load_pass) continue;
      flip = new_flip(p);
      use_group(p);
      while (!aimed) begin
        flip.kind  = load_job ? SK_FLIP_DECODER : draw_class();
        flip.stage = stage_of(flip.kind);
        flip.array = -1;
        if (flip.kind == SK_FLIP_DECODER && !load_job) continue;
        if (!flip.is_ram()) pick_register(flip);
        flip.delay = draw_delay(flip, job_passes[p], aimed);
      end
      pass_flip[p] = flip;
      job_flips.push_back(flip);
    end
  endfunction

  function int busy_array();
    int choices[$];
    foreach (array_count[r]) if (array_count[r] > 0) choices.push_back(r);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(0, choices.size() - 1)];
  endfunction

  function int list_length(int array);
    return int'(sk_tb_top.u_dut.sd_len[7*array+:7]);
  endfunction

  // A VPI word: a given address, or the address of the count-th write to
  // the RAM after the stage has started
  function void vpi_word(sk_flip flip, int ram, string name, int addr, int unsigned count,
                         int first_bit = 0, int width = 0);
    flip.ram_index    = ram;
    flip.word         = new();
    flip.word.kind    = SK_SITE_V;
    flip.word.half    = half_of(sk_ram_path(ram));
    flip.word.addr    = addr;
    flip.word.name    = name;
    flip.any_address  = count != 0;
    flip.write_target = count;
    if (width == 0) width = sk_ram_width(ram) - first_bit;
    flip.bit_index    = first_bit + $urandom_range(0, width - 1);
    flip.word.bits    = '{flip.bit_index};
    flip.site         = flip.word.describe();
  endfunction

  virtual function void place_word(sk_flip flip);
    sk_pass_t    pass = job_passes[flip.pass];
    int          array;
    int unsigned v_half = fills[flip.pass].v_half;
    int unsigned fill_writes = pass.ntiles * fills[flip.pass].ncb;
    int          length;

    use_group(flip.pass);
    array          = busy_array();
    flip.ram_index = -1;
    case (flip.kind)
      SK_FLIP_RAM_V, SK_FLIP_RAM_GUEST_V: begin
        array = $urandom_range(0, 15);
        if (flip.kind == SK_FLIP_RAM_V)
          vpi_word(flip, home_v[array][v_half], $sformatf("home v[%0d]", array), 0,
                   $urandom_range(1, fill_writes), 0, sk_ram_width(home_v[array][v_half]) / 2);
        else
          vpi_word(flip, guest_v[array][v_half], $sformatf("guest v[%0d]", array), 0,
                   $urandom_range(1, fill_writes), sk_ram_width(guest_v[array][v_half]) / 2);
      end
      SK_FLIP_RAM_WT: begin
        length = (array < 0) ? 0 : list_length(array);
        if (length == 0) return;
        vpi_word(flip, bank_ram[array], $sformatf("bank[%0d]", array),
                 $urandom_range(0, 4 * length - 1), 0);
      end
      SK_FLIP_RAM_LIST: begin
        length = (array < 0) ? 0 : list_length(array);
        if (length == 0) return;
        if (list_ram[array] >= 0)
          vpi_word(flip, list_ram[array], $sformatf("list[%0d]", array),
                   $urandom_range(0, length - 1), 0);
        else
          vpi_word(flip, list_shared, "list", $urandom_range(0, length - 1), 0);
      end
      SK_FLIP_RAM_ACC: begin
        if (array < 0) return;
        vpi_word(flip, acc_ram[array][acc_half[flip.pass]], $sformatf("acc[%0d]", array), 0,
                 $urandom_range(1, array_count[array] * pass.ntiles));
      end
      SK_FLIP_RAM_STG: begin
        flip.word = sk_fault::ram_word(SK_SITE_STG, 0, int'(drain_stg_half[flip.pass]), 0, '{0});
        flip.any_address  = 1;
        flip.write_target = $urandom_range(1, pass.ntiles * pass.nkb);
        flip.bit_index    = $urandom_range(0, 287);
        flip.word.bits    = '{flip.bit_index};
        flip.site         = flip.word.describe();
      end
      default: super.place_word(flip);
    endcase
  endfunction

  // -------------------------------------------------------------------------
  // Attribution
  // -------------------------------------------------------------------------
  // A guest block of position p runs on array p + 1, so an array site can
  // be reported under its own position or the one before
  virtual function bit site_fits(sk_flip flip, int unsigned source, int unsigned kind);
    bit any_array = source < Arrays;
    bit near_array = flip.array >= 0 && any_array
                  && (int'(source) == flip.array || int'(source) == (flip.array + 15) % 16);
    if (source == SrcSeq) return 1;
    case (flip.kind)
      SK_FLIP_RAM_GUEST_V: return source == SrcVRam;
      SK_FLIP_RAM_LIST:    return source == SrcListRam;
      SK_FLIP_WALKER:
      return near_array || source == SrcAccTag || source == SrcListRam || source == SrcWtRam
          || source == SrcVRam;
      SK_FLIP_DECODER:
      return any_array || source == SrcAccTag || source == SrcListRam || source == SrcWtRam;
      SK_FLIP_RAM_ACT, SK_FLIP_RAM_V, SK_FLIP_RAM_WT, SK_FLIP_RAM_ACC, SK_FLIP_RAM_STG,
      SK_FLIP_XFORM_IN, SK_FLIP_XFORM_IN_CHECK, SK_FLIP_OUT_XFORM, SK_FLIP_OUT_CHECK:
      return super.site_fits(flip, source, kind);
      default: begin
        if (source == SrcAccTag) return 1;
        return (flip.array < 0) ? any_array : near_array;
      end
    endcase
  endfunction

  virtual function bit campaign_model(sk_layer layer);
    int status = env.scoreboard.run_model(layer, layer.k);
    if (status != 0)
      sk_report::fail($sformatf("%s: reference model returned %0d", layer.name, status));
    return status == 0;
  endfunction

  // -------------------------------------------------------------------------
  // sparse_campaign
  // -------------------------------------------------------------------------
  // Random sparse layers of the dense campaign's draw, one 1x1 layer in
  // eight, and every 25th job a 16x16x64 to 64 layer whose lists hold about
  // 26 blocks per array
  function sk_layer sparse_campaign_layer(int unsigned index);
    string          name = $sformatf("sparse_campaign_%0d", index);
    sk_sparse_layer layer;
    int unsigned    op = ($urandom_range(0, 7) == 0) ? 2 : $urandom_range(0, 1);
    int unsigned    h;
    int unsigned    w;
    int unsigned    c;
    int unsigned    k;

    if (index % DeepJobEvery == DeepJobEvery / 2) begin
      layer = sparse_layer({name, "_deep"}, 1, 16, 16, 64, 64);
      layer.occupancy_pct = 40;
    end else begin
      campaign_sizes(6, 24, 8, 20, h, w, c, k);
      layer = sparse_layer(name, op, h, w, c, k);
      layer.occupancy_pct = $urandom_range(20, 95);
      if ($urandom_range(0, 3) == 0) layer.from_dense = 1;
    end
    sparse_spread(layer);
    layer.build();
    env.load(layer);
    sk_report::note(layer.describe());
    return layer;
  endfunction

  task sparse_campaign();
    int unsigned totals       [5];
    int unsigned missed_count;
    real         covered;

    if (!sparse_build_needed("sparse_campaign")) return;
    fault_setup();
    env.mem.read_latency  = $urandom_range(8, 30);
    env.mem.write_latency = $urandom_range(8, 30);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));
    if (!scan_sites()) return;

    while (counted.size() < flip_target) begin
      run_job(sparse_campaign_layer(jobs));
      if (jobs > 20 * flip_target) begin
        sk_report::fail($sformatf(
                        "campaign: only %0d flips counted in %0d jobs", counted.size(), jobs));
        break;
      end
    end

    report(totals, missed_count, covered);
  endtask
endclass
