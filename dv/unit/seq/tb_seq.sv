// ---------------------------------------------------------------------------
// tb_seq.sv : sequencer retry and stop unit testbench
// ---------------------------------------------------------------------------
module tb_seq #(
    parameter int SPARSE = 0
);

  /* verilator lint_off UNUSEDPARAM */
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TILES_W = SK_SLOTS * SK_TILE_W;
  localparam int CL_LAT = 20;  // cluster: last item to cl_pass_done
  localparam int CL_ERR_LAT = 22;  // cluster: item to its lane report
  localparam int STOP_LIMIT = 2000;  // cycles from a stop cause to done_valid
  localparam int JOB_LIMIT = 200000;
  localparam int STALL_BOUND = 131072;  // job progress and stop bound
  localparam int LOAD_BOUND = 16384;  // decoder load bound

  localparam int RETRIES = 2;  // a pass's third failure stops the job
  localparam int RING = 1 << SK_PASS_W;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic   clk;
  logic   rst;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  logic                 job_valid;
  wire                  job_ready;
  logic [SK_DESC_W-1:0] job_desc;
  logic                 job_abort;
  wire                  done_valid;
  wire  [          7:0] done_status;
  wire  [SK_ADDR_W-1:0] done_err_addr;
  wire                  done_suspect_valid;
  wire  [ SK_SRC_W-1:0] done_suspect_src;
  wire                  log_valid;
  wire  [SK_TILE_W-1:0] log_tile_y;
  wire  [SK_TILE_W-1:0] log_tile_x;
  wire  [ SK_SRC_W-1:0] log_src;
  wire  [SK_KIND_W-1:0] log_kind;
  wire  [         31:0] log_syndrome;
  wire                  af_valid;
  logic                 af_ready;
  wire  [SK_COORD_W-1:0] af_iy0;
  wire  [SK_COORD_W-1:0] af_ix0;
  wire  [SK_PATCH_W-1:0] af_rows;
  wire  [SK_PATCH_W-1:0] af_cols;
  wire  [SK_PATCH_W-1:0] af_ly0;
  wire  [SK_PATCH_W-1:0] af_lx0;
  logic                 af_done;
  wire                  cfg_conv1;
  wire  [SK_BCOL_W-1:0] cfg_bank_cols;
  wire                  wf_valid;
  logic                 wf_ready;
  logic                 wf_done;
  wire                  wo_valid;
  logic                 wo_ready;
  wire                  wo_stg_half;
  wire  [          3:0] wo_ntiles;
  wire  [  TILES_W-1:0] wo_tile_y;
  wire  [  TILES_W-1:0] wo_tile_x;
  wire  [  SK_KB_W-1:0] wo_kb0;
  wire  [ SK_NKB_W-1:0] wo_nkb;
  logic                 wo_read_done;
  logic                 wo_retired;
  wire                  dma_stop;
  logic                 dma_idle;
  logic                 bus_wait;
  wire                  sd_bus;
  logic                 bus_err_valid;
  logic [          1:0] bus_err_resp;
  logic [SK_ADDR_W-1:0] bus_err_addr;
  logic                 bus_timeout;
  wire                  vf_valid;
  logic                 vf_ready;
  wire  [          3:0] vf_ntiles;
  wire  [  TILES_W-1:0] vf_tile_y;
  wire  [  TILES_W-1:0] vf_tile_x;
  wire  [  SK_CB_W-1:0] vf_cb0;
  wire  [          3:0] vf_ncb;
  wire                  vf_v_half;
  logic                 vf_done;
  logic                 vf_near;
  wire                  wt_rd_en;
  wire                  vb_rd_en;
  wire                  vb_rd_half;
  wire                  cl_in_valid;
  wire  [SK_SLOT_W-1:0] cl_in_slot;
  wire                  cl_in_last;
  wire  [SK_PASS_W-1:0] cl_in_pass;
  logic [SK_PASS_W-1:0] cl_acc_pass;
  logic [SK_SLOT_W-1:0] xf_act_slot;
  logic                 xf_act_tag;
  logic [SK_PASS_W-1:0] cl_err_pass;
  logic                 cl_pass_done;
  wire                  dr_valid;
  logic                 dr_ready;
  wire  [          3:0] dr_ntiles;
  wire  [  SK_KB_W-1:0] dr_kb0;
  wire  [ SK_NKB_W-1:0] dr_nkb;
  wire  [ SK_CNT_W-1:0] dr_cnt_expect;
  logic                 dr_done;
  logic                 sp_err_valid;
  logic [ SK_SRC_W-1:0] sp_err_src;
  logic                 sp_err_half;
  logic [         31:0] sp_err_addr;
  logic                 xf_err_valid;
  logic [ SK_SRC_W-1:0] xf_err_src;
  logic [SK_KIND_W-1:0] xf_err_kind;
  logic [SK_SLOT_W-1:0] xf_err_slot;
  logic [         31:0] xf_err_syndrome;
  logic                 xf_err_tag;
  logic                 cl_err_valid;
  logic [ SK_SRC_W-1:0] cl_err_src;
  logic [SK_KIND_W-1:0] cl_err_kind;
  logic [SK_SLOT_W-1:0] cl_err_slot;
  logic [         31:0] cl_err_syndrome;
  logic                 out_err_valid;
  logic [ SK_SRC_W-1:0] out_err_src;
  logic [SK_KIND_W-1:0] out_err_kind;
  logic [SK_SLOT_W-1:0] out_err_slot;
  logic [         31:0] out_err_syndrome;
  wire                  wf_half;
  wire  [  SK_KB_W-1:0] wf_kb0;
  wire  [ SK_NKB_W-1:0] wf_nkb;
  wire  [  SK_CB_W-1:0] wf_cb0;
  wire  [ SK_NCB_W-1:0] wf_ncb;
  wire                  wf_rows;
  wire                  wf_par;
  wire  [ SK_WT_AW-1:0] wf_row0;
  wire                  sd_valid;
  logic                 sd_ready;
  wire                  sd_first;
  wire                  sd_again;
  wire  [  SK_KB_W-1:0] sd_kb0;
  wire  [ SK_NKB_W-1:0] sd_nkb;
  logic                 sd_done;
  logic                 sd_err;
  wire                  sw_valid;
  logic                 sw_ready;
  wire                  sw_first;
  wire                  sw_last;
  wire  [SK_CHUNK_W-1:0] sw_chunk;
  wire  [          2:0] sw_ntiles;
  wire                  sw_v_half;
  wire                  sw_acc_half;
  wire  [SK_PASS_W-1:0] sw_pass;
  wire                  sw_tag;
  logic                 sw_done;
  logic                 sw_done_tag;
  logic [SK_PASS_W-1:0] cl_rd_pass;
  logic                 sp_pass_done;

  sk_seq #(
      .SPARSE(SPARSE)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .job_valid         (job_valid),
      .job_ready         (job_ready),
      .job_desc          (job_desc),
      .job_abort         (job_abort),
      .done_valid        (done_valid),
      .done_status       (done_status),
      .done_err_addr     (done_err_addr),
      .done_suspect_valid(done_suspect_valid),
      .done_suspect_src  (done_suspect_src),
      .log_valid         (log_valid),
      .log_tile_y        (log_tile_y),
      .log_tile_x        (log_tile_x),
      .log_src           (log_src),
      .log_kind          (log_kind),
      .log_syndrome      (log_syndrome),
      .busy_pulse        (),
      .unit_clear        (),
      .cfg_pad           (),
      .cfg_conv1         (cfg_conv1),
      .cfg_relu          (),
      .cfg_h             (),
      .cfg_w             (),
      .cfg_ho            (),
      .cfg_wo            (),
      .cfg_c             (),
      .cfg_k             (),
      .cfg_cb            (),
      .cfg_bank_cols     (cfg_bank_cols),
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
      .af_iy0            (af_iy0),
      .af_ix0            (af_ix0),
      .af_rows           (af_rows),
      .af_cols           (af_cols),
      .af_ly0            (af_ly0),
      .af_lx0            (af_lx0),
      .af_done           (af_done),
      .wf_valid          (wf_valid),
      .wf_ready          (wf_ready),
      .wf_half           (wf_half),
      .wf_kb0            (wf_kb0),
      .wf_nkb            (wf_nkb),
      .wf_cb0            (wf_cb0),
      .wf_ncb            (wf_ncb),
      .wf_rows           (wf_rows),
      .wf_par            (wf_par),
      .wf_row0           (wf_row0),
      .wf_done           (wf_done),
      .wo_valid          (wo_valid),
      .wo_ready          (wo_ready),
      .wo_stg_half       (wo_stg_half),
      .wo_ntiles         (wo_ntiles),
      .wo_tile_y         (wo_tile_y),
      .wo_tile_x         (wo_tile_x),
      .wo_kb0            (wo_kb0),
      .wo_nkb            (wo_nkb),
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
      .vf_v_half         (vf_v_half),
      .vf_ntiles         (vf_ntiles),
      .vf_reg_ty0        (),
      .vf_reg_tx0        (),
      .vf_tile_y         (vf_tile_y),
      .vf_tile_x         (vf_tile_x),
      .vf_cb0            (vf_cb0),
      .vf_ncb            (vf_ncb),
      .vf_done           (vf_done),
      .vf_near           (vf_near),
      .wt_rd_en          (wt_rd_en),
      .wt_rd_half        (),
      .wt_rd_row         (),
      .wx_valid          (),
      .wx_row            (),
      .vb_rd_en          (vb_rd_en),
      .vb_rd_half        (vb_rd_half),
      .vb_rd_addr        (),
      .cl_in_valid       (cl_in_valid),
      .cl_in_slot        (cl_in_slot),
      .cl_in_kb          (),
      .cl_in_first       (),
      .cl_in_swap        (),
      .cl_in_last        (cl_in_last),
      .cl_in_acc_half    (),
      .cl_in_pass        (cl_in_pass),
      .cl_acc_pass       (cl_acc_pass),
      .xf_act_slot       (xf_act_slot),
      .xf_act_tag        (xf_act_tag),
      .cl_err_pass       (cl_err_pass),
      .cl_pass_done      (cl_pass_done),
      .dr_valid          (dr_valid),
      .dr_ready          (dr_ready),
      .dr_acc_half       (),
      .dr_stg_half       (),
      .dr_par_half       (),
      .dr_ntiles         (dr_ntiles),
      .dr_kb0            (dr_kb0),
      .dr_nkb            (dr_nkb),
      .dr_cnt_expect     (dr_cnt_expect),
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
      .xf_err_tag        (xf_err_tag),
      .cl_err_valid      (cl_err_valid),
      .cl_err_src        (cl_err_src),
      .cl_err_kind       (cl_err_kind),
      .cl_err_slot       (cl_err_slot),
      .cl_err_syndrome   (cl_err_syndrome),
      .out_err_valid     (out_err_valid),
      .out_err_src       (out_err_src),
      .out_err_kind      (out_err_kind),
      .out_err_slot      (out_err_slot),
      .out_err_syndrome  (out_err_syndrome),
      .sd_valid          (sd_valid),
      .sd_ready          (sd_ready),
      .sd_first          (sd_first),
      .sd_again          (sd_again),
      .sd_kb0            (sd_kb0),
      .sd_nkb            (sd_nkb),
      .sd_done           (sd_done),
      .sd_err            (sd_err),
      .sw_valid          (sw_valid),
      .sw_ready          (sw_ready),
      .sw_first          (sw_first),
      .sw_last           (sw_last),
      .sw_chunk          (sw_chunk),
      .sw_ntiles         (sw_ntiles),
      .sw_v_half         (sw_v_half),
      .sw_acc_half       (sw_acc_half),
      .sw_pass           (sw_pass),
      .sw_tag            (sw_tag),
      .sw_done           (sw_done),
      .sw_done_tag       (sw_done_tag),
      .cl_rd_pass        (cl_rd_pass)
  );

  // ===========================================================================
  // Tally
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Per-cycle rules count only their failures
  task automatic watch(input bit ok, input string what);
    if (!ok) check(0, what);
  endtask

  // ===========================================================================
  // Expected passes of a layer (loop nest of the unit specification)
  // ===========================================================================
  typedef struct {
    int ntiles;
    int ty[SK_SLOTS];
    int tx[SK_SLOTS];
    int kb0;
    int nkb;
    int region_ty0;
    int region_tx0;
  } pass_t;

  // Activation fill: patch origin, size and local origin
  typedef struct {
    int iy0;
    int ix0;
    int rows;
    int cols;
    int ly0;
    int lx0;
  } fill_t;

  // Dense k-group fill: first kb and kb count
  typedef struct {
    int kb0;
    int nkb;
  } wfill_t;

  pass_t passes[$];
  fill_t region_fills[$];
  wfill_t wt_fills[$];
  int layer_cb;
  int layer_op;
  int layer_bank_cols;

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // Region side in tiles (log2) and bank columns from CB: the largest shape
  // whose patch fits 1,024 words of a bank
  function automatic void region_shape(input int cb, input bit conv1, output int w_log,
                                       output int h_log, output int bank_cols);
    int sides[5][2] = '{'{3, 3}, '{3, 2}, '{2, 2}, '{2, 1}, '{1, 1}};
    for (int i = 0; i < 5; i++) begin
      int tw = 1 << sides[i][0];
      int th = 1 << sides[i][1];
      int rows = conv1 ? th : ceil_div(2 * th + 2, 4);
      w_log = sides[i][0];
      h_log = sides[i][1];
      bank_cols = conv1 ? tw : ceil_div(2 * tw + 2, 4);
      if (rows * bank_cols * cb <= 1024) return;
    end
  endfunction

  function automatic int group_kbs(int cb);
    int n = 64 / cb;
    if (n > 8) n = 8;
    if (n < 1) n = 1;
    return n;
  endfunction

  // Z-Morton: x bit 0 lowest, then y bit 0, x bit 1, and so on
  function automatic void z_decode(input int code, output int y, output int x);
    y = 0;
    x = 0;
    for (int b = 0; b < 12; b++) begin
      x |= ((code >> (2 * b)) & 1) << b;
      y |= ((code >> (2 * b + 1)) & 1) << b;
    end
  endfunction

  // op: 0 and 1 are 3x3 layers with pad 0 and 1, 2 a 1x1 layer
  function automatic void build_passes(int h, int w, int op, int c, int k);
    bit conv1 = (op == 2);
    int pad = (op == 1) ? 1 : 0;
    int ho = (op == 0) ? h - 2 : h;
    int wo = (op == 0) ? w - 2 : w;
    int ty = conv1 ? ceil_div(ho, 4) : ceil_div(ho, 2);
    int tx = conv1 ? ceil_div(wo, 4) : ceil_div(wo, 2);
    int cb = ceil_div(c, 8);
    int kb = ceil_div(k, 8);
    int nkb = group_kbs(cb);
    int w_log, h_log, ry, rx, side_w, side_h, code, y, x;
    passes.delete();
    region_fills.delete();
    wt_fills.delete();
    layer_cb = cb;
    layer_op = op;
    region_shape(cb, conv1, w_log, h_log, layer_bank_cols);
    side_w = 1 << w_log;
    side_h = 1 << h_log;
    ry = ceil_div(ty, side_h);
    rx = ceil_div(tx, side_w);
    code = 0;
    for (int found = 0; found < ry * rx; code++) begin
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
      for (int kb0 = 0; kb0 < kb; kb0 += nkb) begin
        pass_t p;
        // A single k-group stays resident across regions
        if (kb > nkb || found == 1) wt_fills.push_back('{kb0, (kb - kb0 < nkb) ? kb - kb0 : nkb});
        p.ntiles = 0;
        p.region_ty0 = ty0;
        p.region_tx0 = tx0;
        p.kb0 = kb0;
        p.nkb = (kb - kb0 < nkb) ? kb - kb0 : nkb;
        for (int t = 0; t < 64; t++) begin
          z_decode(t, y, x);
          if (y >= th || x >= tw) continue;
          p.ty[p.ntiles] = ty0 + y;
          p.tx[p.ntiles] = tx0 + x;
          p.ntiles++;
          if (p.ntiles == SK_SLOTS) begin
            passes.push_back(p);
            p.ntiles = 0;
          end
        end
        if (p.ntiles != 0) passes.push_back(p);
      end
    end
  endfunction

  function automatic bit tiles_match(int ntiles, logic [TILES_W-1:0] bus_y,
                                     logic [TILES_W-1:0] bus_x, pass_t p);
    if (ntiles != p.ntiles) return 0;
    for (int s = 0; s < SK_SLOTS; s++) begin
      int ey = (s < p.ntiles) ? p.ty[s] : 0;
      int ex = (s < p.ntiles) ? p.tx[s] : 0;
      if (bus_y[s*SK_TILE_W+:SK_TILE_W] != ey[SK_TILE_W-1:0]) return 0;
      if (bus_x[s*SK_TILE_W+:SK_TILE_W] != ex[SK_TILE_W-1:0]) return 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Neighbour stubs
  // ===========================================================================
  // Ready signals are drawn every cycle; each command is answered after a
  // random latency, in order. A stop abandons the read clients, whose reads
  // still drain for a few cycles. The transform keeps the fixed timing of its
  // interface, because the sequencer starts a chunk on vf_near.
  logic af_busy;
  logic wf_busy;
  logic wo_busy;
  wire vf_busy;
  logic dr_busy;
  logic dr_done_q;
  int af_timer;
  int wf_timer;
  int wo_timer;
  longint vf_read_end;
  int dr_timer;
  int rd_tail;
  int retire_timers[$];

  typedef struct {
    logic   half;
    longint near_at;
    longint done_at;
    bit     drop;
  } vf_cmd_t;
  vf_cmd_t vf_cmds[$];
  longint vf_first_write[2];
  longint vf_last_write[2];
  logic [CL_LAT:1] last_pipe;
  int ready_pct;
  int read_lat_max;
  bit wo_hold;

  // Slow but live memory: the next activation fill taken, or the next
  // write-out's retirement, takes this many cycles (0 for a random latency)
  int slow_af_cycles;
  int slow_retire_cycles;

  // Lost answers: the next V fill or drain taken never answers, or the
  // output unit never takes a drain again
  bit vf_drop;
  bit dr_drop;
  bit dr_stuck;
  logic dr_dropped;

  always @(posedge clk) begin
    if (rst) begin
      af_busy <= 1'b0;
      wf_busy <= 1'b0;
      af_done <= 1'b0;
      wf_done <= 1'b0;
      rd_tail <= 0;
    end else begin
      af_done <= 1'b0;
      wf_done <= 1'b0;
      if (rd_tail != 0) rd_tail <= rd_tail - 1;
      if (af_valid && af_ready) begin
        af_busy  <= 1'b1;
        af_timer <= (slow_af_cycles != 0) ? slow_af_cycles : $urandom_range(read_lat_max, 4);
        slow_af_cycles = 0;
      end else if (af_busy && (dma_stop || bus_timeout)) begin
        af_busy <= 1'b0;
        rd_tail <= $urandom_range(12, 2);
      end else if (af_busy) begin
        if (af_timer == 0) begin
          af_busy <= 1'b0;
          af_done <= 1'b1;
        end else begin
          af_timer <= af_timer - 1;
        end
      end
      if (wf_valid && wf_ready) begin
        wf_busy  <= 1'b1;
        wf_timer <= $urandom_range(read_lat_max, 4);
      end else if (wf_busy && (dma_stop || bus_timeout)) begin
        wf_busy <= 1'b0;
        rd_tail <= $urandom_range(12, 2);
      end else if (wf_busy) begin
        if (wf_timer == 0) begin
          wf_busy <= 1'b0;
          wf_done <= 1'b1;
        end else begin
          wf_timer <= wf_timer - 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wo_busy      <= 1'b0;
      wo_read_done <= 1'b0;
      wo_retired   <= 1'b0;
      retire_timers.delete();
    end else begin
      wo_read_done <= 1'b0;
      wo_retired   <= 1'b0;
      foreach (retire_timers[i]) if (retire_timers[i] > 0) retire_timers[i]--;
      if (retire_timers.size() != 0 && retire_timers[0] == 0) begin
        void'(retire_timers.pop_front());
        wo_retired <= 1'b1;
      end
      if (wo_valid && wo_ready) begin
        wo_busy  <= 1'b1;
        wo_timer <= $urandom_range(40, 4);
      end else if (wo_busy) begin
        if (wo_timer == 0) begin
          wo_busy      <= 1'b0;
          wo_read_done <= 1'b1;
          retire_timers.push_back((slow_retire_cycles != 0) ? slow_retire_cycles :
                                      $urandom_range(60, 8));
          slow_retire_cycles = 0;
        end else begin
          wo_timer <= wo_timer - 1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      af_ready <= 1'b0;
      wf_ready <= 1'b0;
      wo_ready <= 1'b0;
      vf_ready <= 1'b0;
      dr_ready <= 1'b0;
      dma_idle <= 1'b0;
      bus_wait <= 1'b0;
    end else begin
      af_ready <= !af_busy && !(af_valid && af_ready) && !dma_stop && ($urandom_range(
          99
      ) < ready_pct);
      wf_ready <= !wf_busy && !(wf_valid && wf_ready) && !dma_stop && ($urandom_range(
          99
      ) < ready_pct);
      wo_ready <= !wo_busy && !(wo_valid && wo_ready) && !wo_hold && ($urandom_range(
          99
      ) < ready_pct);
      vf_ready <= cycle >= vf_read_end && !(vf_valid && vf_ready) && ($urandom_range(
          99
      ) < ready_pct);
      dr_ready <= !dr_busy && !(dr_valid && dr_ready) && !dr_stuck && ($urandom_range(
          99
      ) < ready_pct);
      dma_idle <= !af_busy && !wf_busy && !wo_busy && rd_tail == 0 && retire_timers.size() == 0 &&
          !sd_bus && !(af_valid && af_ready) && !(wf_valid && wf_ready) && !(wo_valid && wo_ready);

      // The bus waits while a read client, a write-out, a retirement or a
      // decoder load has a transaction in flight
      bus_wait <= af_busy || wf_busy || wo_busy || rd_tail != 0 || retire_timers.size() != 0 ||
          sd_bus;
    end
  end

  // Transform: one window per cycle from the cycle after a command is taken,
  // the next command taken in the cycle after the last window, the first V
  // write SK_VF_WR_LAT cycles after the command and vf_near SK_VF_NEAR cycles
  // before the last write. A command with a zero count is timed as one window
  // with no write. The done comes 1 to 4 cycles after the last write, in
  // command order.
  assign vf_busy = vf_cmds.size() != 0;

  always @(posedge clk) begin
    if (rst) begin
      vf_done     <= 1'b0;
      vf_near     <= 1'b0;
      xf_act_tag  <= 1'b0;
      vf_read_end <= 0;
      vf_cmds.delete();
      vf_first_write = '{0, 0};
      vf_last_write  = '{-SK_SPAD_WR_LAT, -SK_SPAD_WR_LAT};
    end else begin
      vf_done <= 1'b0;
      vf_near <= 1'b0;
      foreach (vf_cmds[i]) if (vf_cmds[i].near_at == cycle + 1) vf_near <= 1'b1;
      if (vf_valid && vf_ready) begin
        vf_cmd_t cmd;
        longint  windows;
        longint  last_write;
        windows = longint'(vf_ntiles) * longint'(vf_ncb);
        if (windows == 0) windows = 1;
        last_write = cycle + windows + SK_VF_WR_LAT - 1;
        watch(vf_cmds.size() < 2, "V fill taken with two fills in flight");
        cmd.half    = vf_v_half;
        cmd.drop    = vf_drop;
        vf_drop     = 1'b0;
        cmd.near_at = last_write - SK_VF_NEAR;
        cmd.done_at = last_write + $urandom_range(4, 1);
        if (vf_cmds.size() != 0 && cmd.done_at <= vf_cmds[$].done_at) begin
          cmd.done_at = vf_cmds[$].done_at + 1;
        end
        vf_cmds.push_back(cmd);
        if (vf_ntiles != 0 && vf_ncb != 0) begin
          vf_first_write[vf_v_half] = cycle + SK_VF_WR_LAT;
          vf_last_write[vf_v_half]  = last_write;
        end
        vf_read_end <= cycle + windows;
      end
      if (vf_cmds.size() != 0 && vf_cmds[0].done_at == cycle + 1) begin
        vf_done <= !vf_cmds[0].drop;
        void'(vf_cmds.pop_front());
      end
      xf_act_tag <= (vf_cmds.size() != 0) ? vf_cmds[0].half : 1'b0;

      // A V half is single-port, so no read may meet the writes of a fill
      if (vb_rd_en) begin
        watch(
            cycle < vf_first_write[vb_rd_half] ||
                  cycle >= vf_last_write[vb_rd_half] + SK_SPAD_WR_LAT,
            $sformatf(
            "V half %0d read in cycle %0d, its fill writes cycles %0d to %0d",
            vb_rd_half,
            cycle,
            vf_first_write[vb_rd_half],
            vf_last_write[vb_rd_half]
            ));
      end
    end
  end

  // Output unit: one (slot, kb) every 2 cycles, or every 8 for a 1x1 layer
  bit dr_drop_now;

  always @(posedge clk) begin
    if (rst) begin
      dr_busy    <= 1'b0;
      dr_done    <= 1'b0;
      dr_dropped <= 1'b0;
      dr_drop_now = 1'b0;
    end else begin
      dr_done    <= 1'b0;
      dr_dropped <= 1'b0;
      if (dr_valid && dr_ready) begin
        dr_busy  <= 1'b1;
        dr_timer <= ((layer_op == 2) ? 8 : 2) * dr_ntiles * dr_nkb + $urandom_range(16, 8);
        dr_drop_now = dr_drop;
        dr_drop     = 1'b0;
      end else if (dr_busy) begin
        if (dr_timer == 0) begin
          dr_busy    <= 1'b0;
          dr_done    <= !dr_drop_now;
          dr_dropped <= dr_drop_now;
        end else begin
          dr_timer <= dr_timer - 1;
        end
      end
    end
  end

  // Cluster: fixed pipeline from the last item to cl_pass_done
  always @(posedge clk) begin
    if (rst) begin
      last_pipe    <= '0;
      cl_pass_done <= 1'b0;
    end else begin
      last_pipe    <= {last_pipe[CL_LAT-1:1], cl_in_valid && cl_in_last};
      cl_pass_done <= (SPARSE != 0) ? sp_pass_done : last_pipe[CL_LAT-1];
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================
  // Every command is compared with the expected pass of its position. After
  // a failure the V fills and drains start again at the commit point, the
  // oldest pass not yet committed. A drain commits its pass when it ends with
  // no stop seen and no failure put in that pass since its last V fill.
  int af_next;
  int wf_next;
  bit refetch_expected;
  fill_t refetch_fill;
  int vf_next;
  int dr_next;
  int dr_cur;
  int vf_cur;
  logic vf_cur_half;
  longint vf_cur_cycle;
  int commit_count;
  int wo_count;
  int read_count;
  int retire_count;
  int done_count;
  int vf_fills[$];
  int dr_runs[$];
  int rewinds;
  bit fail_mark[$];
  bit drain_mark[$];
  bit fail_pending;
  bit expect_fault_stop;
  longint fail_cycle;
  longint last_item_cycle;
  longint cause_cycle;
  logic stopped;
  logic job_on;
  logic af_valid_q;
  logic wf_valid_q;
  logic vf_valid_q;
  logic dr_valid_q;
  logic [7:0] last_status;
  logic [SK_ADDR_W-1:0] last_err_addr;
  logic last_suspect_valid;
  logic [SK_SRC_W-1:0] last_suspect_src;
  int commits_at_stop;

  typedef struct {
    int ty;
    int tx;
    int src;
    int kind;
    int syndrome;
  } log_t;
  log_t logs[$];

  wire fault_now = sp_err_valid || xf_err_valid || cl_err_valid || out_err_valid;
  wire port_stop_now = bus_err_valid || job_abort || bus_timeout;
  wire stop_now = port_stop_now || (fault_now && expect_fault_stop);
  wire raised = (af_valid && !af_valid_q) || (wf_valid && !wf_valid_q) ||
      (vf_valid && !vf_valid_q) || (dr_valid && !dr_valid_q);

  // A stimulus task marks the pass it puts a failure in
  task automatic mark_fail(int p);
    fail_mark[p] = 1'b1;
    fail_pending = 1'b1;
    fail_cycle   = cycle;
  endtask

  always @(posedge clk) begin
    if (rst || SPARSE != 0) begin
      job_on     <= 1'b0;
      done_count <= 0;
    end else begin
      af_valid_q <= af_valid;
      wf_valid_q <= wf_valid;
      vf_valid_q <= vf_valid;
      dr_valid_q <= dr_valid;

      if (job_valid && job_ready) begin
        job_on       <= 1'b1;
        stopped      <= 1'b0;
        af_next      <= 0;
        wf_next      <= 0;
        vf_next      <= 0;
        dr_next      <= 0;
        commit_count <= 0;
        wo_count     <= 0;
        read_count   <= 0;
        retire_count <= 0;
        rewinds      <= 0;
        vf_fills.delete();
        dr_runs.delete();
        fail_mark.delete();
        drain_mark.delete();
        for (int i = 0; i < passes.size(); i++) begin
          vf_fills.push_back(0);
          dr_runs.push_back(0);
          fail_mark.push_back(1'b0);
          drain_mark.push_back(1'b0);
        end
        fail_pending = 1'b0;
        logs.delete();
      end else if (job_on) begin
        if (stop_now && !stopped) begin
          stopped <= 1'b1;
          cause_cycle <= cycle;
          commits_at_stop <= commit_count + ((dr_done && !stopped && !stop_now &&
                                             !fail_mark[dr_cur]) ? 1 : 0);
        end

        // Nothing new after a stop, nor in the quiet time of a recovery
        if (stopped) begin
          watch(!raised, "command raised after a stop");
          watch(!wt_rd_en || cycle <= cause_cycle + 1, "weight row issued after a stop");
        end
        // The rewind waits until the cluster has had no item for 64 cycles
        if (cl_in_valid) last_item_cycle <= cycle;
        if (fail_pending && cycle > fail_cycle + 2) begin
          watch(
              !raised || cycle >= last_item_cycle + 64, $sformatf(
              "command raised %0d cycles after the last item of a recovery", cycle - last_item_cycle
              ));
        end

        // Region fills in region order; a refetch rewrites one tile's patch
        if (af_valid && af_ready) begin
          fill_t f;
          f = '{int'($signed(af_iy0)), int'($signed(af_ix0)), int'(af_rows), int'(af_cols),
                int'(af_ly0), int'(af_lx0)};
          if (refetch_expected && f == refetch_fill) begin
            refetch_expected = 1'b0;
          end else if (af_next < region_fills.size()) begin
            check(f == region_fills[af_next], $sformatf(
                  "region fill %0d: origin (%0d, %0d), %0d x %0d, local (%0d, %0d), expected (%0d, %0d), %0d x %0d",
                  af_next, f.iy0, f.ix0, f.rows, f.cols, f.ly0, f.lx0, region_fills[af_next].iy0,
                  region_fills[af_next].ix0, region_fills[af_next].rows,
                  region_fills[af_next].cols));
            af_next <= af_next + 1;
          end else begin
            check(0, $sformatf(
                  "activation fill beyond the last region: origin (%0d, %0d), %0d x %0d, local (%0d, %0d)",
                  f.iy0, f.ix0, f.rows, f.cols, f.ly0, f.lx0));
          end
        end

        // K-group fills in loop order, halves alternating per fill
        if (wf_valid && wf_ready) begin
          if (wf_next < wt_fills.size()) begin
            check(wf_kb0 == wt_fills[wf_next].kb0 && wf_nkb == wt_fills[wf_next].nkb &&
                      wf_cb0 == 0 && wf_ncb == layer_cb && wf_rows && wf_par && wf_row0 == 0 &&
                      wf_half == wf_next[0], $sformatf(
                  "k-group fill %0d: half %0d, kb0 %0d, nkb %0d, cb0 %0d, ncb %0d, rows %0d, par %0d, row0 %0d, expected half %0d, kb0 %0d, nkb %0d, ncb %0d",
                  wf_next, wf_half, wf_kb0, wf_nkb, wf_cb0, wf_ncb, wf_rows, wf_par, wf_row0,
                  wf_next % 2, wt_fills[wf_next].kb0, wt_fills[wf_next].nkb, layer_cb));
          end else begin
            check(0, $sformatf("weight fill beyond the last k-group: kb0 %0d, nkb %0d", wf_kb0,
                               wf_nkb));
          end
          wf_next <= wf_next + 1;
        end

        if (vf_valid && vf_ready) begin
          int i = -1;
          if (fail_pending && commit_count < passes.size() && tiles_match(
                  vf_ntiles, vf_tile_y, vf_tile_x, passes[commit_count]
              )) begin
            i = commit_count;
            dr_next <= commit_count;
            fail_pending = 1'b0;
          end else if (vf_next < passes.size() && tiles_match(
                  vf_ntiles, vf_tile_y, vf_tile_x, passes[vf_next]
              )) begin
            i = vf_next;
          end
          check(i >= 0 && vf_cb0 == 0 && vf_ncb == layer_cb, $sformatf(
                "V fill of pass %0d (next %0d, commit point %0d) fields", i, vf_next, commit_count
                ));
          if (i >= 0) begin
            vf_cur       <= i;
            vf_cur_half  <= vf_v_half;
            vf_cur_cycle <= cycle;
            vf_next      <= i + 1;
            vf_fills[i]++;
            fail_mark[i] = 1'b0;
          end
        end

        if (dr_valid && dr_ready) begin
          if (dr_next < passes.size()) begin
            check(
                dr_ntiles == passes[dr_next].ntiles && dr_kb0 == passes[dr_next].kb0 &&
                      dr_nkb == passes[dr_next].nkb && dr_cnt_expect == layer_cb,
                $sformatf("drain of pass %0d fields", dr_next));
          end else begin
            check(0, $sformatf("drain %0d beyond the last pass", dr_next));
          end
          if (dr_next < passes.size()) dr_runs[dr_next]++;
          dr_cur  <= dr_next;
          dr_next <= dr_next + 1;
        end

        // A drain-stage failure, or a drain whose done was lost, repeats
        // that drain and commits nothing
        if ((dr_done || dr_dropped) && !stopped && !stop_now && (drain_mark[dr_cur] || dr_dropped)) begin
          dr_next <= dr_cur;
          drain_mark[dr_cur] = 1'b0;
        end else if (dr_done && !stopped && !stop_now && !fail_mark[dr_cur]) begin
          check(dr_cur == commit_count, $sformatf(
                "pass %0d commits before pass %0d", dr_cur, commit_count));
          commit_count <= commit_count + 1;
        end
        if (dut.rewind) rewinds <= rewinds + 1;

        if (wo_valid && wo_ready) begin
          check(wo_count < commit_count, $sformatf("write-out %0d of an uncommitted pass", wo_count
                ));
          if (wo_count < passes.size()) begin
            check(tiles_match(wo_ntiles, wo_tile_y, wo_tile_x, passes[wo_count]
                  ) && wo_kb0 == passes[wo_count].kb0 && wo_nkb == passes[wo_count].nkb, $sformatf(
                  "write-out %0d fields", wo_count));
          end
          wo_count <= wo_count + 1;
        end
        if (wo_read_done) read_count <= read_count + 1;
        if (wo_retired) retire_count <= retire_count + 1;

        if (log_valid) begin
          logs.push_back('{log_tile_y, log_tile_x, log_src, log_kind, log_syndrome});
        end

        if (done_valid) begin
          job_on             <= 1'b0;
          done_count         <= done_count + 1;
          last_status        <= done_status;
          last_err_addr      <= done_err_addr;
          last_suspect_valid <= done_suspect_valid;
          last_suspect_src   <= done_suspect_src;
        end
      end else begin
        watch(!done_valid, "done_valid outside a job");
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic clear_inputs();
    job_valid        <= 1'b0;
    job_desc         <= '0;
    job_abort        <= 1'b0;
    bus_err_valid    <= 1'b0;
    bus_err_resp     <= 2'b00;
    bus_err_addr     <= '0;
    bus_timeout      <= 1'b0;
    sp_err_valid     <= 1'b0;
    sp_err_src       <= '0;
    sp_err_half      <= 1'b0;
    sp_err_addr      <= '0;
    xf_err_valid     <= 1'b0;
    xf_err_src       <= '0;
    xf_err_kind      <= '0;
    xf_err_slot      <= '0;
    xf_err_syndrome  <= '0;
    xf_err_tag       <= 1'b0;
    cl_err_valid     <= 1'b0;
    cl_err_src       <= '0;
    cl_err_kind      <= '0;
    cl_err_slot      <= '0;
    cl_err_syndrome  <= '0;
    out_err_valid    <= 1'b0;
    out_err_src      <= '0;
    out_err_kind     <= '0;
    out_err_slot     <= '0;
    out_err_syndrome <= '0;
    cl_acc_pass      <= '0;
    xf_act_slot      <= '0;
    cl_err_pass      <= '0;
    cl_rd_pass       <= '0;
  endtask

  task automatic start_job(int h, int w, int op, int c, int k);
    logic [SK_DESC_W-1:0] d;
    build_passes(h, w, op, c, k);
    d = '0;
    d[SK_DF_OP+:2] = 2'(op);
    d[SK_DF_H+:SK_DIM_W] = SK_DIM_W'(h);
    d[SK_DF_W+:SK_DIM_W] = SK_DIM_W'(w);
    d[SK_DF_C+:SK_CH_W] = SK_CH_W'(c);
    d[SK_DF_K+:SK_K_W] = SK_K_W'(k);
    for (int n = 0; !job_ready; n++) begin
      if (n == JOB_LIMIT) begin
        check(0, "sequencer idle for the next job");
        $display("%0d passed, %0d failed", passed, failed);
        $fatal(1, "sequencer unit test failed");
      end
      @(negedge clk);
    end
    job_valid = 1'b1;
    job_desc  = d;
    @(negedge clk);
    job_valid = 1'b0;
  endtask

  task automatic wait_done(output bit ok);
    int n = 0;
    ok = 1;
    while (job_on || job_valid) begin
      @(negedge clk);
      n++;
      if (n > JOB_LIMIT) begin
        ok = 0;
        return;
      end
    end
  endtask

  // Absolute index of the pass whose ring record is ring_index
  function automatic int pass_of(int ring_index);
    return commit_count + ((ring_index - commit_count) % RING + RING) % RING;
  endfunction

  // A job that ends well: every pass committed and written once, in order
  task automatic check_ok(string name, int failures);
    bit ok;
    wait_done(ok);
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(last_status == SK_RES_OK, $sformatf("%s: status %0h", name, last_status));
    check(
        commit_count == passes.size() && wo_count == passes.size() && retire_count == passes.size(),
        $sformatf(
        "%s: %0d passes, commits %0d, writes %0d, retired %0d",
        name,
        passes.size(),
        commit_count,
        wo_count,
        retire_count
        ));
    check(logs.size() == failures, $sformatf(
          "%s: %0d log entries for %0d failures", name, logs.size(), failures));
    check(af_next == region_fills.size() && !refetch_expected, $sformatf(
          "%s: %0d of %0d region fills", name, af_next, region_fills.size()));
    check(wf_next == wt_fills.size(), $sformatf(
          "%s: %0d of %0d k-group fills", name, wf_next, wt_fills.size()));
    check(cfg_conv1 == (layer_op == 2) && int'(cfg_bank_cols) == layer_bank_cols, $sformatf(
          "%s: cfg_conv1 %0d, cfg_bank_cols %0d, expected %0d", name, cfg_conv1, cfg_bank_cols,
          layer_bank_cols));
    $display("%s: %0d passes written, %0d failures recovered", name, passes.size(), failures);
  endtask

  task automatic run_clean(string name, int h, int w, int op, int c, int k);
    start_job(h, w, op, c, k);
    check_ok(name, 0);
    foreach (vf_fills[i])
      check(vf_fills[i] == 1, $sformatf("%s: pass %0d filled %0d times", name, i, vf_fills[i]));
  endtask

  // After a stop: committed passes written and retired, nothing else written,
  // one status, within the stop bound
  task automatic check_stop(string name, logic [7:0] status, bit suspect, int src,
                            logic [SK_ADDR_W-1:0] err_addr);
    bit ok;
    longint t0;
    wait_done(ok);
    check(ok, {name, ": job ended"});
    if (!ok) return;
    t0 = cycle;
    check(stopped, {name, ": stop cause seen"});
    check(last_status == status, $sformatf("%s: status %0h, expected %0h", name, last_status, status
          ));
    check(last_suspect_valid == suspect && (!suspect || last_suspect_src == src[SK_SRC_W-1:0]),
          $sformatf("%s: suspect %0b %0d", name, last_suspect_valid, last_suspect_src));
    check(last_err_addr == err_addr, $sformatf("%s: error address %0h", name, last_err_addr));
    check(wo_count == commits_at_stop && retire_count == wo_count, $sformatf(
          "%s: committed %0d at the stop, written %0d, retired %0d",
          name,
          commits_at_stop,
          wo_count,
          retire_count
          ));
    check(t0 - cause_cycle <= STOP_LIMIT, $sformatf(
          "%s: stop took %0d cycles", name, t0 - cause_cycle));
    $display("%s: stopped after %0d of %0d passes committed, %0d cycles", name, commits_at_stop,
             passes.size(), t0 - cause_cycle);
  endtask

  task automatic check_log(string name, int entry, int pass_idx, int slot, int src, int kind,
                           int syndrome);
    int ty = (pass_idx < 0) ? 0 : passes[pass_idx].ty[slot];
    int tx = (pass_idx < 0) ? 0 : passes[pass_idx].tx[slot];
    check(logs.size() > entry, {name, ": logged"});
    if (logs.size() <= entry) return;
    check(
        logs[entry].ty == ty && logs[entry].tx == tx && logs[entry].src == src &&
              logs[entry].kind == kind && logs[entry].syndrome == syndrome,
        $sformatf(
        "%s: log tile (%0d, %0d) src %0d kind %0d syndrome %0h, expected (%0d, %0d) %0d %0d %0h",
        name,
        logs[entry].ty,
        logs[entry].tx,
        logs[entry].src,
        logs[entry].kind,
        logs[entry].syndrome,
        ty,
        tx,
        src,
        kind,
        syndrome
        ));
  endtask

  // Waits for a condition of the case, which must come before the job ends
  `define WAIT_FOR(cond) \
    begin \
      int guard = 0; \
      while (!(cond) && guard < JOB_LIMIT) begin \
        @(negedge clk); \
        guard++; \
      end \
      check(guard < JOB_LIMIT, `"case reached: cond`"); \
    end

  // ===========================================================================
  // Failures, one per stage
  // ===========================================================================
  // Each puts one failure in pass p, in the stage named, and returns. The
  // failure is logged with the tile of its slot.

  // V fill: an input-transform report while pass p fills, tagged with the V
  // half of its fill. It comes 3 cycles after the fill is taken, before that
  // fill's vf_done, while the fill before it may still be in flight.
  task automatic fail_vfill(int p, int slot);
    `WAIT_FOR(vf_busy && vf_cur == p && cycle == vf_cur_cycle + 1 && fail_mark[p] == 1'b0)
    repeat (2) @(negedge clk);
    mark_fail(p);
    xf_err_valid    <= 1'b1;
    xf_err_tag      <= vf_cur_half;
    xf_err_src      <= SK_SRC_IN_XFORM;
    xf_err_kind     <= SK_KIND_IN_SUM;
    xf_err_slot     <= SK_SLOT_W'(slot);
    xf_err_syndrome <= 32'h0000_1234;
    @(negedge clk);
    xf_err_valid <= 1'b0;
  endtask

  // Accumulate: a lane report for slot s of pass p, CL_ERR_LAT after the
  // item, carrying the item's pass
  task automatic fail_accumulate(int p, int slot, int array);
    logic [SK_PASS_W-1:0] ring_index;
    `WAIT_FOR(cl_in_valid && pass_of(cl_in_pass
                  ) == p && cl_in_slot == slot && !cl_in_last && fail_mark[p] == 1'b0)
    ring_index = cl_in_pass;
    repeat (CL_ERR_LAT) @(negedge clk);
    mark_fail(p);
    cl_err_valid    <= 1'b1;
    cl_err_src      <= SK_SRC_W'(array);
    cl_err_kind     <= SK_KIND_LANE;
    cl_err_slot     <= SK_SLOT_W'(slot);
    cl_err_syndrome <= 32'h0000_0040;
    cl_err_pass     <= ring_index;
    @(negedge clk);
    cl_err_valid <= 1'b0;
  endtask

  // Drain: an output-transform report while pass p drains. Only the drain
  // runs again.
  task automatic fail_drain(int p, int slot);
    `WAIT_FOR(dr_busy && dr_cur == p && fail_mark[p] == 1'b0 && drain_mark[p] == 1'b0)
    repeat (3) @(negedge clk);
    drain_mark[p] = 1'b1;
    out_err_valid    <= 1'b1;
    out_err_src      <= SK_SRC_OUT_XFORM;
    out_err_kind     <= SK_KIND_OUT_SUM;
    out_err_slot     <= SK_SLOT_W'(slot);
    out_err_syndrome <= 32'h0000_0777;
    @(negedge clk);
    out_err_valid <= 1'b0;
  endtask

  // Drain: an update count report while pass p drains. The accumulated
  // data is wrong, so the passes run again from the commit point.
  task automatic fail_count(int p, int slot);
    `WAIT_FOR(dr_busy && dr_cur == p && fail_mark[p] == 1'b0 && drain_mark[p] == 1'b0)
    repeat (3) @(negedge clk);
    mark_fail(p);
    out_err_valid    <= 1'b1;
    out_err_src      <= 5'd9;
    out_err_kind     <= SK_KIND_COUNT;
    out_err_slot     <= SK_SLOT_W'(slot);
    out_err_syndrome <= 32'h0000_0007;
    @(negedge clk);
    out_err_valid <= 1'b0;
  endtask

  // V RAM double error on the read of slot s of pass p, seen at the cluster
  // input with its data
  task automatic fail_v_ram(int p, int slot, bit in_drain);
    `WAIT_FOR(
        cl_in_valid && pass_of(cl_in_pass
            ) == p && cl_in_slot == slot && !cl_in_last && fail_mark[p] == 1'b0 && (dr_busy == in_drain))
    mark_fail(p);
    sp_err_valid <= 1'b1;
    sp_err_src   <= SK_SRC_V_RAM;
    sp_err_half  <= 1'b0;
    sp_err_addr  <= {8'd3, 8'd0, 16'(slot)};
    @(negedge clk);
    sp_err_valid <= 1'b0;
  endtask

  // Activation double error while pass p fills, with only its fill in
  // flight, so that the read is tagged with its V half. No drain may run,
  // because a double error during a drain holds back that drain's commit.
  task automatic fail_act_ram(int p, int slot);
    `WAIT_FOR(vf_cmds.size() == 1 && vf_cur == p && vf_cmds[0].half == vf_cur_half &&
              !dr_busy && !dr_valid && fail_mark[p] == 1'b0)
    mark_fail(p);
    sp_err_valid <= 1'b1;
    sp_err_src   <= SK_SRC_ACT_RAM;
    sp_err_half  <= 1'b0;
    sp_err_addr  <= {8'd6, 8'd0, 16'd9};
    xf_act_slot  <= SK_SLOT_W'(slot);
    @(negedge clk);
    sp_err_valid <= 1'b0;
  endtask

  // The tile's 4 x 4 patch is refetched into the held half before the rerun:
  // at (2 ty - pad, 2 tx - pad) for 3x3 layers and at (4 ty, 4 tx) for 1x1
  task automatic recover_act(string name, int h, int w, int op, int c, int k, int p, int slot);
    int ty, tx, ly, lx;
    start_job(h, w, op, c, k);
    ty = passes[p].ty[slot];
    tx = passes[p].tx[slot];
    ly = ty - passes[p].region_ty0;
    lx = tx - passes[p].region_tx0;
    if (op == 2) refetch_fill = '{4 * ty, 4 * tx, 4, 4, 4 * ly, 4 * lx};
    else refetch_fill = '{2 * ty - op, 2 * tx - op, 4, 4, 2 * ly, 2 * lx};
    refetch_expected = 1'b1;
    fail_act_ram(p, slot);
    check_ok(name, 1);
    check_log(name, 0, p, slot, SK_SRC_ACT_RAM, SK_KIND_RAM_DBE, {8'd6, 8'd0, 16'd9});
    check(vf_fills[p] >= 2, {name, ": the failing pass ran again"});
  endtask

  // One failure in one stage; the pass runs again and the job ends well
  task automatic recover_stage(string stage);
    start_job(12, 12, 1, 8, 16);
    case (stage)
      "vfill": fail_vfill(2, 3);
      "accumulate": fail_accumulate(1, 4, 7);
      "drain": fail_drain(1, 2);
      "v_ram": fail_v_ram(0, 5, 1'b0);
      default: fail_v_ram(2, 5, 1'b1);
    endcase
    check_ok({"recover_", stage}, 1);
    case (stage)
      "vfill": check_log("recover_vfill", 0, 2, 3, SK_SRC_IN_XFORM, SK_KIND_IN_SUM, 32'h1234);
      "accumulate": check_log("recover_accumulate", 0, 1, 4, 7, SK_KIND_LANE, 32'h40);
      "drain": check_log("recover_drain", 0, 1, 2, SK_SRC_OUT_XFORM, SK_KIND_OUT_SUM, 32'h777);
      "v_ram":
      check_log("recover_v_ram", 0, 0, 5, SK_SRC_V_RAM, SK_KIND_RAM_DBE, {8'd3, 8'd0, 16'd5});
      default:
      check_log({"recover_", stage}, 0, 2, 5, SK_SRC_V_RAM, SK_KIND_RAM_DBE, {8'd3, 8'd0, 16'd5});
    endcase
    if (stage == "drain") begin
      check(vf_fills[1] == 1 && dr_runs[1] == 2 && rewinds == 0, $sformatf(
            "recover_drain: pass 1 filled %0d times, drained %0d times, %0d rewinds",
            vf_fills[1],
            dr_runs[1],
            rewinds
            ));
    end else begin
      check(vf_fills[stage=="v_ram"?0 : (stage=="accumulate")?1 : 2] >= 2, {
            "recover_", stage, ": the failing pass ran again"});
    end
  endtask

  // Two failures of one pass are retried; the third stops the job, logs its
  // source as suspect, and no further attempt of the pass starts
  task automatic failures_of_one_pass(int count);
    string name = $sformatf("failures_%0d", count);
    int p = 1;
    int fills;
    start_job(12, 12, 1, 8, 16);
    for (int f = 0; f < count; f++) begin
      if (f == RETRIES) expect_fault_stop = 1'b1;
      case (f)
        0: fail_accumulate(p, 2, 5);
        1: fail_vfill(p, 1);
        default: fail_drain(p, 6);
      endcase
    end
    fills = vf_fills[p];
    if (count > RETRIES) begin
      check_stop(name, SK_RES_FAULT, 1, SK_SRC_OUT_XFORM, '0);
      check(vf_fills[p] == fills && fills == RETRIES + 1, $sformatf(
            "%s: pass %0d filled %0d times", name, p, vf_fills[p]));
      check(wo_count <= p, $sformatf(
            "%s: %0d passes written, the failing pass is %0d", name, wo_count, p));
    end else begin
      check_ok(name, count);
      check(vf_fills[p] == count + 1, $sformatf(
            "%s: pass %0d filled %0d times", name, p, vf_fills[p]));
    end
    expect_fault_stop = 1'b0;
  endtask

  // One failure in each of three passes in flight: every pass keeps its own
  // count, so the job ends well
  task automatic failures_in_three_passes();
    start_job(12, 12, 1, 8, 16);
    fail_accumulate(1, 3, 2);
    fail_accumulate(2, 3, 9);
    fail_drain(3, 0);
    check_ok("failures_in_three_passes", 3);
  endtask

  // Drain-stage failures of one pass repeat its drain from the held
  // accumulator half, with no V refill and no rewind. The third stops the
  // job with the output transform as suspect, and the pass is not written.
  task automatic drain_repeats(int count);
    string name = $sformatf("drain_repeat_%0d", count);
    int p = 1;
    int runs = (count > RETRIES) ? count : count + 1;
    start_job(12, 12, 1, 8, 16);
    for (int f = 0; f < count; f++) begin
      if (f == RETRIES) expect_fault_stop = 1'b1;
      fail_drain(p, f);
    end
    if (count > RETRIES) begin
      check_stop(name, SK_RES_FAULT, 1, SK_SRC_OUT_XFORM, '0);
      check(commits_at_stop == p, $sformatf(
            "%s: %0d passes committed, the failing pass is %0d", name, commits_at_stop, p));
    end else begin
      check_ok(name, count);
    end
    for (int f = 0; f < count; f++) begin
      check_log(name, f, p, f, SK_SRC_OUT_XFORM, SK_KIND_OUT_SUM, 32'h777);
    end
    check(vf_fills[p] == 1 && dr_runs[p] == runs && rewinds == 0, $sformatf(
          "%s: pass %0d filled %0d times, drained %0d times (expected %0d), %0d rewinds",
          name,
          p,
          vf_fills[p],
          dr_runs[p],
          runs,
          rewinds
          ));
    expect_fault_stop = 1'b0;
  endtask

  // A staging double error in the check of pass 1 while pass 2 accumulates:
  // the accumulate goes on and only the drain of pass 1 runs again
  task automatic drain_while_accumulating();
    string name = "drain_while_accumulating";
    start_job(12, 12, 1, 32, 16);
    `WAIT_FOR(dr_busy && dr_cur == 1 && cl_in_valid && pass_of(cl_in_pass) == 2 && !drain_mark[1])
    drain_mark[1] = 1'b1;
    out_err_valid    <= 1'b1;
    out_err_src      <= SK_SRC_STG_RAM;
    out_err_kind     <= SK_KIND_RAM_DBE;
    out_err_slot     <= SK_SLOT_W'(5);
    out_err_syndrome <= 32'h0000_002b;
    @(negedge clk);
    out_err_valid <= 1'b0;
    check_ok(name, 1);
    check_log(name, 0, 1, 5, SK_SRC_STG_RAM, SK_KIND_RAM_DBE, 32'h2b);
    check(vf_fills[1] == 1 && vf_fills[2] == 1 && dr_runs[1] == 2 && rewinds == 0, $sformatf(
          "%s: passes 1 and 2 filled %0d and %0d times, pass 1 drained %0d times, %0d rewinds",
          name,
          vf_fills[1],
          vf_fills[2],
          dr_runs[1],
          rewinds
          ));
  endtask

  // An update count failure in the drain: the accumulated data is wrong, so
  // the passes run again from the commit point
  task automatic drain_count_rerun();
    string name = "drain_count_rerun";
    start_job(12, 12, 1, 8, 16);
    fail_count(1, 3);
    check_ok(name, 1);
    check_log(name, 0, 1, 3, 9, SK_KIND_COUNT, 7);
    check(vf_fills[1] == 2 && rewinds == 1, $sformatf(
          "%s: pass 1 filled %0d times, %0d rewinds", name, vf_fills[1], rewinds));
  endtask

  // The V fill of the last pass never answers. The progress bound ends it
  // and charges the pass, which runs again from the commit point.
  task automatic lost_vf_done();
    string name = "lost_vf_done";
    int last;
    start_job(12, 12, 1, 8, 16);
    last = passes.size() - 1;
    `WAIT_FOR(vf_next == last)
    vf_drop = 1'b1;
    `WAIT_FOR(dut.lost_valid)
    mark_fail(last);
    check_ok(name, 1);
    check_log(name, 0, last, 0, SK_SRC_SEQ, SK_KIND_ADDR, 1);
    check(vf_fills[last] == 2 && rewinds == 1, $sformatf(
          "%s: pass %0d filled %0d times, %0d rewinds", name, last, vf_fills[last], rewinds));
  endtask

  // The drain of pass 2 never answers. The progress bound ends it, and the
  // drain runs again.
  task automatic lost_dr_done();
    string name = "lost_dr_done";
    start_job(12, 12, 1, 8, 16);
    `WAIT_FOR(dr_next == 2)
    dr_drop = 1'b1;
    check_ok(name, 1);
    check_log(name, 0, 2, 0, SK_SRC_SEQ, SK_KIND_ADDR, 2);
    check(vf_fills[2] == 1 && dr_runs[2] == 2 && rewinds == 0, $sformatf(
          "%s: pass 2 filled %0d times, drained %0d times, %0d rewinds",
          name,
          vf_fills[2],
          dr_runs[2],
          rewinds
          ));
  endtask

  // The output unit stops taking drains. Each wait for it ends at the
  // progress bound, and the third stops the job with the sequencer as
  // suspect. Committed passes are written.
  task automatic stuck_drain();
    string name = "stuck_drain";
    bit ok;
    longint t0;
    int seq_logs = 0;
    start_job(12, 12, 1, 8, 16);
    `WAIT_FOR(commit_count == 2 && !dr_busy && !dr_valid)
    dr_stuck = 1'b1;
    t0 = cycle;
    wait_done(ok);
    dr_stuck = 1'b0;
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(last_status == SK_RES_FAULT && last_suspect_valid && last_suspect_src == SK_SRC_SEQ,
          $sformatf(
          "%s: status %0h, suspect %0b %0d", name, last_status, last_suspect_valid, last_suspect_src
          ));
    check(wo_count == commit_count && retire_count == wo_count && commit_count >= 2, $sformatf(
          "%s: committed %0d, written %0d, retired %0d", name, commit_count, wo_count, retire_count
          ));
    foreach (logs[i]) if (logs[i].src == SK_SRC_SEQ && logs[i].kind == SK_KIND_ADDR) seq_logs++;
    check(seq_logs == 3 && logs.size() == 3, $sformatf(
          "%s: %0d progress entries of %0d", name, seq_logs, logs.size()));
    check(cycle - t0 <= 3 * SK_DONE_BOUND + STOP_LIMIT, $sformatf(
          "%s: job ended %0d cycles after the output unit stopped", name, cycle - t0));
    $display("%s: stopped %0d cycles after the output unit stopped, %0d passes written", name,
             cycle - t0, wo_count);
  endtask

  // A stop while committed passes wait for the write client, which takes
  // them only after the stop has begun. Every committed pass must still be
  // written. With one pass waiting the stop is a bus error; with two waiting
  // (both staging halves) it is an abort.
  task automatic stop_write_waiting(int waiting);
    string name = $sformatf("stop_write_waiting_%0d", waiting);
    start_job(12, 12, 1, 8, 16);
    wo_hold = 1'b1;
    if (waiting == 1) begin
      `WAIT_FOR(wo_valid && commit_count == 1 && dr_busy)
      repeat (2) @(negedge clk);
      bus_err_valid <= 1'b1;
      bus_err_resp  <= 2'b10;
      bus_err_addr  <= 40'h00_0002_0000;
      @(negedge clk);
      bus_err_valid <= 1'b0;
    end else begin
      `WAIT_FOR(wo_valid && commit_count == 2)
      job_abort <= 1'b1;
      @(negedge clk);
      job_abort <= 1'b0;
    end
    repeat (200) @(negedge clk);
    check(job_on, {name, ": the job waits for the committed passes"});
    wo_hold = 1'b0;
    if (waiting == 1) check_stop(name, SK_RES_SLVERR, 0, 0, 40'h00_0002_0000);
    else check_stop(name, SK_RES_ABORTED, 0, 0, '0);
    check(wo_count == waiting, $sformatf("%s: %0d passes written", name, wo_count));
  endtask

  // Abort while reads are in flight
  task automatic abort_in_flight();
    start_job(18, 18, 1, 16, 72);
    `WAIT_FOR((af_busy || wf_busy) && commit_count >= 2)
    job_abort <= 1'b1;
    @(negedge clk);
    job_abort <= 1'b0;
    check_stop("abort_in_flight", SK_RES_ABORTED, 0, 0, '0);
    check(logs.size() == 0, "abort_in_flight: an abort is not logged");
  endtask

  // An abort in the quiet time of a recovery
  task automatic abort_in_recovery();
    start_job(12, 12, 1, 8, 16);
    fail_accumulate(2, 1, 4);
    repeat (10) @(negedge clk);
    job_abort <= 1'b1;
    @(negedge clk);
    job_abort <= 1'b0;
    check_stop("abort_in_recovery", SK_RES_ABORTED, 0, 0, '0);
  endtask

  // DECERR on a read with passes in flight
  task automatic bus_error_read();
    start_job(18, 18, 1, 16, 72);
    `WAIT_FOR((af_busy || wf_busy) && wo_count >= 1)
    bus_err_valid <= 1'b1;
    bus_err_resp  <= 2'b11;
    bus_err_addr  <= 40'h12_3456_7800;
    @(negedge clk);
    bus_err_valid <= 1'b0;
    check_stop("bus_error_read", SK_RES_DECERR, 0, 0, 40'h12_3456_7800);
    check_log("bus_error_read", 0, -1, 0, SK_SRC_BUS, SK_KIND_BUS, 32'h3456_7800);
  endtask

  // SLVERR on a write while a write-out is in flight and a drain runs
  task automatic bus_error_write();
    start_job(12, 12, 1, 8, 16);
    `WAIT_FOR(wo_busy && dr_busy)
    bus_err_valid <= 1'b1;
    bus_err_resp  <= 2'b10;
    bus_err_addr  <= 40'h00_0001_0040;
    @(negedge clk);
    bus_err_valid <= 1'b0;
    check_stop("bus_error_write", SK_RES_SLVERR, 0, 0, 40'h00_0001_0040);
    check_log("bus_error_write", 0, -1, 0, SK_SRC_BUS, SK_KIND_BUS, 32'h0001_0040);
  endtask

  // Timeout: the job ends at once
  task automatic timeout_in_flight();
    longint t0;
    longint ended;
    start_job(12, 12, 1, 8, 16);
    `WAIT_FOR(dma_idle == 1'b0 && commit_count >= 1)
    bus_timeout <= 1'b1;
    t0 = cycle + 1;
    @(negedge clk);
    bus_timeout <= 1'b0;
    `WAIT_FOR(!job_on)
    ended = cycle - t0;
    check(last_status == SK_RES_TIMEOUT, $sformatf("timeout: status %0h", last_status));
    check(ended <= 3, $sformatf("timeout: ended %0d cycles after the timeout", ended));
    check(logs.size() == 0, "timeout: a timeout is not logged");
    `WAIT_FOR(job_ready)
    $display("timeout: ended %0d cycles after the timeout, idle after %0d", ended, cycle - t0);
  endtask

  // A slow but live memory: the first region fill takes longer than the
  // job progress bound, and the bus waits throughout. The bound counts none
  // of it, so the job ends OK with nothing logged.
  task automatic slow_fill();
    string name = "slow_fill";
    longint t0;
    slow_af_cycles = STALL_BOUND + 9000;
    t0 = cycle;
    start_job(12, 12, 1, 8, 16);
    check_ok(name, 0);
    check(cycle - t0 > STALL_BOUND, $sformatf(
          "%s: job took %0d cycles, not above the bound", name, cycle - t0));
    $display("%s: job of %0d cycles", name, cycle - t0);
  endtask

  // An abort while a write response stays owed for longer than the stop
  // bound: the stop waits for the retirement, so the job ends with every
  // committed pass written and retired
  task automatic stop_slow_write();
    string name = "stop_slow_write";
    bit ok;
    longint t0;
    start_job(12, 12, 1, 8, 16);
    slow_retire_cycles = STALL_BOUND + 9000;
    `WAIT_FOR(read_count == 1 && retire_count == 0 && commit_count >= 1)
    job_abort <= 1'b1;
    @(negedge clk);
    job_abort <= 1'b0;
    t0 = cycle;
    wait_done(ok);
    check(ok, {name, ": job ended"});
    if (!ok) return;
    check(last_status == SK_RES_ABORTED && !last_suspect_valid, $sformatf(
          "%s: status %0h, suspect %0b", name, last_status, last_suspect_valid));
    check(wo_count == commits_at_stop && retire_count == wo_count && wo_count >= 1, $sformatf(
          "%s: committed %0d at the stop, written %0d, retired %0d", name, commits_at_stop,
          wo_count, retire_count));
    check(cycle - t0 > STALL_BOUND, $sformatf(
          "%s: stop ended %0d cycles after the abort, before the retirement", name, cycle - t0));
    $display("%s: stop of %0d cycles, %0d passes written and retired", name, cycle - t0,
             retire_count);
  endtask

  `include "tb_seq_sparse.svh"

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle             = 0;
    ready_pct         = 70;
    read_lat_max      = 60;
    wo_hold           = 1'b0;
    expect_fault_stop = 1'b0;
    vf_drop           = 1'b0;
    dr_drop           = 1'b0;
    dr_stuck          = 1'b0;
    refetch_expected  = 1'b0;
    slow_af_cycles    = 0;
    slow_retire_cycles = 0;
    clear_inputs();
    rst = 1'b1;
    repeat (8) @(negedge clk);
    rst <= 1'b0;
    repeat (4) @(negedge clk);

    if (SPARSE != 0) begin
      run_sparse();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || passed == 0) $fatal(1, "sequencer unit test failed");
      $finish;
    end

    run_clean("clean_small", 12, 12, 1, 8, 16);
    run_clean("clean_regions", 18, 18, 1, 16, 72);
    run_clean("clean_pad0", 9, 13, 0, 3, 9);

    // 1x1 layers; the stubs take one chunk per pass, so CB stays at 8 or
    // below and every region is 8X8
    run_clean("conv1_small", 9, 11, 2, 8, 16);
    run_clean("conv1_regions", 40, 36, 2, 64, 72);
    run_clean("conv1_odd", 13, 35, 2, 20, 8);
    run_clean("conv1_one_pixel", 1, 1, 2, 5, 3);
    recover_act("recover_act_conv1", 22, 26, 2, 24, 16, 0, 7);
    recover_act("recover_act_pad1", 14, 14, 1, 8, 16, 0, 7);

    recover_stage("vfill");
    recover_stage("accumulate");
    recover_stage("drain");
    recover_stage("v_ram");
    recover_stage("v_ram_in_drain");
    failures_of_one_pass(2);
    failures_of_one_pass(3);
    run_clean("after_third_failure", 10, 10, 1, 8, 8);
    failures_in_three_passes();
    drain_repeats(1);
    drain_repeats(2);
    drain_repeats(3);
    run_clean("after_drain_repeat_3", 10, 10, 1, 8, 8);
    drain_while_accumulating();
    drain_count_rerun();
    lost_vf_done();
    lost_dr_done();
    stuck_drain();
    run_clean("after_stuck_drain", 10, 10, 1, 8, 8);

    stop_write_waiting(1);
    run_clean("after_write_waiting_1", 10, 10, 1, 8, 8);
    stop_write_waiting(2);
    run_clean("after_write_waiting_2", 10, 10, 1, 8, 8);
    abort_in_flight();
    run_clean("after_abort", 10, 10, 1, 8, 8);
    abort_in_recovery();
    run_clean("after_abort_in_recovery", 10, 10, 1, 8, 8);
    bus_error_read();
    run_clean("after_bus_error_read", 10, 10, 1, 8, 8);
    bus_error_write();
    run_clean("after_bus_error_write", 10, 10, 1, 8, 8);
    timeout_in_flight();
    run_clean("after_timeout", 10, 10, 1, 8, 8);
    slow_fill();
    stop_slow_write();
    run_clean("after_slow_write", 10, 10, 1, 8, 8);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "sequencer unit test failed");
    $finish;
  end

endmodule
