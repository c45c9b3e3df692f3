// ---------------------------------------------------------------------------
// sk_tests_detect.svh : address, tag and decode placement tests
// ---------------------------------------------------------------------------
// Included inside class sk_tests, after the retry tests.

  task detect_tests(string name, output bit found);
    found = 1'b1;
    case (name)
      "detect_xform_addr": detect_xform_addr();
      "detect_acc_tag":    detect_acc_tag();
      "detect_decoded":    detect_decoded();
      "detect_fill_overlap": detect_fill_overlap();
      "detect_swap_skew":  detect_swap_skew();
      "detect_drain_addr": detect_drain_addr();
      default:             found = 1'b0;
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Sites
  // -------------------------------------------------------------------------
  typedef enum int {
    DET_ACT_ADDR,
    DET_ACT_ENABLE,
    DET_FILL_CMD,
    DET_ISSUE_SLOT,
    DET_V_ADDR,
    DET_V_HALF,
    DET_V_ENABLE,
    DET_ACT_HALF,
    DET_TAG_KB,
    DET_TAG_SLOT,
    DET_TAG_HALF,
    DET_TAG_FIRST,
    DET_TAG_PASS,
    DET_ACC_RD_ADDR,
    DET_ACC_WR_ADDR,
    DET_ACC_WR_HALF,
    DET_ACC_CODE,
    DET_ACT_CODE,
    DET_WT_CODE,
    DET_DRAIN_CMD,
    DET_DRAIN_LOOP,
    DET_DRAIN_ACC_ADDR,
    DET_DRAIN_TAG,
    DET_DRAIN_ROW,
    DET_DRAIN_STG_ADDR
  } sk_detect_site_e;

`define SK_DET_IN sk_tb_top.u_dut.u_xform.u_in
`define SK_DET_CL sk_tb_top.u_dut.u_cluster
`define SK_DET_ACC sk_tb_top.u_dut.u_cluster.u_acc_stage
`define SK_DET_SPAD sk_tb_top.u_dut.u_spad
`define SK_DET_OUT sk_tb_top.u_dut.u_out

// A generate index must be a constant, so each bank or array is a case item
`define SK_DET_EACH(M) \
  `M(0) `M(1) `M(2) `M(3) `M(4) `M(5) `M(6) `M(7) \
  `M(8) `M(9) `M(10) `M(11) `M(12) `M(13) `M(14) `M(15)

`define SK_DET_ACC_CODE(p) \
  p: `SK_DET_SPAD.g_acc[p].u_dacc_port.data_reg[index] <= \
     ~`SK_DET_SPAD.g_acc[p].u_dacc_port.data_reg[index];

`define SK_DET_ACT_CODE(b) \
  b: `SK_DET_SPAD.g_act[b].u_port.data_reg[index] <= ~`SK_DET_SPAD.g_act[b].u_port.data_reg[index];

  // Register widths: an activation address, and the codewords of an
  // activation, an accumulator and a weight row word
  localparam int DET_ACT_AW = 10;
  localparam int DET_ACT_CW = 72;
  localparam int DET_ACC_CW = 9 * 39 + 14;
  localparam int DET_WT_CW = 9 * 72;
  localparam int DET_SRC_OUT = 23;  // output unit, which repeats a drain

  int unsigned detect_rewinds;
  int unsigned detect_repeats;

  // Flips one bit of the site once it holds a live item, on a falling edge.
  // unit is the bank or array where the site has one per bank or array, and
  // index the bit within the register.
  task flip_detect(sk_detect_site_e site, int unsigned unit, int unsigned index,
                   longint unsigned limit, output bit done);
    longint unsigned begun = env.sys.cycle;

    done = 0;
    while (fault.armed && env.sys.cycle - begun < limit && !done) begin
      @(negedge env.sys.clk);
      case (site)
        DET_ACT_ADDR:
        if (`SK_DET_IN.valid_pipe_reg[3] === 1'b1 && `SK_DET_IN.act_rd_en_reg[unit] === 1'b1) begin
          `SK_DET_IN.act_rd_addr_reg[unit*DET_ACT_AW+index] <=
              ~`SK_DET_IN.act_rd_addr_reg[unit*DET_ACT_AW+index];
          done = 1;
        end
        DET_ACT_ENABLE:
        if (`SK_DET_IN.valid_pipe_reg[3] === 1'b1 && `SK_DET_IN.act_rd_en_reg[unit] === 1'b1) begin
          `SK_DET_IN.act_rd_en_reg[unit] <= 1'b0;
          done = 1;
        end
        DET_FILL_CMD:
        if (`SK_DET_IN.issue_reg === 1'b1) begin
          `SK_DET_IN.tile_x_reg[index] <= ~`SK_DET_IN.tile_x_reg[index];
          done = 1;
        end
        DET_ISSUE_SLOT:
        if (`SK_DET_IN.issue_reg === 1'b1) begin
          `SK_DET_IN.slot_reg[index] <= ~`SK_DET_IN.slot_reg[index];
          done = 1;
        end
        DET_V_ADDR:
        if (`SK_DET_IN.valid_pipe_reg[8] === 1'b1) begin
          // bits 21 to 23 of the tag pipes are stage 8, the V write
          if (index < 3)
            `SK_DET_IN.slot_pipe_reg[21+index] <= ~`SK_DET_IN.slot_pipe_reg[21+index];
          else
            `SK_DET_IN.cb_local_pipe_reg[18+index] <= ~`SK_DET_IN.cb_local_pipe_reg[18+index];
          done = 1;
        end
        DET_V_HALF:
        if (`SK_DET_IN.valid_pipe_reg[8] === 1'b1) begin
          `SK_DET_IN.v_half_reg <= ~`SK_DET_IN.v_half_reg;
          done = 1;
        end
        DET_V_ENABLE:
        if (`SK_DET_IN.valid_pipe_reg[8] === 1'b1) begin
          `SK_DET_IN.valid_pipe_reg[8] <= 1'b0;
          done = 1;
        end
        DET_ACT_HALF:
        if (`SK_DET_IN.valid_pipe_reg[2] === 1'b1) begin
          `SK_DET_IN.act_half_pipe_reg[2] <= ~`SK_DET_IN.act_half_pipe_reg[2];
          done = 1;
        end
        DET_TAG_KB:
        if (`SK_DET_CL.tag_valid_reg[7] === 1'b1) begin
          `SK_DET_CL.tag_kb_reg[7] <= `SK_DET_CL.tag_kb_reg[7] ^ (3'd1 << index);
          done = 1;
        end
        DET_TAG_SLOT:
        if (`SK_DET_CL.tag_valid_reg[7] === 1'b1) begin
          `SK_DET_CL.tag_slot_reg[7] <= `SK_DET_CL.tag_slot_reg[7] ^ (3'd1 << index);
          done = 1;
        end
        DET_TAG_HALF:
        if (`SK_DET_CL.tag_valid_reg[7] === 1'b1) begin
          `SK_DET_CL.tag_half_reg[7] <= ~`SK_DET_CL.tag_half_reg[7];
          done = 1;
        end
        DET_TAG_FIRST:
        if (`SK_DET_CL.tag_valid_reg[7] === 1'b1) begin
          `SK_DET_CL.tag_first_reg[7] <= ~`SK_DET_CL.tag_first_reg[7];
          done = 1;
        end
        DET_TAG_PASS:
        if (`SK_DET_CL.tag_valid_reg[7] === 1'b1) begin
          `SK_DET_CL.tag_pass_reg[7] <= `SK_DET_CL.tag_pass_reg[7] ^ (4'd1 << index);
          done = 1;
        end
        DET_ACC_RD_ADDR:
        if (`SK_DET_ACC.tag_valid_reg[1] === 1'b1) begin
          `SK_DET_ACC.tag_addr_reg[1] <= `SK_DET_ACC.tag_addr_reg[1] ^ (6'd1 << index);
          done = 1;
        end
        DET_ACC_WR_ADDR:
        if (`SK_DET_ACC.wr_en_reg === 1'b1) begin
          `SK_DET_ACC.wr_addr_reg[index] <= ~`SK_DET_ACC.wr_addr_reg[index];
          done = 1;
        end
        DET_ACC_WR_HALF:
        if (`SK_DET_ACC.wr_en_reg === 1'b1) begin
          `SK_DET_ACC.wr_half_reg <= ~`SK_DET_ACC.wr_half_reg;
          done = 1;
        end
        DET_ACC_CODE:
        if (sk_tb_top.u_dut.u_out.acc_pipe_valid[1] === 1'b1) begin
          case (unit)
            `SK_DET_EACH(SK_DET_ACC_CODE)
            default: ;
          endcase
          done = 1;
        end
        DET_ACT_CODE:
        if (`SK_DET_IN.valid_pipe_reg[5] === 1'b1 && `SK_DET_IN.ret_xf_en_reg[unit] === 1'b1) begin
          case (unit)
            `SK_DET_EACH(SK_DET_ACT_CODE)
            default: ;
          endcase
          done = 1;
        end
        DET_DRAIN_CMD:
        if (`SK_DET_OUT.state_reg === 3'd1) begin
          `SK_DET_OUT.nkb_reg[index] <= ~`SK_DET_OUT.nkb_reg[index];
          done = 1;
        end
        DET_DRAIN_LOOP:
        if (`SK_DET_OUT.state_reg === 3'd1) begin
          `SK_DET_OUT.kb_reg[index] <= ~`SK_DET_OUT.kb_reg[index];
          done = 1;
        end
        DET_DRAIN_ACC_ADDR:
        if (`SK_DET_OUT.dacc_rd_en_reg === 1'b1) begin
          `SK_DET_OUT.dacc_rd_addr_reg[index] <= ~`SK_DET_OUT.dacc_rd_addr_reg[index];
          done = 1;
        end
        DET_DRAIN_TAG:
        if (`SK_DET_OUT.u_xform.valid_reg[0] === 1'b1) begin
          `SK_DET_OUT.u_xform.tag_reg[index] <= ~`SK_DET_OUT.u_xform.tag_reg[index];
          done = 1;
        end
        DET_DRAIN_ROW:
        if (`SK_DET_OUT.u_xform.valid_reg[0] === 1'b1) begin
          `SK_DET_OUT.u_xform.row_reg[index] <= ~`SK_DET_OUT.u_xform.row_reg[index];
          done = 1;
        end
        DET_DRAIN_STG_ADDR:
        if (`SK_DET_OUT.stg_wr_en_reg === 1'b1) begin
          `SK_DET_OUT.stg_wr_addr_reg[index] <= ~`SK_DET_OUT.stg_wr_addr_reg[index];
          done = 1;
        end
        default:
        if (sk_tb_top.u_dut.wx_valid === 1'b1) begin
          `SK_DET_SPAD.u_wt_port.data_reg[index] <= ~`SK_DET_SPAD.u_wt_port.data_reg[index];
          done = 1;
        end
      endcase
    end
  endtask

  // Counts rewinds while the job runs
  task count_rewinds();
    while (fault.armed) begin
      @(negedge env.sys.clk);
      if (sk_tb_top.u_dut.u_seq.rewind === 1'b1) detect_rewinds++;
      if (sk_tb_top.u_dut.u_seq.u_pass.dr_repeat === 1'b1) detect_repeats++;
    end
  endtask

  // -------------------------------------------------------------------------
  // One job with one flip
  // -------------------------------------------------------------------------
  // The flip lands once the first pass has accumulated, so earlier passes
  // have committed and later ones are in flight. With a source given, the
  // flip must be reported with that source and the address kind, and
  // recovered: a rewind (a repeated drain for the output unit's checks),
  // status OK, no suspect and exact output. Without one, the flip must be
  // corrected: no report, no rewind and exact output.
  // Assertions are off while the job runs, because the flip misroutes an
  // item by construction and the unit checkers see it. This simulator
  // switches every assertion at once, so the job is judged by its status,
  // log and output.
  task detect_job(sk_detect_site_e site, int unsigned unit, int unsigned index, int source);
    sk_layer         layer;
    string           what;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0        [$];
    longint unsigned bound;
    bit              flipped;
    bit              ended;

    layer = make_layer($sformatf("detect_%s", site.name()), 1, 8, 16, 20, 20, 1);
    what  = $sformatf("%s unit %0d bit %0d in %s", site.name(), unit, index, layer.name);
    bound = job_bound(layer);

    env.read(sk_reg::job_count, count_before);
    detect_rewinds = 0;
    detect_repeats = 0;
    flipped        = 0;
    fault.armed    = 1;
    fork
      begin
        bit done;
        fault.wait_passes(1, bound, done);
        if (done) flip_detect(site, unit, index, bound, done);
        if (done) begin
          flipped = 1;
          sk_report::note($sformatf("fault: flipped %s at cycle %0d", what, env.sys.cycle));
        end
      end
      count_rewinds();
    join_none
    $assertoff;
    start_job(layer);
    wait_end(what, bound, ended);
    fault.armed = 0;
    env.cycles(2);
    $asserton;
    if (!ended) return;

    sk_report::check(flipped, $sformatf("%s: the deposit never fired", what));
    check_end(what, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after a transient", what, suspect));
    retry_log(what, data0);
    if (source >= 0) begin
      sk_report::check(log_count(data0, source, 7) >= 1, $sformatf(
                       "%s: no log entry with source %0d and kind 7", what, source));
      if (source == DET_SRC_OUT) begin
        sk_report::check(detect_rewinds + detect_repeats >= 1, $sformatf(
                         "%s: no rewind and no repeated drain", what));
      end else begin
        sk_report::check(detect_rewinds >= 1, $sformatf("%s: no rewind", what));
      end
    end else begin
      sk_report::check(data0.size() == 0, $sformatf(
                       "%s: %0d log entries for a corrected flip", what, data0.size()));
      sk_report::check(detect_rewinds == 0, $sformatf(
                       "%s: %0d rewinds for a corrected flip", what, detect_rewinds));
    end
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // detect_xform_addr
  // -------------------------------------------------------------------------
  // The input transform's read requests, V writes, held command and issue
  // counter: each flip is seen by the address checks and the fill is
  // redone.
  task detect_xform_addr();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    detect_job(DET_ACT_ADDR, $urandom_range(0, 15), $urandom_range(0, DET_ACT_AW - 1), 22);
    detect_job(DET_ACT_ENABLE, $urandom_range(0, 15), 0, 22);
    detect_job(DET_FILL_CMD, 0, $urandom_range(0, 8 * 12 - 1), 22);
    detect_job(DET_ISSUE_SLOT, 0, $urandom_range(0, 2), 22);
    detect_job(DET_V_ADDR, 0, $urandom_range(0, 5), 22);
    detect_job(DET_V_HALF, 0, 0, 22);
    detect_job(DET_V_ENABLE, 0, 0, 22);
  endtask

  // -------------------------------------------------------------------------
  // detect_fill_overlap
  // -------------------------------------------------------------------------
  // A V fill is taken while the windows of the one before are still in
  // flight. A flip of the activation read half of a window is seen by the
  // read half check. Then, on a 8x16x20 to 20 layer whose passes have one
  // chunk each, an activation double error is put in the word at region
  // pixel (6, 1), cb 0, after the region fill writes it. Only tiles (2, 0)
  // and (3, 0) of the second pass read it, and tile (2, 0) is the first
  // window of that pass's fill, which starts while the fill of the first
  // pass still runs its checks, which the test checks. The refetch must
  // name the second pass's patch, or the rerun fails on the same word until
  // the job stops.
  task detect_fill_overlap();
    sk_layer         layer;
    sk_fault_site    site;
    string           what;
    int              bits         [$];
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0        [$];
    int unsigned     width;
    int unsigned     height;
    int unsigned     bank_cols;
    longint unsigned bound;
    bit              ended;
    bit              overlap_seen;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    detect_job(DET_ACT_HALF, 0, 0, 22);

    layer = make_layer("fill_overlap", 1, 8, 16, 20, 20, 0);
    region_shape(layer.cb_count, width, height, bank_cols);
    bit_pair(72, bits);
    site  = sk_fault::ram_word(SK_SITE_ACT, 4 * 2 + 1, -1, int'((1 * bank_cols + 0) * layer.cb_count),
                               bits);
    what  = $sformatf("%s in %s", site.describe(), layer.name);
    bound = job_bound(layer);
    env.read(sk_reg::job_count, count_before);
    retry_flips = 0;
    fault.armed = 1;
    overlap_seen = 0;
    fork
      begin
        bit done;
        fault.deposit_after(site, 1, 1, bound, done);
        if (done) retry_flips++;
      end
      // the first report of the word must come with two fills in flight
      begin
        longint unsigned begun = env.sys.cycle;
        bit reported = 0;
        while (fault.armed && !reported && env.sys.cycle - begun < bound) begin
          @(negedge env.sys.clk);
          if (sk_tb_top.u_dut.u_seq.sp_err_valid === 1'b1) begin
            reported = 1;
            overlap_seen = sk_tb_top.u_dut.u_seq.u_pass.vf_inflight == 2'd2;
          end
        end
      end
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;
    sk_report::check(retry_flips == 1, $sformatf("%s: the deposit never fired", what));
    sk_report::check(overlap_seen, $sformatf(
                     "%s: the double error was not reported with two fills in flight", what));
    check_end(what, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after a transient", what, suspect));
    retry_log(what, data0);
    sk_report::check(log_count(data0, 16, 5) >= 1, $sformatf(
                     "%s: no activation double error logged", what));
    foreach (data0[i])
      if (((data0[i] >> 24) & 32'h1f) == 16)
        sk_report::check(((data0[i] >> 12) & 32'hfff) >= 2, $sformatf(
                         "%s: activation double error logged against tile row %0d", what,
                         (data0[i] >> 12) & 32'hfff));
    env.check_job(layer);
    clear_job_state();
  endtask

  // -------------------------------------------------------------------------
  // detect_acc_tag
  // -------------------------------------------------------------------------
  // The cluster's tag delay and the accumulate stage's read and write
  // registers: each flip is seen by the tag parity and the pass is rerun.
  task detect_acc_tag();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    detect_job(DET_TAG_KB, 0, $urandom_range(0, 2), 25);
    detect_job(DET_TAG_SLOT, 0, $urandom_range(0, 2), 25);
    detect_job(DET_TAG_HALF, 0, 0, 25);
    detect_job(DET_TAG_FIRST, 0, 0, 25);
    detect_job(DET_TAG_PASS, 0, $urandom_range(0, 3), 25);
    detect_job(DET_ACC_RD_ADDR, 0, $urandom_range(0, 5), 25);
    detect_job(DET_ACC_WR_ADDR, 0, $urandom_range(0, 5), 25);
    detect_job(DET_ACC_WR_HALF, 0, 0, 25);
  endtask

  // -------------------------------------------------------------------------
  // detect_drain_addr
  // -------------------------------------------------------------------------
  // The output unit's held command, drain loop, accumulator read address,
  // item tag, output row and staging write address: each flip is seen by the
  // drain's address checks and the pass is rerun.
  task detect_drain_addr();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    detect_job(DET_DRAIN_CMD, 0, $urandom_range(0, 1), 23);
    detect_job(DET_DRAIN_LOOP, 0, $urandom_range(0, 2), 23);
    detect_job(DET_DRAIN_ACC_ADDR, 0, $urandom_range(0, 5), 23);
    detect_job(DET_DRAIN_TAG, 0, $urandom_range(0, 15), 23);
    detect_job(DET_DRAIN_ROW, 0, 0, 23);
    detect_job(DET_DRAIN_STG_ADDR, 0, $urandom_range(0, 5), 23);
  endtask

  // -------------------------------------------------------------------------
  // detect_decoded
  // -------------------------------------------------------------------------
  // The scratchpad's output registers of the drain, activation and weight
  // ports hold codewords, so one flipped bit is corrected by the decode in
  // the reader and changes nothing.
  task detect_decoded();
    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    env.mem.set_backpressure(90, 100);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    detect_job(DET_ACC_CODE, $urandom_range(0, 15), $urandom_range(0, DET_ACC_CW - 1), -1);
    detect_job(DET_ACT_CODE, $urandom_range(0, 15), $urandom_range(0, DET_ACT_CW - 1), -1);
    detect_job(DET_WT_CODE, 0, $urandom_range(0, DET_WT_CW - 1), -1);
  endtask

  // -------------------------------------------------------------------------
  // detect_swap_skew
  // -------------------------------------------------------------------------
  // Swap tags on their way to the PEs of one array: the skew of a data row
  // (row 1 to 7, stage below the row) and the checksum column's own chain
  // (stages 1 to 15, the checksum PE of row r tapped at r + 8). The tag is
  // reached through VPI, which takes any array and row. The testbench waits
  // for an item at the cluster input with the wanted tag, swap for a
  // cleared swap and no swap for a made one, and inverts it once it has
  // reached the stage: stage + 1 edges later in the row skew, stage edges
  // later in the checksum chain.
  task flip_swap_tag(int unsigned array, int unsigned row, int unsigned stage, bit sum_chain,
                     bit made, longint unsigned limit, output bit done);
    string           scope = $sformatf("sk_tb_top.u_dut.u_cluster.g_array[%0d].u_array", array);
    string           suffix = sum_chain ? "sum_swap_reg" : "swap_skew_reg";
    string           row_scope = $sformatf("g_skew[%0d].", row);
    longint unsigned begun = env.sys.cycle;
    int              index = -1;
    int              first;
    int              old;

    done  = 0;
    first = sk_flip_scan(scope, suffix);
    if (first >= 0)
      for (int i = first; i < sk_flip_count(); i++)
      if (sum_chain || find_text(sk_flip_name(i), row_scope)) index = i;
    if (index < 0) begin
      sk_report::fail($sformatf("detect_swap_skew: no %s under %s", suffix, scope));
      return;
    end

    while (fault.armed && env.sys.cycle - begun < limit) begin
      @(negedge env.sys.clk);
      if (`SK_DET_CL.cl_in_valid === 1'b1 && `SK_DET_CL.cl_in_swap === !made) begin
        repeat (sum_chain ? stage : stage + 1) @(negedge env.sys.clk);
        old = sk_flip_bit(index, sum_chain ? int'(stage) - 1 : int'(stage));
        sk_report::check(old == int'(!made), $sformatf(
                         "detect_swap_skew: %s stage %0d held %0d, not the item's tag",
                         sk_flip_name(index), stage, old));
        done = 1;
        return;
      end
    end
  endtask

  static function bit find_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // A cleared swap leaves the data columns, or the checksum column, on the
  // block before, so the lane relation must fail in the array and the pass
  // must rerun. A made swap takes the block after from the shadow where it
  // is already loaded and changes nothing where it is not, so it must be
  // reported or harmless. Either way the job ends OK with exact output.
  task detect_swap_job(int unsigned array, int unsigned row, int unsigned stage, bit sum_chain,
                       bit made);
    sk_layer         layer;
    string           what;
    int unsigned     count_before;
    int unsigned     suspect;
    int unsigned     data0        [$];
    longint unsigned bound;
    bit              flipped;
    bit              ended;

    // Full cbs and kbs, so every row carries data and weights
    layer = make_layer("detect_swap", 1, 8, 16, 16, 16, 1);
    what  = $sformatf("%s swap, array %0d %s stage %0d in %s", made ? "made" : "cleared", array,
                      sum_chain ? "checksum chain" : $sformatf("row %0d skew", row), stage,
                      layer.name);
    bound = job_bound(layer);

    env.read(sk_reg::job_count, count_before);
    detect_rewinds = 0;
    flipped        = 0;
    fault.armed    = 1;
    fork
      begin
        bit done;
        fault.wait_passes(1, bound, done);
        if (done) flip_swap_tag(array, row, stage, sum_chain, made, bound, done);
        if (done) begin
          flipped = 1;
          sk_report::note($sformatf("fault: %s at cycle %0d", what, env.sys.cycle));
        end
      end
      count_rewinds();
    join_none
    start_job(layer);
    retry_wait(what, layer, ended);
    if (!ended) return;

    sk_report::check(flipped, $sformatf("%s: the flip never fired", what));
    check_end(what, sk_reg::result_ok, 0, count_before);
    env.read(sk_reg::suspect, suspect);
    sk_report::check((suspect & suspect_valid) == 0, $sformatf(
                     "%s: SUSPECT 0x%08h after a transient", what, suspect));
    retry_log(what, data0);
    sk_report::check(log_count(data0, array, 0) == data0.size(), $sformatf(
                     "%s: %0d log entries, %0d of them lane failures of array %0d", what,
                     data0.size(), log_count(data0, array, 0), array));
    if (!made) begin
      sk_report::check(data0.size() >= 1, $sformatf("%s: no lane failure logged", what));
      sk_report::check(detect_rewinds >= 1, $sformatf("%s: no rewind", what));
    end
    $display("MEASURE detect_swap_skew %s: %0d log entries, %0d rewinds", what, data0.size(),
             detect_rewinds);
    env.check_job(layer);
    clear_job_state();
  endtask

  task detect_swap_skew();
    int unsigned row;

    fault_setup();
    env.mem.read_latency  = $urandom_range(20, 60);
    env.mem.write_latency = $urandom_range(20, 60);
    sk_report::note($sformatf("memory: %s", env.mem.describe()));

    for (int made = 0; made < 2; made++) begin
      row = $urandom_range(1, 7);
      detect_swap_job($urandom_range(0, 15), row, $urandom_range(0, row - 1), 0, made[0]);
      detect_swap_job($urandom_range(0, 15), 0, $urandom_range(1, 15), 1, made[0]);
    end
  endtask

`undef SK_DET_ACC_CODE
`undef SK_DET_ACT_CODE
`undef SK_DET_EACH
