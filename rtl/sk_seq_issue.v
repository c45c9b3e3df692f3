// ---------------------------------------------------------------------------
// sk_seq_issue.v : accumulate issue of weight rows and V slots
// ---------------------------------------------------------------------------
module sk_seq_issue (
    clk,
    rst,
    start,
    rewind,
    halt,
    cfg_cb,
    cfg_chunk_cb,
    cfg_chunk_big,
    stream,
    walk_ptr,
    walk_done,
    rd_ptr,
    rd_ntiles,
    rd_nkb,
    rd_wt_seq,
    wt_rel_seq,
    wt_done_seq,
    st_done_seq,
    st_rel_seq,
    vf_near,
    commit_ptr,
    v_rel_seq,
    wx_pass,
    cl_pass,
    busy,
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
    cl_in_acc_half
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = 4;
  localparam integer PTR_W = RING_AW + 1;
  localparam integer SEQ_W = 2;
  localparam integer KB_LOCAL_W = 3;  // kb within a k-group
  localparam integer CB_LOCAL_W = 3;  // cb within a chunk
  localparam integer PIECE_CB_W = 6;  // cb within a streamed half
  localparam [SK_SLOT_W-1:0] LAST_STEP = {SK_SLOT_W{1'b1}};

  // Pipeline stages after the issue decision: weight row read, row to the
  // weight transform, V read, cluster input
  localparam integer WX_STAGE = SK_SPAD_RD_LAT;
  localparam integer VB_STAGE = SK_WX_LAT;
  localparam integer CL_STAGE = SK_WX_LAT + SK_SPAD_RD_LAT;

  // A V half is released at this slot of the last block of its chunk. The
  // release is seen two cycles after the slot and the next fill is taken a
  // cycle later at the earliest, so its first V write comes SK_VF_WR_LAT
  // cycles after that, one cycle after the last V read of the block.
  localparam integer REL_STEP = SK_SLOTS + VB_STAGE - SK_VF_WR_LAT - 2;

  // V side fields carried down the pipeline
  localparam integer VF_PASS = 0;
  localparam integer VF_REL = VF_PASS + RING_AW;
  localparam integer VF_VHALF = VF_REL + 1;
  localparam integer VF_AHALF = VF_VHALF + 1;
  localparam integer VF_LAST = VF_AHALF + 1;
  localparam integer VF_SWAP = VF_LAST + 1;
  localparam integer VF_FIRST = VF_SWAP + 1;
  localparam integer VF_KB = VF_FIRST + 1;
  localparam integer VF_CB = VF_KB + KB_LOCAL_W;
  localparam integer VF_SLOT = VF_CB + CB_LOCAL_W;
  localparam integer VF_VALID = VF_SLOT + SK_SLOT_W;
  localparam integer VF_W = VF_VALID + 1;

  input wire clk;
  input wire rst;
  input wire start;
  input wire rewind;
  input wire halt;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [3:0] cfg_chunk_cb;
  input wire [4:0] cfg_chunk_big;
  input wire stream;
  input wire [PTR_W-1:0] walk_ptr;
  input wire walk_done;
  output wire [RING_AW-1:0] rd_ptr;
  input wire [3:0] rd_ntiles;
  input wire [SK_NKB_W-1:0] rd_nkb;
  input wire [SEQ_W-1:0] rd_wt_seq;
  input wire [SEQ_W-1:0] wt_rel_seq;
  input wire [SEQ_W-1:0] wt_done_seq;
  input wire [SEQ_W-1:0] st_done_seq;
  output wire [SEQ_W-1:0] st_rel_seq;
  input wire vf_near;
  input wire [PTR_W-1:0] commit_ptr;
  output wire [SEQ_W-1:0] v_rel_seq;
  output wire [RING_AW-1:0] wx_pass;
  output wire [RING_AW-1:0] cl_pass;
  output wire busy;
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

  integer s;
  integer t;
  genvar g;

  // =========================================================================
  // Next block (weight side)
  // =========================================================================
  // The weight rows of block n + 1 are issued with the slots of block n, so
  // the next block is walked one block ahead of the current one.
  reg [PTR_W-1:0] load_ptr_reg;
  reg next_valid_reg;
  reg [PTR_W-1:0] next_pass_reg;
  reg [SK_CB_W-1:0] next_cb_reg;
  reg [CB_LOCAL_W-1:0] next_cb_local_reg;
  reg [4:0] next_chunk_reg;
  reg [KB_LOCAL_W-1:0] next_kb_local_reg;
  reg [SK_WT_AW-1:0] next_row_reg;
  reg [SK_WT_AW-1:0] next_cb_row_reg;
  reg [SEQ_W-1:0] next_vseq_reg;
  reg [SK_NKB_W-1:0] next_nkb_reg;
  reg [3:0] next_ntiles_reg;
  reg [SEQ_W-1:0] next_wt_seq_reg;
  reg [SEQ_W-1:0] next_st_seq_reg;

  // Current block (V side)
  reg cur_valid_reg;
  reg [PTR_W-1:0] cur_pass_reg;
  reg [CB_LOCAL_W-1:0] cur_cb_local_reg;
  reg [KB_LOCAL_W-1:0] cur_kb_local_reg;
  reg cur_first_reg;
  reg cur_last_reg;
  reg cur_chunk_end_reg;
  reg [SEQ_W-1:0] cur_vseq_reg;
  reg [3:0] cur_ntiles_reg;

  reg [SK_SLOT_W-1:0] step_reg;
  reg [SEQ_W-1:0] v_rel_reg;
  reg [SEQ_W-1:0] v_near_seq_reg;
  reg [SEQ_W-1:0] st_rel_reg;

  wire [SK_CB_W-1:0] next_cb_inc = next_cb_reg + 1'b1;
  wire [SK_WT_AW-1:0] cb_stride = {cfg_cb[SK_WT_AW-4:0], 3'b000};
  wire next_kb_end = ({1'b0, next_kb_local_reg} + 1'b1 == next_nkb_reg);
  wire next_cb_end = (next_cb_inc == cfg_cb);
  wire next_pass_end = next_kb_end & next_cb_end;
  wire [3:0] next_chunk_ncb = cfg_chunk_cb + {3'd0, next_chunk_reg < cfg_chunk_big};
  wire next_chunk_cb_last = ({1'b0, next_cb_local_reg} + 1'b1 == next_chunk_ncb);
  wire next_chunk_end = next_kb_end & (next_cb_end | next_chunk_cb_last);
  wire next_piece_end = stream & next_kb_end & (next_cb_end | (&next_cb_reg[PIECE_CB_W-1:0]));

  wire pass_ready = (load_ptr_reg != walk_ptr);
  wire stream_end = ~next_valid_reg & walk_done & ~pass_ready;

  // =========================================================================
  // Issue decision
  // =========================================================================
  // Halves are used in sequence order, so a sequence number is loaded when
  // it lies between the oldest unreleased one and the last one filled.
  wire [SEQ_W-1:0] wt_ahead = next_wt_seq_reg - wt_rel_seq;
  wire [SEQ_W-1:0] wt_filled = wt_done_seq - wt_rel_seq;
  wire [SEQ_W-1:0] v_ahead = cur_vseq_reg - v_rel_reg;
  wire [SEQ_W-1:0] v_filled = v_near_seq_reg - v_rel_reg;
  wire [PTR_W-1:0] acc_ahead = cur_pass_reg - commit_ptr;
  wire [SEQ_W-1:0] st_ahead = next_st_seq_reg - st_rel_reg;
  wire [SEQ_W-1:0] st_filled = st_done_seq - st_rel_reg;

  // Streamed rows also need their own half filled
  wire wt_ready = (wt_ahead < wt_filled) & (~stream | (st_ahead < st_filled));
  wire v_ready = (v_ahead < v_filled);
  wire acc_ready = (acc_ahead < 2);

  wire weight_ok = next_valid_reg ? wt_ready : stream_end;
  wire slots_ok = cur_valid_reg ? (v_ready & acc_ready) : next_valid_reg;
  wire block_ok = weight_ok & slots_ok;
  wire step = ~halt & ((step_reg != {SK_SLOT_W{1'b0}}) | block_ok);
  wire block_done = step & (step_reg == LAST_STEP);
  wire load_idle = ~halt & ~next_valid_reg & pass_ready & (step_reg == {SK_SLOT_W{1'b0}});
  wire load_next = block_done & (~next_valid_reg | next_pass_end) & pass_ready;

  assign rd_ptr = load_ptr_reg[RING_AW-1:0];

  // =========================================================================
  // Block walk
  // =========================================================================
  // A rewind restarts the walk at the commit point, the oldest pass whose
  // records are still in the ring, with the V and streamed-row sequences
  // restarted as at job start
  always @(posedge clk) begin
    if (rst | start | rewind) begin
      load_ptr_reg    <= rewind ? commit_ptr : {PTR_W{1'b0}};
      next_valid_reg  <= 1'b0;
      cur_valid_reg   <= 1'b0;
      step_reg        <= {SK_SLOT_W{1'b0}};
      // The first chunk loaded takes sequence number 0
      next_vseq_reg   <= {SEQ_W{1'b1}};
      next_st_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      if (step) step_reg <= step_reg + 1'b1;

      if (block_done) begin
        cur_valid_reg <= next_valid_reg;
      end

      if (load_idle | load_next) begin
        load_ptr_reg   <= load_ptr_reg + 1'b1;
        next_valid_reg <= 1'b1;
        next_vseq_reg  <= next_vseq_reg + 1'b1;
      end else if (block_done & next_valid_reg) begin
        if (next_pass_end) begin
          next_valid_reg <= 1'b0;
        end else if (next_kb_end & next_chunk_cb_last) begin
          next_vseq_reg <= next_vseq_reg + 1'b1;
        end
      end

      if (block_done & next_valid_reg & next_piece_end) begin
        next_st_seq_reg <= next_st_seq_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load_idle | load_next) begin
      next_pass_reg     <= load_ptr_reg;
      next_cb_reg       <= {SK_CB_W{1'b0}};
      next_cb_local_reg <= {CB_LOCAL_W{1'b0}};
      next_chunk_reg    <= 5'd0;
      next_kb_local_reg <= {KB_LOCAL_W{1'b0}};
      next_row_reg      <= {SK_WT_AW{1'b0}};
      next_cb_row_reg   <= {SK_WT_AW{1'b0}};
      next_nkb_reg      <= rd_nkb;
      next_ntiles_reg   <= rd_ntiles;
      next_wt_seq_reg   <= rd_wt_seq;
    end else if (block_done & next_valid_reg) begin
      if (~next_kb_end) begin
        next_kb_local_reg <= next_kb_local_reg + 1'b1;
        next_row_reg <= next_row_reg + cb_stride;
      end else begin
        next_kb_local_reg <= {KB_LOCAL_W{1'b0}};
        next_cb_reg       <= next_cb_inc;
        if (next_chunk_cb_last) begin
          next_cb_local_reg <= {CB_LOCAL_W{1'b0}};
          next_chunk_reg    <= next_chunk_reg + 1'b1;
        end else begin
          next_cb_local_reg <= next_cb_local_reg + 1'b1;
        end
        next_row_reg    <= next_cb_row_reg + SK_NROW[SK_WT_AW-1:0];
        next_cb_row_reg <= next_cb_row_reg + SK_NROW[SK_WT_AW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (block_done) begin
      cur_pass_reg      <= next_pass_reg;
      cur_cb_local_reg  <= next_cb_local_reg;
      cur_kb_local_reg  <= next_kb_local_reg;
      cur_first_reg     <= (next_cb_reg == {SK_CB_W{1'b0}});
      cur_last_reg      <= next_pass_end;
      cur_chunk_end_reg <= next_chunk_end;
      cur_vseq_reg      <= next_vseq_reg;
      cur_ntiles_reg    <= next_ntiles_reg;
    end
  end

  // =========================================================================
  // Issue pipeline
  // =========================================================================
  wire slot_live = step & cur_valid_reg & ({1'b0, step_reg} < cur_ntiles_reg);
  wire slot_last = cur_last_reg & ({1'b0, step_reg} + 1'b1 == cur_ntiles_reg);
  wire chunk_release = step & cur_valid_reg & cur_chunk_end_reg & (step_reg == REL_STEP[SK_SLOT_W-1:0]);

  wire [VF_W-1:0] v_entry = {
    slot_live,
    step_reg,
    cur_cb_local_reg,
    cur_kb_local_reg,
    slot_live & cur_first_reg,
    slot_live & (step_reg == {SK_SLOT_W{1'b0}}),
    slot_live & slot_last,
    cur_pass_reg[0],
    cur_vseq_reg[0],
    chunk_release,
    cur_pass_reg[RING_AW-1:0]
  };

  reg [VF_W-1:0] v_pipe_reg[0:CL_STAGE];
  reg [WX_STAGE:0] w_valid_reg;
  reg [SK_SLOT_W-1:0] w_row_reg[0:WX_STAGE];
  reg [RING_AW-1:0] w_pass_reg[0:WX_STAGE];
  reg wt_half_reg;
  reg [SK_WT_AW-1:0] wt_row_reg;
  reg st_last_row_reg;
  wire [CL_STAGE:0] v_live;

  generate
    for (g = 0; g <= CL_STAGE; g = g + 1) begin : g_live
      assign v_live[g] = v_pipe_reg[g][VF_VALID] | v_pipe_reg[g][VF_REL];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s <= CL_STAGE; s = s + 1) begin
        v_pipe_reg[s] <= {VF_W{1'b0}};
      end
      w_valid_reg <= {(WX_STAGE + 1) {1'b0}};
      v_rel_reg <= {SEQ_W{1'b0}};
      v_near_seq_reg <= {SEQ_W{1'b0}};
      st_last_row_reg <= 1'b0;
      st_rel_reg <= {SEQ_W{1'b0}};
    end else begin
      v_pipe_reg[0] <= v_entry;
      for (s = 1; s <= CL_STAGE; s = s + 1) begin
        v_pipe_reg[s] <= v_pipe_reg[s-1];
      end
      w_valid_reg <= {w_valid_reg[WX_STAGE-1:0], step & next_valid_reg};
      if (start | rewind) begin
        v_rel_reg <= {SEQ_W{1'b0}};
      end else if (v_pipe_reg[0][VF_REL]) begin
        v_rel_reg <= v_rel_reg + 1'b1;
      end

      // A chunk's first block can start on vf_near, because its first V read
      // comes after the last V write of its fill
      if (start | rewind) begin
        v_near_seq_reg <= {SEQ_W{1'b0}};
      end else if (vf_near) begin
        v_near_seq_reg <= v_near_seq_reg + 1'b1;
      end

      // A streamed half is free once its last row read has been presented
      st_last_row_reg <= step & next_valid_reg & next_piece_end & (step_reg == LAST_STEP);
      if (start | rewind) begin
        st_rel_reg <= {SEQ_W{1'b0}};
      end else if (st_last_row_reg) begin
        st_rel_reg <= st_rel_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    w_row_reg[0]  <= step_reg;
    w_pass_reg[0] <= next_pass_reg[RING_AW-1:0];
    wt_half_reg   <= stream ? next_st_seq_reg[0] : next_wt_seq_reg[0];
    wt_row_reg    <= {next_row_reg[SK_WT_AW-1:SK_SLOT_W], step_reg};
    for (t = 1; t <= WX_STAGE; t = t + 1) begin
      w_row_reg[t]  <= w_row_reg[t-1];
      w_pass_reg[t] <= w_pass_reg[t-1];
    end
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  wire [VF_W-1:0] vb_entry = v_pipe_reg[VB_STAGE];
  wire [VF_W-1:0] cl_entry = v_pipe_reg[CL_STAGE];

  assign wt_rd_en       = w_valid_reg[0];
  assign wt_rd_half     = wt_half_reg;
  assign wt_rd_row      = wt_row_reg;
  assign wx_valid       = w_valid_reg[WX_STAGE];
  assign wx_row         = w_row_reg[WX_STAGE];
  assign wx_pass        = w_pass_reg[WX_STAGE];

  assign vb_rd_en       = vb_entry[VF_VALID];
  assign vb_rd_half     = vb_entry[VF_VHALF];
  assign vb_rd_addr     = {vb_entry[VF_CB+:CB_LOCAL_W], vb_entry[VF_SLOT+:SK_SLOT_W]};

  assign cl_in_valid    = cl_entry[VF_VALID];
  assign cl_in_slot     = cl_entry[VF_SLOT+:SK_SLOT_W];
  assign cl_in_kb       = cl_entry[VF_KB+:KB_LOCAL_W];
  assign cl_in_first    = cl_entry[VF_FIRST];
  assign cl_in_swap     = cl_entry[VF_SWAP];
  assign cl_in_last     = cl_entry[VF_LAST];
  assign cl_in_acc_half = cl_entry[VF_AHALF];
  assign cl_pass        = cl_entry[VF_PASS+:RING_AW];

  assign v_rel_seq      = v_rel_reg;
  assign st_rel_seq     = st_rel_reg;
  assign busy           = (|v_live) | (|w_valid_reg);

endmodule
