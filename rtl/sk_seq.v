// ---------------------------------------------------------------------------
// sk_seq.v : layer sequencer, pass pipeline and job control
// ---------------------------------------------------------------------------
module sk_seq #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    job_valid,
    job_ready,
    job_desc,
    job_abort,
    done_valid,
    done_status,
    done_err_addr,
    done_suspect_valid,
    done_suspect_src,
    log_valid,
    log_tile_y,
    log_tile_x,
    log_src,
    log_kind,
    log_syndrome,
    busy_pulse,
    unit_clear,
    cfg_pad,
    cfg_conv1,
    cfg_relu,
    cfg_h,
    cfg_w,
    cfg_ho,
    cfg_wo,
    cfg_c,
    cfg_k,
    cfg_cb,
    cfg_bank_cols,
    cfg_in_addr,
    cfg_out_addr,
    cfg_wt_addr,
    cfg_par_addr,
    cfg_in_ps,
    cfg_in_rs,
    cfg_out_ps,
    cfg_out_rs,
    af_valid,
    af_ready,
    af_half,
    af_iy0,
    af_ix0,
    af_rows,
    af_cols,
    af_ly0,
    af_lx0,
    af_done,
    wf_valid,
    wf_ready,
    wf_half,
    wf_kb0,
    wf_nkb,
    wf_cb0,
    wf_ncb,
    wf_rows,
    wf_par,
    wf_row0,
    wf_done,
    wo_valid,
    wo_ready,
    wo_stg_half,
    wo_ntiles,
    wo_tile_y,
    wo_tile_x,
    wo_kb0,
    wo_nkb,
    wo_read_done,
    wo_retired,
    dma_stop,
    dma_idle,
    bus_wait,
    bus_err_valid,
    bus_err_resp,
    bus_err_addr,
    bus_timeout,
    vf_valid,
    vf_ready,
    vf_act_half,
    vf_v_half,
    vf_ntiles,
    vf_reg_ty0,
    vf_reg_tx0,
    vf_tile_y,
    vf_tile_x,
    vf_cb0,
    vf_ncb,
    vf_done,
    vf_near,
    wt_rd_en,
    wt_rd_half,
    wt_rd_row,
    wx_valid,
    wx_row,
    vb_rd_en,
    vb_rd_half,
    vb_rd_addr,
    cl_in_valid,
    cl_in_slot,
    cl_in_kb,
    cl_in_first,
    cl_in_swap,
    cl_in_last,
    cl_in_acc_half,
    cl_in_pass,
    cl_pass_done,
    cl_acc_pass,
    dr_valid,
    dr_ready,
    dr_acc_half,
    dr_stg_half,
    dr_par_half,
    dr_ntiles,
    dr_kb0,
    dr_nkb,
    dr_cnt_expect,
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
    xf_act_slot,
    xf_act_tag,
    xf_err_tag,
    cl_err_valid,
    cl_err_src,
    cl_err_kind,
    cl_err_slot,
    cl_err_syndrome,
    cl_err_pass,
    out_err_valid,
    out_err_src,
    out_err_kind,
    out_err_slot,
    out_err_syndrome,
    sd_valid,
    sd_ready,
    sd_first,
    sd_again,
    sd_kb0,
    sd_nkb,
    sd_done,
    sd_err,
    sw_valid,
    sw_ready,
    sw_first,
    sw_last,
    sw_chunk,
    sw_ntiles,
    sw_v_half,
    sw_acc_half,
    sw_pass,
    sw_tag,
    sw_done,
    sw_done_tag,
    cl_rd_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = SK_PASS_W;
  localparam integer RING_DEPTH = 1 << RING_AW;
  localparam integer PTR_W = RING_AW + 1;
  localparam integer SEQ_W = 2;
  localparam integer LOC_W = 3;
  localparam integer BLOCK_W = SK_WT_AW - 3;  // weight block of a store half
  localparam integer RCNT_W = 2 * SK_TILE_W;
  localparam integer TILES_W = SK_SLOTS * SK_TILE_W;

  // The cluster reports the lane check of an item up to this many cycles
  // after the cl_pass_done of its pass, so faults are charged to passes by
  // a pass-done count delayed as much.
  localparam integer CL_ERR_LAG = 5;

  // A pass cut short by a stop never sends cl_pass_done. The stop waits this
  // long after the last item instead, which bounds the cluster pipeline.
  localparam integer QUIET_CYCLES = 64;
  localparam integer QUIET_W = 7;

  // A decoder load's bank writes can take 4,096 cycles when every block
  // goes to one array. Cycles in which the bus owes an answer or a VALID
  // waits are not counted, so a slow memory is left to TIMEOUT.
  localparam integer LOAD_BOUND = 16384;
  localparam integer LOAD_BOUND_W = 14;

  // A job that neither changes state nor commits or retires a pass for
  // this many cycles with the bus quiet is stopped, and a stop ends after as
  // many. The deepest legal pass (C = 2,048, weights streamed) spends a few
  // thousand cycles off the bus.
  localparam integer STALL_BOUND = 131072;
  localparam integer STALL_W = 17;

  // Syndromes of the progress reports
  localparam [31:0] LOST_VF = 32'd1;
  localparam [31:0] LOST_DR = 32'd2;
  localparam [31:0] LOST_CHUNK = 32'd3;
  localparam [31:0] LOST_LOAD = 32'd4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DERIVE = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_STOP = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_RECOVER = 3'd5;

  input wire clk;
  input wire rst;
  input wire job_valid;
  output wire job_ready;
  input wire [SK_DESC_W-1:0] job_desc;
  input wire job_abort;
  output wire done_valid;
  output wire [7:0] done_status;
  output wire [SK_ADDR_W-1:0] done_err_addr;
  output wire done_suspect_valid;
  output wire [SK_SRC_W-1:0] done_suspect_src;
  output wire log_valid;
  output wire [SK_TILE_W-1:0] log_tile_y;
  output wire [SK_TILE_W-1:0] log_tile_x;
  output wire [SK_SRC_W-1:0] log_src;
  output wire [SK_KIND_W-1:0] log_kind;
  output wire [31:0] log_syndrome;
  output wire busy_pulse;
  output wire unit_clear;
  output wire cfg_pad;
  output wire cfg_conv1;
  output wire cfg_relu;
  output wire [SK_DIM_W-1:0] cfg_h;
  output wire [SK_DIM_W-1:0] cfg_w;
  output wire [SK_DIM_W-1:0] cfg_ho;
  output wire [SK_DIM_W-1:0] cfg_wo;
  output wire [SK_CH_W-1:0] cfg_c;
  output wire [SK_K_W-1:0] cfg_k;
  output wire [SK_CB_W-1:0] cfg_cb;
  wire [ SK_KB_W-1:0] cfg_kb;
  wire [SK_NKB_W-1:0] cfg_nkb;
  output wire [SK_BCOL_W-1:0] cfg_bank_cols;
  output wire [SK_ADDR_W-1:0] cfg_in_addr;
  output wire [SK_ADDR_W-1:0] cfg_out_addr;
  output wire [SK_ADDR_W-1:0] cfg_wt_addr;
  output wire [SK_ADDR_W-1:0] cfg_par_addr;
  output wire [SK_STRIDE_W-1:0] cfg_in_ps;
  output wire [SK_STRIDE_W-1:0] cfg_in_rs;
  output wire [SK_STRIDE_W-1:0] cfg_out_ps;
  output wire [SK_STRIDE_W-1:0] cfg_out_rs;
  output wire af_valid;
  input wire af_ready;
  output wire af_half;
  output wire [SK_COORD_W-1:0] af_iy0;
  output wire [SK_COORD_W-1:0] af_ix0;
  output wire [SK_PATCH_W-1:0] af_rows;
  output wire [SK_PATCH_W-1:0] af_cols;
  output wire [SK_PATCH_W-1:0] af_ly0;
  output wire [SK_PATCH_W-1:0] af_lx0;
  input wire af_done;
  output wire wf_valid;
  input wire wf_ready;
  output wire wf_half;
  output wire [SK_KB_W-1:0] wf_kb0;
  output wire [SK_NKB_W-1:0] wf_nkb;
  output wire [SK_CB_W-1:0] wf_cb0;
  output wire [SK_NCB_W-1:0] wf_ncb;
  output wire wf_rows;
  output wire wf_par;
  output wire [SK_WT_AW-1:0] wf_row0;
  input wire wf_done;
  output wire wo_valid;
  input wire wo_ready;
  output wire wo_stg_half;
  output wire [3:0] wo_ntiles;
  output wire [TILES_W-1:0] wo_tile_y;
  output wire [TILES_W-1:0] wo_tile_x;
  output wire [SK_KB_W-1:0] wo_kb0;
  output wire [SK_NKB_W-1:0] wo_nkb;
  input wire wo_read_done;
  input wire wo_retired;
  output wire dma_stop;
  input wire dma_idle;
  input wire bus_wait;
  input wire bus_err_valid;
  input wire [1:0] bus_err_resp;
  input wire [SK_ADDR_W-1:0] bus_err_addr;
  input wire bus_timeout;
  output wire vf_valid;
  input wire vf_ready;
  output wire vf_act_half;
  output wire vf_v_half;
  output wire [3:0] vf_ntiles;
  output wire [SK_TILE_W-1:0] vf_reg_ty0;
  output wire [SK_TILE_W-1:0] vf_reg_tx0;
  output wire [TILES_W-1:0] vf_tile_y;
  output wire [TILES_W-1:0] vf_tile_x;
  output wire [SK_CB_W-1:0] vf_cb0;
  output wire [3:0] vf_ncb;
  input wire vf_done;
  input wire vf_near;
  output wire wt_rd_en;
  output wire wt_rd_half;
  output wire [SK_WT_AW-1:0] wt_rd_row;
  output wire wx_valid;
  output wire [2:0] wx_row;
  output wire vb_rd_en;
  output wire vb_rd_half;
  output wire [SK_VB_AW-1:0] vb_rd_addr;
  output wire cl_in_valid;
  output wire [SK_SLOT_W-1:0] cl_in_slot;
  output wire [2:0] cl_in_kb;
  output wire cl_in_first;
  output wire cl_in_swap;
  output wire cl_in_last;
  output wire cl_in_acc_half;
  output wire [SK_PASS_W-1:0] cl_in_pass;
  input wire cl_pass_done;
  input wire [SK_PASS_W-1:0] cl_acc_pass;
  output wire dr_valid;
  input wire dr_ready;
  output wire dr_acc_half;
  output wire dr_stg_half;
  output wire dr_par_half;
  output wire [3:0] dr_ntiles;
  output wire [SK_KB_W-1:0] dr_kb0;
  output wire [SK_NKB_W-1:0] dr_nkb;
  output wire [SK_CNT_W-1:0] dr_cnt_expect;
  input wire dr_done;
  input wire sp_err_valid;
  input wire [SK_SRC_W-1:0] sp_err_src;
  input wire sp_err_half;
  input wire [31:0] sp_err_addr;
  input wire xf_err_valid;
  input wire [SK_SRC_W-1:0] xf_err_src;
  input wire [SK_KIND_W-1:0] xf_err_kind;
  input wire [SK_SLOT_W-1:0] xf_err_slot;
  input wire [31:0] xf_err_syndrome;
  input wire [SK_SLOT_W-1:0] xf_act_slot;
  input wire xf_act_tag;
  input wire xf_err_tag;
  input wire cl_err_valid;
  input wire [SK_SRC_W-1:0] cl_err_src;
  input wire [SK_KIND_W-1:0] cl_err_kind;
  input wire [SK_SLOT_W-1:0] cl_err_slot;
  input wire [31:0] cl_err_syndrome;
  input wire [SK_PASS_W-1:0] cl_err_pass;
  input wire out_err_valid;
  input wire [SK_SRC_W-1:0] out_err_src;
  input wire [SK_KIND_W-1:0] out_err_kind;
  input wire [SK_SLOT_W-1:0] out_err_slot;
  input wire [31:0] out_err_syndrome;
  output wire sd_valid;
  input wire sd_ready;
  output wire sd_first;
  output wire sd_again;
  output wire [SK_KB_W-1:0] sd_kb0;
  output wire [SK_NKB_W-1:0] sd_nkb;
  input wire sd_done;
  input wire sd_err;
  output wire sw_valid;
  input wire sw_ready;
  output wire sw_first;
  output wire sw_last;
  output wire [SK_CHUNK_W-1:0] sw_chunk;
  output wire [2:0] sw_ntiles;
  output wire sw_v_half;
  output wire sw_acc_half;
  output wire [SK_PASS_W-1:0] sw_pass;
  output wire sw_tag;
  input wire sw_done;
  input wire sw_done_tag;
  input wire [SK_PASS_W-1:0] cl_rd_pass;

  // =========================================================================
  // Job control
  // =========================================================================
  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg                  job_ready_reg;
  reg                  dma_stop_reg;
  reg                  done_valid_reg;
  reg  [          7:0] done_status_reg;
  reg  [SK_ADDR_W-1:0] done_err_addr_reg;
  reg                  done_suspect_valid_reg;
  reg  [ SK_SRC_W-1:0] done_suspect_src_reg;
  reg  [          7:0] stop_status_reg;
  reg  [SK_ADDR_W-1:0] stop_err_addr_reg;
  reg                  stop_suspect_valid_reg;
  reg  [ SK_SRC_W-1:0] stop_suspect_src_reg;
  reg                  job_open_reg;
  reg                  unit_clear_reg;
  reg  [  STALL_W-1:0] stall_reg;
  reg  [    PTR_W-1:0] commit_seen_reg;
  reg  [    PTR_W-1:0] retire_seen_reg;

  wire                 cfg_ready;
  wire                 walk_done;
  wire                 issue_busy;
  wire                 log_pending;
  wire [    PTR_W-1:0] walk_ptr;
  wire [    PTR_W-1:0] commit_ptr;
  wire [    PTR_W-1:0] retire_ptr;
  wire                 vf_busy;
  wire                 dr_busy;
  wire                 quiet;
  wire                 regions_done;
  wire                 third;
  wire                 fatal;
  wire [ SK_SRC_W-1:0] stop_src;
  wire                 rewind;
  wire                 rerun;
  wire                 bad_weights;
  wire                 walk_lost;
  wire                 fill_stray;
  wire                 wo_stray;
  wire                 load_stuck;

  // A failure charged to a pass starts a recovery, unless only its drain
  // runs again. A third failure of one pass, or one that hits a committed
  // pass, stops the job.
  wire                 job_accept = job_valid & job_ready_reg;
  wire                 recovering = (state_reg == ST_RECOVER);
  wire                 running = (state_reg == ST_DERIVE) | (state_reg == ST_RUN) | recovering;
  wire                 stalled = (stall_reg == STALL_BOUND[STALL_W-1:0] - 1'b1);
  wire                 stall_stop = running & stalled;
  wire                 order_stop = running & (walk_lost | fill_stray | wo_stray | load_stuck);
  wire                 fault_stop = third | fatal | stall_stop | order_stop;
  wire                 trigger = running & (fault_stop | bus_err_valid | job_abort | bad_weights);
  wire                 timeout = (running | (state_reg == ST_STOP)) & bus_timeout;
  wire                 retry_now = (state_reg == ST_RUN) & rerun;

  wire                 units_done = ~vf_busy & ~dr_busy & dma_idle & ~log_pending;
  wire                 units_idle = units_done & quiet;
  wire                 all_retired = walk_done & regions_done & (retire_ptr == walk_ptr);
  wire                 committed_retired = (retire_ptr == commit_ptr);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      // Idle with the job still open means the state was lost, and the
      // job is stopped like any other
      ST_IDLE: begin
        if (job_open_reg) state_next = ST_STOP;
        else if (job_accept) state_next = ST_DERIVE;
      end
      ST_DERIVE: begin
        if (timeout) state_next = ST_FLUSH;
        else if (trigger) state_next = ST_STOP;
        else if (cfg_ready) state_next = ST_RUN;
      end
      ST_RUN: begin
        if (timeout) state_next = ST_FLUSH;
        else if (trigger) state_next = ST_STOP;
        else if (retry_now) state_next = ST_RECOVER;
        else if (all_retired & units_done) state_next = ST_IDLE;
      end
      ST_RECOVER: begin
        if (timeout) state_next = ST_FLUSH;
        else if (trigger) state_next = ST_STOP;
        else if (rewind) state_next = ST_RUN;
      end
      // A stop out of its bound ends only with the bus quiet, so that no
      // transaction of the job is left for the next
      ST_STOP: begin
        if (timeout) state_next = ST_FLUSH;
        else if ((committed_retired & units_idle) | (stalled & ~bus_wait)) state_next = ST_IDLE;
      end
      ST_FLUSH: begin
        if (units_idle) state_next = ST_IDLE;
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  // New commands only while running in this cycle and the next. The first
  // cycle of a job is left out because the walks are still restarting. A
  // stop withdraws fill commands, since the DMA abandons its read clients,
  // and lets a waiting V fill or drain command be taken and finished. A
  // timeout withdraws a waiting write-out as well. Committed passes keep
  // writing while the sequencer recovers.
  wire job_start = (state_reg == ST_DERIVE) & (state_next == ST_RUN);
  wire go = (state_reg == ST_RUN) & (state_next == ST_RUN);
  wire write_go = ((state_reg == ST_RUN) | (state_reg == ST_STOP) | recovering) &
      ((state_next == ST_RUN) | (state_next == ST_STOP) | (state_next == ST_RECOVER));
  wire flush_next = (state_next == ST_FLUSH);
  wire end_ok = (state_reg == ST_RUN) & (state_next == ST_IDLE);
  wire end_stop = (state_reg == ST_STOP) & (state_next == ST_IDLE);
  wire end_timeout = timeout;

  // First stop cause, by priority within one cycle
  reg [7:0] cause_status;
  reg [SK_SRC_W-1:0] cause_src;

  always @(*) begin
    cause_status = SK_RES_ABORTED;
    if (bus_err_valid) begin
      cause_status = (bus_err_resp == 2'b11) ? SK_RES_DECERR : SK_RES_SLVERR;
    end else if (fault_stop) begin
      cause_status = SK_RES_FAULT;
    end else if (bad_weights) begin
      cause_status = SK_RES_BAD_WEIGHTS;
    end
  end

  always @(*) begin
    cause_src = (third | fatal) ? stop_src : SK_SRC_SEQ;
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg              <= ST_IDLE;
      job_ready_reg          <= 1'b0;
      dma_stop_reg           <= 1'b0;
      done_valid_reg         <= 1'b0;
      done_status_reg        <= SK_RES_OK;
      done_err_addr_reg      <= {SK_ADDR_W{1'b0}};
      done_suspect_valid_reg <= 1'b0;
      done_suspect_src_reg   <= {SK_SRC_W{1'b0}};
      stop_status_reg        <= SK_RES_OK;
      stop_err_addr_reg      <= {SK_ADDR_W{1'b0}};
      stop_suspect_valid_reg <= 1'b0;
      stop_suspect_src_reg   <= {SK_SRC_W{1'b0}};
      job_open_reg           <= 1'b0;
      unit_clear_reg         <= 1'b1;
    end else begin
      state_reg      <= state_next;
      unit_clear_reg <= (state_reg == ST_IDLE) & ~job_open_reg;
      job_ready_reg  <= (state_reg == ST_IDLE) & (state_next == ST_IDLE);
      dma_stop_reg   <= (state_next == ST_STOP) | (state_next == ST_FLUSH);
      done_valid_reg <= end_ok | end_stop | end_timeout;

      if (job_accept) begin
        job_open_reg <= 1'b1;
      end else if (end_ok | end_stop | end_timeout) begin
        job_open_reg <= 1'b0;
      end

      // A stop that no cause has recorded ends the job as a sequencer fault
      if (job_accept) begin
        stop_status_reg        <= SK_RES_FAULT;
        stop_err_addr_reg      <= {SK_ADDR_W{1'b0}};
        stop_suspect_valid_reg <= 1'b1;
        stop_suspect_src_reg   <= SK_SRC_SEQ;
      end else if (trigger & ~timeout) begin
        stop_status_reg        <= cause_status;
        stop_err_addr_reg      <= bus_err_valid ? bus_err_addr : {SK_ADDR_W{1'b0}};
        stop_suspect_valid_reg <= ~bus_err_valid & fault_stop;
        stop_suspect_src_reg   <= cause_src;
      end

      if (end_timeout) begin
        done_status_reg        <= SK_RES_TIMEOUT;
        done_err_addr_reg      <= {SK_ADDR_W{1'b0}};
        done_suspect_valid_reg <= 1'b0;
      end else if (end_stop) begin
        done_status_reg        <= stop_status_reg;
        done_err_addr_reg      <= stop_err_addr_reg;
        done_suspect_valid_reg <= stop_suspect_valid_reg;
        done_suspect_src_reg   <= stop_suspect_src_reg;
      end else if (end_ok) begin
        done_status_reg        <= SK_RES_OK;
        done_err_addr_reg      <= {SK_ADDR_W{1'b0}};
        done_suspect_valid_reg <= 1'b0;
      end
    end
  end

  assign job_ready          = job_ready_reg;
  assign dma_stop           = dma_stop_reg;
  assign done_valid         = done_valid_reg;
  assign done_status        = done_status_reg;
  assign done_err_addr      = done_err_addr_reg;
  assign done_suspect_valid = done_suspect_valid_reg;
  assign done_suspect_src   = done_suspect_src_reg;
  assign unit_clear         = unit_clear_reg;

  // Job progress bound, also the stop bound. Bus waits are left to TIMEOUT,
  // and so is the flush after a timeout.
  always @(posedge clk) begin
    if (rst) begin
      stall_reg       <= {STALL_W{1'b0}};
      commit_seen_reg <= {PTR_W{1'b0}};
      retire_seen_reg <= {PTR_W{1'b0}};
    end else begin
      commit_seen_reg <= commit_ptr;
      retire_seen_reg <= retire_ptr;
      if (job_accept | (state_next != state_reg) | (commit_ptr != commit_seen_reg) |
          (retire_ptr != retire_seen_reg) | (state_reg == ST_IDLE) | (state_reg == ST_FLUSH)) begin
        stall_reg <= {STALL_W{1'b0}};
      end else if (~stalled & ~bus_wait) begin
        stall_reg <= stall_reg + 1'b1;
      end
    end
  end

  // =========================================================================
  // Configuration
  // =========================================================================
  wire [SK_TILE_W-1:0] tiles_y;
  wire [SK_TILE_W-1:0] tiles_x;
  wire [SK_TILE_W-1:0] regions_y;
  wire [SK_TILE_W-1:0] regions_x;
  wire [   RCNT_W-1:0] region_count;
  wire [          1:0] side_w_log;
  wire [          1:0] side_h_log;
  wire                 one_kgroup;
  wire                 cfg_stream;
  wire [          3:0] cfg_chunk_cb;
  wire [          4:0] cfg_chunk_big;

  sk_seq_cfg u_cfg (
      .clk          (clk),
      .rst          (rst),
      .load         (job_accept),
      .desc         (job_desc),
      .ready        (cfg_ready),
      .cfg_pad      (cfg_pad),
      .cfg_conv1    (cfg_conv1),
      .cfg_relu     (cfg_relu),
      .cfg_h        (cfg_h),
      .cfg_w        (cfg_w),
      .cfg_ho       (cfg_ho),
      .cfg_wo       (cfg_wo),
      .cfg_c        (cfg_c),
      .cfg_k        (cfg_k),
      .cfg_cb       (cfg_cb),
      .cfg_kb       (cfg_kb),
      .cfg_nkb      (cfg_nkb),
      .cfg_bank_cols(cfg_bank_cols),
      .cfg_in_addr  (cfg_in_addr),
      .cfg_out_addr (cfg_out_addr),
      .cfg_wt_addr  (cfg_wt_addr),
      .cfg_par_addr (cfg_par_addr),
      .cfg_in_ps    (cfg_in_ps),
      .cfg_in_rs    (cfg_in_rs),
      .cfg_out_ps   (cfg_out_ps),
      .cfg_out_rs   (cfg_out_rs),
      .tiles_y      (tiles_y),
      .tiles_x      (tiles_x),
      .regions_y    (regions_y),
      .regions_x    (regions_x),
      .region_count (region_count),
      .side_w_log   (side_w_log),
      .side_h_log   (side_h_log),
      .one_kgroup   (one_kgroup),
      .stream       (cfg_stream),
      .chunk_cb     (cfg_chunk_cb),
      .chunk_big    (cfg_chunk_big)
  );

  // The sparse build keeps every k-group in its banks, and a chunk is the 8
  // cbs that share cb >> 3, as the block lists order them
  wire                      stream = (SPARSE == 0) & cfg_stream;
  wire [               3:0] chunk_cb = (SPARSE != 0) ? SK_CHUNK_CB[3:0] : cfg_chunk_cb;
  wire [               4:0] chunk_big = (SPARSE != 0) ? 5'd0 : cfg_chunk_big;

  // =========================================================================
  // Pass walk
  // =========================================================================
  wire                      push_valid;
  wire                      push_ready;
  wire [     SK_TILE_W-1:0] push_ty0;
  wire [     SK_TILE_W-1:0] push_tx0;
  wire [               3:0] push_ntiles;
  wire [SK_SLOTS*LOC_W-1:0] push_ly;
  wire [SK_SLOTS*LOC_W-1:0] push_lx;
  wire [       SK_KB_W-1:0] push_kb0;
  wire [      SK_NKB_W-1:0] push_nkb;
  wire [         SEQ_W-1:0] push_act_seq;
  wire [         SEQ_W-1:0] push_wt_seq;
  wire                      push_wt_last;
  wire                      push_act_last;

  sk_seq_walk #(
      .SPARSE(SPARSE)
  ) u_walk (
      .clk          (clk),
      .rst          (rst),
      .start        (job_start),
      .halt         (~go),
      .cfg_kb       (cfg_kb),
      .cfg_nkb      (cfg_nkb),
      .tiles_y      (tiles_y),
      .tiles_x      (tiles_x),
      .regions_y    (regions_y),
      .regions_x    (regions_x),
      .region_count (region_count),
      .side_w_log   (side_w_log),
      .side_h_log   (side_h_log),
      .one_kgroup   (one_kgroup),
      .push_valid   (push_valid),
      .push_ready   (push_ready),
      .push_ty0     (push_ty0),
      .push_tx0     (push_tx0),
      .push_ntiles  (push_ntiles),
      .push_ly      (push_ly),
      .push_lx      (push_lx),
      .push_kb0     (push_kb0),
      .push_nkb     (push_nkb),
      .push_act_seq (push_act_seq),
      .push_wt_seq  (push_wt_seq),
      .push_wt_last (push_wt_last),
      .push_act_last(push_act_last),
      .done         (walk_done),
      .lost         (walk_lost)
  );

  // =========================================================================
  // Activation and weight fills
  // =========================================================================
  wire [     SEQ_W-1:0] act_done_seq;
  wire [     SEQ_W-1:0] act_rel_seq;
  wire [     SEQ_W-1:0] wt_done_seq;
  wire [     SEQ_W-1:0] wt_rel_seq;
  wire [     SEQ_W-1:0] st_done_seq;
  wire [     SEQ_W-1:0] st_rel_seq;
  wire [   RING_AW-1:0] stream_ptr;
  wire [   SK_KB_W-1:0] stream_kb0;

  wire                  fill_af_valid;
  wire                  fill_af_ready;
  wire                  fill_af_half;
  wire [SK_COORD_W-1:0] fill_af_iy0;
  wire [SK_COORD_W-1:0] fill_af_ix0;
  wire [SK_PATCH_W-1:0] fill_af_rows;
  wire [SK_PATCH_W-1:0] fill_af_cols;
  wire                  fill_af_done;
  wire                  fill_wf_valid;
  wire                  fill_wf_ready;
  wire                  fill_wf_half;
  wire [   SK_KB_W-1:0] fill_wf_kb0;
  wire [  SK_NKB_W-1:0] fill_wf_nkb;
  wire [   SK_CB_W-1:0] fill_wf_cb0;
  wire [  SK_NCB_W-1:0] fill_wf_ncb;
  wire                  fill_wf_rows;
  wire                  fill_wf_par;
  wire                  fill_wf_done;

  wire                  fill_sd_valid;
  wire                  fill_sd_first;
  wire [   SK_KB_W-1:0] fill_sd_kb0;
  wire [  SK_NKB_W-1:0] fill_sd_nkb;
  wire                  sd_pending;
  wire                  sd_own;
  wire                  sd_again_valid;

  sk_seq_fill #(
      .SPARSE(SPARSE)
  ) u_fill (
      .clk         (clk),
      .rst         (rst),
      .clear       (job_accept),
      .start       (job_start),
      .go          (go),
      .cfg_pad     (cfg_pad),
      .cfg_conv1   (cfg_conv1),
      .cfg_kb      (cfg_kb),
      .cfg_nkb     (cfg_nkb),
      .tiles_y     (tiles_y),
      .tiles_x     (tiles_x),
      .regions_y   (regions_y),
      .regions_x   (regions_x),
      .region_count(region_count),
      .side_w_log  (side_w_log),
      .side_h_log  (side_h_log),
      .one_kgroup  (one_kgroup),
      .stream      (stream),
      .rewind      (rewind),
      .commit_ptr  (commit_ptr),
      .cfg_cb      (cfg_cb),
      .walk_ptr    (walk_ptr),
      .stream_ptr  (stream_ptr),
      .stream_kb0  (stream_kb0),
      .st_rel_seq  (st_rel_seq),
      .st_done_seq (st_done_seq),
      .act_rel_seq (act_rel_seq),
      .wt_rel_seq  (wt_rel_seq),
      .act_done_seq(act_done_seq),
      .wt_done_seq (wt_done_seq),
      .regions_done(regions_done),
      .af_valid    (fill_af_valid),
      .af_ready    (fill_af_ready),
      .af_half     (fill_af_half),
      .af_iy0      (fill_af_iy0),
      .af_ix0      (fill_af_ix0),
      .af_rows     (fill_af_rows),
      .af_cols     (fill_af_cols),
      .af_done     (fill_af_done),
      .wf_valid    (fill_wf_valid),
      .wf_ready    (fill_wf_ready),
      .wf_half     (fill_wf_half),
      .wf_kb0      (fill_wf_kb0),
      .wf_nkb      (fill_wf_nkb),
      .wf_cb0      (fill_wf_cb0),
      .wf_ncb      (fill_wf_ncb),
      .wf_rows     (fill_wf_rows),
      .wf_par      (fill_wf_par),
      .wf_done     (fill_wf_done),
      .sd_valid    (fill_sd_valid),
      .sd_ready    (sd_ready & ~sd_own),
      .sd_first    (fill_sd_first),
      .sd_kb0      (fill_sd_kb0),
      .sd_nkb      (fill_sd_nkb),
      .sd_done     (sd_done),
      .sd_err      (sd_err),
      .sd_pending  (sd_pending)
  );

  // A reload repeats the fields of the last load taken. It is dropped in
  // the first cycle of a stop, before the recovery steps are abandoned.
  assign sd_valid    = sd_own ? (sd_again_valid & ~dma_stop_reg) : fill_sd_valid;
  assign sd_again    = sd_own;
  assign sd_first    = fill_sd_first;
  assign sd_kb0      = fill_sd_kb0;
  assign sd_nkb      = fill_sd_nkb;

  // A load that fails the format check stops the job
  assign bad_weights = (SPARSE != 0) & sd_done & sd_err;

  // =========================================================================
  // Pass records, V fill, drain and write-out
  // =========================================================================
  wire [         SEQ_W-1:0] v_rel_seq;
  wire [       RING_AW-1:0] is_rd_ptr;
  wire [               3:0] is_rd_ntiles;
  wire [      SK_NKB_W-1:0] is_rd_nkb;
  wire [         SEQ_W-1:0] is_rd_wt_seq;
  wire [       RING_AW-1:0] log_rd_ptr;
  wire [     SK_TILE_W-1:0] log_rd_ty0;
  wire [     SK_TILE_W-1:0] log_rd_tx0;
  wire [SK_SLOTS*LOC_W-1:0] log_rd_ly;
  wire [SK_SLOTS*LOC_W-1:0] log_rd_lx;
  wire [    RING_DEPTH-1:0] charge;
  wire [    RING_DEPTH-1:0] fail_limit;
  wire                      drain_fault;
  wire                      lost_valid;
  wire                      lost_drain;
  wire [       RING_AW-1:0] lost_pass;

  // The commit pulse and the refetch flag are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      pass_commit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       RING_AW-1:0] ref_ptr;
  wire [     SK_TILE_W-1:0] ref_ty0;
  wire [     SK_TILE_W-1:0] ref_tx0;
  wire [SK_SLOTS*LOC_W-1:0] ref_ly;
  wire [SK_SLOTS*LOC_W-1:0] ref_lx;
  wire                      ref_act_half;
  wire                      ref_wt_half;
  wire [       SK_KB_W-1:0] ref_kb0;
  wire [      SK_NKB_W-1:0] ref_nkb;
  wire [       RING_AW-1:0] xf_pass;
  wire [       RING_AW-1:0] act_pass;
  wire [       RING_AW-1:0] dr_pass;
  wire                      dr_running;
  wire [       RING_AW-1:0] wo_pass;
  wire [       RING_AW-1:0] commit_pass;
  wire [         PTR_W-1:0] acc_done_ptr;

  // No pass commits once a stop has begun
  wire                      commit_en = ((state_reg == ST_RUN) | recovering) & ~trigger & ~timeout;

  sk_seq_pass #(
      .SPARSE(SPARSE)
  ) u_pass (
      .clk          (clk),
      .rst          (rst),
      .clear        (job_accept),
      .go           (go),
      .write_go     (write_go),
      .flush_next   (flush_next),
      .commit_en    (commit_en),
      .rewind       (rewind),
      .drain_fault  (drain_fault),
      .cfg_cb       (cfg_cb),
      .cfg_chunk_cb (chunk_cb),
      .cfg_chunk_big(chunk_big),
      .push_valid   (push_valid),
      .push_ready   (push_ready),
      .push_ty0     (push_ty0),
      .push_tx0     (push_tx0),
      .push_ntiles  (push_ntiles),
      .push_ly      (push_ly),
      .push_lx      (push_lx),
      .push_kb0     (push_kb0),
      .push_nkb     (push_nkb),
      .push_act_seq (push_act_seq),
      .push_wt_seq  (push_wt_seq),
      .push_wt_last (push_wt_last),
      .push_act_last(push_act_last),
      .walk_ptr     (walk_ptr),
      .commit_ptr   (commit_ptr),
      .retire_ptr   (retire_ptr),
      .act_done_seq (act_done_seq),
      .act_rel_seq  (act_rel_seq),
      .wt_rel_seq   (wt_rel_seq),
      .v_rel_seq    (v_rel_seq),
      .acc_done_ptr (acc_done_ptr),
      .issue_ptr    (is_rd_ptr),
      .issue_ntiles (is_rd_ntiles),
      .issue_nkb    (is_rd_nkb),
      .issue_wt_seq (is_rd_wt_seq),
      .stream_ptr   (stream_ptr),
      .stream_kb0   (stream_kb0),
      .log_ptr      (log_rd_ptr),
      .log_ty0      (log_rd_ty0),
      .log_tx0      (log_rd_tx0),
      .log_ly       (log_rd_ly),
      .log_lx       (log_rd_lx),
      .charge       (charge),
      .fail_limit   (fail_limit),
      .commit       (pass_commit),
      .ref_ptr      (ref_ptr),
      .ref_ty0      (ref_ty0),
      .ref_tx0      (ref_tx0),
      .ref_ly       (ref_ly),
      .ref_lx       (ref_lx),
      .ref_act_half (ref_act_half),
      .ref_wt_half  (ref_wt_half),
      .ref_kb0      (ref_kb0),
      .ref_nkb      (ref_nkb),
      .xf_tag       (xf_err_tag),
      .act_tag      (xf_act_tag),
      .xf_pass      (xf_pass),
      .act_pass     (act_pass),
      .vf_busy      (vf_busy),
      .dr_pass      (dr_pass),
      .dr_running   (dr_running),
      .dr_busy      (dr_busy),
      .wo_pass      (wo_pass),
      .commit_pass  (commit_pass),
      .lost_valid   (lost_valid),
      .lost_drain   (lost_drain),
      .lost_pass    (lost_pass),
      .vf_valid     (vf_valid),
      .vf_ready     (vf_ready),
      .vf_act_half  (vf_act_half),
      .vf_v_half    (vf_v_half),
      .vf_ntiles    (vf_ntiles),
      .vf_reg_ty0   (vf_reg_ty0),
      .vf_reg_tx0   (vf_reg_tx0),
      .vf_tile_y    (vf_tile_y),
      .vf_tile_x    (vf_tile_x),
      .vf_cb0       (vf_cb0),
      .vf_ncb       (vf_ncb),
      .vf_done      (vf_done),
      .dr_valid     (dr_valid),
      .dr_ready     (dr_ready),
      .dr_acc_half  (dr_acc_half),
      .dr_stg_half  (dr_stg_half),
      .dr_par_half  (dr_par_half),
      .dr_ntiles    (dr_ntiles),
      .dr_kb0       (dr_kb0),
      .dr_nkb       (dr_nkb),
      .dr_cnt_expect(dr_cnt_expect),
      .dr_done      (dr_done),
      .wo_valid     (wo_valid),
      .wo_ready     (wo_ready),
      .wo_stg_half  (wo_stg_half),
      .wo_ntiles    (wo_ntiles),
      .wo_tile_y    (wo_tile_y),
      .wo_tile_x    (wo_tile_x),
      .wo_kb0       (wo_kb0),
      .wo_nkb       (wo_nkb),
      .wo_read_done (wo_read_done),
      .wo_retired   (wo_retired),
      .wo_stray     (wo_stray)
  );

  // =========================================================================
  // Accumulate issue: weight rows and slots (dense), chunk commands (sparse)
  // =========================================================================
  wire [RING_AW-1:0] wx_pass;
  wire [RING_AW-1:0] cl_pass;
  wire               chunk_lost;
  wire [RING_AW-1:0] chunk_lost_pass;

  generate
    if (SPARSE == 0) begin : g_dense
      sk_seq_issue u_issue (
          .clk           (clk),
          .rst           (rst),
          .start         (job_start),
          .rewind        (rewind),
          .halt          (~go),
          .cfg_cb        (cfg_cb),
          .cfg_chunk_cb  (chunk_cb),
          .cfg_chunk_big (chunk_big),
          .stream        (stream),
          .walk_ptr      (walk_ptr),
          .walk_done     (walk_done),
          .rd_ptr        (is_rd_ptr),
          .rd_ntiles     (is_rd_ntiles),
          .rd_nkb        (is_rd_nkb),
          .rd_wt_seq     (is_rd_wt_seq),
          .wt_rel_seq    (wt_rel_seq),
          .wt_done_seq   (wt_done_seq),
          .st_done_seq   (st_done_seq),
          .st_rel_seq    (st_rel_seq),
          .vf_near       (vf_near),
          .commit_ptr    (commit_ptr),
          .v_rel_seq     (v_rel_seq),
          .wx_pass       (wx_pass),
          .cl_pass       (cl_pass),
          .busy          (issue_busy),
          .wt_rd_en      (wt_rd_en),
          .wt_rd_half    (wt_rd_half),
          .wt_rd_row     (wt_rd_row),
          .wx_valid      (wx_valid),
          .wx_row        (wx_row),
          .vb_rd_en      (vb_rd_en),
          .vb_rd_half    (vb_rd_half),
          .vb_rd_addr    (vb_rd_addr),
          .cl_in_valid   (cl_in_valid),
          .cl_in_slot    (cl_in_slot),
          .cl_in_kb      (cl_in_kb),
          .cl_in_first   (cl_in_first),
          .cl_in_swap    (cl_in_swap),
          .cl_in_last    (cl_in_last),
          .cl_in_acc_half(cl_in_acc_half)
      );

      assign busy_pulse      = cl_in_valid;
      assign chunk_lost      = 1'b0;
      assign chunk_lost_pass = {RING_AW{1'b0}};

      assign sw_valid        = 1'b0;
      assign sw_first        = 1'b0;
      assign sw_last         = 1'b0;
      assign sw_chunk        = {SK_CHUNK_W{1'b0}};
      assign sw_ntiles       = 3'd0;
      assign sw_v_half       = 1'b0;
      assign sw_acc_half     = 1'b0;
      assign sw_pass         = {SK_PASS_W{1'b0}};
      assign sw_tag          = 1'b0;

      // The list walker ports exist in both builds so that the top level
      // wires them alike
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sparse = &{1'b0, sw_ready, sw_done, sw_done_tag, cl_rd_pass};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_sparse
      sk_seq_chunk u_chunk (
          .clk        (clk),
          .rst        (rst),
          .start      (job_start),
          .rewind     (rewind),
          .halt       (~go),
          .cfg_cb     (cfg_cb),
          .walk_ptr   (walk_ptr),
          .rd_ptr     (is_rd_ptr),
          .rd_ntiles  (is_rd_ntiles[2:0]),
          .rd_wt_seq  (is_rd_wt_seq),
          .wt_rel_seq (wt_rel_seq),
          .wt_done_seq(wt_done_seq),
          .vf_near    (vf_near),
          .commit_ptr (commit_ptr),
          .v_rel_seq  (v_rel_seq),
          .busy       (issue_busy),
          .lost_hold  (lost_valid),
          .lost       (chunk_lost),
          .lost_pass  (chunk_lost_pass),
          .sw_valid   (sw_valid),
          .sw_ready   (sw_ready),
          .sw_first   (sw_first),
          .sw_last    (sw_last),
          .sw_chunk   (sw_chunk),
          .sw_ntiles  (sw_ntiles),
          .sw_v_half  (sw_v_half),
          .sw_acc_half(sw_acc_half),
          .sw_pass    (sw_pass),
          .sw_tag     (sw_tag),
          .sw_done    (sw_done),
          .sw_done_tag(sw_done_tag)
      );

      // The arrays run a chunk while its command is open. The V, bank and
      // list reads are charged to the pass the cluster names with its data.
      assign busy_pulse     = issue_busy;
      assign wx_pass        = cl_rd_pass;
      assign cl_pass        = cl_rd_pass;
      assign st_rel_seq     = {SEQ_W{1'b0}};

      assign wt_rd_en       = 1'b0;
      assign wt_rd_half     = 1'b0;
      assign wt_rd_row      = {SK_WT_AW{1'b0}};
      assign wx_valid       = 1'b0;
      assign wx_row         = 3'd0;
      assign vb_rd_en       = 1'b0;
      assign vb_rd_half     = 1'b0;
      assign vb_rd_addr     = {SK_VB_AW{1'b0}};
      assign cl_in_valid    = 1'b0;
      assign cl_in_slot     = {SK_SLOT_W{1'b0}};
      assign cl_in_kb       = 3'd0;
      assign cl_in_first    = 1'b0;
      assign cl_in_swap     = 1'b0;
      assign cl_in_last     = 1'b0;
      assign cl_in_acc_half = 1'b0;

      // Fields of the dense issue, which the chunk commands do not need
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_dense = &{1'b0, walk_done, is_rd_nkb, is_rd_ntiles[3], st_done_seq, stream};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  assign cl_in_pass = cl_pass;

  // Passes whose last accumulator write has been presented, counted once
  // the cluster has reported every check of the pass. A drain starts only
  // on this count, so every failure of a pass's accumulate is charged
  // before its drain can commit it.
  reg [     PTR_W-1:0] acc_chk_ptr_reg;
  reg [CL_ERR_LAG-1:0] pass_done_dly_reg;
  reg [   QUIET_W-1:0] quiet_reg;

  always @(posedge clk) begin
    if (rst | job_accept) begin
      acc_chk_ptr_reg   <= {PTR_W{1'b0}};
      pass_done_dly_reg <= {CL_ERR_LAG{1'b0}};
    end else if (rewind) begin
      acc_chk_ptr_reg   <= commit_ptr;
      pass_done_dly_reg <= {CL_ERR_LAG{1'b0}};
    end else begin
      pass_done_dly_reg <= {pass_done_dly_reg[CL_ERR_LAG-2:0], cl_pass_done};
      if (pass_done_dly_reg[CL_ERR_LAG-1]) acc_chk_ptr_reg <= acc_chk_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      quiet_reg <= QUIET_CYCLES[QUIET_W-1:0];
    end else if (issue_busy) begin
      quiet_reg <= {QUIET_W{1'b0}};
    end else if (~quiet) begin
      quiet_reg <= quiet_reg + 1'b1;
    end
  end

  assign acc_done_ptr = acc_chk_ptr_reg;
  assign quiet        = (quiet_reg == QUIET_CYCLES[QUIET_W-1:0]);

  // =========================================================================
  // Decoder load progress
  // =========================================================================
  // A load waiting to be taken, taken and not ended, or repeated by the
  // recovery is bounded like the other commands, in cycles with the bus
  // quiet. A lost load that was taken is repeated with sd_again once the
  // decoder is idle. One waiting to be taken is withdrawn by the recovery
  // and raised again. A stop flushes the decoder and never waits for a
  // load, so the bound runs only while the job runs or recovers.
  reg [LOAD_BOUND_W-1:0] load_age_reg;
  wire ref_load_req;

  wire sd_accept = sd_valid & sd_ready;
  wire load_open = (SPARSE != 0) & ((state_reg == ST_RUN) | recovering) &
      (sd_valid | sd_pending | sd_own);
  wire load_age_end = (load_age_reg == LOAD_BOUND[LOAD_BOUND_W-1:0] - 1'b1);
  wire load_lost = load_open & ~sd_accept & ~sd_done & load_age_end & ~lost_valid & ~chunk_lost;

  // Progress reports, one per cycle. A lost load is charged to the oldest
  // uncommitted pass, which is the first of its k-group to wait for it.
  wire seq_lost_valid = lost_valid | chunk_lost | load_lost;
  wire seq_lost_drain = lost_valid & lost_drain;
  wire [31:0] seq_lost_syndrome = lost_valid ? (lost_drain ? LOST_DR : LOST_VF) :
      (chunk_lost ? LOST_CHUNK : LOST_LOAD);
  wire [RING_AW-1:0] seq_lost_pass = lost_valid ? lost_pass :
      (chunk_lost ? chunk_lost_pass : commit_ptr[RING_AW-1:0]);

  always @(posedge clk) begin
    if (rst | job_accept | ~load_open | sd_accept | sd_done | load_lost) begin
      load_age_reg <= {LOAD_BOUND_W{1'b0}};
    end else if (~load_age_end & ~bus_wait) begin
      load_age_reg <= load_age_reg + 1'b1;
    end
  end

  // =========================================================================
  // Rewind and refetch
  // =========================================================================
  wire                 ref_act_req;
  wire                 ref_wt_req;
  wire                 ref_par_req;
  wire [  BLOCK_W-1:0] ref_req_block;
  wire [  RING_AW-1:0] ref_req_pass;
  wire [SK_SLOT_W-1:0] ref_req_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 refetch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 units_quiet = ~vf_busy & ~dr_busy & ~issue_busy & quiet;

  sk_seq_retry u_retry (
      .clk           (clk),
      .rst           (rst),
      .clear         (job_accept),
      .recover       (recovering),
      .halt          ((state_reg == ST_STOP) | (state_reg == ST_FLUSH)),
      .cfg_pad       (cfg_pad),
      .cfg_conv1     (cfg_conv1),
      .stream        (stream),
      .units_quiet   (units_quiet),
      .req_act       (ref_act_req),
      .req_wt        (ref_wt_req),
      .req_par       (ref_par_req),
      .req_load      (ref_load_req | (load_lost & sd_pending)),
      .req_block     (ref_req_block),
      .req_pass      (ref_req_pass),
      .req_slot      (ref_req_slot),
      .ref_ptr       (ref_ptr),
      .ref_ty0       (ref_ty0),
      .ref_tx0       (ref_tx0),
      .ref_ly        (ref_ly),
      .ref_lx        (ref_lx),
      .ref_act_half  (ref_act_half),
      .ref_wt_half   (ref_wt_half),
      .ref_kb0       (ref_kb0),
      .ref_nkb       (ref_nkb),
      .rewind        (rewind),
      .refetch       (refetch),
      .fill_af_valid (fill_af_valid),
      .fill_af_ready (fill_af_ready),
      .fill_af_half  (fill_af_half),
      .fill_af_iy0   (fill_af_iy0),
      .fill_af_ix0   (fill_af_ix0),
      .fill_af_rows  (fill_af_rows),
      .fill_af_cols  (fill_af_cols),
      .fill_af_done  (fill_af_done),
      .fill_wf_valid (fill_wf_valid),
      .fill_wf_ready (fill_wf_ready),
      .fill_wf_half  (fill_wf_half),
      .fill_wf_kb0   (fill_wf_kb0),
      .fill_wf_nkb   (fill_wf_nkb),
      .fill_wf_cb0   (fill_wf_cb0),
      .fill_wf_ncb   (fill_wf_ncb),
      .fill_wf_rows  (fill_wf_rows),
      .fill_wf_par   (fill_wf_par),
      .fill_wf_done  (fill_wf_done),
      .af_valid      (af_valid),
      .af_ready      (af_ready),
      .af_half       (af_half),
      .af_iy0        (af_iy0),
      .af_ix0        (af_ix0),
      .af_rows       (af_rows),
      .af_cols       (af_cols),
      .af_ly0        (af_ly0),
      .af_lx0        (af_lx0),
      .af_done       (af_done),
      .wf_valid      (wf_valid),
      .wf_ready      (wf_ready),
      .wf_half       (wf_half),
      .wf_kb0        (wf_kb0),
      .wf_nkb        (wf_nkb),
      .wf_cb0        (wf_cb0),
      .wf_ncb        (wf_ncb),
      .wf_rows       (wf_rows),
      .wf_par        (wf_par),
      .wf_row0       (wf_row0),
      .wf_done       (wf_done),
      .load_lost     (load_lost),
      .sd_own        (sd_own),
      .sd_again_valid(sd_again_valid),
      .sd_ready      (sd_ready),
      .sd_done       (sd_done),
      .load_stuck    (load_stuck),
      .stray_done    (fill_stray)
  );

  // =========================================================================
  // Fault log
  // =========================================================================
  sk_seq_log #(
      .SPARSE(SPARSE)
  ) u_log (
      .clk             (clk),
      .rst             (rst),
      .active          (state_reg != ST_IDLE),
      .sp_err_valid    (sp_err_valid),
      .sp_err_src      (sp_err_src),
      .sp_err_half     (sp_err_half),
      .sp_err_addr     (sp_err_addr),
      .xf_err_valid    (xf_err_valid),
      .xf_err_src      (xf_err_src),
      .xf_err_kind     (xf_err_kind),
      .xf_err_slot     (xf_err_slot),
      .xf_err_syndrome (xf_err_syndrome),
      .cl_err_valid    (cl_err_valid),
      .cl_err_src      (cl_err_src),
      .cl_err_kind     (cl_err_kind),
      .cl_err_slot     (cl_err_slot),
      .cl_err_syndrome (cl_err_syndrome),
      .cl_err_pass     (cl_err_pass),
      .out_err_valid   (out_err_valid),
      .out_err_src     (out_err_src),
      .out_err_kind    (out_err_kind),
      .out_err_slot    (out_err_slot),
      .out_err_syndrome(out_err_syndrome),
      .bus_err_valid   (bus_err_valid),
      .bus_err_addr    (bus_err_addr[31:0]),
      .lost_valid      (seq_lost_valid),
      .lost_drain      (seq_lost_drain),
      .lost_syndrome   (seq_lost_syndrome),
      .lost_pass       (seq_lost_pass),
      .xf_pass         (xf_pass),
      .act_pass        (act_pass),
      .act_slot        (xf_act_slot),
      .acc_pass        (cl_acc_pass),
      .wx_pass         (wx_pass),
      .cl_pass         (cl_pass),
      .dr_pass         (dr_pass),
      .dr_busy         (dr_running),
      .wo_pass         (wo_pass),
      .commit_pass     (commit_pass),
      .rd_ptr          (log_rd_ptr),
      .rd_ty0          (log_rd_ty0),
      .rd_tx0          (log_rd_tx0),
      .rd_ly           (log_rd_ly),
      .rd_lx           (log_rd_lx),
      .charge          (charge),
      .rerun           (rerun),
      .drain_fault     (drain_fault),
      .fail_limit      (fail_limit),
      .third           (third),
      .fatal           (fatal),
      .stop_src        (stop_src),
      .ref_act         (ref_act_req),
      .ref_wt          (ref_wt_req),
      .ref_par         (ref_par_req),
      .ref_load        (ref_load_req),
      .ref_block       (ref_req_block),
      .ref_pass        (ref_req_pass),
      .ref_slot        (ref_req_slot),
      .pending         (log_pending),
      .log_valid       (log_valid),
      .log_tile_y      (log_tile_y),
      .log_tile_x      (log_tile_x),
      .log_src         (log_src),
      .log_kind        (log_kind),
      .log_syndrome    (log_syndrome)
  );

endmodule
