// ---------------------------------------------------------------------------
// sk_seq_formal.sv : sequencer proof harness with free neighbours
// ---------------------------------------------------------------------------
module sk_seq_formal (
    clk,
    rst,
    job_valid,
    job_desc,
    job_abort,
    af_ready,
    af_done,
    wf_ready,
    wf_done,
    wo_ready,
    wo_read_done,
    wo_retired,
    dma_idle,
    bus_wait,
    bus_err_valid,
    bus_err_resp,
    bus_err_addr,
    bus_timeout,
    vf_ready,
    vf_done,
    cl_pass_done,
    dr_ready,
    dr_done,
    sp_err_valid,
    sp_err_src,
    sp_err_half,
    sp_err_addr,
    xf_err_valid,
    xf_err_src,
    xf_err_kind,
    xf_err_slot,
    xf_err_syndrome,
    cl_err_valid,
    cl_err_src,
    cl_err_kind,
    cl_err_slot,
    cl_err_syndrome,
    out_err_valid,
    out_err_src,
    out_err_kind,
    out_err_slot,
    out_err_syndrome,
    cl_acc_pass,
    xf_act_slot,
    cl_err_pass,
    read_drained
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILES_W = SK_SLOTS * SK_TILE_W;

  // =========================================================================
  // Layer sizes of the proof
  // =========================================================================
  localparam integer H_MAX = 18;  // two regions of tiles in x and in y
  localparam integer W_MAX = 18;
  localparam integer C_MAX = 16;  // CB up to 2
  localparam integer K_MAX = 72;  // KB up to 9, two k-groups

  // Cluster answer: cl_pass_done a fixed number of cycles after the last item
  localparam integer CL_LAT_MAX = 24;

  // A lane report comes up to this many cycles after the item's write
  localparam integer CL_ERR_LAG = 5;

  input logic clk;
  input logic rst;
  input logic job_valid;
  input logic [SK_DESC_W-1:0] job_desc;
  input logic job_abort;
  input logic af_ready;
  input logic af_done;
  input logic wf_ready;
  input logic wf_done;
  input logic wo_ready;
  input logic wo_read_done;
  input logic wo_retired;
  input logic dma_idle;
  input logic bus_wait;
  input logic bus_err_valid;
  input logic [1:0] bus_err_resp;
  input logic [SK_ADDR_W-1:0] bus_err_addr;
  input logic bus_timeout;
  input logic vf_ready;
  input logic vf_done;
  input logic cl_pass_done;
  input logic dr_ready;
  input logic dr_done;
  input logic sp_err_valid;
  input logic [SK_SRC_W-1:0] sp_err_src;
  input logic sp_err_half;
  input logic [31:0] sp_err_addr;
  input logic xf_err_valid;
  input logic [SK_SRC_W-1:0] xf_err_src;
  input logic [SK_KIND_W-1:0] xf_err_kind;
  input logic [SK_SLOT_W-1:0] xf_err_slot;
  input logic [31:0] xf_err_syndrome;
  input logic cl_err_valid;
  input logic [SK_SRC_W-1:0] cl_err_src;
  input logic [SK_KIND_W-1:0] cl_err_kind;
  input logic [SK_SLOT_W-1:0] cl_err_slot;
  input logic [31:0] cl_err_syndrome;
  input logic out_err_valid;
  input logic [SK_SRC_W-1:0] out_err_src;
  input logic [SK_KIND_W-1:0] out_err_kind;
  input logic [SK_SLOT_W-1:0] out_err_slot;
  input logic [31:0] out_err_syndrome;
  input logic [SK_PASS_W-1:0] cl_acc_pass;
  input logic [SK_SLOT_W-1:0] xf_act_slot;
  input logic [SK_PASS_W-1:0] cl_err_pass;
  input logic read_drained;

  // =========================================================================
  // Sequencer
  // =========================================================================
  wire job_ready;
  wire done_valid;
  wire af_valid;
  wire wf_valid;
  wire wo_valid;
  wire dma_stop;
  wire vf_valid;
  wire dr_valid;
  wire cl_in_valid;
  wire cl_in_last;

  sk_seq u_seq (
      .clk               (clk),
      .rst               (rst),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_desc          (job_desc),
      .job_abort         (job_abort),
      .done_valid        (done_valid),
      .done_status       (),
      .done_err_addr     (),
      .done_suspect_valid(),
      .done_suspect_src  (),
      .log_valid         (),
      .log_tile_y        (),
      .log_tile_x        (),
      .log_src           (),
      .log_kind          (),
      .log_syndrome      (),
      .busy_pulse        (),
      .cfg_pad           (),
      .cfg_relu          (),
      .cfg_h             (),
      .cfg_w             (),
      .cfg_ho            (),
      .cfg_wo            (),
      .cfg_c             (),
      .cfg_k             (),
      .cfg_cb            (),
      .cfg_bank_cols     (),
      .cfg_in_addr       (),
      .cfg_out_addr      (),
      .cfg_wt_addr       (),
      .cfg_par_addr      (),
      .cfg_in_ps         (),
      .cfg_in_rs         (),
      .cfg_out_ps        (),
      .cfg_out_rs        (),
      .af_valid          (af_valid),
      .af_ready          (af_ready),
      .af_half           (),
      .af_iy0            (),
      .af_ix0            (),
      .af_rows           (),
      .af_cols           (),
      .af_ly0            (),
      .af_lx0            (),
      .af_done           (af_done),
      .wf_valid          (wf_valid),
      .wf_ready          (wf_ready),
      .wf_half           (),
      .wf_kb0            (),
      .wf_nkb            (),
      .wf_done           (wf_done),
      .wo_valid          (wo_valid),
      .wo_ready          (wo_ready),
      .wo_stg_half       (),
      .wo_ntiles         (),
      .wo_tile_y         (),
      .wo_tile_x         (),
      .wo_kb0            (),
      .wo_nkb            (),
      .wo_read_done      (wo_read_done),
      .wo_retired        (wo_retired),
      .dma_stop          (dma_stop),
      .dma_idle          (dma_idle),
      .bus_wait          (bus_wait),
      .bus_err_valid     (bus_err_valid),
      .bus_err_resp      (bus_err_resp),
      .bus_err_addr      (bus_err_addr),
      .bus_timeout       (bus_timeout),
      .vf_valid          (vf_valid),
      .vf_ready          (vf_ready),
      .vf_act_half       (),
      .vf_v_half         (),
      .vf_ntiles         (),
      .vf_reg_ty0        (),
      .vf_reg_tx0        (),
      .vf_tile_y         (),
      .vf_tile_x         (),
      .vf_cb0            (),
      .vf_ncb            (),
      .vf_done           (vf_done),
      .wt_rd_en          (),
      .wt_rd_half        (),
      .wt_rd_row         (),
      .wx_valid          (),
      .wx_row            (),
      .vb_rd_en          (),
      .vb_rd_half        (),
      .vb_rd_addr        (),
      .cl_in_valid       (cl_in_valid),
      .cl_in_slot        (),
      .cl_in_kb          (),
      .cl_in_first       (),
      .cl_in_swap        (),
      .cl_in_last        (cl_in_last),
      .cl_in_acc_half    (),
      .cl_in_pass        (),
      .cl_acc_pass       (cl_acc_pass),
      .xf_act_slot       (xf_act_slot),
      .cl_err_pass       (cl_err_pass),
      .cl_pass_done      (cl_pass_done),
      .dr_valid          (dr_valid),
      .dr_ready          (dr_ready),
      .dr_acc_half       (),
      .dr_stg_half       (),
      .dr_par_half       (),
      .dr_ntiles         (),
      .dr_kb0            (),
      .dr_nkb            (),
      .dr_cnt_expect     (),
      .dr_done           (dr_done),
      .sp_err_valid      (sp_err_valid),
      .sp_err_src        (sp_err_src),
      .sp_err_half       (sp_err_half),
      .sp_err_addr       (sp_err_addr),
      .xf_err_valid      (xf_err_valid),
      .xf_err_src        (xf_err_src),
      .xf_err_kind       (xf_err_kind),
      .xf_err_slot       (xf_err_slot),
      .xf_err_syndrome   (xf_err_syndrome),
      .cl_err_valid      (cl_err_valid),
      .cl_err_src        (cl_err_src),
      .cl_err_kind       (cl_err_kind),
      .cl_err_slot       (cl_err_slot),
      .cl_err_syndrome   (cl_err_syndrome),
      .out_err_valid     (out_err_valid),
      .out_err_src       (out_err_src),
      .out_err_kind      (out_err_kind),
      .out_err_slot      (out_err_slot),
      .out_err_syndrome  (out_err_syndrome)
  );

  // =========================================================================
  // Reset
  // =========================================================================
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (rst);
  end

  // =========================================================================
  // Pass walk
  // =========================================================================
  // The walk may be a cut point. It pushes only while the job runs, as the
  // walk does under its halt input.
  always_comb begin
    assume (~u_seq.push_valid | u_seq.go);
  end

`ifdef WALK_ONLY
  // =========================================================================
  // Job states of the walk proof
  // =========================================================================
  // The walk proof cuts the next job state free and drops the neighbours'
  // rules, which leaves the walk and the layer setup. A job starts only
  // after its accept and once its setup is ready, and only a job accept
  // leaves the idle state for setup.
  wire  [2:0] walk_state = u_seq.state_reg;
  wire  [2:0] walk_state_next = u_seq.state_next;

  logic [5:0] legal_next;

  always_comb begin
    case (walk_state)
      3'd0: legal_next = u_seq.job_accept ? 6'b000010 : 6'b001001;
      3'd1: legal_next = u_seq.cfg_ready ? 6'b011110 : 6'b011010;
      3'd2: legal_next = 6'b111101;
      3'd3: legal_next = 6'b011001;
      3'd4: legal_next = 6'b010001;
      3'd5: legal_next = 6'b111100;
      default: legal_next = 6'b000000;
    endcase
    assume ((walk_state_next <= 3'd5) & legal_next[walk_state_next]);
  end
`endif

  // =========================================================================
  // Descriptor of a small checked layer
  // =========================================================================
  wire [1:0] desc_op = job_desc[SK_DF_OP+:2];
  wire [1:0] desc_wfmt = job_desc[SK_DF_WFMT+:2];
  wire [SK_DIM_W-1:0] desc_h = job_desc[SK_DF_H+:SK_DIM_W];
  wire [SK_DIM_W-1:0] desc_w = job_desc[SK_DF_W+:SK_DIM_W];
  wire [SK_CH_W-1:0] desc_c = job_desc[SK_DF_C+:SK_CH_W];
  wire [SK_K_W-1:0] desc_k = job_desc[SK_DF_K+:SK_K_W];
  wire [SK_DIM_W-1:0] desc_min = (desc_op == SK_OP_CONV3_PAD0) ? SK_DIM_W'(3) : SK_DIM_W'(1);

  wire desc_ok = ((desc_op == SK_OP_CONV3_PAD0) | (desc_op == SK_OP_CONV3_PAD1)) &
      (desc_wfmt == SK_WFMT_DENSE) & (desc_h >= desc_min) & (desc_h <= SK_DIM_W'(H_MAX)) &
      (desc_w >= desc_min) & (desc_w <= SK_DIM_W'(W_MAX)) & (desc_c >= SK_CH_W'(1)) &
      (desc_c <= SK_CH_W'(C_MAX)) & (desc_k >= SK_K_W'(1)) & (desc_k <= SK_K_W'(K_MAX));

  always_comb begin
    if (job_valid) assume (desc_ok);
  end

  // =========================================================================
  // DMA read clients
  // =========================================================================
  // One command at a time, answered in order. A stop abandons both clients;
  // their reads drain (read_drained) and nothing abandoned is answered. The
  // units' clear after a job abandons every client, as a timeout does.
  logic af_owed;
  logic wf_owed;
  logic read_tail;
  logic wo_owed;
  logic [4:0] retire_owed;

  wire af_hs = af_valid & af_ready;
  wire wf_hs = wf_valid & wf_ready;
  wire wo_hs = wo_valid & wo_ready;
  wire unit_clear = u_seq.unit_clear;
  logic clear_q;

  always_ff @(posedge clk) clear_q <= rst | unit_clear;
  wire abandon_rd = dma_stop | bus_timeout | unit_clear;

  always_ff @(posedge clk) begin
    if (rst) begin
      af_owed   <= 1'b0;
      wf_owed   <= 1'b0;
      read_tail <= 1'b0;
    end else if (abandon_rd) begin
      af_owed   <= 1'b0;
      wf_owed   <= 1'b0;
      read_tail <= (read_tail | af_owed | wf_owed | af_hs | wf_hs) & ~read_drained;
    end else begin
      if (af_hs) af_owed <= 1'b1;
      else if (af_done) af_owed <= 1'b0;
      if (wf_hs) wf_owed <= 1'b1;
      else if (wf_done) wf_owed <= 1'b0;
      if (read_drained) read_tail <= 1'b0;
    end
  end

`ifndef WALK_ONLY
  always_comb begin
    assume (~af_ready | (~af_owed & ~dma_stop));
    assume (~wf_ready | (~wf_owed & ~dma_stop));
    assume (~af_done | (af_owed & ~abandon_rd));
    assume (~wf_done | (wf_owed & ~abandon_rd));
  end
`endif

  // =========================================================================
  // DMA write client
  // =========================================================================
  // The next write-out is taken after the read of the previous one; the
  // retirements follow in order. A timeout abandons the write client and
  // its bursts. The units' clear abandons the write client only, so the
  // bursts of a write-out already read still retire.
  always_ff @(posedge clk) begin
    if (rst | bus_timeout | unit_clear) begin
      wo_owed <= 1'b0;
    end else if (wo_hs) begin
      wo_owed <= 1'b1;
    end else if (wo_read_done) begin
      wo_owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst | bus_timeout) begin
      retire_owed <= 5'd0;
    end else begin
      retire_owed <= retire_owed + {4'd0, wo_read_done} - {4'd0, wo_retired};
    end
  end

`ifndef WALK_ONLY
  always_comb begin
    assume (~wo_ready | ~wo_owed);
    assume (~wo_read_done | (wo_owed & ~bus_timeout & ~clear_q));
    assume (~wo_retired | ((retire_owed != 5'd0) & ~bus_timeout));
  end

  // No job is offered while a write-out of the job before is still read
  // or has to retire. The job end abandons the write client and its bursts,
  // and BUS_BUSY holds new jobs while an ended job is owed an answer, so no
  // retirement of one job reaches the next. The harness offers no further
  // job after a job that ended with a retirement owed.
  always_comb begin
    assume (~job_valid | ((retire_owed == 5'd0) & ~wo_owed));
  end
`endif

  // Idle only with nothing owed and no read in flight; a bus error, a
  // timeout or a bus wait needs a transaction in flight. A bus wait may
  // otherwise come and go freely, so the progress bounds may be held for
  // any time while the DMA owes an answer.
  wire dma_busy = af_owed | wf_owed | read_tail | wo_owed | (retire_owed != 5'd0);

`ifndef WALK_ONLY
  always_comb begin
    assume (~dma_idle | ~dma_busy);
    assume (~bus_err_valid | dma_busy);
    assume (~bus_timeout | dma_busy);
    assume (~bus_wait | dma_busy);
  end
`endif

  // =========================================================================
  // Transform and output unit
  // =========================================================================
  logic vf_owed;
  logic dr_owed;

  wire  vf_hs = vf_valid & vf_ready;
  wire  dr_hs = dr_valid & dr_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      vf_owed <= 1'b0;
      dr_owed <= 1'b0;
    end else begin
      if (vf_hs) vf_owed <= 1'b1;
      else if (vf_done) vf_owed <= 1'b0;
      if (dr_hs) dr_owed <= 1'b1;
      else if (dr_done) dr_owed <= 1'b0;
    end
  end

  // The transform, the output unit and the write client hold their ready
  // low from the cycle after a clear. A fill or drain already taken may
  // still answer, and its reports may still come.
`ifndef WALK_ONLY
  always_comb begin
    assume (~clear_q | (~vf_ready & ~dr_ready & ~wo_ready));
  end
`endif

`ifndef WALK_ONLY
  always_comb begin
    assume (~vf_ready | ~vf_owed);
    assume (~vf_done | vf_owed);
    assume (~xf_err_valid | vf_owed);
    assume (~dr_ready | ~dr_owed);
    assume (~dr_done | dr_owed);
    assume (~out_err_valid | (dr_owed & ~dr_done));
  end
`endif

  // =========================================================================
  // Cluster
  // =========================================================================
  // A fixed pipeline: cl_pass_done follows the item tagged last after
  // cl_latency cycles, and lane reports come while items are in flight.
  // cl_latency starts free and holds
  logic [4:0] cl_latency;
  logic [CL_LAT_MAX-1:0] last_pipe;
  logic [5:0] cl_age;

  always_ff @(posedge clk) cl_latency <= cl_latency;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_pipe <= '0;
      cl_age    <= 6'h3f;
    end else begin
      last_pipe <= {last_pipe[CL_LAT_MAX-2:0], cl_in_valid & cl_in_last};
      if (cl_in_valid) cl_age <= 6'd0;
      else if (cl_age != 6'h3f) cl_age <= cl_age + 1'b1;
    end
  end

  // Reports name a pass in flight, between the commit point and the walk
  wire [4:0] ring_commit = u_seq.u_pass.commit_ptr_reg;
  wire [4:0] ring_ahead = u_seq.u_pass.walk_ptr_reg - ring_commit;
  wire [4:0] err_pass_off = {1'b0, cl_err_pass} - ring_commit;
  wire [4:0] acc_pass_off = {1'b0, cl_acc_pass} - ring_commit;

`ifndef WALK_ONLY
  always_comb begin
    assume ((cl_latency >= 5'd1) & (cl_latency <= 5'(CL_LAT_MAX)));
    assume (~cl_err_valid | (err_pass_off[3:0] < ring_ahead[3:0]) | (ring_ahead == 5'd16));
    assume (~sp_err_valid | (sp_err_src != SK_SRC_ACC_RAM) | (acc_pass_off[3:0] < ring_ahead[3:0]) |
            (ring_ahead == 5'd16));
    assume (cl_pass_done == last_pipe[cl_latency-5'd1]);
    assume (~cl_err_valid | (cl_age <= {1'b0, cl_latency} + 6'(CL_ERR_LAG)));
  end
`endif

  wire cl_drained = (last_pipe == '0) & (cl_age > {1'b0, cl_latency} + 6'(CL_ERR_LAG));

`ifdef QUIET_CUT
  // =========================================================================
  // Short quiet time
  // =========================================================================
  // The sequencer's quiet signal is cut free. It may rise only once the
  // issue has been idle for QUIET_FORMAL cycles and the cluster has nothing
  // left to report. The design waits 64 cycles, longer than any cluster
  // report, which the order checker asserts in simulation, so every trace of
  // the design is a trace here and a rerun comes within reach of a bounded
  // run.
  localparam integer QUIET_FORMAL = 8;

  logic [3:0] idle_count;
  logic [1:0] rewinds;

  always_ff @(posedge clk) begin
    if (rst) begin
      idle_count <= 4'(QUIET_FORMAL);
      rewinds    <= 2'd0;
    end else begin
      if (u_seq.issue_busy) idle_count <= 4'd0;
      else if (idle_count != 4'(QUIET_FORMAL)) idle_count <= idle_count + 1'b1;
      if (u_seq.rewind && rewinds != 2'd3) rewinds <= rewinds + 1'b1;
    end
  end

  always_comb begin
    assume (~u_seq.quiet | ((idle_count == 4'(QUIET_FORMAL)) & cl_drained));
  end

  // A third failure after two reruns
  always_comb begin
    cover (~rst & (|u_seq.u_order_chk.third_hit) & (rewinds == 2'd2));
  end
`endif

`ifdef WALK_COVER
  // =========================================================================
  // End of the walk
  // =========================================================================
  // A walk of two or more passes ends within the depth of the walk task
  logic [5:0] walk_pushes;

  always_ff @(posedge clk) begin
    if (rst | u_seq.job_accept) walk_pushes <= 6'd0;
    else if (u_seq.push_valid & u_seq.push_ready) walk_pushes <= walk_pushes + 1'b1;
  end

  always_comb begin
    cover (~rst & (u_seq.state_reg == 3'd2) & u_seq.walk_done & (walk_pushes >= 6'd2));
  end
`endif

`ifdef INDUCTION
  // =========================================================================
  // Strengthening invariants
  // =========================================================================
  // Relations between the pass pointers, the checker's records and the
  // sequencer's command registers, asserted for the induction of the
  // pipeline task. A task that reads them as proved takes them as
  // assumptions instead.
`ifdef INVARIANTS_GIVEN
  `define SK_INVARIANT assume
`else
  `define SK_INVARIANT assert
`endif
  wire [4:0] p_walk = u_seq.u_pass.walk_ptr_reg;
  wire [4:0] p_commit = u_seq.u_pass.commit_ptr_reg;
  wire [4:0] p_retire = u_seq.u_pass.retire_ptr_reg;
  wire [4:0] p_wo = u_seq.u_pass.wo_ptr_reg;
  wire [4:0] p_wo_rd = u_seq.u_pass.wo_rd_ptr_reg;
  wire [4:0] p_dr = u_seq.u_pass.dr_ptr_reg;
  wire [4:0] p_vf = u_seq.u_pass.vf_ptr_reg;

  wire [4:0] used_walk = p_walk - p_retire;
  wire [4:0] used_commit = p_commit - p_retire;
  wire [4:0] used_wo = p_wo - p_retire;
  wire [4:0] used_wo_rd = p_wo_rd - p_retire;
  wire [4:0] used_dr = p_dr - p_retire;
  wire [4:0] used_vf = p_vf - p_retire;
  wire [4:0] wo_waiting = p_commit - p_wo;

  wire [2:0] seq_state = u_seq.state_reg;
  wire seq_run = (seq_state == 3'd2);
  wire dr_busy_q = u_seq.u_pass.dr_busy_reg;
  wire dr_valid_q = u_seq.u_pass.dr_valid_reg;
  wire wo_valid_q = u_seq.u_pass.wo_valid_reg;
  wire [3:0] dr_pass_q = u_seq.u_pass.dr_pass_reg;
  wire [3:0] dr_slot_q = p_dr[3:0];
  wire [3:0] wo_slot_q = p_wo[3:0];
  wire [3:0] commit_slot_q = p_commit[3:0];

  // Pointer order: retire, write read, write, commit, drain, walk
  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(used_walk <= 5'd16);
      `SK_INVARIANT(used_wo_rd <= used_wo);
      `SK_INVARIANT(used_wo <= used_commit);
      `SK_INVARIANT(used_commit <= used_dr);
      `SK_INVARIANT(used_dr <= used_walk);
      `SK_INVARIANT(used_commit <= used_vf);
      `SK_INVARIANT(used_vf <= used_walk);
      `SK_INVARIANT(wo_waiting <= 5'd2);
      `SK_INVARIANT((p_wo - p_wo_rd) <= ((seq_state == 3'd0) ? 5'd2 : 5'd1));
      `SK_INVARIANT(u_seq.state_reg <= 3'd5);
    end
  end

  // A job is open from its accept until it ends, and a new job is offered
  // only while idle
  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(u_seq.job_open_reg == ((seq_state != 3'd0) & (seq_state != 3'd4)));
      `SK_INVARIANT(~u_seq.job_ready_reg | (seq_state == 3'd0));
    end
  end

  // The recovery steps run only while the sequencer recovers, or in the
  // first cycle of a stop
  wire [3:0] retry_state = u_seq.u_retry.state_reg;
  wire seq_halting = (seq_state == 3'd3) | (seq_state == 3'd4);

  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(retry_state <= 4'd8);
      `SK_INVARIANT((retry_state == 4'd0) | (seq_state == 3'd5) | seq_halting);
      `SK_INVARIANT((retry_state <= 4'd1) | (~dr_busy_q & ~dr_valid_q));
    end
  end

  // V fills in flight and the passes whose fills have all ended
  wire [4:0] p_vf_chk = u_seq.u_pass.vf_chk_ptr_reg;
  wire [4:0] used_vf_chk = p_vf_chk - p_retire;
  wire [1:0] vf_inflight = u_seq.u_pass.vf_inflight;
  wire [4:0] vf_last_open = 5'(((vf_inflight != 2'd0) & u_seq.u_pass.vf_last_reg)) +
      5'(((vf_inflight == 2'd2) & u_seq.u_pass.vf_last_next_reg));

  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(vf_inflight <= 2'd2);
      `SK_INVARIANT(used_commit <= used_vf_chk);
      `SK_INVARIANT(used_vf_chk <= used_vf);
      `SK_INVARIANT((p_vf - p_vf_chk) == vf_last_open);
      `SK_INVARIANT(used_dr <= used_vf_chk);
      `SK_INVARIANT(~dr_valid_q | (used_dr < used_vf_chk));
      `SK_INVARIANT((vf_inflight <= 2'd1) | (seq_state == 3'd0));
      `SK_INVARIANT((vf_inflight == 2'd0) | vf_owed | (seq_state == 3'd0));
      `SK_INVARIANT(~u_seq.u_pass.vf_valid_reg | (used_vf < used_walk));
    end
  end

  // Every pass between the commit point and the walk has at most two
  // failures while the job runs
  for (genvar n = 0; n < 16; n++) begin : g_fail_inv
    wire [4:0] offset = {1'b0, 4'(n)} - {1'b0, commit_slot_q};
    wire live = (offset[3:0] < (p_walk - p_commit)) | ((p_walk - p_commit) == 5'd16);
    always_comb begin
      if (~rst & u_seq.running & live) `SK_INVARIANT(u_seq.u_pass.ring_fails[n] <= 2'd2);
    end
  end

  // A stop seen at the ports, or a drain report, keeps its pass from
  // committing
  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(~u_seq.u_order_chk.stopped | (seq_state == 3'd0) | seq_halting);
      `SK_INVARIANT(~dr_busy_q | u_seq.u_order_chk.drain_owed);
    end
    if (~rst & (seq_state != 3'd0)) begin
      `SK_INVARIANT(
          ~dr_busy_q | ~u_seq.u_order_chk.drain_faulted | u_seq.u_pass.ring_charged[dr_pass_q]);
      `SK_INVARIANT(~dr_busy_q | ~u_seq.u_pass.dr_fault_reg | u_seq.u_pass.ring_charged[dr_pass_q]);
    end
  end

  // No pass is in flight when a job starts. A job stopped by the stall
  // bound can leave a V fill, drain or write-out open until the next job.
  always_comb begin
    if (~rst & (seq_state == 3'd1)) begin
      `SK_INVARIANT(~dr_busy_q & ~dr_valid_q & ~wo_valid_q);
      `SK_INVARIANT(~u_seq.u_pass.vf_valid_reg & (vf_inflight == 2'd0));
    end
    if (~rst & (seq_state == 3'd1)) begin
      `SK_INVARIANT((p_walk == 5'd0) & (p_commit == 5'd0) & (p_retire == 5'd0) & (p_wo == 5'd0));
      `SK_INVARIANT((p_wo_rd == 5'd0) & (p_dr == 5'd0) & (p_vf == 5'd0) & (p_vf_chk == 5'd0));
    end
  end

  // Harness bookkeeping follows the pointers while a job is open and until
  // a timeout abandons the write client. The units' clear in the idle state
  // abandons every client, and the pointers restart at the next job.
  logic abandoned;

  always_ff @(posedge clk) begin
    if (rst | u_seq.job_accept) abandoned <= 1'b0;
    else if (u_seq.timeout) abandoned <= 1'b1;
  end

  wire tracked = ~abandoned & (seq_state != 3'd0);

  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(~u_seq.job_ready_reg | unit_clear);
      `SK_INVARIANT((seq_state != 3'd4) | abandoned);
      `SK_INVARIANT(~unit_clear | (seq_state == 3'd0) | (seq_state == 3'd1));
      `SK_INVARIANT(~wo_owed | (p_wo != p_wo_rd));
      `SK_INVARIANT(retire_owed <= {1'b0, p_wo_rd - p_retire});
    end
  end

  always_comb begin
    if (~rst & abandoned) begin
      `SK_INVARIANT((seq_state == 3'd4) | (seq_state == 3'd0));
      `SK_INVARIANT(~wo_valid_q);
      `SK_INVARIANT((retire_owed == 5'd0) & ~wo_owed);
    end
  end

  always_comb begin
    if (~rst & tracked) begin
      `SK_INVARIANT((p_dr - p_wo_rd) <= 5'd2);
      `SK_INVARIANT(~dr_valid_q | ((p_dr - p_wo_rd) <= 5'd1));
      `SK_INVARIANT(wo_owed == (p_wo != p_wo_rd));
      `SK_INVARIANT(retire_owed == {1'b0, p_wo_rd - p_retire});
      `SK_INVARIANT(dr_owed | ~dr_busy_q);
      `SK_INVARIANT(~dr_owed | ~dr_valid_q | ~dr_busy_q);
    end
  end

  // The drain runs the pass at the commit point. A drain that ended without
  // commit or repeat leaves the drain pointer one ahead only while the
  // sequencer is not running.
  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(~dr_busy_q | ((p_dr - 5'd1) == p_commit));
      `SK_INVARIANT(~dr_busy_q | (dr_pass_q == commit_slot_q));
      `SK_INVARIANT(~dr_valid_q | (p_dr == p_commit));
      `SK_INVARIANT(~dr_busy_q | ~dr_valid_q);
      `SK_INVARIANT(dr_busy_q | dr_valid_q | (p_dr == p_commit) | ~seq_run);
    end
  end

  // Checker records match the ring
  always_comb begin
    if (~rst) begin
      `SK_INVARIANT(u_seq.u_order_chk.wait_count == wo_waiting[1:0]);
      `SK_INVARIANT(u_seq.u_order_chk.wait_wr == p_commit[0]);
      `SK_INVARIANT(u_seq.u_order_chk.wait_rd == p_wo[0]);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_wait_inv
    wire [4:0] pass_index = p_wo + 5'(k);
    wire [3:0] pass_slot = pass_index[3:0];
    always_comb begin
      if (~rst & (5'(k) < wo_waiting)) begin
        `SK_INVARIANT(u_seq.u_order_chk.wait_half[pass_index[0]] == pass_index[0]);
        `SK_INVARIANT(
            u_seq.u_order_chk.wait_ntiles[pass_index[0]] == u_seq.u_pass.ring_ntiles[pass_slot]);
        `SK_INVARIANT(
            u_seq.u_order_chk.wait_kb0[pass_index[0]] == u_seq.u_pass.ring_kb0[pass_slot]);
        `SK_INVARIANT(
            u_seq.u_order_chk.wait_nkb[pass_index[0]] == u_seq.u_pass.ring_nkb[pass_slot]);
      end
    end
  end

  always_comb begin
    if (~rst & dr_busy_q) begin
      `SK_INVARIANT(u_seq.u_order_chk.drain_half == dr_pass_q[0]);
      `SK_INVARIANT(u_seq.u_order_chk.drain_ntiles == u_seq.u_pass.ring_ntiles[dr_pass_q]);
      `SK_INVARIANT(u_seq.u_order_chk.drain_kb0 == u_seq.u_pass.ring_kb0[dr_pass_q]);
      `SK_INVARIANT(u_seq.u_order_chk.drain_nkb == u_seq.u_pass.ring_nkb[dr_pass_q]);
    end
    if (~rst & dr_valid_q) begin
      `SK_INVARIANT(u_seq.u_pass.dr_half_reg == p_dr[0]);
      `SK_INVARIANT(u_seq.u_pass.dr_ntiles_reg == u_seq.u_pass.ring_ntiles[dr_slot_q]);
      `SK_INVARIANT(u_seq.u_pass.dr_kb0_reg == u_seq.u_pass.ring_kb0[dr_slot_q]);
      `SK_INVARIANT(u_seq.u_pass.dr_nkb_reg == u_seq.u_pass.ring_nkb[dr_slot_q]);
    end
    if (~rst & wo_valid_q) begin
      `SK_INVARIANT(p_wo != p_commit);
      `SK_INVARIANT(u_seq.u_pass.wo_stg_half_reg == p_wo[0]);
      `SK_INVARIANT(u_seq.u_pass.wo_ntiles_reg == u_seq.u_pass.ring_ntiles[wo_slot_q]);
      `SK_INVARIANT(u_seq.u_pass.wo_kb0_reg == u_seq.u_pass.ring_kb0[wo_slot_q]);
      `SK_INVARIANT(u_seq.u_pass.wo_nkb_reg == u_seq.u_pass.ring_nkb[wo_slot_q]);
    end
  end

`ifdef ONCE_INDUCTION
  // =========================================================================
  // Write-once invariants
  // =========================================================================
  // The picked (tile, kb) of the order checker sits in at most one record
  // between the retire point and the walk, in none before the walk pushes
  // it, and in none from the write-out pointer on once it has been sent.
  localparam integer LOC_W = 3;

  wire [SK_TILE_W-1:0] pick_ty = u_seq.u_order_chk.pick_ty;
  wire [SK_TILE_W-1:0] pick_tx = u_seq.u_order_chk.pick_tx;
  wire [SK_KB_W-1:0] pick_kb = u_seq.u_order_chk.pick_kb;
  wire pick_pushed = u_seq.u_order_chk.pick_pushed;
  wire pick_written = u_seq.u_order_chk.pick_written;

  logic [15:0] ring_pick;
  logic [15:0] live_retire;
  logic [15:0] live_wo;

  for (genvar n = 0; n < 16; n++) begin : g_ring_pick
    wire  [ SK_KB_W-1:0] kb_offset = pick_kb - u_seq.u_pass.ring_kb0[n];
    logic [SK_SLOTS-1:0] slot_pick;
    always_comb begin
      for (int t = 0; t < SK_SLOTS; t++) begin
        slot_pick[t] = (t < u_seq.u_pass.ring_ntiles[n]) &
            ((u_seq.u_pass.ring_ty0[n] | SK_TILE_W'(u_seq.u_pass.ring_ly[n][t*LOC_W+:LOC_W])) ==
             pick_ty) &
            ((u_seq.u_pass.ring_tx0[n] | SK_TILE_W'(u_seq.u_pass.ring_lx[n][t*LOC_W+:LOC_W])) ==
             pick_tx);
      end
    end
    wire [4:0] from_retire = {1'b0, 4'(n)} - p_retire;
    wire [4:0] from_wo = {1'b0, 4'(n)} - p_wo;
    assign ring_pick[n] = (|slot_pick) & (kb_offset < SK_KB_W'(u_seq.u_pass.ring_nkb[n]));
    assign live_retire[n] = (from_retire[3:0] < used_walk[3:0]) | (used_walk == 5'd16);
    assign live_wo[n] = ({1'b0, from_wo[3:0]} < (p_walk - p_wo));
  end

  wire [15:0] pick_live = ring_pick & live_retire;
  wire [15:0] pick_unsent = ring_pick & live_wo;

  always_comb begin
    if (~rst) begin
      assert ((pick_live & (pick_live - 16'd1)) == 16'd0);
      assert (pick_pushed | (pick_live == 16'd0));
      assert (~pick_written | (pick_unsent == 16'd0));
      assert (~pick_written | pick_pushed);
    end
    if (~rst & wo_valid_q) begin
      assert (u_seq.u_pass.wo_tile_y_reg == u_seq.u_pass.wo_ring_ty);
      assert (u_seq.u_pass.wo_tile_x_reg == u_seq.u_pass.wo_ring_tx);
    end
  end
`endif
`endif

endmodule
