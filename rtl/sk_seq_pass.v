// ---------------------------------------------------------------------------
// sk_seq_pass.v : pass records, V fill, drain and write-out
// ---------------------------------------------------------------------------
module sk_seq_pass #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    clear,
    go,
    write_go,
    flush_next,
    commit_en,
    rewind,
    drain_fault,
    cfg_cb,
    cfg_chunk_cb,
    cfg_chunk_big,
    push_valid,
    push_ready,
    push_ty0,
    push_tx0,
    push_ntiles,
    push_ly,
    push_lx,
    push_kb0,
    push_nkb,
    push_act_seq,
    push_wt_seq,
    push_wt_last,
    push_act_last,
    walk_ptr,
    commit_ptr,
    retire_ptr,
    act_done_seq,
    act_rel_seq,
    wt_rel_seq,
    v_rel_seq,
    acc_done_ptr,
    issue_ptr,
    issue_ntiles,
    issue_nkb,
    issue_wt_seq,
    stream_ptr,
    stream_kb0,
    log_ptr,
    log_ty0,
    log_tx0,
    log_ly,
    log_lx,
    charge,
    fail_limit,
    commit,
    ref_ptr,
    ref_ty0,
    ref_tx0,
    ref_ly,
    ref_lx,
    ref_act_half,
    ref_wt_half,
    ref_kb0,
    ref_nkb,
    xf_tag,
    act_tag,
    xf_pass,
    act_pass,
    vf_busy,
    dr_pass,
    dr_running,
    dr_busy,
    wo_pass,
    commit_pass,
    lost_valid,
    lost_drain,
    lost_pass,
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
    wo_stray
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = 4;
  localparam integer RING_DEPTH = 1 << RING_AW;
  localparam integer PTR_W = RING_AW + 1;
  localparam integer SEQ_W = 2;
  localparam integer LOC_W = 3;
  localparam integer TILES_W = SK_SLOTS * SK_TILE_W;

  input wire clk;
  input wire rst;
  input wire clear;
  input wire go;
  input wire write_go;
  input wire flush_next;
  input wire commit_en;
  input wire rewind;
  input wire drain_fault;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [3:0] cfg_chunk_cb;
  input wire [4:0] cfg_chunk_big;
  input wire push_valid;
  output wire push_ready;
  input wire [SK_TILE_W-1:0] push_ty0;
  input wire [SK_TILE_W-1:0] push_tx0;
  input wire [3:0] push_ntiles;
  input wire [SK_SLOTS*LOC_W-1:0] push_ly;
  input wire [SK_SLOTS*LOC_W-1:0] push_lx;
  input wire [SK_KB_W-1:0] push_kb0;
  input wire [SK_NKB_W-1:0] push_nkb;
  input wire [SEQ_W-1:0] push_act_seq;
  input wire [SEQ_W-1:0] push_wt_seq;
  input wire push_wt_last;
  input wire push_act_last;
  output wire [PTR_W-1:0] walk_ptr;
  output wire [PTR_W-1:0] commit_ptr;
  output wire [PTR_W-1:0] retire_ptr;
  input wire [SEQ_W-1:0] act_done_seq;
  output wire [SEQ_W-1:0] act_rel_seq;
  output wire [SEQ_W-1:0] wt_rel_seq;
  input wire [SEQ_W-1:0] v_rel_seq;
  input wire [PTR_W-1:0] acc_done_ptr;
  input wire [RING_AW-1:0] issue_ptr;
  output wire [3:0] issue_ntiles;
  output wire [SK_NKB_W-1:0] issue_nkb;
  output wire [SEQ_W-1:0] issue_wt_seq;
  input wire [RING_AW-1:0] stream_ptr;
  output wire [SK_KB_W-1:0] stream_kb0;
  input wire [RING_AW-1:0] log_ptr;
  output wire [SK_TILE_W-1:0] log_ty0;
  output wire [SK_TILE_W-1:0] log_tx0;
  output wire [SK_SLOTS*LOC_W-1:0] log_ly;
  output wire [SK_SLOTS*LOC_W-1:0] log_lx;
  input wire [RING_DEPTH-1:0] charge;
  output wire [RING_DEPTH-1:0] fail_limit;
  output wire commit;
  input wire [RING_AW-1:0] ref_ptr;
  output wire [SK_TILE_W-1:0] ref_ty0;
  output wire [SK_TILE_W-1:0] ref_tx0;
  output wire [SK_SLOTS*LOC_W-1:0] ref_ly;
  output wire [SK_SLOTS*LOC_W-1:0] ref_lx;
  output wire ref_act_half;
  output wire ref_wt_half;
  output wire [SK_KB_W-1:0] ref_kb0;
  output wire [SK_NKB_W-1:0] ref_nkb;
  input wire xf_tag;
  input wire act_tag;
  output wire [RING_AW-1:0] xf_pass;
  output wire [RING_AW-1:0] act_pass;
  output wire vf_busy;
  output wire [RING_AW-1:0] dr_pass;
  output wire dr_running;
  output wire dr_busy;
  output wire [RING_AW-1:0] wo_pass;
  output wire [RING_AW-1:0] commit_pass;
  output wire lost_valid;
  output wire lost_drain;
  output wire [RING_AW-1:0] lost_pass;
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
  output wire wo_stray;

  integer n;
  genvar g;

  // =========================================================================
  // Pass records
  // =========================================================================
  // Every pass from the walk to its retirement has a record
  reg  [     SK_TILE_W-1:0] ring_ty0                                  [0:RING_DEPTH-1];
  reg  [     SK_TILE_W-1:0] ring_tx0                                  [0:RING_DEPTH-1];
  reg  [               3:0] ring_ntiles                               [0:RING_DEPTH-1];
  reg  [SK_SLOTS*LOC_W-1:0] ring_ly                                   [0:RING_DEPTH-1];
  reg  [SK_SLOTS*LOC_W-1:0] ring_lx                                   [0:RING_DEPTH-1];
  reg  [       SK_KB_W-1:0] ring_kb0                                  [0:RING_DEPTH-1];
  reg  [      SK_NKB_W-1:0] ring_nkb                                  [0:RING_DEPTH-1];
  reg  [         SEQ_W-1:0] ring_act_seq                              [0:RING_DEPTH-1];
  reg  [         SEQ_W-1:0] ring_wt_seq                               [0:RING_DEPTH-1];
  reg  [    RING_DEPTH-1:0] ring_wt_last;
  reg  [    RING_DEPTH-1:0] ring_act_last;
  reg  [               1:0] ring_fails                                [0:RING_DEPTH-1];
  reg  [    RING_DEPTH-1:0] ring_charged;

  reg  [         PTR_W-1:0] walk_ptr_reg;
  reg  [         PTR_W-1:0] commit_ptr_reg;
  reg  [         PTR_W-1:0] retire_ptr_reg;

  wire [         PTR_W-1:0] ring_used = walk_ptr_reg - retire_ptr_reg;
  wire                      push = push_valid & push_ready;
  wire [       RING_AW-1:0] walk_slot = walk_ptr_reg[RING_AW-1:0];
  wire [       RING_AW-1:0] commit_slot = commit_ptr_reg[RING_AW-1:0];

  assign push_ready   = ~ring_used[RING_AW];
  assign walk_ptr     = walk_ptr_reg;
  assign commit_ptr   = commit_ptr_reg;
  assign retire_ptr   = retire_ptr_reg;
  assign commit_pass  = commit_slot;

  assign issue_ntiles = ring_ntiles[issue_ptr];
  assign issue_nkb    = ring_nkb[issue_ptr];
  assign issue_wt_seq = ring_wt_seq[issue_ptr];
  assign stream_kb0   = ring_kb0[stream_ptr];
  assign log_ty0      = ring_ty0[log_ptr];
  assign log_tx0      = ring_tx0[log_ptr];
  assign log_ly       = ring_ly[log_ptr];
  assign log_lx       = ring_lx[log_ptr];
  assign ref_ty0      = ring_ty0[ref_ptr];
  assign ref_tx0      = ring_tx0[ref_ptr];
  assign ref_ly       = ring_ly[ref_ptr];
  assign ref_lx       = ring_lx[ref_ptr];
  assign ref_act_half = ring_act_seq[ref_ptr][0];
  assign ref_wt_half  = ring_wt_seq[ref_ptr][0];
  assign ref_kb0      = ring_kb0[ref_ptr];
  assign ref_nkb      = ring_nkb[ref_ptr];

  always @(posedge clk) begin
    if (push) begin
      ring_ty0[walk_slot]      <= push_ty0;
      ring_tx0[walk_slot]      <= push_tx0;
      ring_ntiles[walk_slot]   <= push_ntiles;
      ring_ly[walk_slot]       <= push_ly;
      ring_lx[walk_slot]       <= push_lx;
      ring_kb0[walk_slot]      <= push_kb0;
      ring_nkb[walk_slot]      <= push_nkb;
      ring_act_seq[walk_slot]  <= push_act_seq;
      ring_wt_seq[walk_slot]   <= push_wt_seq;
      ring_wt_last[walk_slot]  <= push_wt_last;
      ring_act_last[walk_slot] <= push_act_last;
    end
  end

  always @(posedge clk) begin
    if (rst | clear) begin
      walk_ptr_reg <= {PTR_W{1'b0}};
    end else if (push) begin
      walk_ptr_reg <= walk_ptr_reg + 1'b1;
    end
  end

  // =========================================================================
  // V fills, one chunk after another
  // =========================================================================
  reg vf_valid_reg;
  reg [PTR_W-1:0] vf_ptr_reg;
  reg [SK_CB_W-1:0] vf_next_cb0_reg;
  reg [4:0] vf_chunk_reg;
  reg [RING_AW-1:0] vf_pass_reg;
  reg [RING_AW-1:0] vf_pass_next_reg;
  reg [SEQ_W-1:0] vf_seq_reg;
  reg [SEQ_W-1:0] vf_done_seq_reg;
  reg vf_act_half_reg;
  reg vf_v_half_reg;
  reg [3:0] vf_ntiles_reg;
  reg [SK_TILE_W-1:0] vf_reg_ty0_reg;
  reg [SK_TILE_W-1:0] vf_reg_tx0_reg;
  reg [TILES_W-1:0] vf_tile_y_reg;
  reg [TILES_W-1:0] vf_tile_x_reg;
  reg [SK_CB_W-1:0] vf_cb0_reg;
  reg [3:0] vf_ncb_reg;
  reg [SEQ_W-1:0] act_rel_seq_reg;
  reg [SEQ_W-1:0] wt_rel_seq_reg;
  reg vf_last_reg;
  reg vf_last_next_reg;
  reg [PTR_W-1:0] vf_chk_ptr_reg;
  reg [SK_DONE_BOUND_W-1:0] vf_age_reg;

  wire [RING_AW-1:0] vf_slot = vf_ptr_reg[RING_AW-1:0];
  wire [SEQ_W-1:0] vf_act_ahead = ring_act_seq[vf_slot] - act_rel_seq_reg;
  wire [SEQ_W-1:0] act_filled = act_done_seq - act_rel_seq_reg;
  wire [SEQ_W-1:0] v_used = vf_seq_reg - v_rel_seq;
  wire vf_accept = vf_valid_reg & vf_ready;
  // Up to two fills in flight, the older one ending its checks
  wire [SEQ_W-1:0] vf_inflight = vf_seq_reg - vf_done_seq_reg;
  wire vf_raise = (vf_ptr_reg != walk_ptr_reg) & (vf_act_ahead < act_filled) & (v_used < 2'd2) &
      (vf_inflight < 2'd2);
  wire [SK_CB_W-1:0] vf_cb_left = cfg_cb - vf_next_cb0_reg;
  wire [3:0] vf_chunk_ncb = cfg_chunk_cb + {3'd0, vf_chunk_reg < cfg_chunk_big};
  wire vf_pass_end = (vf_cb_left <= {{(SK_CB_W - 4) {1'b0}}, vf_chunk_ncb});

  // A report names its fill by the fill's V half. The older fill in flight
  // writes the half of the next done.
  wire xf_older = (xf_tag == vf_done_seq_reg[0]);
  wire act_older = (act_tag == vf_done_seq_reg[0]);

  // A fill whose done has not come within the bound has lost it. It ends
  // as if done and fails its pass. A done with no fill in flight is dropped.
  wire vf_open = (vf_inflight != {SEQ_W{1'b0}});
  wire vf_lost = vf_open & ~vf_done & (vf_age_reg == SK_DONE_BOUND[SK_DONE_BOUND_W-1:0] - 1'b1);
  wire vf_end = (vf_open & vf_done) | vf_lost;

  assign vf_busy  = (vf_inflight != {SEQ_W{1'b0}}) | vf_valid_reg;
  assign xf_pass  = xf_older ? vf_pass_reg : vf_pass_next_reg;
  assign act_pass = act_older ? vf_pass_reg : vf_pass_next_reg;

  // A rewind drops every V half filled for an uncommitted pass and refills
  // from chunk 0 of the commit point, the first pass to run again
  always @(posedge clk) begin
    if (rst | clear | rewind) begin
      vf_valid_reg    <= 1'b0;
      vf_ptr_reg      <= (rst | clear) ? {PTR_W{1'b0}} : commit_ptr_reg;
      vf_next_cb0_reg <= {SK_CB_W{1'b0}};
      vf_chunk_reg    <= 5'd0;
      vf_seq_reg      <= {SEQ_W{1'b0}};
      vf_done_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      vf_valid_reg <= vf_valid_reg ? ~vf_ready : (go & vf_raise);
      if (vf_accept) begin
        vf_seq_reg <= vf_seq_reg + 1'b1;
        if (vf_pass_end) begin
          vf_next_cb0_reg <= {SK_CB_W{1'b0}};
          vf_chunk_reg    <= 5'd0;
          vf_ptr_reg      <= vf_ptr_reg + 1'b1;
        end else begin
          vf_next_cb0_reg <= vf_next_cb0_reg + {{(SK_CB_W - 4) {1'b0}}, vf_chunk_ncb};
          vf_chunk_reg    <= vf_chunk_reg + 1'b1;
        end
      end
      if (vf_end) vf_done_seq_reg <= vf_done_seq_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (vf_accept & (~vf_open | ((vf_inflight == 2'd1) & vf_end))) begin
      vf_pass_reg <= vf_slot;
      vf_last_reg <= vf_pass_end;
    end else if (vf_end) begin
      vf_pass_reg <= vf_pass_next_reg;
      vf_last_reg <= vf_last_next_reg;
    end
    if (vf_accept) begin
      vf_pass_next_reg <= vf_slot;
      vf_last_next_reg <= vf_pass_end;
    end
  end

  // Passes whose every V fill has ended, so that every input-transform
  // report of the pass is in before its drain can commit it
  always @(posedge clk) begin
    if (rst | clear) begin
      vf_chk_ptr_reg <= {PTR_W{1'b0}};
    end else if (rewind) begin
      vf_chk_ptr_reg <= commit_ptr_reg;
    end else if (vf_end & vf_last_reg) begin
      vf_chk_ptr_reg <= vf_chk_ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst | clear | rewind | ~vf_open | vf_end) begin
      vf_age_reg <= {SK_DONE_BOUND_W{1'b0}};
    end else begin
      vf_age_reg <= vf_age_reg + 1'b1;
    end
  end

  // Command fields
  wire [TILES_W-1:0] vf_ring_ty;
  wire [TILES_W-1:0] vf_ring_tx;

  generate
    for (g = 0; g < SK_SLOTS; g = g + 1) begin : g_vf_tile
      wire live = (g < ring_ntiles[vf_slot]);
      wire [LOC_W-1:0] ly = ring_ly[vf_slot][g*LOC_W+:LOC_W];
      wire [LOC_W-1:0] lx = ring_lx[vf_slot][g*LOC_W+:LOC_W];
      assign vf_ring_ty[g*SK_TILE_W+:SK_TILE_W] = live ?
          (ring_ty0[vf_slot] | {{(SK_TILE_W - LOC_W) {1'b0}}, ly}) : {SK_TILE_W{1'b0}};
      assign vf_ring_tx[g*SK_TILE_W+:SK_TILE_W] = live ?
          (ring_tx0[vf_slot] | {{(SK_TILE_W - LOC_W) {1'b0}}, lx}) : {SK_TILE_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (~vf_valid_reg) begin
      vf_act_half_reg <= ring_act_seq[vf_slot][0];
      vf_v_half_reg   <= vf_seq_reg[0];
      vf_ntiles_reg   <= ring_ntiles[vf_slot];
      vf_reg_ty0_reg  <= ring_ty0[vf_slot];
      vf_reg_tx0_reg  <= ring_tx0[vf_slot];
      vf_tile_y_reg   <= vf_ring_ty;
      vf_tile_x_reg   <= vf_ring_tx;
      vf_cb0_reg      <= vf_next_cb0_reg;
      vf_ncb_reg      <= vf_pass_end ? vf_cb_left[3:0] : vf_chunk_ncb;
    end
  end

  assign vf_valid    = vf_valid_reg;
  assign vf_act_half = vf_act_half_reg;
  assign vf_v_half   = vf_v_half_reg;
  assign vf_ntiles   = vf_ntiles_reg;
  assign vf_reg_ty0  = vf_reg_ty0_reg;
  assign vf_reg_tx0  = vf_reg_tx0_reg;
  assign vf_tile_y   = vf_tile_y_reg;
  assign vf_tile_x   = vf_tile_x_reg;
  assign vf_cb0      = vf_cb0_reg;
  assign vf_ncb      = vf_ncb_reg;

  // =========================================================================
  // Drain and commit
  // =========================================================================
  reg dr_valid_reg;
  reg dr_busy_reg;
  reg [PTR_W-1:0] dr_ptr_reg;
  reg [RING_AW-1:0] dr_pass_reg;
  reg dr_half_reg;
  reg dr_par_half_reg;
  reg [3:0] dr_ntiles_reg;
  reg [SK_KB_W-1:0] dr_kb0_reg;
  reg [SK_NKB_W-1:0] dr_nkb_reg;
  reg [SK_CNT_W-1:0] dr_cnt_expect_reg;
  reg [PTR_W-1:0] wo_rd_ptr_reg;
  reg dr_fault_reg;
  reg dr_again_reg;
  reg [SK_DONE_BOUND_W-1:0] dr_age_reg;

  wire [RING_AW-1:0] dr_slot = dr_ptr_reg[RING_AW-1:0];
  wire [PTR_W-1:0] stg_used = dr_ptr_reg - wo_rd_ptr_reg;
  wire dr_accept = dr_valid_reg & dr_ready;
  wire dr_raise = (dr_ptr_reg != acc_done_ptr) & (dr_ptr_reg != vf_chk_ptr_reg) & (stg_used < 2) &
      ~dr_busy_reg;
  wire dr_raise_now = ~dr_valid_reg & go & dr_raise;

  // A drain command not taken, or taken and not answered, within the bound
  // has lost its answer. A waiting command is withdrawn and a running drain
  // ends. Either fails the pass in its drain stage. A done with no drain
  // running is dropped.
  wire dr_open = dr_valid_reg | dr_busy_reg;
  wire dr_lost = dr_open & ~dr_accept & ~dr_done &
      (dr_age_reg == SK_DONE_BOUND[SK_DONE_BOUND_W-1:0] - 1'b1);
  wire dr_end = (dr_busy_reg & dr_done) | (dr_busy_reg & dr_lost);

  // A pass commits at the end of its drain unless a stop has begun or a
  // failure has been charged to it in this attempt. A failure of the drain
  // stage alone repeats the drain from the held accumulator half; the pass
  // stays at the commit point and the passes behind it keep running. A
  // failed drain with no recovery starting is repeated too, so that a late
  // drain report (one that comes while the repeated command waits) can
  // never let the next pass's drain commit in its place.
  wire dr_failed = ring_charged[dr_pass_reg] | charge[dr_pass_reg] | dr_lost;
  wire commit_now = dr_busy_reg & dr_done & commit_en & ~dr_failed;
  wire dr_repeat = dr_end & (dr_fault_reg | drain_fault | dr_lost | (dr_failed & go));

  assign commit      = commit_now;

  assign dr_busy     = dr_busy_reg | dr_valid_reg;
  assign dr_running  = dr_busy_reg;
  assign dr_pass     = dr_pass_reg;
  assign act_rel_seq = act_rel_seq_reg;
  assign wt_rel_seq  = wt_rel_seq_reg;

  always @(posedge clk) begin
    if (rst | clear) begin
      dr_valid_reg    <= 1'b0;
      dr_busy_reg     <= 1'b0;
      dr_ptr_reg      <= {PTR_W{1'b0}};
      commit_ptr_reg  <= {PTR_W{1'b0}};
      act_rel_seq_reg <= {SEQ_W{1'b0}};
      wt_rel_seq_reg  <= {SEQ_W{1'b0}};
    end else if (rewind) begin
      dr_valid_reg <= 1'b0;
      dr_busy_reg  <= 1'b0;
      dr_ptr_reg   <= commit_ptr_reg;
    end else begin
      dr_valid_reg <= dr_valid_reg ? (~dr_ready & ~dr_lost) : dr_raise_now;
      if (dr_accept) begin
        dr_busy_reg <= 1'b1;
        dr_ptr_reg  <= dr_ptr_reg + 1'b1;
      end else if (dr_end) begin
        dr_busy_reg <= 1'b0;
        if (dr_repeat) dr_ptr_reg <= dr_ptr_reg - 1'b1;
      end
      if (commit_now) begin
        commit_ptr_reg <= commit_ptr_reg + 1'b1;
        if (ring_act_last[commit_slot]) act_rel_seq_reg <= act_rel_seq_reg + 1'b1;
        if (ring_wt_last[commit_slot]) wt_rel_seq_reg <= wt_rel_seq_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dr_accept) dr_pass_reg <= dr_slot;
  end

  // A drain-stage failure marks the drain. A repeat or a withdrawn command
  // starts a new attempt of the pass when its drain is raised again.
  always @(posedge clk) begin
    if (rst | clear | dr_accept) dr_fault_reg <= 1'b0;
    else if (dr_busy_reg & drain_fault) dr_fault_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst | clear | rewind) dr_again_reg <= 1'b0;
    else if (dr_repeat | (dr_valid_reg & dr_lost)) dr_again_reg <= 1'b1;
    else if (dr_raise_now) dr_again_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst | clear | rewind | ~dr_open | dr_accept | dr_done | dr_lost) begin
      dr_age_reg <= {SK_DONE_BOUND_W{1'b0}};
    end else begin
      dr_age_reg <= dr_age_reg + 1'b1;
    end
  end

  // Progress report, the V fill first when both are lost in one cycle
  assign lost_valid = vf_lost | dr_lost;
  assign lost_drain = ~vf_lost;
  assign lost_pass  = vf_lost ? vf_pass_reg : (dr_busy_reg ? dr_pass_reg : dr_slot);

  always @(posedge clk) begin
    if (~dr_valid_reg) begin
      dr_half_reg       <= dr_ptr_reg[0];
      dr_par_half_reg   <= ring_wt_seq[dr_slot][0];
      dr_ntiles_reg     <= ring_ntiles[dr_slot];
      dr_kb0_reg        <= ring_kb0[dr_slot];
      dr_nkb_reg        <= ring_nkb[dr_slot];
      dr_cnt_expect_reg <= (SPARSE != 0) ? {SK_CNT_W{1'b0}} : cfg_cb;
    end
  end

  assign dr_valid      = dr_valid_reg;
  assign dr_acc_half   = dr_half_reg;
  assign dr_stg_half   = dr_half_reg;
  assign dr_par_half   = dr_par_half_reg;
  assign dr_ntiles     = dr_ntiles_reg;
  assign dr_kb0        = dr_kb0_reg;
  assign dr_nkb        = dr_nkb_reg;
  assign dr_cnt_expect = dr_cnt_expect_reg;

  // =========================================================================
  // Write-out and retirement
  // =========================================================================
  reg                 wo_valid_reg;
  reg  [   PTR_W-1:0] wo_ptr_reg;
  reg                 wo_stg_half_reg;
  reg  [         3:0] wo_ntiles_reg;
  reg  [ TILES_W-1:0] wo_tile_y_reg;
  reg  [ TILES_W-1:0] wo_tile_x_reg;
  reg  [ SK_KB_W-1:0] wo_kb0_reg;
  reg  [SK_NKB_W-1:0] wo_nkb_reg;

  wire [ RING_AW-1:0] wo_slot = wo_ptr_reg[RING_AW-1:0];
  wire                wo_accept = wo_valid_reg & wo_ready;
  wire                wo_raise = (wo_ptr_reg != commit_ptr_reg);

  // A pass's staging reads end after its command is taken and before its
  // last write response. A read end or a retirement beyond the passes sent
  // is dropped and reported, because the write client ran without a
  // command.
  wire                wo_read_stray = wo_read_done & (wo_rd_ptr_reg == wo_ptr_reg);
  wire                wo_retire_stray = wo_retired & (retire_ptr_reg == wo_rd_ptr_reg);

  assign wo_pass  = wo_rd_ptr_reg[RING_AW-1:0];
  assign wo_stray = wo_read_stray | wo_retire_stray;

  always @(posedge clk) begin
    if (rst | clear) begin
      wo_valid_reg   <= 1'b0;
      wo_ptr_reg     <= {PTR_W{1'b0}};
      wo_rd_ptr_reg  <= {PTR_W{1'b0}};
      retire_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      wo_valid_reg <= wo_valid_reg ? (~wo_ready & ~flush_next) : (write_go & wo_raise);
      if (wo_accept) wo_ptr_reg <= wo_ptr_reg + 1'b1;
      if (wo_read_done & ~wo_read_stray) wo_rd_ptr_reg <= wo_rd_ptr_reg + 1'b1;
      if (wo_retired & ~wo_retire_stray) retire_ptr_reg <= retire_ptr_reg + 1'b1;
    end
  end

  wire [TILES_W-1:0] wo_ring_ty;
  wire [TILES_W-1:0] wo_ring_tx;

  generate
    for (g = 0; g < SK_SLOTS; g = g + 1) begin : g_wo_tile
      wire live = (g < ring_ntiles[wo_slot]);
      wire [LOC_W-1:0] ly = ring_ly[wo_slot][g*LOC_W+:LOC_W];
      wire [LOC_W-1:0] lx = ring_lx[wo_slot][g*LOC_W+:LOC_W];
      assign wo_ring_ty[g*SK_TILE_W+:SK_TILE_W] = live ?
          (ring_ty0[wo_slot] | {{(SK_TILE_W - LOC_W) {1'b0}}, ly}) : {SK_TILE_W{1'b0}};
      assign wo_ring_tx[g*SK_TILE_W+:SK_TILE_W] = live ?
          (ring_tx0[wo_slot] | {{(SK_TILE_W - LOC_W) {1'b0}}, lx}) : {SK_TILE_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (~wo_valid_reg) begin
      wo_stg_half_reg <= wo_ptr_reg[0];
      wo_ntiles_reg   <= ring_ntiles[wo_slot];
      wo_tile_y_reg   <= wo_ring_ty;
      wo_tile_x_reg   <= wo_ring_tx;
      wo_kb0_reg      <= ring_kb0[wo_slot];
      wo_nkb_reg      <= ring_nkb[wo_slot];
    end
  end

  assign wo_valid    = wo_valid_reg;
  assign wo_stg_half = wo_stg_half_reg;
  assign wo_ntiles   = wo_ntiles_reg;
  assign wo_tile_y   = wo_tile_y_reg;
  assign wo_tile_x   = wo_tile_x_reg;
  assign wo_kb0      = wo_kb0_reg;
  assign wo_nkb      = wo_nkb_reg;

  // =========================================================================
  // Failure counts
  // =========================================================================
  // A pass's count clears only when that pass commits or its record is
  // written for a new pass. Every report between a failure and the rewind
  // or the repeated drain belongs to the same attempt, so a pass is charged
  // once per attempt. A failure reported in the rewind cycle is counted but
  // leaves the pass uncharged, because no rerun is raised while recovering
  // and a pass left charged would later be skipped by the commit point.
  wire again = dr_raise_now & dr_again_reg;

  always @(posedge clk) begin
    if (rst) begin
      for (n = 0; n < RING_DEPTH; n = n + 1) begin
        ring_fails[n] <= 2'd0;
      end
      ring_charged <= {RING_DEPTH{1'b0}};
    end else begin
      for (n = 0; n < RING_DEPTH; n = n + 1) begin
        if ((push & (walk_slot == n[RING_AW-1:0])) |
            (commit_now & (commit_slot == n[RING_AW-1:0]))) begin
          ring_fails[n]   <= 2'd0;
          ring_charged[n] <= 1'b0;
        end else if (charge[n] & ~ring_charged[n]) begin
          if (ring_fails[n] != 2'd3) ring_fails[n] <= ring_fails[n] + 1'b1;
          ring_charged[n] <= ~rewind;
        end else if (rewind | (again & (dr_slot == n[RING_AW-1:0]))) begin
          ring_charged[n] <= 1'b0;
        end
      end
    end
  end

  generate
    for (g = 0; g < RING_DEPTH; g = g + 1) begin : g_limit
      assign fail_limit[g] = (ring_fails[g] == 2'd2) & ~ring_charged[g];
    end
  endgenerate

endmodule
