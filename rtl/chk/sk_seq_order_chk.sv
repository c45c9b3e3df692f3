// ---------------------------------------------------------------------------
// sk_seq_order_chk.sv : sequencer write order, retry bound and stop time
// ---------------------------------------------------------------------------
// Every property is written twice. The p_ form is one boolean expression over
// helper registers, which the SymbiYosys proof reads. The a_ form beside it is
// the same property as concurrent SVA, which Verilator runs.
module sk_seq_order_chk (
    clk,
    rst,
    job_valid,
    job_ready,
    job_abort,
    done_valid,
    dma_stop,
    dma_idle,
    bus_err_valid,
    bus_timeout,
    sp_err_valid,
    xf_err_valid,
    cl_err_valid,
    out_err_valid,
    cl_pass_done,
    quiet,
    vf_valid,
    vf_ready,
    vf_done,
    dr_valid,
    dr_ready,
    dr_stg_half,
    dr_ntiles,
    dr_kb0,
    dr_nkb,
    dr_done,
    sw_valid,
    sw_ready,
    sw_done,
    wo_valid,
    wo_ready,
    wo_stg_half,
    wo_ntiles,
    wo_tile_y,
    wo_tile_x,
    wo_kb0,
    wo_nkb,
    push_valid,
    push_ready,
    push_ty0,
    push_tx0,
    push_ntiles,
    push_ly,
    push_lx,
    push_kb0,
    push_nkb,
    running,
    stopping,
    commit,
    walk_ptr,
    commit_ptr,
    vf_ptr,
    dr_ptr,
    ring_fails,
    ring_charged,
    charge
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILES_W = SK_SLOTS * SK_TILE_W;
  localparam integer KEY_W = 2 * SK_TILE_W + SK_KB_W;
  localparam integer LOC_W = 3;  // tile coordinate within a region

  // The third failure of one pass stops the job, so a pass runs at most
  // twice more after its first failure
  localparam integer FAIL_LIMIT = 3;
  localparam integer RETRY_BOUND = FAIL_LIMIT - 1;
  localparam integer RING_DEPTH = 16;
  localparam integer PTR_W = 5;

  // Cycles of its own that a stop may take before the idle state
  localparam integer STOP_CYCLES = 96;
  localparam integer AGE_W = 8;

  input logic clk;
  input logic rst;
  input logic job_valid;
  input logic job_ready;
  input logic job_abort;
  input logic done_valid;
  input logic dma_stop;
  input logic dma_idle;
  input logic bus_err_valid;
  input logic bus_timeout;
  input logic sp_err_valid;
  input logic xf_err_valid;
  input logic cl_err_valid;
  input logic out_err_valid;
  input logic cl_pass_done;
  input logic quiet;
  input logic vf_valid;
  input logic vf_ready;
  input logic vf_done;
  input logic dr_valid;
  input logic dr_ready;
  input logic dr_stg_half;
  input logic [3:0] dr_ntiles;
  input logic [SK_KB_W-1:0] dr_kb0;
  input logic [SK_NKB_W-1:0] dr_nkb;
  input logic dr_done;
  input logic sw_valid;
  input logic sw_ready;
  input logic sw_done;
  input logic wo_valid;
  input logic wo_ready;
  input logic wo_stg_half;
  input logic [3:0] wo_ntiles;
  input logic [TILES_W-1:0] wo_tile_y;
  input logic [TILES_W-1:0] wo_tile_x;
  input logic [SK_KB_W-1:0] wo_kb0;
  input logic [SK_NKB_W-1:0] wo_nkb;
  input logic push_valid;
  input logic push_ready;
  input logic [SK_TILE_W-1:0] push_ty0;
  input logic [SK_TILE_W-1:0] push_tx0;
  input logic [3:0] push_ntiles;
  input logic [SK_SLOTS*LOC_W-1:0] push_ly;
  input logic [SK_SLOTS*LOC_W-1:0] push_lx;
  input logic [SK_KB_W-1:0] push_kb0;
  input logic [SK_NKB_W-1:0] push_nkb;
  input logic running;
  input logic stopping;
  input logic commit;
  input logic [PTR_W-1:0] walk_ptr;
  input logic [PTR_W-1:0] commit_ptr;
  input logic [PTR_W-1:0] vf_ptr;
  input logic [PTR_W-1:0] dr_ptr;
  input logic [1:0] ring_fails[RING_DEPTH];
  input logic [RING_DEPTH-1:0] ring_charged;
  input logic [RING_DEPTH-1:0] charge;

  // =========================================================================
  // Job and stop
  // =========================================================================
  wire job_hs = job_valid & job_ready;
  wire dr_hs = dr_valid & dr_ready;
  wire vf_hs = vf_valid & vf_ready;
  wire port_stop = job_abort | bus_err_valid | bus_timeout;
  wire wo_hs = wo_valid & wo_ready;

  logic job_active;
  logic stopped;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_active <= 1'b0;
      stopped    <= 1'b0;
    end else if (job_hs) begin
      job_active <= 1'b1;
      stopped    <= 1'b0;
    end else begin
      if (done_valid) job_active <= 1'b0;
      if (job_active & port_stop) stopped <= 1'b1;
    end
  end

  // A drain with an output-unit report, or one that ends after a stop cause
  // seen at the ports, never commits its pass
  logic drain_owed;
  logic drain_faulted;

  always_ff @(posedge clk) begin
    if (rst) begin
      drain_owed    <= 1'b0;
      drain_faulted <= 1'b0;
    end else if (dr_hs) begin
      drain_owed    <= 1'b1;
      drain_faulted <= 1'b0;
    end else begin
      if (dr_done) drain_owed <= 1'b0;
      if (drain_owed & out_err_valid) drain_faulted <= 1'b1;
    end
  end

  p_commit_clean :
  assert property (@(posedge clk)
      rst | ~commit | ~(drain_faulted | out_err_valid | stopped | (job_active & port_stop)));
`ifndef FORMAL
  a_commit_clean :
  assert property (@(posedge clk) disable iff (rst)
      commit |-> !(drain_faulted || out_err_valid || stopped || (job_active && port_stop)));
`endif

  // =========================================================================
  // Committed passes waiting for write-out
  // =========================================================================
  // The staging RAM has two halves, so at most two committed passes wait.
  logic               drain_half;
  logic [        3:0] drain_ntiles;
  logic [SK_KB_W-1:0] drain_kb0;
  logic [SK_NKB_W-1:0] drain_nkb;

  logic [        1:0] wait_count;
  logic               wait_rd;
  logic               wait_wr;
  logic               wait_half   [2];
  logic [        3:0] wait_ntiles [2];
  logic [SK_KB_W-1:0] wait_kb0    [2];
  logic [SK_NKB_W-1:0] wait_nkb   [2];

  always_ff @(posedge clk) begin
    if (dr_hs) begin
      drain_half   <= dr_stg_half;
      drain_ntiles <= dr_ntiles;
      drain_kb0    <= dr_kb0;
      drain_nkb    <= dr_nkb;
    end
  end

  always_ff @(posedge clk) begin
    if (rst | job_hs) begin
      wait_count <= 2'd0;
      wait_rd    <= 1'b0;
      wait_wr    <= 1'b0;
    end else begin
      wait_count <= wait_count + {1'b0, commit} - {1'b0, wo_hs};
      if (commit) wait_wr <= ~wait_wr;
      if (wo_hs) wait_rd <= ~wait_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      wait_half[wait_wr]   <= drain_half;
      wait_ntiles[wait_wr] <= drain_ntiles;
      wait_kb0[wait_wr]    <= drain_kb0;
      wait_nkb[wait_wr]    <= drain_nkb;
    end
  end

  wire wo_matches = (wo_stg_half == wait_half[wait_rd]) & (wo_ntiles == wait_ntiles[wait_rd]) &
      (wo_kb0 == wait_kb0[wait_rd]) & (wo_nkb == wait_nkb[wait_rd]);

  // Write-out only of a committed pass
  p_wo_committed :
  assert property (@(posedge clk) rst | ~wo_valid | (wait_count != 2'd0));
`ifndef FORMAL
  a_wo_committed :
  assert property (@(posedge clk) disable iff (rst) wo_valid |-> wait_count != 2'd0);
`endif

  // and in commit order, with the fields of its own drain
  p_wo_order :
  assert property (@(posedge clk) rst | ~wo_valid | (wait_count == 2'd0) | wo_matches);
`ifndef FORMAL
  a_wo_order :
  assert property (@(posedge clk) disable iff (rst)
      wo_valid && wait_count != 2'd0 |-> wo_matches);
`endif

  p_wait_bound :
  assert property (@(posedge clk) rst | (wait_count <= 2'd2));
`ifndef FORMAL
  a_wait_bound :
  assert property (@(posedge clk) disable iff (rst) wait_count <= 2'd2);
`endif

  // =========================================================================
  // No tile written twice
  // =========================================================================
  // The walk pushes every (tile, kb) of a job once, in slots whose region
  // offset does not overlap the region origin, and the write-out sends every
  // (tile, kb) once. The proof follows one (tile, kb) chosen freely, which
  // covers them all. Simulation keeps the set of every (tile, kb) seen.
  wire push = push_valid & push_ready;

  logic [SK_SLOTS-1:0] push_aligned;

  always_comb begin
    for (int s = 0; s < SK_SLOTS; s++) begin
      push_aligned[s] = (s >= push_ntiles) |
          (((push_ty0 & SK_TILE_W'(push_ly[s*LOC_W+:LOC_W])) == '0) &
           ((push_tx0 & SK_TILE_W'(push_lx[s*LOC_W+:LOC_W])) == '0));
    end
  end

`ifdef FORMAL
  // The picked (tile, kb) is a register without reset that only holds its
  // value, so the proof starts it free and keeps it constant.
  logic [SK_TILE_W-1:0] pick_ty;
  logic [SK_TILE_W-1:0] pick_tx;
  logic [SK_KB_W-1:0] pick_kb;

  always_ff @(posedge clk) begin
    pick_ty <= pick_ty;
    pick_tx <= pick_tx;
    pick_kb <= pick_kb;
  end

  logic [SK_SLOTS-1:0] wo_pick_slot;
  logic [SK_SLOTS-1:0] push_pick_slot;
  logic pick_written;
  logic pick_pushed;

  wire [SK_KB_W-1:0] wo_pick_kb = pick_kb - wo_kb0;
  wire [SK_KB_W-1:0] push_pick_kb = pick_kb - push_kb0;

  always_comb begin
    for (int s = 0; s < SK_SLOTS; s++) begin
      wo_pick_slot[s] = (s < wo_ntiles) & (wo_tile_y[s*SK_TILE_W+:SK_TILE_W] == pick_ty) &
          (wo_tile_x[s*SK_TILE_W+:SK_TILE_W] == pick_tx);
      push_pick_slot[s] = (s < push_ntiles) &
          ((push_ty0 | SK_TILE_W'(push_ly[s*LOC_W+:LOC_W])) == pick_ty) &
          ((push_tx0 | SK_TILE_W'(push_lx[s*LOC_W+:LOC_W])) == pick_tx);
    end
  end

  wire wo_pick = (|wo_pick_slot) & (wo_pick_kb < SK_KB_W'(wo_nkb));
  wire push_pick = (|push_pick_slot) & (push_pick_kb < SK_KB_W'(push_nkb));
  wire wo_repeat = wo_pick & pick_written;
  wire push_repeat = push_pick & pick_pushed;

  always_ff @(posedge clk) begin
    if (rst | job_hs) begin
      pick_written <= 1'b0;
      pick_pushed  <= 1'b0;
    end else begin
      if (wo_hs & wo_pick) pick_written <= 1'b1;
      if (push & push_pick) pick_pushed <= 1'b1;
    end
  end
`else
  bit written[bit [KEY_W-1:0]];
  bit pushed[bit [KEY_W-1:0]];
  logic wo_repeat;
  logic push_repeat;

  function automatic bit [KEY_W-1:0] wo_key(input int slot, input int kb);
    return {wo_tile_y[slot*SK_TILE_W+:SK_TILE_W], wo_tile_x[slot*SK_TILE_W+:SK_TILE_W],
            SK_KB_W'(wo_kb0 + kb)};
  endfunction

  function automatic bit [KEY_W-1:0] push_key(input int slot, input int kb);
    return {push_ty0 | SK_TILE_W'(push_ly[slot*LOC_W+:LOC_W]),
            push_tx0 | SK_TILE_W'(push_lx[slot*LOC_W+:LOC_W]), SK_KB_W'(push_kb0 + kb)};
  endfunction

  always_comb begin
    wo_repeat   = 1'b0;
    push_repeat = 1'b0;
    for (int s = 0; s < SK_SLOTS; s++) begin
      for (int k = 0; k < SK_NKB_MAX; k++) begin
        if (wo_valid && s < wo_ntiles && k < wo_nkb && written.exists(wo_key(s, k))) begin
          wo_repeat = 1'b1;
        end
        if (push_valid && s < push_ntiles && k < push_nkb && pushed.exists(push_key(s, k))) begin
          push_repeat = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst | job_hs) begin
      written.delete();
      pushed.delete();
    end else begin
      for (int s = 0; s < SK_SLOTS; s++) begin
        for (int k = 0; k < SK_NKB_MAX; k++) begin
          if (wo_hs && s < wo_ntiles && k < wo_nkb) written[wo_key(s, k)] = 1'b1;
          if (push && s < push_ntiles && k < push_nkb) pushed[push_key(s, k)] = 1'b1;
        end
      end
    end
  end
`endif

  // The pipeline proof takes the walk's two properties as given; the walk
  // proof shows them.
`ifdef SK_FORMAL_WALK_GIVEN
  p_push_once :
  assume property (@(posedge clk) rst | ~push | ~push_repeat);
  p_push_aligned :
  assume property (@(posedge clk) rst | ~push_valid | (&push_aligned));
`else
  p_push_once :
  assert property (@(posedge clk) rst | ~push | ~push_repeat);
  p_push_aligned :
  assert property (@(posedge clk) rst | ~push_valid | (&push_aligned));
`endif
`ifndef FORMAL
  a_push_once :
  assert property (@(posedge clk) disable iff (rst) push |-> !push_repeat);
  a_push_aligned :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> &push_aligned);
`endif

  p_tile_once :
  assert property (@(posedge clk) rst | ~wo_hs | ~wo_repeat);
`ifndef FORMAL
  a_tile_once :
  assert property (@(posedge clk) disable iff (rst) wo_hs |-> !wo_repeat);
`endif

  // =========================================================================
  // Retry bound and reruns
  // =========================================================================
  // The commit point holds a pass once the walk has pushed it. Its failure
  // count stays within the bound while the job runs, and a failure charged
  // to a pass whose count is already RETRY_BOUND stops the job at once.
  wire [PTR_W-1:0] commit_slot = commit_ptr;
  wire commit_live = (commit_ptr != walk_ptr);
  wire [1:0] commit_fails = ring_fails[commit_slot[3:0]];

  logic [RING_DEPTH-1:0] third_hit;
  logic third_q;

  always_comb begin
    for (int n = 0; n < RING_DEPTH; n++) begin
      third_hit[n] = charge[n] & ~ring_charged[n] & (ring_fails[n] == 2'(RETRY_BOUND));
    end
  end

  always_ff @(posedge clk) begin
    if (rst) third_q <= 1'b0;
    else third_q <= running & (|third_hit);
  end

  p_retry_bound :
  assert property (@(posedge clk)
      rst | ~running | ~commit_live | (commit_fails <= 2'(RETRY_BOUND)));
`ifndef FORMAL
  a_retry_bound :
  assert property (@(posedge clk) disable iff (rst)
      running && commit_live |-> commit_fails <= 2'(RETRY_BOUND));
`endif

  p_third_stops :
  assert property (@(posedge clk) rst | ~third_q | (~running & dma_stop));
`ifndef FORMAL
  a_third_stops :
  assert property (@(posedge clk) disable iff (rst)
      running && (|third_hit) |=> !running && dma_stop);
`endif

  // Every V fill and drain is of a pass between the commit point and the
  // walk, so no committed or written pass ever runs again
  wire [PTR_W-1:0] walk_ahead = walk_ptr - commit_ptr;
  wire vf_in_flight = ((vf_ptr - commit_ptr) < walk_ahead);
  wire dr_in_flight = ((dr_ptr - commit_ptr) < walk_ahead);

  p_no_rerun :
  assert property (@(posedge clk)
      rst | ((~vf_hs | vf_in_flight) & (~dr_hs | dr_in_flight)));
`ifndef FORMAL
  a_no_rerun :
  assert property (@(posedge clk) disable iff (rst)
      (!vf_hs || vf_in_flight) && (!dr_hs || dr_in_flight));
`endif

  // The cluster has nothing left to report once the issue has been quiet.
  // The short-quiet proofs take this as given.
`ifndef FORMAL
  a_quiet_drained :
  assert property (@(posedge clk) disable iff (rst) quiet |-> !cl_pass_done && !cl_err_valid);
`endif

  // =========================================================================
  // Stop time
  // =========================================================================
  // Counts the cycles of a stop in which no neighbour owes the sequencer an
  // answer or reports a fault. A command still waiting to be taken counts as
  // owed, since a stop lets a waiting V fill or drain be taken and finished.
  // The chunk commands that the sparse cluster has taken are owed as well,
  // because its walkers finish them after a stop. A timeout is left out,
  // since it waits on a bus that need not answer.
  logic vf_owed;
  logic dr_owed;
  logic [1:0] sw_owed;
  logic [AGE_W-1:0] stop_age;

  wire sw_hs = sw_valid & sw_ready;
  wire neighbour_reports = sp_err_valid | xf_err_valid | cl_err_valid | out_err_valid |
      bus_err_valid;
  wire neighbour_owes = vf_owed | dr_owed | (sw_owed != 2'd0) | ~dma_idle |
      (vf_valid & ~vf_ready) | (dr_valid & ~dr_ready) | (wo_valid & ~wo_ready) |
      neighbour_reports;

  always_ff @(posedge clk) begin
    if (rst) begin
      vf_owed <= 1'b0;
      dr_owed <= 1'b0;
      sw_owed <= 2'd0;
    end else begin
      if (vf_hs) vf_owed <= 1'b1;
      else if (vf_done) vf_owed <= 1'b0;
      if (dr_hs) dr_owed <= 1'b1;
      else if (dr_done) dr_owed <= 1'b0;
      if (sw_hs & ~(sw_done & (sw_owed != 2'd0))) sw_owed <= sw_owed + 2'd1;
      else if (~sw_hs & sw_done & (sw_owed != 2'd0)) sw_owed <= sw_owed - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst | ~stopping) begin
      stop_age <= '0;
    end else if (~neighbour_owes & (stop_age != '1)) begin
      stop_age <= stop_age + 1'b1;
    end
  end

  p_stop_time :
  assert property (@(posedge clk) rst | (stop_age <= AGE_W'(STOP_CYCLES)));
`ifndef FORMAL
  a_stop_time :
  assert property (@(posedge clk) disable iff (rst)
      stopping && !neighbour_owes |-> stop_age < AGE_W'(STOP_CYCLES));
`endif

endmodule

bind sk_seq sk_seq_order_chk u_order_chk (
    .clk          (clk),
    .rst          (rst),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_abort    (job_abort),
    .done_valid   (done_valid),
    .dma_stop     (dma_stop),
    .dma_idle     (dma_idle),
    .bus_err_valid(bus_err_valid),
    .bus_timeout  (bus_timeout),
    .sp_err_valid (sp_err_valid),
    .xf_err_valid (xf_err_valid),
    .cl_err_valid (cl_err_valid),
    .out_err_valid(out_err_valid),
    .cl_pass_done (cl_pass_done),
    .quiet        (quiet),
    .vf_valid     (vf_valid),
    .vf_ready     (vf_ready),
    .vf_done      (vf_done),
    .dr_valid     (dr_valid),
    .dr_ready     (dr_ready),
    .dr_stg_half  (dr_stg_half),
    .dr_ntiles    (dr_ntiles),
    .dr_kb0       (dr_kb0),
    .dr_nkb       (dr_nkb),
    .dr_done      (dr_done),
    .sw_valid     (sw_valid),
    .sw_ready     (sw_ready),
    .sw_done      (sw_done),
    .wo_valid     (wo_valid),
    .wo_ready     (wo_ready),
    .wo_stg_half  (wo_stg_half),
    .wo_ntiles    (wo_ntiles),
    .wo_tile_y    (wo_tile_y),
    .wo_tile_x    (wo_tile_x),
    .wo_kb0       (wo_kb0),
    .wo_nkb       (wo_nkb),
    .push_valid   (push_valid),
    .push_ready   (push_ready),
    .push_ty0     (push_ty0),
    .push_tx0     (push_tx0),
    .push_ntiles  (push_ntiles),
    .push_ly      (push_ly),
    .push_lx      (push_lx),
    .push_kb0     (push_kb0),
    .push_nkb     (push_nkb),
    .running      (running),
    .stopping     (state_reg == ST_STOP),
    .commit       (pass_commit),
    .walk_ptr     (u_pass.walk_ptr_reg),
    .commit_ptr   (u_pass.commit_ptr_reg),
    .vf_ptr       (u_pass.vf_ptr_reg),
    .dr_ptr       (u_pass.dr_ptr_reg),
    .ring_fails   (u_pass.ring_fails),
    .ring_charged (u_pass.ring_charged),
    .charge       (charge)
);
