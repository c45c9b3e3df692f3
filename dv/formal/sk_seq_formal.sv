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

  // Cluster answer: cl_pass_done a fixed number of cycles after the last item.
  // The short-quiet configuration takes a faster cluster, so that every
  // report still comes before the shortened quiet time ends.
`ifdef QUIET_CUT
  localparam integer CL_LAT_MAX = 2;
`else
  localparam integer CL_LAT_MAX = 24;
`endif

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
  // their reads drain (read_drained) and nothing abandoned is answered.
  logic af_owed;
  logic wf_owed;
  logic read_tail;
  logic wo_owed;
  logic [4:0] retire_owed;

  wire af_hs = af_valid & af_ready;
  wire wf_hs = wf_valid & wf_ready;
  wire wo_hs = wo_valid & wo_ready;
  wire abandon_rd = dma_stop | bus_timeout;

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

  always_comb begin
    assume (~af_ready | (~af_owed & ~dma_stop));
    assume (~wf_ready | (~wf_owed & ~dma_stop));
    assume (~af_done | (af_owed & ~abandon_rd));
    assume (~wf_done | (wf_owed & ~abandon_rd));
  end

  // =========================================================================
  // DMA write client
  // =========================================================================
  // The next write-out is taken after the read of the previous one; the
  // retirements follow in order. A timeout abandons the write client.
  always_ff @(posedge clk) begin
    if (rst | bus_timeout) begin
      wo_owed     <= 1'b0;
      retire_owed <= 5'd0;
    end else begin
      if (wo_hs) wo_owed <= 1'b1;
      else if (wo_read_done) wo_owed <= 1'b0;
      retire_owed <= retire_owed + {4'd0, wo_read_done} - {4'd0, wo_retired};
    end
  end

  always_comb begin
    assume (~wo_ready | ~wo_owed);
    assume (~wo_read_done | (wo_owed & ~bus_timeout));
    assume (~wo_retired | ((retire_owed != 5'd0) & ~bus_timeout));
  end

  // Idle only with nothing owed and no read in flight; a bus error or a
  // timeout needs a transaction in flight
  wire dma_busy = af_owed | wf_owed | read_tail | wo_owed | (retire_owed != 5'd0);

  always_comb begin
    assume (~dma_idle | ~dma_busy);
    assume (~bus_err_valid | dma_busy);
    assume (~bus_timeout | dma_busy);
  end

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

  always_comb begin
    assume (~vf_ready | ~vf_owed);
    assume (~vf_done | vf_owed);
    assume (~xf_err_valid | vf_owed);
    assume (~dr_ready | ~dr_owed);
    assume (~dr_done | dr_owed);
    assume (~out_err_valid | (dr_owed & ~dr_done));
  end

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

  always_comb begin
    assume ((cl_latency >= 5'd1) & (cl_latency <= 5'(CL_LAT_MAX)));
    assume (~cl_err_valid | (err_pass_off[3:0] < ring_ahead[3:0]) | (ring_ahead == 5'd16));
    assume (~sp_err_valid | (sp_err_src != SK_SRC_ACC_RAM) | (acc_pass_off[3:0] < ring_ahead[3:0]) |
            (ring_ahead == 5'd16));
    assume (cl_pass_done == last_pipe[cl_latency-5'd1]);
    assume (~cl_err_valid | (cl_age <= 6'(CL_LAT_MAX + CL_ERR_LAG)));
  end

`ifdef QUIET_CUT
  // =========================================================================
  // Short quiet time
  // =========================================================================
  // The sequencer's quiet signal is cut free and may rise once the issue has
  // been idle for QUIET_FORMAL cycles. The design waits 64 cycles, so every
  // trace of the design is a trace here, and a rerun comes within reach of a
  // bounded run. QUIET_FORMAL exceeds the latest cluster report.
  localparam integer QUIET_FORMAL = CL_LAT_MAX + CL_ERR_LAG + 1;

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
    assume (~u_seq.quiet | (idle_count == 4'(QUIET_FORMAL)));
  end

  // A third failure after two reruns
  always_comb begin
    cover (~rst & (|u_seq.u_order_chk.third_hit) & (rewinds == 2'd2));
  end
`endif

endmodule
