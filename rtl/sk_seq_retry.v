// ---------------------------------------------------------------------------
// sk_seq_retry.v : pass rewind and refetch in place
// ---------------------------------------------------------------------------
module sk_seq_retry (
    clk,
    rst,
    clear,
    recover,
    halt,
    cfg_pad,
    cfg_conv1,
    stream,
    units_quiet,
    req_act,
    req_wt,
    req_par,
    req_load,
    req_block,
    req_pass,
    req_slot,
    ref_ptr,
    ref_ty0,
    ref_tx0,
    ref_ly,
    ref_lx,
    ref_act_half,
    ref_wt_half,
    ref_kb0,
    ref_nkb,
    rewind,
    refetch,
    fill_af_valid,
    fill_af_ready,
    fill_af_half,
    fill_af_iy0,
    fill_af_ix0,
    fill_af_rows,
    fill_af_cols,
    fill_af_done,
    fill_wf_valid,
    fill_wf_ready,
    fill_wf_half,
    fill_wf_kb0,
    fill_wf_nkb,
    fill_wf_cb0,
    fill_wf_ncb,
    fill_wf_rows,
    fill_wf_par,
    fill_wf_done,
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
    load_lost,
    sd_own,
    sd_again_valid,
    sd_ready,
    sd_done,
    load_stuck,
    stray_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = SK_PASS_W;
  localparam integer LOC_W = 3;
  localparam integer BLOCK_W = SK_WT_AW - 3;  // weight block of a store half

  localparam [3:0] R_IDLE = 4'd0;
  localparam [3:0] R_WAIT = 4'd1;
  localparam [3:0] R_ACT_CMD = 4'd2;
  localparam [3:0] R_ACT_FILL = 4'd3;
  localparam [3:0] R_WT_CMD = 4'd4;
  localparam [3:0] R_WT_FILL = 4'd5;
  localparam [3:0] R_REWIND = 4'd6;
  localparam [3:0] R_SD_CMD = 4'd7;
  localparam [3:0] R_SD_LOAD = 4'd8;

  // An activation refetch covers one tile's 4 x 4 input patch
  localparam [SK_PATCH_W-1:0] PATCH = 6'd4;

  input wire clk;
  input wire rst;
  input wire clear;
  input wire recover;
  input wire halt;
  input wire cfg_pad;
  input wire cfg_conv1;
  input wire stream;
  input wire units_quiet;
  input wire req_act;
  input wire req_wt;
  input wire req_par;
  input wire req_load;
  input wire [BLOCK_W-1:0] req_block;
  input wire [RING_AW-1:0] req_pass;
  input wire [SK_SLOT_W-1:0] req_slot;
  output wire [RING_AW-1:0] ref_ptr;
  input wire [SK_TILE_W-1:0] ref_ty0;
  input wire [SK_TILE_W-1:0] ref_tx0;
  input wire [SK_SLOTS*LOC_W-1:0] ref_ly;
  input wire [SK_SLOTS*LOC_W-1:0] ref_lx;
  input wire ref_act_half;
  input wire ref_wt_half;
  input wire [SK_KB_W-1:0] ref_kb0;
  input wire [SK_NKB_W-1:0] ref_nkb;
  output wire rewind;
  output wire refetch;
  input wire fill_af_valid;
  output wire fill_af_ready;
  input wire fill_af_half;
  input wire [SK_COORD_W-1:0] fill_af_iy0;
  input wire [SK_COORD_W-1:0] fill_af_ix0;
  input wire [SK_PATCH_W-1:0] fill_af_rows;
  input wire [SK_PATCH_W-1:0] fill_af_cols;
  output wire fill_af_done;
  input wire fill_wf_valid;
  output wire fill_wf_ready;
  input wire fill_wf_half;
  input wire [SK_KB_W-1:0] fill_wf_kb0;
  input wire [SK_NKB_W-1:0] fill_wf_nkb;
  input wire [SK_CB_W-1:0] fill_wf_cb0;
  input wire [SK_NCB_W-1:0] fill_wf_ncb;
  input wire fill_wf_rows;
  input wire fill_wf_par;
  output wire fill_wf_done;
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
  input wire load_lost;
  output wire sd_own;
  output wire sd_again_valid;
  input wire sd_ready;
  input wire sd_done;
  output wire load_stuck;
  output wire stray_done;

  // =========================================================================
  // Refetch requests of the current attempt
  // =========================================================================
  // The first request of each kind is kept, a weight block and a k-group's
  // parameters being one kind. A second bad word found in the same attempt
  // fails the rerun and is refetched in the next attempt. Streamed weight
  // rows are not refetched here, because the rerun streams every chunk of
  // its pass again.
  reg                  act_pend_reg;
  reg  [  RING_AW-1:0] act_pass_reg;
  reg  [SK_SLOT_W-1:0] act_slot_reg;
  reg                  wt_pend_reg;
  reg  [  RING_AW-1:0] wt_pass_reg;
  reg                  wt_rows_reg;
  reg  [  BLOCK_W-1:0] wt_block_reg;

  reg                  load_pend_reg;

  wire                 wt_req = (req_wt & ~stream) | req_par;

  reg  [          3:0] state_reg;

  wire                 abandon = rst | clear | halt;

  always @(posedge clk) begin
    if (abandon | (state_reg == R_REWIND)) begin
      act_pend_reg  <= 1'b0;
      wt_pend_reg   <= 1'b0;
      load_pend_reg <= 1'b0;
    end else begin
      if (req_act & ~act_pend_reg) act_pend_reg <= 1'b1;
      if (wt_req & ~wt_pend_reg) wt_pend_reg <= 1'b1;
      if (req_load) load_pend_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (req_act & ~act_pend_reg) begin
      act_pass_reg <= req_pass;
      act_slot_reg <= req_slot;
    end
    if (wt_req & ~wt_pend_reg) begin
      wt_pass_reg  <= req_pass;
      wt_rows_reg  <= ~req_par;
      wt_block_reg <= req_block;
    end
  end

  // =========================================================================
  // Fill commands of the fill walk in flight
  // =========================================================================
  reg  fill_af_busy_reg;
  reg  fill_wf_busy_reg;

  wire own_af = (state_reg == R_ACT_CMD) | (state_reg == R_ACT_FILL);
  wire own_wf = (state_reg == R_WT_CMD) | (state_reg == R_WT_FILL);

  always @(posedge clk) begin
    if (abandon) begin
      fill_af_busy_reg <= 1'b0;
      fill_wf_busy_reg <= 1'b0;
    end else begin
      if (fill_af_valid & af_ready & ~own_af) fill_af_busy_reg <= 1'b1;
      else if (af_done & ~own_af) fill_af_busy_reg <= 1'b0;
      if (fill_wf_valid & wf_ready & ~own_wf) fill_wf_busy_reg <= 1'b1;
      else if (wf_done & ~own_wf) fill_wf_busy_reg <= 1'b0;
    end
  end

  // A done while no command of the port is in flight is dropped and
  // reported. The client ran without a command, so it has written a half
  // that a pass may still own. A stray done taken by a refetch in place of
  // its own is found when the real one comes.
  wire af_stray = af_done & ~fill_af_busy_reg & (state_reg != R_ACT_FILL);
  wire wf_stray = wf_done & ~fill_wf_busy_reg & (state_reg != R_WT_FILL);

  assign stray_done = af_stray | wf_stray;

  // =========================================================================
  // Recovery steps
  // =========================================================================
  // Wait until nothing reads the pass pipeline's halves, refetch what the
  // attempt found bad, then rewind every pointer to the commit point. With
  // streamed rows the rewind also restarts the row stream, so it waits for
  // the weight fill in flight.
  wire wt_port_idle = ~fill_wf_busy_reg & ~fill_wf_valid;
  wire fills_idle = ~fill_af_busy_reg & ~fill_af_valid & wt_port_idle;

  always @(posedge clk) begin
    if (abandon) begin
      state_reg <= R_IDLE;
    end else begin
      case (state_reg)
        R_IDLE: begin
          if (recover) state_reg <= R_WAIT;
        end
        R_WAIT: begin
          if (units_quiet) begin
            if (act_pend_reg) begin
              if (fills_idle) state_reg <= R_ACT_CMD;
            end else if (wt_pend_reg) begin
              if (fills_idle) state_reg <= R_WT_CMD;
            end else if (load_pend_reg) begin
              state_reg <= R_SD_CMD;
            end else if (~stream | wt_port_idle) begin
              state_reg <= R_REWIND;
            end
          end
        end
        R_ACT_CMD: begin
          if (af_ready) state_reg <= R_ACT_FILL;
        end
        R_ACT_FILL: begin
          if (af_done) state_reg <= wt_pend_reg ? R_WT_CMD : (load_pend_reg ? R_SD_CMD : R_REWIND);
        end
        R_WT_CMD: begin
          if (wf_ready) state_reg <= R_WT_FILL;
        end
        R_WT_FILL: begin
          if (wf_done) state_reg <= load_pend_reg ? R_SD_CMD : R_REWIND;
        end

        // The reload is taken only from an idle decoder, and the rewind
        // waits for its end, because the rerun reads the banks and lists
        // that it writes. A reload dropped by the decoder, which is then
        // idle again, is charged and found again later.
        R_SD_CMD: begin
          if (sd_ready) state_reg <= R_SD_LOAD;
        end
        R_SD_LOAD: begin
          if (sd_done | (load_lost & sd_ready)) state_reg <= R_REWIND;
        end
        default: begin
          state_reg <= R_IDLE;
        end
      endcase
    end
  end

  assign rewind         = (state_reg == R_REWIND);
  assign refetch        = own_af | own_wf | sd_own;

  assign sd_own         = (state_reg == R_SD_CMD) | (state_reg == R_SD_LOAD);
  assign sd_again_valid = (state_reg == R_SD_CMD);

  // A decoder that stays busy through a load bound while the recovery waits
  // to take or end its reload has lost its state. The job is stopped, which
  // flushes the decoder.
  assign load_stuck     = load_lost & sd_own & ~sd_ready;

  // =========================================================================
  // Refetch commands
  // =========================================================================
  // The patch of the tile at region offset (ly, lx) starts 2 ly rows and
  // 2 lx columns into the region's activation half, or 4 ly and 4 lx for a
  // 1x1 layer, whose tiles do not overlap.
  wire                  act_sel = (state_reg == R_WAIT) & act_pend_reg;
  wire [     LOC_W-1:0] ly = ref_ly[act_slot_reg*LOC_W+:LOC_W];
  wire [     LOC_W-1:0] lx = ref_lx[act_slot_reg*LOC_W+:LOC_W];
  wire [ SK_TILE_W-1:0] tile_y = ref_ty0 | {{(SK_TILE_W - LOC_W) {1'b0}}, ly};
  wire [ SK_TILE_W-1:0] tile_x = ref_tx0 | {{(SK_TILE_W - LOC_W) {1'b0}}, lx};
  wire [SK_COORD_W-1:0] pad_coord = {{(SK_COORD_W - 1) {1'b0}}, cfg_pad};
  wire [SK_COORD_W-1:0] conv3_iy0 = {1'b0, tile_y, 1'b0} - pad_coord;
  wire [SK_COORD_W-1:0] conv3_ix0 = {1'b0, tile_x, 1'b0} - pad_coord;
  wire [SK_COORD_W-1:0] conv1_iy0 = {tile_y, 2'b00};
  wire [SK_COORD_W-1:0] conv1_ix0 = {tile_x, 2'b00};
  wire [SK_PATCH_W-1:0] conv3_ly0 = {2'b00, ly, 1'b0};
  wire [SK_PATCH_W-1:0] conv3_lx0 = {2'b00, lx, 1'b0};
  wire [SK_PATCH_W-1:0] conv1_ly0 = {1'b0, ly, 2'b00};
  wire [SK_PATCH_W-1:0] conv1_lx0 = {1'b0, lx, 2'b00};

  reg                   ref_af_half_reg;
  reg  [SK_COORD_W-1:0] ref_af_iy0_reg;
  reg  [SK_COORD_W-1:0] ref_af_ix0_reg;
  reg  [SK_PATCH_W-1:0] ref_af_ly0_reg;
  reg  [SK_PATCH_W-1:0] ref_af_lx0_reg;
  reg                   ref_wf_half_reg;
  reg  [   SK_KB_W-1:0] ref_wf_kb0_reg;
  reg  [  SK_NKB_W-1:0] ref_wf_nkb_reg;

  assign ref_ptr = act_sel ? act_pass_reg : wt_pass_reg;

  // The ring read names the activation pass in R_WAIT and the weight pass
  // after it, so each command takes its fields while its pass is read
  always @(posedge clk) begin
    if (act_sel) begin
      ref_af_half_reg <= ref_act_half;
      ref_af_iy0_reg  <= cfg_conv1 ? conv1_iy0 : conv3_iy0;
      ref_af_ix0_reg  <= cfg_conv1 ? conv1_ix0 : conv3_ix0;
      ref_af_ly0_reg  <= cfg_conv1 ? conv1_ly0 : conv3_ly0;
      ref_af_lx0_reg  <= cfg_conv1 ? conv1_lx0 : conv3_lx0;
    end
    if (~act_sel & ((state_reg == R_WAIT) | (state_reg == R_ACT_FILL))) begin
      ref_wf_half_reg <= ref_wt_half;
      ref_wf_kb0_reg  <= ref_kb0;
      ref_wf_nkb_reg  <= wt_rows_reg ? {{(SK_NKB_W - 1) {1'b0}}, 1'b1} : ref_nkb;
    end
  end

  // A k-group's rows sit kb-major in its half, one 8-row block per (kb, cb),
  // in the order of the weight buffer in memory. Block b of the half is
  // therefore block kb0 x CB + b in memory, which the weight client reads
  // as kb kb0 with a cb offset of b.
  wire [  SK_CB_W-1:0] ref_wf_cb0 = wt_rows_reg ?
      {{(SK_CB_W - BLOCK_W) {1'b0}}, wt_block_reg} : {SK_CB_W{1'b0}};
  wire [SK_WT_AW-1:0] ref_wf_row0 = wt_rows_reg ? {wt_block_reg, 3'b000} : {SK_WT_AW{1'b0}};

  // =========================================================================
  // Fill ports
  // =========================================================================
  // A refetch takes a port only while no fill of the walk is in flight, and
  // the walk raises no fill while the sequencer recovers.
  assign af_valid      = own_af ? (state_reg == R_ACT_CMD) : fill_af_valid;
  assign af_half       = own_af ? ref_af_half_reg : fill_af_half;
  assign af_iy0        = own_af ? ref_af_iy0_reg : fill_af_iy0;
  assign af_ix0        = own_af ? ref_af_ix0_reg : fill_af_ix0;
  assign af_rows       = own_af ? PATCH : fill_af_rows;
  assign af_cols       = own_af ? PATCH : fill_af_cols;
  assign af_ly0        = own_af ? ref_af_ly0_reg : {SK_PATCH_W{1'b0}};
  assign af_lx0        = own_af ? ref_af_lx0_reg : {SK_PATCH_W{1'b0}};
  assign fill_af_ready = af_ready & ~own_af;
  assign fill_af_done  = af_done & ~own_af & ~af_stray;

  assign wf_valid      = own_wf ? (state_reg == R_WT_CMD) : fill_wf_valid;
  assign wf_half       = own_wf ? ref_wf_half_reg : fill_wf_half;
  assign wf_kb0        = own_wf ? ref_wf_kb0_reg : fill_wf_kb0;
  assign wf_nkb        = own_wf ? ref_wf_nkb_reg : fill_wf_nkb;
  assign wf_cb0        = own_wf ? ref_wf_cb0 : fill_wf_cb0;
  assign wf_ncb        = own_wf ? {{(SK_NCB_W - 1) {1'b0}}, wt_rows_reg} : fill_wf_ncb;
  assign wf_rows       = own_wf ? wt_rows_reg : fill_wf_rows;
  assign wf_par        = own_wf ? ~wt_rows_reg : fill_wf_par;
  assign wf_row0       = own_wf ? ref_wf_row0 : {SK_WT_AW{1'b0}};
  assign fill_wf_ready = wf_ready & ~own_wf;
  assign fill_wf_done  = wf_done & ~own_wf & ~wf_stray;

endmodule
