// ---------------------------------------------------------------------------
// sk_seq_walk.v : pass walk over regions, k-groups and sub-blocks
// ---------------------------------------------------------------------------
module sk_seq_walk #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    start,
    halt,
    cfg_kb,
    cfg_nkb,
    tiles_y,
    tiles_x,
    regions_y,
    regions_x,
    region_count,
    side_w_log,
    side_h_log,
    one_kgroup,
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
    done,
    lost
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RCNT_W = 2 * SK_TILE_W;
  localparam integer SIDE_W = 4;
  localparam integer LOC_W = 3;  // tile coordinate within a region
  localparam integer CODE_W = 2 * LOC_W;
  localparam integer AREA_W = CODE_W + 1;  // tiles in a region, 1 to 64
  localparam integer SEQ_W = 2;
  localparam integer OWED_W = AREA_W + SK_KB_W;  // tile-kbs of one region
  localparam integer LAYER_W = 2 * SK_TILE_W;  // tiles of the layer
  localparam [3:0] LAST_SLOT = {1'b0, {SK_SLOT_W{1'b1}}};

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_REGION = 2'd1;
  localparam [1:0] ST_SCAN = 2'd2;
  localparam [1:0] ST_EMIT = 2'd3;

  input wire clk;
  input wire rst;
  input wire start;
  input wire halt;
  input wire [SK_KB_W-1:0] cfg_kb;
  input wire [SK_NKB_W-1:0] cfg_nkb;
  input wire [SK_TILE_W-1:0] tiles_y;
  input wire [SK_TILE_W-1:0] tiles_x;
  input wire [SK_TILE_W-1:0] regions_y;
  input wire [SK_TILE_W-1:0] regions_x;
  input wire [RCNT_W-1:0] region_count;
  input wire [1:0] side_w_log;
  input wire [1:0] side_h_log;
  input wire one_kgroup;
  output wire push_valid;
  input wire push_ready;
  output wire [SK_TILE_W-1:0] push_ty0;
  output wire [SK_TILE_W-1:0] push_tx0;
  output wire [3:0] push_ntiles;
  output wire [SK_SLOTS*LOC_W-1:0] push_ly;
  output wire [SK_SLOTS*LOC_W-1:0] push_lx;
  output wire [SK_KB_W-1:0] push_kb0;
  output wire [SK_NKB_W-1:0] push_nkb;
  output wire [SEQ_W-1:0] push_act_seq;
  output wire [SEQ_W-1:0] push_wt_seq;
  output wire push_wt_last;
  output wire push_act_last;
  output wire done;
  output wire lost;

  // =========================================================================
  // Region source
  // =========================================================================
  wire                 zw_valid;
  wire                 zw_ready;
  wire [SK_TILE_W-1:0] zw_ty0;
  wire [SK_TILE_W-1:0] zw_tx0;
  wire [   SIDE_W-1:0] zw_th;
  wire [   SIDE_W-1:0] zw_tw;
  wire                 zw_done;
  wire                 kgroup_restart;

  sk_seq_zwalk u_zwalk (
      .clk         (clk),
      .rst         (rst),
      .start       (start | kgroup_restart),
      .tiles_y     (tiles_y),
      .tiles_x     (tiles_x),
      .regions_y   (regions_y),
      .regions_x   (regions_x),
      .region_count(region_count),
      .side_w_log  (side_w_log),
      .side_h_log  (side_h_log),
      .out_valid   (zw_valid),
      .out_ready   (zw_ready),
      .out_ty0     (zw_ty0),
      .out_tx0     (zw_tx0),
      .out_th      (zw_th),
      .out_tw      (zw_tw),
      .done        (zw_done)
  );

  // =========================================================================
  // Walk state
  // =========================================================================
  reg [1:0] state_reg;
  reg done_reg;
  reg [SK_TILE_W-1:0] ty0_reg;
  reg [SK_TILE_W-1:0] tx0_reg;
  reg [SIDE_W-1:0] th_reg;
  reg [SIDE_W-1:0] tw_reg;
  reg [AREA_W-1:0] area_reg;
  reg [AREA_W-1:0] taken_reg;
  reg [CODE_W-1:0] code_reg;
  reg [3:0] count_reg;
  reg [SK_SLOTS*LOC_W-1:0] ly_reg;
  reg [SK_SLOTS*LOC_W-1:0] lx_reg;
  reg [SK_KB_W-1:0] kb0_reg;
  reg [SK_KB_W-1:0] kb_left_reg;
  reg [SK_NKB_W-1:0] nkb_reg;
  reg last_kgroup_reg;
  reg [SEQ_W-1:0] act_seq_reg;
  reg [SEQ_W-1:0] wt_seq_reg;

  wire [SK_KB_W-1:0] cfg_nkb_wide = {{(SK_KB_W - SK_NKB_W) {1'b0}}, cfg_nkb};

  // Candidate tile of the region scan
  wire [LOC_W-1:0] code_y = {code_reg[5], code_reg[3], code_reg[1]};
  wire [LOC_W-1:0] code_x = {code_reg[4], code_reg[2], code_reg[0]};
  wire hit = ({1'b0, code_y} < th_reg) && ({1'b0, code_x} < tw_reg);

  wire [LOC_W-1:0] pair_used = {
    code_reg[5] | code_reg[4], code_reg[3] | code_reg[2], code_reg[1] | code_reg[0]
  };
  wire [LOC_W-1:0] lowest_pair = pair_used & (~pair_used + 1'b1);
  wire [CODE_W-1:0] jump_size = {1'b0, lowest_pair[2], 1'b0, lowest_pair[1], 1'b0, lowest_pair[0]};

  // A sparse sub-block is one aligned 2x2 square of the Z order, so it
  // also ends where the square does, on a tile or on a gap
  wire square_end = (code_reg[1:0] == 2'b11);
  wire group_full = (SPARSE != 0) ? square_end : (count_reg == LAST_SLOT);
  wire gap_end = (SPARSE != 0) & square_end & (count_reg != 4'd0);
  wire region_end = (taken_reg + 1'b1 == area_reg);
  wire scan_end = (taken_reg == area_reg);
  wire emit = (state_reg == ST_EMIT) & push_ready & ~halt;

  // Next k-group of the same region
  wire [SK_KB_W-1:0] kb_left_next = kb_left_reg - cfg_nkb_wide;
  wire last_kgroup_next = (kb_left_next <= cfg_nkb_wide);
  wire [SK_NKB_W-1:0] nkb_next = last_kgroup_next ? kb_left_next[SK_NKB_W-1:0] : cfg_nkb;

  // First k-group of a region
  wire first_kgroup_last = (cfg_kb <= cfg_nkb_wide);
  wire [SK_NKB_W-1:0] nkb_first = first_kgroup_last ? cfg_kb[SK_NKB_W-1:0] : cfg_nkb;

  assign zw_ready = (state_reg == ST_REGION) & ~halt;

  // The sparse build walks every region once per k-group
  assign kgroup_restart = (SPARSE != 0) & (state_reg == ST_REGION) & ~halt & ~zw_valid & zw_done &
      ~last_kgroup_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg   <= ST_IDLE;
      done_reg    <= 1'b0;
      count_reg   <= 4'd0;
      taken_reg   <= {AREA_W{1'b0}};
      code_reg    <= {CODE_W{1'b0}};
      act_seq_reg <= {SEQ_W{1'b0}};
      wt_seq_reg  <= {SEQ_W{1'b0}};
    end else if (start) begin
      state_reg   <= ST_REGION;
      done_reg    <= 1'b0;
      count_reg   <= 4'd0;
      act_seq_reg <= {SEQ_W{1'b0}};
      wt_seq_reg  <= {SEQ_W{1'b0}};
    end else if (~halt) begin
      case (state_reg)
        ST_REGION: begin
          if (zw_valid) begin
            state_reg <= ST_SCAN;
            code_reg  <= {CODE_W{1'b0}};
            taken_reg <= {AREA_W{1'b0}};
          end else if (kgroup_restart) begin
            wt_seq_reg <= wt_seq_reg + 1'b1;
          end else if (zw_done) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end

        ST_SCAN: begin
          if (hit) begin
            code_reg  <= code_reg + 1'b1;
            taken_reg <= taken_reg + 1'b1;
            count_reg <= count_reg + 1'b1;
            if (group_full | region_end) state_reg <= ST_EMIT;
          end else if (gap_end) begin
            code_reg  <= code_reg + 1'b1;
            state_reg <= ST_EMIT;
          end else begin
            code_reg <= code_reg + jump_size;
          end
        end

        ST_EMIT: begin
          if (push_ready) begin
            count_reg <= 4'd0;
            if (~scan_end) begin
              state_reg <= ST_SCAN;
            end else if ((SPARSE != 0) | last_kgroup_reg) begin
              state_reg   <= ST_REGION;
              act_seq_reg <= act_seq_reg + 1'b1;
              if ((SPARSE == 0) & ~one_kgroup) wt_seq_reg <= wt_seq_reg + 1'b1;
            end else begin
              state_reg  <= ST_SCAN;
              code_reg   <= {CODE_W{1'b0}};
              taken_reg  <= {AREA_W{1'b0}};
              wt_seq_reg <= wt_seq_reg + 1'b1;
            end
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Region, k-group and slot registers
  always @(posedge clk) begin
    if ((state_reg == ST_REGION) & zw_valid & ~halt) begin
      ty0_reg  <= zw_ty0;
      tx0_reg  <= zw_tx0;
      th_reg   <= zw_th;
      tw_reg   <= zw_tw;
      area_reg <= zw_th * zw_tw;
    end
  end

  // Dense: k-groups inside a region. Sparse: k-groups outermost.
  wire kgroup_first = (SPARSE != 0) ? start : ((state_reg == ST_REGION) & zw_valid & ~halt);
  wire kgroup_next = (SPARSE != 0) ? kgroup_restart : (emit & scan_end & ~last_kgroup_reg);

  always @(posedge clk) begin
    if (kgroup_first) begin
      kb0_reg         <= {SK_KB_W{1'b0}};
      kb_left_reg     <= cfg_kb;
      nkb_reg         <= nkb_first;
      last_kgroup_reg <= first_kgroup_last;
    end else if (kgroup_next) begin
      kb0_reg         <= kb0_reg + cfg_nkb_wide;
      kb_left_reg     <= kb_left_next;
      nkb_reg         <= nkb_next;
      last_kgroup_reg <= last_kgroup_next;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_SCAN) & hit & ~halt) begin
      ly_reg[count_reg[2:0]*LOC_W+:LOC_W] <= code_y;
      lx_reg[count_reg[2:0]*LOC_W+:LOC_W] <= code_x;
    end
  end

  // =========================================================================
  // Region cover check
  // =========================================================================
  // A region owes its area times the kbs walked over it, and every pass pays
  // its tiles times its kbs. A region left with a debt, a walk over the
  // layer short of its tiles, or a walk found idle before its end has lost
  // its state, so passes are missing from the job.
  reg [OWED_W-1:0] owed_reg;
  reg [OWED_W-1:0] owed_add_reg;
  reg [1:0] owe_pipe_reg;

  wire region_take = (state_reg == ST_REGION) & zw_valid & ~halt;
  wire walk_end = (state_reg == ST_REGION) & ~halt & ~zw_valid & zw_done & ~kgroup_restart;
  wire [SK_KB_W-1:0] region_kbs = (SPARSE != 0) ? {{(SK_KB_W - SK_NKB_W) {1'b0}}, nkb_reg} : cfg_kb;
  wire [2*SK_NKB_W-1:0] pass_pay = push_ntiles * push_nkb;
  wire [OWED_W-1:0] owed_in = owe_pipe_reg[1] ? owed_add_reg : {OWED_W{1'b0}};
  wire [OWED_W-1:0] owed_out = emit ? {{(OWED_W - 2 * SK_NKB_W) {1'b0}}, pass_pay} : {OWED_W{1'b0}};

  always @(posedge clk) begin
    if (rst | start) begin
      owed_reg     <= {OWED_W{1'b0}};
      owe_pipe_reg <= 2'd0;
    end else begin
      owe_pipe_reg <= {owe_pipe_reg[0], region_take};
      owed_reg     <= owed_reg + owed_in - owed_out;
    end
  end

  // The product waits one cycle for the area of the region taken
  always @(posedge clk) begin
    if (owe_pipe_reg[0]) owed_add_reg <= area_reg * region_kbs;
  end

  // The regions of one walk over the layer must cover its tiles, so that a
  // region skipped by the region source is found too
  reg [LAYER_W-1:0] layer_area_reg;
  reg [LAYER_W-1:0] walked_area_reg;

  always @(posedge clk) begin
    layer_area_reg <= tiles_y * tiles_x;
  end

  always @(posedge clk) begin
    if (rst | start | kgroup_restart) begin
      walked_area_reg <= {LAYER_W{1'b0}};
    end else if (owe_pipe_reg[0]) begin
      walked_area_reg <= walked_area_reg + {{(LAYER_W - AREA_W) {1'b0}}, area_reg};
    end
  end

  // The report is registered, because halt depends on the stop it causes
  reg  lost_reg;

  wire region_short = (region_take | walk_end) & ((owed_reg != {OWED_W{1'b0}}) | (|owe_pipe_reg));
  wire layer_short = (walk_end | kgroup_restart) & (walked_area_reg != layer_area_reg);
  wire walk_idle = (state_reg == ST_IDLE) & ~done_reg & ~halt;

  always @(posedge clk) begin
    if (rst | start) lost_reg <= 1'b0;
    else lost_reg <= region_short | layer_short | walk_idle;
  end

  assign lost          = lost_reg;

  // =========================================================================
  // Pass record
  // =========================================================================
  assign push_valid    = (state_reg == ST_EMIT) & ~halt;
  assign push_ty0      = ty0_reg;
  assign push_tx0      = tx0_reg;
  assign push_ntiles   = count_reg;
  assign push_ly       = ly_reg;
  assign push_lx       = lx_reg;
  assign push_kb0      = kb0_reg;
  assign push_nkb      = nkb_reg;
  assign push_act_seq  = act_seq_reg;
  assign push_wt_seq   = wt_seq_reg;
  assign push_wt_last  = scan_end & ~one_kgroup & ((SPARSE == 0) | zw_done);
  assign push_act_last = scan_end & ((SPARSE != 0) | last_kgroup_reg);
  assign done          = done_reg;

endmodule
