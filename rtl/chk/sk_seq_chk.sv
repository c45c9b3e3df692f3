// ---------------------------------------------------------------------------
// sk_seq_chk.sv : sequencer handshake and pass pipeline assertions
// ---------------------------------------------------------------------------
module sk_seq_chk #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    job_valid,
    job_ready,
    job_abort,
    done_valid,
    done_status,
    busy_pulse,
    unit_clear,
    af_valid,
    af_ready,
    af_half,
    af_iy0,
    af_ix0,
    af_rows,
    af_cols,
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
    bus_wait,
    bus_err_valid,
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
    wt_rd_en,
    wt_rd_row,
    wx_valid,
    wx_row,
    vb_rd_en,
    vb_rd_half,
    vb_rd_addr,
    cl_in_valid,
    cl_in_slot,
    cl_in_first,
    cl_in_swap,
    cl_in_last,
    cl_in_acc_half,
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
    xf_err_valid,
    cl_err_valid,
    out_err_valid,
    lost_valid,
    seq_lost_valid,
    chunk_lost,
    load_lost,
    sd_valid,
    sd_ready,
    sd_first,
    sd_again,
    sd_kb0,
    sd_nkb,
    sd_done,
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
    lost_drain,
    commit,
    recovering,
    rewind,
    refetch
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TILES_W = SK_SLOTS * SK_TILE_W;
  localparam integer LOG_PASSES = 32;  // passes remembered for order checks
  localparam integer CNT_W = 32;

  // Rewinds between two commits: each is charged to one of at most three
  // uncommitted passes (drain, accumulate, V fill), and each pass to two
  localparam integer REWIND_MAX = 6;

  input logic clk;
  input logic rst;
  input logic job_valid;
  input logic job_ready;
  input logic job_abort;
  input logic done_valid;
  input logic [7:0] done_status;
  input logic busy_pulse;
  input logic af_valid;
  input logic af_ready;
  input logic af_half;
  input logic [SK_COORD_W-1:0] af_iy0;
  input logic [SK_COORD_W-1:0] af_ix0;
  input logic [SK_PATCH_W-1:0] af_rows;
  input logic [SK_PATCH_W-1:0] af_cols;
  input logic af_done;
  input logic wf_valid;
  input logic wf_ready;
  input logic wf_half;
  input logic [SK_KB_W-1:0] wf_kb0;
  input logic [SK_NKB_W-1:0] wf_nkb;
  input logic [SK_CB_W-1:0] wf_cb0;
  input logic [SK_NCB_W-1:0] wf_ncb;
  input logic wf_rows;
  input logic wf_par;
  input logic wf_done;
  input logic wo_valid;
  input logic wo_ready;
  input logic wo_stg_half;
  input logic [3:0] wo_ntiles;
  input logic [TILES_W-1:0] wo_tile_y;
  input logic [TILES_W-1:0] wo_tile_x;
  input logic [SK_KB_W-1:0] wo_kb0;
  input logic [SK_NKB_W-1:0] wo_nkb;
  input logic wo_read_done;
  input logic wo_retired;
  input logic dma_stop;
  input logic bus_wait;
  input logic bus_err_valid;
  input logic unit_clear;
  input logic vf_valid;
  input logic vf_ready;
  input logic vf_act_half;
  input logic vf_v_half;
  input logic [3:0] vf_ntiles;
  input logic [SK_TILE_W-1:0] vf_reg_ty0;
  input logic [SK_TILE_W-1:0] vf_reg_tx0;
  input logic [TILES_W-1:0] vf_tile_y;
  input logic [TILES_W-1:0] vf_tile_x;
  input logic [SK_CB_W-1:0] vf_cb0;
  input logic [3:0] vf_ncb;
  input logic vf_done;
  input logic wt_rd_en;
  input logic [2:0] wt_rd_row;
  input logic wx_valid;
  input logic [2:0] wx_row;
  input logic vb_rd_en;
  input logic vb_rd_half;
  input logic [SK_VB_AW-1:0] vb_rd_addr;
  input logic cl_in_valid;
  input logic [SK_SLOT_W-1:0] cl_in_slot;
  input logic cl_in_first;
  input logic cl_in_swap;
  input logic cl_in_last;
  input logic cl_in_acc_half;
  input logic dr_valid;
  input logic dr_ready;
  input logic dr_acc_half;
  input logic dr_stg_half;
  input logic dr_par_half;
  input logic [3:0] dr_ntiles;
  input logic [SK_KB_W-1:0] dr_kb0;
  input logic [SK_NKB_W-1:0] dr_nkb;
  input logic [SK_CNT_W-1:0] dr_cnt_expect;
  input logic dr_done;
  input logic sp_err_valid;
  input logic xf_err_valid;
  input logic cl_err_valid;
  input logic out_err_valid;
  input logic commit;
  input logic recovering;
  input logic rewind;
  input logic refetch;
  input logic lost_valid;
  input logic seq_lost_valid;
  input logic chunk_lost;
  input logic load_lost;
  input logic sd_valid;
  input logic sd_ready;
  input logic sd_first;
  input logic sd_again;
  input logic [SK_KB_W-1:0] sd_kb0;
  input logic [SK_NKB_W-1:0] sd_nkb;
  input logic sd_done;
  input logic sw_valid;
  input logic sw_ready;
  input logic sw_first;
  input logic sw_last;
  input logic [SK_CHUNK_W-1:0] sw_chunk;
  input logic [2:0] sw_ntiles;
  input logic sw_v_half;
  input logic sw_acc_half;
  input logic [SK_PASS_W-1:0] sw_pass;
  input logic sw_tag;
  input logic sw_done;
  input logic sw_done_tag;
  input logic lost_drain;

  // =========================================================================
  // Reference state
  // =========================================================================
  wire job_hs = job_valid && job_ready;
  wire af_hs = af_valid && af_ready;
  wire wf_hs = wf_valid && wf_ready;
  wire vf_hs = vf_valid && vf_ready;
  wire dr_hs = dr_valid && dr_ready;
  wire wo_hs = wo_valid && wo_ready;
  wire fault_seen = sp_err_valid || xf_err_valid || cl_err_valid || out_err_valid || seq_lost_valid;

  logic job_active;
  logic stopped;
  logic [CNT_W-1:0] af_count;
  logic [CNT_W-1:0] wf_count;
  logic [CNT_W-1:0] kg_count;
  logic [CNT_W-1:0] st_count;
  logic [CNT_W-1:0] af_fill_count;
  logic [CNT_W-1:0] rewinds;
  logic [CNT_W-1:0] faults;
  logic [CNT_W-1:0] vf_pass_count;
  logic [CNT_W-1:0] dr_count;
  logic [CNT_W-1:0] commit_count;
  logic [CNT_W-1:0] wo_count;
  logic [CNT_W-1:0] read_count;
  logic [CNT_W-1:0] retire_count;
  logic [1:0] vf_open;
  logic [1:0] acc_held;
  logic dr_busy;
  logic dr_half;
  logic [CNT_W-1:0] af_done_count;
  logic [CNT_W-1:0] wf_done_count;

  // The sequencer's commit pulse; the properties below bound when it may
  // come

  // Drain and V fill fields of every pass, for the write-out compare
  logic [3:0] pass_ntiles[LOG_PASSES];
  logic [SK_KB_W-1:0] pass_kb0[LOG_PASSES];
  logic [SK_NKB_W-1:0] pass_nkb[LOG_PASSES];
  logic pass_stg_half[LOG_PASSES];
  logic [TILES_W-1:0] pass_tile_y[LOG_PASSES];
  logic [TILES_W-1:0] pass_tile_x[LOG_PASSES];

  always_ff @(posedge clk) begin
    if (rst) begin
      job_active    <= 1'b0;
      stopped       <= 1'b0;
      af_count      <= '0;
      wf_count      <= '0;
      kg_count      <= '0;
      st_count      <= '0;
      af_fill_count <= '0;
      rewinds       <= '0;
      faults        <= '0;
      vf_pass_count <= '0;
      dr_count      <= '0;
      commit_count  <= '0;
      wo_count      <= '0;
      read_count    <= '0;
      retire_count  <= '0;
      af_done_count <= '0;
      wf_done_count <= '0;
      vf_open       <= 2'd0;
      acc_held      <= 2'b00;
      dr_busy       <= 1'b0;
      dr_half       <= 1'b0;
    end else if (job_hs) begin
      job_active    <= 1'b1;
      stopped       <= 1'b0;
      af_count      <= '0;
      wf_count      <= '0;
      kg_count      <= '0;
      st_count      <= '0;
      af_fill_count <= '0;
      rewinds       <= '0;
      faults        <= '0;
      vf_pass_count <= '0;
      dr_count      <= '0;
      commit_count  <= '0;
      wo_count      <= '0;
      read_count    <= '0;
      retire_count  <= '0;
      af_done_count <= '0;
      wf_done_count <= '0;
      vf_open       <= 2'd0;
      acc_held      <= 2'b00;
    end else begin
      if (done_valid) job_active <= 1'b0;
      if (job_active && dma_stop) stopped <= 1'b1;
      if (job_active && fault_seen) faults <= faults + 1;
      if (af_hs) af_count <= af_count + 1;
      if (wf_hs) wf_count <= wf_count + 1;
      if (wf_hs && !refetch && wf_par) kg_count <= kg_count + 1;
      if (wf_hs && !refetch && !wf_par) st_count <= st_count + 1;
      if (af_hs && !refetch) af_fill_count <= af_fill_count + 1;
      if (commit) rewinds <= '0;
      else if (rewind) rewinds <= rewinds + 1;
      if (af_done) af_done_count <= af_done_count + 1;
      if (wf_done) wf_done_count <= wf_done_count + 1;
      if (commit) commit_count <= commit_count + 1;
      if (wo_hs) wo_count <= wo_count + 1;
      if (wo_read_done) read_count <= read_count + 1;
      if (wo_retired) retire_count <= retire_count + 1;

      // A fill or drain whose answer is lost ends at the progress bound. A
      // done with no fill open is dropped, as the sequencer drops it.
      vf_open <= vf_open + 2'(vf_hs) -
          2'((vf_done && vf_open != 2'd0) || (lost_valid && !lost_drain));
      if (vf_hs && vf_cb0 == '0) vf_pass_count <= vf_pass_count + 1;

      // Every drain is of the commit point; a repeated drain keeps it there
      if (dr_hs) begin
        dr_busy  <= 1'b1;
        dr_half  <= dr_acc_half;
        dr_count <= commit_count + 1;
      end else if (dr_done || (lost_valid && lost_drain)) begin
        dr_busy <= 1'b0;
      end

      if (cl_in_valid && cl_in_last) acc_held[cl_in_acc_half] <= 1'b1;
      if (commit) acc_held[dr_half] <= 1'b0;

      // A rewind drops every uncommitted pass with its V and accumulator
      // halves and runs again from the commit point
      if (rewind) begin
        st_count      <= '0;
        vf_pass_count <= commit_count;
        dr_count      <= commit_count;
        acc_held      <= 2'b00;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vf_hs && vf_cb0 == '0) begin
      pass_tile_y[vf_pass_count%LOG_PASSES] <= vf_tile_y;
      pass_tile_x[vf_pass_count%LOG_PASSES] <= vf_tile_x;
    end
    if (dr_hs) begin
      pass_ntiles[commit_count%LOG_PASSES]   <= dr_ntiles;
      pass_kb0[commit_count%LOG_PASSES]      <= dr_kb0;
      pass_nkb[commit_count%LOG_PASSES]      <= dr_nkb;
      pass_stg_half[commit_count%LOG_PASSES] <= dr_stg_half;
    end
  end

  // Cycles a drain command has waited, for the progress bound
  logic [CNT_W-1:0] dr_wait;

  always_ff @(posedge clk) begin
    if (rst || !dr_valid || dr_ready) dr_wait <= '0;
    else dr_wait <= dr_wait + 1;
  end

  // =========================================================================
  // Job handshake
  // =========================================================================
  a_job_ready_idle :
  assert property (@(posedge clk) disable iff (rst) job_ready |-> !job_active && !dma_stop);

  a_done_in_job :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> job_active);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) done_valid |=> !done_valid);

  // =========================================================================
  // Command handshakes
  // =========================================================================
  // Fill commands are withdrawn when a stop or a recovery begins; the other
  // commands wait to be taken, except a write-out at a timeout.
  a_af_hold :
  assert property (@(posedge clk) disable iff (rst)
    af_valid && !af_ready |=> af_valid || dma_stop || recovering);

  a_af_stable :
  assert property (@(posedge clk) disable iff (rst) af_valid && !af_ready |=> !af_valid || $stable(
      {af_half, af_iy0, af_ix0, af_rows, af_cols}
  ));

  a_wf_hold :
  assert property (@(posedge clk) disable iff (rst)
    wf_valid && !wf_ready |=> wf_valid || dma_stop || recovering);

  a_wf_stable :
  assert property (@(posedge clk) disable iff (rst) wf_valid && !wf_ready |=> !wf_valid || $stable(
      {wf_half, wf_kb0, wf_nkb, wf_cb0, wf_ncb, wf_rows, wf_par}
  ));

  a_vf_hold :
  assert property (@(posedge clk) disable iff (rst) vf_valid && !vf_ready |=> vf_valid && $stable(
      {vf_act_half, vf_v_half, vf_ntiles, vf_reg_ty0, vf_reg_tx0, vf_tile_y, vf_tile_x, vf_cb0, vf_ncb}
  ));

  // A drain command is withdrawn only when it has waited out the progress
  // bound
  a_dr_hold :
  assert property (@(posedge clk) disable iff (rst)
    dr_valid && !dr_ready && dr_wait < SK_DONE_BOUND - 1 |=> dr_valid && $stable(
      {dr_acc_half, dr_stg_half, dr_par_half, dr_ntiles, dr_kb0, dr_nkb, dr_cnt_expect}
  ));

  a_wo_hold :
  assert property (@(posedge clk) disable iff (rst) wo_valid && !wo_ready |=> (wo_valid && $stable(
      {wo_stg_half, wo_ntiles, wo_tile_y, wo_tile_x, wo_kb0, wo_nkb}
  )) || (done_valid && done_status == SK_RES_TIMEOUT));

  // Fills of the walk alternate halves; a refetch rewrites a held half
  a_af_alternate :
  assert property (@(posedge clk) disable iff (rst) af_hs && !refetch |-> af_half == af_fill_count[0]);

  // K-group fills and streamed row fills each alternate their own halves,
  // and a rewind restarts the row stream; a refetch rewrites a held half
  a_wf_alternate :
  assert property (@(posedge clk) disable iff (rst)
    wf_hs && !refetch |-> wf_half == (wf_par ? kg_count[0] : st_count[0]));

  a_wf_kind :
  assert property (@(posedge clk) disable iff (rst)
    wf_valid |-> (wf_rows || wf_par) && (wf_par || wf_nkb == 1) &&
      (!wf_rows || (wf_ncb != '0 && wf_ncb <= SK_CB_HALF)));

  a_af_done :
  assert property (@(posedge clk) disable iff (rst) af_done |-> af_done_count < af_count);

  a_wf_done :
  assert property (@(posedge clk) disable iff (rst) wf_done |-> wf_done_count < wf_count);

  // A V fill can be taken while the one before it ends its checks
  a_vf_two :
  assert property (@(posedge clk) disable iff (rst) vf_hs |-> vf_open < 2'd2);

  a_vf_done :
  assert property (@(posedge clk) disable iff (rst) vf_done |-> vf_open != 2'd0);

  a_dr_one :
  assert property (@(posedge clk) disable iff (rst) dr_hs |-> !dr_busy);

  // =========================================================================
  // Stop
  // =========================================================================
  // =========================================================================
  // Commit, rewind and the retry bound
  // =========================================================================
  a_commit_drain :
  assert property (@(posedge clk) disable iff (rst) commit |-> dr_done && !dma_stop);

  a_rewind_quiet :
  assert property (@(posedge clk) disable iff (rst)
    rewind |-> vf_open == 2'd0 && !dr_busy && !vf_valid && !dr_valid && !cl_in_valid && !refetch);

  a_rewind_cause :
  assert property (@(posedge clk) disable iff (rst) rewind |-> faults != 0);

  a_rewind_bound :
  assert property (@(posedge clk) disable iff (rst) rewinds <= REWIND_MAX);

  a_stop_no_new :
  assert property (@(posedge clk) disable iff (rst) dma_stop |-> !af_valid && !wf_valid && !$rose(
      vf_valid
  ) && !$rose(
      dr_valid
  ) && !wt_rd_en);

  // =========================================================================
  // Pass pipeline
  // =========================================================================
  // The order of V fills and reads on each half is checked word by word in
  // the scratchpad checker.

  // No accumulate into a half whose pass has not committed
  a_acc_committed :
  assert property (@(posedge clk) disable iff (rst) cl_in_valid |-> !acc_held[cl_in_acc_half]);

  a_dr_halves :
  assert property (@(posedge clk) disable iff (rst) dr_valid |-> dr_acc_half == dr_stg_half);

  // Write-out in pass order, of committed passes, with each pass's own fields
  a_wo_committed :
  assert property (@(posedge clk) disable iff (rst) wo_valid |-> wo_count < commit_count);

  a_wo_order :
  assert property (@(posedge clk) disable iff (rst)
    wo_valid |->
      wo_ntiles == pass_ntiles[wo_count%LOG_PASSES] &&
      wo_kb0 == pass_kb0[wo_count%LOG_PASSES] &&
      wo_nkb == pass_nkb[wo_count%LOG_PASSES] &&
      wo_stg_half == pass_stg_half[wo_count%LOG_PASSES] &&
      wo_tile_y == pass_tile_y[wo_count%LOG_PASSES] &&
      wo_tile_x == pass_tile_x[wo_count%LOG_PASSES]);

  a_wo_read_done :
  assert property (@(posedge clk) disable iff (rst) wo_read_done |-> read_count < wo_count);

  a_wo_retired :
  assert property (@(posedge clk) disable iff (rst) wo_retired |-> retire_count < read_count);

  // Every pass retired before the job ends; every pass committed for OK
  a_done_retired :
  assert property (@(posedge clk) disable iff (rst)
    done_valid && done_status != SK_RES_TIMEOUT |->
      retire_count == wo_count && wo_count == commit_count);

  // A job ends, other than by a timeout, with no transaction on the bus
  a_done_bus_quiet :
  assert property (@(posedge clk) disable iff (rst)
    done_valid && done_status != SK_RES_TIMEOUT |-> !$past(bus_wait));

  a_done_ok :
  assert property (@(posedge clk) disable iff (rst)
    done_valid && done_status == SK_RES_OK |->
      commit_count == dr_count && dr_count == vf_pass_count && !stopped &&
      af_done_count == af_count && wf_done_count == wf_count);

  // =========================================================================
  // Accumulate issue timing
  // =========================================================================
  a_wx_after_rd :
  assert property (@(posedge clk) disable iff (rst)
    wt_rd_en |-> ##SK_SPAD_RD_LAT wx_valid && wx_row == $past(
      wt_rd_row, SK_SPAD_RD_LAT
  ));

  a_wx_cause :
  assert property (@(posedge clk) disable iff (rst) wx_valid |-> $past(wt_rd_en, SK_SPAD_RD_LAT));

  a_cl_after_vb :
  assert property (@(posedge clk) disable iff (rst)
    vb_rd_en |-> ##SK_SPAD_RD_LAT cl_in_valid &&
      cl_in_slot == $past(
      vb_rd_addr[SK_SLOT_W-1:0], SK_SPAD_RD_LAT
  ));

  a_cl_cause :
  assert property (@(posedge clk) disable iff (rst) cl_in_valid |-> $past(
      vb_rd_en, SK_SPAD_RD_LAT
  ));

  // Row r of block n + 1 meets slot r of block n at the cluster input
  a_row_meets_slot :
  assert property (@(posedge clk) disable iff (rst)
    wx_valid |-> ##SK_WX_LAT (!cl_in_valid || cl_in_slot == $past(
      wx_row, SK_WX_LAT
  )));

  a_swap_slot :
  assert property (@(posedge clk) disable iff (rst) cl_in_swap |-> cl_in_valid && cl_in_slot == '0);

  a_tags_valid :
  assert property (@(posedge clk) disable iff (rst) cl_in_first || cl_in_last |-> cl_in_valid);

  a_busy_pulse :
  assert property (@(posedge clk) disable iff (rst) SPARSE != 0 || busy_pulse == cl_in_valid);

  // =========================================================================
  // Sparse build: decoder loads and chunk commands
  // =========================================================================
  wire sd_hs = sd_valid && sd_ready;
  wire sw_hs = sw_valid && sw_ready;
  logic sd_open;
  logic [1:0] sw_open;
  logic [1:0] sw_tags;
  logic sw_held;
  logic sw_last_tag;
  logic sw_taken;
  logic [SK_DONE_BOUND_W-1:0] sw_age;

  // Tags of the open commands, oldest in bit 0. A done with the oldest tag
  // ends it, and a done with the younger tag ends both, the older lost. A
  // done with neither tag leaves the one open command held, and a held
  // command is ended by its next done. The bound, SK_DONE_BOUND cycles with
  // no done from the oldest, ends every open command.
  wire sw_done_open = sw_done && sw_open != 2'd0;
  wire sw_wrong = sw_done_open && !sw_held && sw_done_tag != sw_tags[0];
  wire sw_bound = sw_open != 2'd0 && !sw_done && sw_age == SK_DONE_BOUND_W'(SK_DONE_BOUND - 1);

  always_ff @(posedge clk) begin
    if (rst || job_hs) begin
      sd_open <= 1'b0;
    end else begin
      if (sd_hs) sd_open <= 1'b1;
      else if (sd_done || load_lost || dma_stop) sd_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    logic [1:0] left;
    if (sw_wrong) left = (sw_open == 2'd1) ? 2'd1 : 2'd0;
    else if (sw_done_open) left = sw_open - 2'd1;
    else if (sw_bound) left = 2'd0;
    else left = sw_open;
    if (rst) begin
      sw_open  <= 2'd0;
      sw_held  <= 1'b0;
      sw_taken <= 1'b0;
      sw_age   <= '0;
    end else if (rewind || job_hs) begin
      sw_open <= 2'd0;
      sw_held <= 1'b0;
      sw_age  <= '0;
    end else begin
      if (sw_wrong && sw_open == 2'd1) sw_held <= 1'b1;
      else if (left == 2'd0) sw_held <= 1'b0;
      if (left == 2'd1 && sw_open == 2'd2) sw_tags[0] <= sw_tags[1];
      if (sw_hs) begin
        if (left == 2'd0) sw_tags[0] <= sw_tag;
        else sw_tags[1] <= sw_tag;
        sw_taken <= 1'b1;
        sw_last_tag <= sw_tag;
      end
      sw_open <= left + 2'(sw_hs);
      if (sw_open == 2'd0 || sw_wrong || sw_bound || left != sw_open) sw_age <= '0;
      else if (!sw_bound) sw_age <= sw_age + 1'b1;
    end
  end

  // A load is withdrawn when a stop or a recovery begins, a chunk command
  // waits to be taken
  a_sd_hold :
  assert property (@(posedge clk) disable iff (rst)
    sd_valid && !sd_ready |=> sd_valid || dma_stop || recovering || load_lost);

  a_sd_stable :
  assert property (@(posedge clk) disable iff (rst) sd_valid && !sd_ready |=> !sd_valid || $stable(
      {sd_first, sd_again, sd_kb0, sd_nkb}
  ));

  a_sw_hold :
  assert property (@(posedge clk) disable iff (rst) sw_valid && !sw_ready |=> sw_valid && $stable(
      {sw_first, sw_last, sw_chunk, sw_ntiles, sw_v_half, sw_acc_half, sw_pass, sw_tag}
  ));

  a_sd_one :
  assert property (@(posedge clk) disable iff (rst) sd_hs |-> !sd_open);

  // A reload rewrites the banks and lists that the k-group's passes read,
  // so no rewind and no chunk command comes until the decoder has ended it
  // or is idle again
  logic reload_open;

  always_ff @(posedge clk) begin
    if (rst || job_hs) reload_open <= 1'b0;
    else if (sd_hs && sd_again) reload_open <= 1'b1;
    else if (sd_done || sd_ready || dma_stop) reload_open <= 1'b0;
  end

  a_reload_quiet :
  assert property (@(posedge clk) disable iff (rst) reload_open |-> !rewind && !sw_hs);

  // One command runs and one waits behind it
  a_sw_two :
  assert property (@(posedge clk) disable iff (rst) sw_hs |-> sw_open != 2'd2);

  // Commands taken one after the other never share a tag, so the done of
  // one can never answer the other
  a_sw_tag_toggle :
  assert property (@(posedge clk) disable iff (rst) sw_hs && sw_taken |-> sw_tag != sw_last_tag);

  // A done that is not the oldest command's reports the loss at once,
  // unless another progress report holds the log in that cycle
  a_sw_wrong_lost :
  assert property (@(posedge clk) disable iff (rst) sw_wrong |-> chunk_lost || lost_valid);

  a_sw_bound_lost :
  assert property (@(posedge clk) disable iff (rst) sw_bound |-> chunk_lost || lost_valid);

  a_sw_fields :
  assert property (@(posedge clk) disable iff (rst)
    sw_valid |-> sw_ntiles != 3'd0 && sw_ntiles <= SK_SP_SLOTS[2:0] && sw_acc_half == sw_pass[0] &&
      (!sw_first || sw_chunk == '0));

  a_sparse_quiet :
  assert property (@(posedge clk) disable iff (rst) rewind |-> !sw_valid && sw_open == 2'd0);

  a_sparse_stop :
  assert property (@(posedge clk) disable iff (rst) dma_stop |-> !sd_valid && !$rose(sw_valid));

  // Units are cleared only while no command can be raised or taken
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (rst)
    unit_clear |-> !af_valid && !wf_valid && !vf_valid && !dr_valid && !wo_valid);

  a_dense_quiet :
  assert property (@(posedge clk) disable iff (rst) SPARSE != 0 || (!sd_valid && !sw_valid));

endmodule

bind sk_seq sk_seq_chk #(
    .SPARSE(SPARSE)
) u_seq_chk (
    .clk           (clk),
    .rst           (rst),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_abort     (job_abort),
    .done_valid    (done_valid),
    .done_status   (done_status),
    .busy_pulse    (busy_pulse),
    .unit_clear    (unit_clear),
    .af_valid      (af_valid),
    .af_ready      (af_ready),
    .af_half       (af_half),
    .af_iy0        (af_iy0),
    .af_ix0        (af_ix0),
    .af_rows       (af_rows),
    .af_cols       (af_cols),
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
    .wf_done       (wf_done),
    .wo_valid      (wo_valid),
    .wo_ready      (wo_ready),
    .wo_stg_half   (wo_stg_half),
    .wo_ntiles     (wo_ntiles),
    .wo_tile_y     (wo_tile_y),
    .wo_tile_x     (wo_tile_x),
    .wo_kb0        (wo_kb0),
    .wo_nkb        (wo_nkb),
    .wo_read_done  (wo_read_done),
    .wo_retired    (wo_retired),
    .dma_stop      (dma_stop),
    .bus_wait      (bus_wait),
    .bus_err_valid (bus_err_valid),
    .vf_valid      (vf_valid),
    .vf_ready      (vf_ready),
    .vf_act_half   (vf_act_half),
    .vf_v_half     (vf_v_half),
    .vf_ntiles     (vf_ntiles),
    .vf_reg_ty0    (vf_reg_ty0),
    .vf_reg_tx0    (vf_reg_tx0),
    .vf_tile_y     (vf_tile_y),
    .vf_tile_x     (vf_tile_x),
    .vf_cb0        (vf_cb0),
    .vf_ncb        (vf_ncb),
    .vf_done       (vf_done),
    .wt_rd_en      (wt_rd_en),
    .wt_rd_row     (wt_rd_row[2:0]),
    .wx_valid      (wx_valid),
    .wx_row        (wx_row),
    .vb_rd_en      (vb_rd_en),
    .vb_rd_half    (vb_rd_half),
    .vb_rd_addr    (vb_rd_addr),
    .cl_in_valid   (cl_in_valid),
    .cl_in_slot    (cl_in_slot),
    .cl_in_first   (cl_in_first),
    .cl_in_swap    (cl_in_swap),
    .cl_in_last    (cl_in_last),
    .cl_in_acc_half(cl_in_acc_half),
    .dr_valid      (dr_valid),
    .dr_ready      (dr_ready),
    .dr_acc_half   (dr_acc_half),
    .dr_stg_half   (dr_stg_half),
    .dr_par_half   (dr_par_half),
    .dr_ntiles     (dr_ntiles),
    .dr_kb0        (dr_kb0),
    .dr_nkb        (dr_nkb),
    .dr_cnt_expect (dr_cnt_expect),
    .dr_done       (dr_done),
    .sp_err_valid  (sp_err_valid),
    .xf_err_valid  (xf_err_valid),
    .cl_err_valid  (cl_err_valid),
    .out_err_valid (out_err_valid),
    .lost_valid    (lost_valid),
    .seq_lost_valid(seq_lost_valid),
    .chunk_lost    (chunk_lost),
    .load_lost     (load_lost),
    .sd_valid      (sd_valid),
    .sd_ready      (sd_ready),
    .sd_first      (sd_first),
    .sd_again      (sd_again),
    .sd_kb0        (sd_kb0),
    .sd_nkb        (sd_nkb),
    .sd_done       (sd_done),
    .sw_valid      (sw_valid),
    .sw_ready      (sw_ready),
    .sw_first      (sw_first),
    .sw_last       (sw_last),
    .sw_chunk      (sw_chunk),
    .sw_ntiles     (sw_ntiles),
    .sw_v_half     (sw_v_half),
    .sw_acc_half   (sw_acc_half),
    .sw_pass       (sw_pass),
    .sw_tag        (sw_tag),
    .sw_done       (sw_done),
    .sw_done_tag   (sw_done_tag),
    .lost_drain    (lost_drain),
    .commit        (pass_commit),
    .recovering    (recovering),
    .rewind        (rewind),
    .refetch       (refetch)
);
