// ---------------------------------------------------------------------------
// sk_seq_fill.v : activation and weight fill commands
// ---------------------------------------------------------------------------
module sk_seq_fill #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    clear,
    start,
    go,
    cfg_pad,
    cfg_conv1,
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
    stream,
    rewind,
    commit_ptr,
    cfg_cb,
    walk_ptr,
    stream_ptr,
    stream_kb0,
    st_rel_seq,
    st_done_seq,
    act_rel_seq,
    wt_rel_seq,
    act_done_seq,
    wt_done_seq,
    regions_done,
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
    sd_valid,
    sd_ready,
    sd_first,
    sd_kb0,
    sd_nkb,
    sd_done,
    sd_err,
    sd_pending
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SEQ_W = 2;
  localparam integer SIDE_W = 4;
  localparam integer RCNT_W = 2 * SK_TILE_W;
  localparam integer RING_AW = 4;
  localparam integer PTR_W = RING_AW + 1;

  input wire clk;
  input wire rst;
  input wire clear;
  input wire start;
  input wire go;
  input wire cfg_pad;
  input wire cfg_conv1;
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
  input wire stream;
  input wire rewind;
  input wire [PTR_W-1:0] commit_ptr;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [PTR_W-1:0] walk_ptr;
  output wire [RING_AW-1:0] stream_ptr;
  input wire [SK_KB_W-1:0] stream_kb0;
  input wire [SEQ_W-1:0] st_rel_seq;
  output wire [SEQ_W-1:0] st_done_seq;
  input wire [SEQ_W-1:0] act_rel_seq;
  input wire [SEQ_W-1:0] wt_rel_seq;
  output wire [SEQ_W-1:0] act_done_seq;
  output wire [SEQ_W-1:0] wt_done_seq;
  output wire regions_done;
  output wire af_valid;
  input wire af_ready;
  output wire af_half;
  output wire [SK_COORD_W-1:0] af_iy0;
  output wire [SK_COORD_W-1:0] af_ix0;
  output wire [SK_PATCH_W-1:0] af_rows;
  output wire [SK_PATCH_W-1:0] af_cols;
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
  input wire wf_done;
  output wire sd_valid;
  input wire sd_ready;
  output wire sd_first;
  output wire [SK_KB_W-1:0] sd_kb0;
  output wire [SK_NKB_W-1:0] sd_nkb;
  input wire sd_done;
  input wire sd_err;
  output wire sd_pending;

  // =========================================================================
  // Activation fills, one region after another
  // =========================================================================
  wire                 region_valid;
  wire                 region_ready;
  wire [SK_TILE_W-1:0] region_ty0;
  wire [SK_TILE_W-1:0] region_tx0;
  wire [   SIDE_W-1:0] region_th;
  wire [   SIDE_W-1:0] region_tw;
  wire                 af_restart;
  wire                 af_walk_done;

  sk_seq_zwalk u_af_walk (
      .clk         (clk),
      .rst         (rst),
      .start       (start | af_restart),
      .tiles_y     (tiles_y),
      .tiles_x     (tiles_x),
      .regions_y   (regions_y),
      .regions_x   (regions_x),
      .region_count(region_count),
      .side_w_log  (side_w_log),
      .side_h_log  (side_h_log),
      .out_valid   (region_valid),
      .out_ready   (region_ready),
      .out_ty0     (region_ty0),
      .out_tx0     (region_tx0),
      .out_th      (region_th),
      .out_tw      (region_tw),
      .done        (af_walk_done)
  );

  // The sparse build fills every region once per k-group
  reg [SK_KB_W-1:0] af_kb0_reg;
  wire [SK_KB_W-1:0] af_kb_left = cfg_kb - af_kb0_reg;
  wire af_kg_last = (SPARSE == 0) | (af_kb_left <= {{(SK_KB_W - SK_NKB_W) {1'b0}}, cfg_nkb});

  assign af_restart   = (SPARSE != 0) & go & af_walk_done & ~af_kg_last;
  assign regions_done = af_walk_done & af_kg_last;

  always @(posedge clk) begin
    if (rst | clear) begin
      af_kb0_reg <= {SK_KB_W{1'b0}};
    end else if (af_restart) begin
      af_kb0_reg <= af_kb0_reg + {{(SK_KB_W - SK_NKB_W) {1'b0}}, cfg_nkb};
    end
  end

  reg                   af_valid_reg;
  reg                   af_half_reg;
  reg  [SK_COORD_W-1:0] af_iy0_reg;
  reg  [SK_COORD_W-1:0] af_ix0_reg;
  reg  [SK_PATCH_W-1:0] af_rows_reg;
  reg  [SK_PATCH_W-1:0] af_cols_reg;
  reg  [     SEQ_W-1:0] af_seq_reg;
  reg  [     SEQ_W-1:0] act_done_seq_reg;

  wire                  af_accept = af_valid_reg & af_ready;
  wire [     SEQ_W-1:0] act_used = af_seq_reg - act_rel_seq;
  wire                  af_raise = region_valid & (act_used < 2'd2);

  assign region_ready = af_accept;

  always @(posedge clk) begin
    if (rst | clear) begin
      af_valid_reg     <= 1'b0;
      af_seq_reg       <= {SEQ_W{1'b0}};
      act_done_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      af_valid_reg <= go & (af_valid_reg ? ~af_ready : af_raise);
      if (af_accept) af_seq_reg <= af_seq_reg + 1'b1;
      if (af_done) act_done_seq_reg <= act_done_seq_reg + 1'b1;
    end
  end

  // A 3x3 region's patch is 2 th + 2 by 2 tw + 2 pixels at (2 ty0 - pad,
  // 2 tx0 - pad), a 1x1 region's 4 th by 4 tw pixels at (4 ty0, 4 tx0)
  wire [SK_COORD_W-1:0] pad_coord = {{(SK_COORD_W - 1) {1'b0}}, cfg_pad};
  wire [SK_COORD_W-1:0] conv3_iy0 = {1'b0, region_ty0, 1'b0} - pad_coord;
  wire [SK_COORD_W-1:0] conv3_ix0 = {1'b0, region_tx0, 1'b0} - pad_coord;
  wire [SK_COORD_W-1:0] conv1_iy0 = {region_ty0, 2'b00};
  wire [SK_COORD_W-1:0] conv1_ix0 = {region_tx0, 2'b00};
  wire [SK_PATCH_W-1:0] conv3_rows = {1'b0, region_th, 1'b0} + 6'd2;
  wire [SK_PATCH_W-1:0] conv3_cols = {1'b0, region_tw, 1'b0} + 6'd2;
  wire [SK_PATCH_W-1:0] conv1_rows = {region_th, 2'b00};
  wire [SK_PATCH_W-1:0] conv1_cols = {region_tw, 2'b00};

  always @(posedge clk) begin
    if (~af_valid_reg) begin
      af_half_reg <= af_seq_reg[0];
      af_iy0_reg  <= cfg_conv1 ? conv1_iy0 : conv3_iy0;
      af_ix0_reg  <= cfg_conv1 ? conv1_ix0 : conv3_ix0;
      af_rows_reg <= cfg_conv1 ? conv1_rows : conv3_rows;
      af_cols_reg <= cfg_conv1 ? conv1_cols : conv3_cols;
    end
  end

  assign af_valid     = af_valid_reg;
  assign af_half      = af_half_reg;
  assign af_iy0       = af_iy0_reg;
  assign af_ix0       = af_ix0_reg;
  assign af_rows      = af_rows_reg;
  assign af_cols      = af_cols_reg;
  assign act_done_seq = act_done_seq_reg;

  // =========================================================================
  // K-group fills: weight rows and parameters, or parameters alone when the
  // rows stream
  // =========================================================================
  reg                 wf_valid_reg;
  reg                 wf_half_reg;
  reg  [ SK_KB_W-1:0] wf_kb0_reg;
  reg  [SK_NKB_W-1:0] wf_nkb_reg;
  reg  [ SK_CB_W-1:0] wf_cb0_reg;
  reg  [SK_NCB_W-1:0] wf_ncb_reg;
  reg                 wf_rows_reg;
  reg                 wf_par_reg;
  reg                 wf_stream_reg;
  reg                 wf_busy_stream_reg;
  reg  [ SK_KB_W-1:0] wf_next_kb0_reg;
  reg  [  RCNT_W-1:0] wf_region_reg;
  reg                 wf_finished_reg;
  reg  [   SEQ_W-1:0] wf_seq_reg;
  reg  [   SEQ_W-1:0] wt_done_seq_reg;

  wire [ SK_KB_W-1:0] cfg_nkb_wide = {{(SK_KB_W - SK_NKB_W) {1'b0}}, cfg_nkb};
  wire                wf_accept = wf_valid_reg & wf_ready;
  wire [   SEQ_W-1:0] wt_used = wf_seq_reg - wt_rel_seq;
  wire                kg_raise = ~wf_finished_reg & (wt_used < 2'd2);
  wire [ SK_KB_W-1:0] wf_left = cfg_kb - wf_next_kb0_reg;
  wire                wf_kg_last = (wf_left <= cfg_nkb_wide);
  wire                wf_region_last = one_kgroup | (wf_region_reg + 1'b1 == region_count);

  // =========================================================================
  // Streamed rows: up to 64 cbs of one pass's kb per half, in pass order
  // =========================================================================
  reg  [   PTR_W-1:0] st_ptr_reg;
  reg  [ SK_CB_W-1:0] st_cb0_reg;
  reg  [   SEQ_W-1:0] st_seq_reg;
  reg  [   SEQ_W-1:0] st_done_seq_reg;

  wire [   SEQ_W-1:0] st_used = st_seq_reg - st_rel_seq;
  wire                st_raise = stream & (st_ptr_reg != walk_ptr) & (st_used < 2'd2);
  wire [ SK_CB_W-1:0] st_left = cfg_cb - st_cb0_reg;
  wire                st_pass_end = (st_left <= SK_CB_HALF[SK_CB_W-1:0]);
  wire [SK_NCB_W-1:0] st_ncb = st_pass_end ? st_left[SK_NCB_W-1:0] : SK_CB_HALF[SK_NCB_W-1:0];

  // =========================================================================
  // Weight fill command, k-group fills first
  // =========================================================================
  always @(posedge clk) begin
    if (rst | clear) begin
      wf_valid_reg       <= 1'b0;
      wf_busy_stream_reg <= 1'b0;
      wf_finished_reg    <= 1'b0;
      wf_seq_reg         <= {SEQ_W{1'b0}};
      wt_done_seq_reg    <= {SEQ_W{1'b0}};
      wf_next_kb0_reg    <= {SK_KB_W{1'b0}};
      wf_region_reg      <= {RCNT_W{1'b0}};
      st_ptr_reg         <= {PTR_W{1'b0}};
      st_cb0_reg         <= {SK_CB_W{1'b0}};
      st_seq_reg         <= {SEQ_W{1'b0}};
      st_done_seq_reg    <= {SEQ_W{1'b0}};
    end else begin
      wf_valid_reg <= go & (wf_valid_reg ? ~wf_ready : (kg_raise | st_raise));

      if (wf_accept) wf_busy_stream_reg <= wf_stream_reg;

      if (wf_accept & ~wf_stream_reg) begin
        wf_seq_reg <= wf_seq_reg + 1'b1;
        if (wf_kg_last) begin
          wf_next_kb0_reg <= {SK_KB_W{1'b0}};
          wf_region_reg   <= wf_region_reg + 1'b1;
          wf_finished_reg <= wf_region_last | (SPARSE != 0);
        end else begin
          wf_next_kb0_reg <= wf_next_kb0_reg + cfg_nkb_wide;
        end
      end

      if (wf_accept & wf_stream_reg) begin
        st_seq_reg <= st_seq_reg + 1'b1;
        if (st_pass_end) begin
          st_cb0_reg <= {SK_CB_W{1'b0}};
          st_ptr_reg <= st_ptr_reg + 1'b1;
        end else begin
          st_cb0_reg <= st_cb0_reg + SK_CB_HALF[SK_CB_W-1:0];
        end
      end

      // One weight fill runs at a time, so a done belongs to the last one taken
      if (wf_done & ~wf_busy_stream_reg) wt_done_seq_reg <= wt_done_seq_reg + 1'b1;
      if (wf_done & wf_busy_stream_reg) st_done_seq_reg <= st_done_seq_reg + 1'b1;

      // The rerun streams its rows again from the first chunk of the commit
      // point. Recovery waits for the weight fill in flight when rows stream,
      // so no streamed done is lost here.
      if (rewind) begin
        st_ptr_reg      <= commit_ptr;
        st_cb0_reg      <= {SK_CB_W{1'b0}};
        st_seq_reg      <= {SEQ_W{1'b0}};
        st_done_seq_reg <= {SEQ_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (~wf_valid_reg) begin
      wf_stream_reg <= ~kg_raise;
      if (kg_raise) begin
        wf_half_reg <= wf_seq_reg[0];
        wf_kb0_reg  <= wf_next_kb0_reg;
        wf_nkb_reg  <= wf_kg_last ? wf_left[SK_NKB_W-1:0] : cfg_nkb;
        wf_cb0_reg  <= {SK_CB_W{1'b0}};
        wf_ncb_reg  <= (stream | (SPARSE != 0)) ? {SK_NCB_W{1'b0}} : cfg_cb[SK_NCB_W-1:0];
        wf_rows_reg <= ~stream & (SPARSE == 0);
        wf_par_reg  <= 1'b1;
      end else begin
        wf_half_reg <= st_seq_reg[0];
        wf_kb0_reg  <= stream_kb0;
        wf_nkb_reg  <= {{(SK_NKB_W - 1) {1'b0}}, 1'b1};
        wf_cb0_reg  <= st_cb0_reg;
        wf_ncb_reg  <= st_ncb;
        wf_rows_reg <= 1'b1;
        wf_par_reg  <= 1'b0;
      end
    end
  end

  assign wf_valid    = wf_valid_reg;
  assign wf_half     = wf_half_reg;
  assign wf_kb0      = wf_kb0_reg;
  assign wf_nkb      = wf_nkb_reg;
  assign wf_cb0      = wf_cb0_reg;
  assign wf_ncb      = wf_ncb_reg;
  assign wf_rows     = wf_rows_reg;
  assign wf_par      = wf_par_reg;
  assign stream_ptr  = st_ptr_reg[RING_AW-1:0];
  assign st_done_seq = st_done_seq_reg;

  // =========================================================================
  // Decoder loads, sparse build
  // =========================================================================
  // The weight banks hold one k-group, so a load starts only once every
  // pass of the k-group before has committed and released it. A k-group is
  // ready when both its parameters and its banks are loaded.
  reg sd_valid_reg;
  reg sd_first_reg;
  reg sd_job_first_reg;
  reg [SK_KB_W-1:0] sd_kb0_reg;
  reg [SK_NKB_W-1:0] sd_nkb_reg;
  reg [SK_KB_W-1:0] sd_next_kb0_reg;
  reg sd_finished_reg;
  reg [SEQ_W-1:0] sd_seq_reg;
  reg [SEQ_W-1:0] sd_done_seq_reg;
  reg [SEQ_W-1:0] kg_done_seq_reg;

  wire sd_accept = sd_valid_reg & sd_ready;
  wire [SK_KB_W-1:0] sd_left = cfg_kb - sd_next_kb0_reg;
  wire sd_kg_last = (sd_left <= cfg_nkb_wide);
  wire sd_open = (sd_seq_reg != sd_done_seq_reg);
  wire sd_raise = (SPARSE != 0) & ~sd_finished_reg & ~sd_open & (sd_seq_reg == wt_rel_seq);

  always @(posedge clk) begin
    if (rst | clear) begin
      sd_valid_reg     <= 1'b0;
      sd_job_first_reg <= 1'b1;
      sd_next_kb0_reg  <= {SK_KB_W{1'b0}};
      sd_finished_reg  <= 1'b0;
      sd_seq_reg       <= {SEQ_W{1'b0}};
      sd_done_seq_reg  <= {SEQ_W{1'b0}};
      kg_done_seq_reg  <= {SEQ_W{1'b0}};
    end else begin
      sd_valid_reg <= go & (sd_valid_reg ? ~sd_ready : sd_raise);
      if (sd_accept) begin
        sd_seq_reg       <= sd_seq_reg + 1'b1;
        sd_job_first_reg <= 1'b0;
        sd_next_kb0_reg  <= sd_next_kb0_reg + cfg_nkb_wide;
        sd_finished_reg  <= sd_kg_last;
      end

      // A reload after a bank double error ends with a done of its own,
      // which counts only when the load it repeats never ended
      if (sd_done & ~sd_err & sd_open) sd_done_seq_reg <= sd_done_seq_reg + 1'b1;

      if ((wt_done_seq_reg != kg_done_seq_reg) & (sd_done_seq_reg != kg_done_seq_reg)) begin
        kg_done_seq_reg <= kg_done_seq_reg + 1'b1;
      end
    end
  end

  // The fields stay with the last load taken, which a reload repeats
  always @(posedge clk) begin
    if (~sd_valid_reg & sd_raise) begin
      sd_first_reg <= sd_job_first_reg;
      sd_kb0_reg   <= sd_next_kb0_reg;
      sd_nkb_reg   <= sd_kg_last ? sd_left[SK_NKB_W-1:0] : cfg_nkb;
    end
  end

  assign sd_valid    = sd_valid_reg;
  assign sd_first    = sd_first_reg;
  assign sd_kb0      = sd_kb0_reg;
  assign sd_nkb      = sd_nkb_reg;
  assign sd_pending  = sd_open;

  assign wt_done_seq = (SPARSE != 0) ? kg_done_seq_reg : wt_done_seq_reg;

endmodule
