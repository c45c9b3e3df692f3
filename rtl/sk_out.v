// ---------------------------------------------------------------------------
// sk_out.v : output unit, drain to staging and staging check
// ---------------------------------------------------------------------------
module sk_out #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    clear,
    cfg_conv1,
    cfg_relu,
    cfg_k,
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
    dacc_rd_en,
    dacc_rd_half,
    dacc_rd_addr,
    dacc_rd_data,
    cnt_rd_en,
    cnt_rd_kb,
    cnt_rd_guest,
    cnt_rd_data,
    par_rd_en,
    par_rd_half,
    par_rd_addr,
    par_rd_data,
    stg_wr_en,
    stg_wr_half,
    stg_wr_addr,
    stg_wr_data,
    stg_ck_rd_en,
    stg_ck_rd_half,
    stg_ck_rd_addr,
    stg_ck_rd_dbe,
    out_err_valid,
    out_err_src,
    out_err_kind,
    out_err_slot,
    out_err_syndrome
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst;
  input wire clear;
  input wire cfg_conv1;
  input wire cfg_relu;
  input wire [SK_K_W-1:0] cfg_k;
  input wire dr_valid;
  output wire dr_ready;
  input wire dr_acc_half;
  input wire dr_stg_half;
  input wire dr_par_half;
  input wire [3:0] dr_ntiles;
  input wire [SK_KB_W-1:0] dr_kb0;
  input wire [SK_NKB_W-1:0] dr_nkb;
  input wire [SK_CNT_W-1:0] dr_cnt_expect;
  output wire dr_done;
  output wire dacc_rd_en;
  output wire dacc_rd_half;
  output wire [SK_ACCB_AW-1:0] dacc_rd_addr;
  input wire [SK_NARR*SK_ACCB_CW-1:0] dacc_rd_data;
  output wire cnt_rd_en;
  output wire [2:0] cnt_rd_kb;
  output wire cnt_rd_guest;
  input wire [SK_NARR*SK_BLKCNT_W-1:0] cnt_rd_data;
  output wire par_rd_en;
  output wire par_rd_half;
  output wire [SK_PAR_AW-1:0] par_rd_addr;
  input wire [SK_PAR_DW-1:0] par_rd_data;
  output wire stg_wr_en;
  output wire stg_wr_half;
  output wire [SK_STG_AW-1:0] stg_wr_addr;
  output wire [SK_STG_DW-1:0] stg_wr_data;
  output wire stg_ck_rd_en;
  output wire stg_ck_rd_half;
  output wire [SK_STG_AW-1:0] stg_ck_rd_addr;
  input wire stg_ck_rd_dbe;
  output wire out_err_valid;
  output wire [SK_SRC_W-1:0] out_err_src;
  output wire [SK_KIND_W-1:0] out_err_kind;
  output wire [SK_SLOT_W-1:0] out_err_slot;
  output wire [31:0] out_err_syndrome;

  // =========================================================================
  // Local definitions
  // =========================================================================
  localparam integer KBL_W = 3;  // kb within the k-group
  localparam integer ITEM_W = SK_SLOT_W + KBL_W;  // slot x 8 + kb_local
  localparam integer ROW_W = 3;  // output row of an item
  localparam integer ROW_N = 2 * SK_NCOL;
  localparam integer M_W = SK_NARR * SK_NCOL * SK_ACC_W;

  // Item tag carried along the datapath
  localparam integer TAG_SLOT = 0;
  localparam integer TAG_KB = TAG_SLOT + SK_SLOT_W;
  localparam integer TAG_LAST = TAG_KB + KBL_W;
  localparam integer TAG_MASK = TAG_LAST + 1;
  localparam integer TAG_PAR = TAG_MASK + SK_NCOL;
  localparam integer TAG_W = TAG_PAR + 1;

  // The parameter word is read this many cycles after the accumulator word,
  // so that it lands as the item's first row leaves the divide by 4 (six
  // cycles after the accumulator data). A sparse item enters the transform
  // two cycles later, after its guest read and the home and guest add.
  localparam integer PAR_LEAD = (SPARSE != 0) ? 7 : 5;

  // Write-to-read spacing of the staging RAM, beyond the two cycles that the
  // state change already gives
  localparam integer CHECK_GAP = SK_SPAD_WR_LAT - 2;

  // The last write follows the last accumulator read by a fixed latency well
  // inside WAIT_BOUND. A lost last flag ends the wait here, with a report.
  localparam [5:0] WAIT_BOUND = 6'd48;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_FLUSH = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  // =========================================================================
  // Command and loop state
  // =========================================================================
  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg                  dr_ready_reg;
  reg                  dr_done_reg;
  reg                  acc_half_reg;
  reg                  stg_half_reg;
  reg                  par_half_reg;
  reg  [          3:0] ntiles_reg;
  reg  [  SK_KB_W-1:0] kb0_reg;
  reg  [ SK_NKB_W-1:0] nkb_reg;
  reg  [ SK_CNT_W-1:0] cnt_expect_reg;
  reg                  conv1_reg;
  reg  [SK_SLOT_W-1:0] slot_reg;
  reg  [SK_SLOT_W-1:0] slot_next;
  reg  [    KBL_W-1:0] kb_reg;
  reg  [    KBL_W-1:0] kb_next;
  reg  [          2:0] phase_reg;
  reg  [          2:0] phase_next;
  reg  [          1:0] gap_reg;
  reg  [          1:0] gap_next;
  reg                  rd_issue;
  reg                  ck_issue;
  reg  [          6:0] item_count_reg;
  reg  [          5:0] wait_count_reg;
  wire                 wait_lost = wait_count_reg == WAIT_BOUND;

  wire                 accept = dr_valid & dr_ready_reg;
  // The loop also ends at the last slot and kb that a pass can hold, so a
  // flipped count of 0 or above 8 cannot keep the drain running forever
  wire                 last_slot = ({1'b0, slot_reg} == ntiles_reg - 4'd1) | (&slot_reg);
  wire                 last_kb = ({1'b0, kb_reg} == nkb_reg - 1'b1) | (&kb_reg);
  wire                 last_item = last_slot & last_kb;
  wire [          2:0] last_phase = conv1_reg ? 3'd7 : 3'd1;
  wire                 check_follow = conv1_reg | (SPARSE != 0);
  wire [    ROW_W-1:0] last_row = conv1_reg ? 3'd7 : 3'd1;
  wire                 wr_last;
  wire                 ck_last_sample;

  // Loop over (slot, kb) with kb innermost, back to (0, 0) after the last item
  always @(*) begin
    state_next = state_reg;
    slot_next  = slot_reg;
    kb_next    = kb_reg;
    phase_next = phase_reg;
    gap_next   = gap_reg;
    rd_issue   = 1'b0;
    ck_issue   = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        if (accept) begin
          state_next = ST_DRAIN;
          slot_next  = {SK_SLOT_W{1'b0}};
          kb_next    = {KBL_W{1'b0}};
          phase_next = 3'd0;
        end
      end

      // One item every 2 cycles, or every 8 for 1x1 layers
      ST_DRAIN: begin
        phase_next = (phase_reg == last_phase) ? 3'd0 : phase_reg + 3'd1;
        if (phase_reg == 3'd0) begin
          rd_issue = 1'b1;
        end
      end

      // A read-back between the writes leaves only its tail
      ST_WAIT: begin
        if (wr_last) begin
          state_next = check_follow ? ST_FLUSH : ST_CHECK;
          gap_next   = CHECK_GAP[1:0];
        end else if (wait_count_reg == WAIT_BOUND + 6'd2) begin
          state_next = ST_DONE;
        end
      end

      ST_CHECK: begin
        if (gap_reg != 2'd0) begin
          gap_next = gap_reg - 2'd1;
        end else begin
          ck_issue = 1'b1;
        end
      end

      ST_FLUSH: begin
        if (ck_last_sample) begin
          state_next = ST_DONE;
        end
      end

      ST_DONE: begin
        state_next = ST_IDLE;
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (rd_issue || ck_issue) begin
      if (last_item) begin
        slot_next = {SK_SLOT_W{1'b0}};
        kb_next   = {KBL_W{1'b0}};
      end else if (last_kb) begin
        slot_next = slot_reg + 1'b1;
        kb_next   = {KBL_W{1'b0}};
      end else begin
        kb_next = kb_reg + 1'b1;
      end
    end

    if (rd_issue && last_item) begin
      state_next = ST_WAIT;
    end
    if (ck_issue && last_item) begin
      state_next = ST_FLUSH;
    end
  end

  // Between jobs the loop is held idle, so that a flipped state cannot
  // outlive its job
  always @(posedge clk) begin
    if (rst | clear) begin
      state_reg    <= ST_IDLE;
      dr_ready_reg <= 1'b0;
      dr_done_reg  <= 1'b0;
      slot_reg     <= {SK_SLOT_W{1'b0}};
      kb_reg       <= {KBL_W{1'b0}};
      phase_reg    <= 3'd0;
      gap_reg      <= 2'd0;
    end else begin
      state_reg    <= state_next;
      dr_ready_reg <= (state_reg == ST_IDLE) & ~accept;
      dr_done_reg  <= (state_reg == ST_DONE);
      slot_reg     <= slot_next;
      kb_reg       <= kb_next;
      phase_reg    <= phase_next;
      gap_reg      <= gap_next;
    end
  end

  always @(posedge clk) begin
    if (rst || state_reg != ST_WAIT) begin
      wait_count_reg <= 6'd0;
    end else begin
      wait_count_reg <= wait_count_reg + 6'd1;
    end
  end

  // Items walked by the read or check loop, against ntiles x nkb at the last
  always @(posedge clk) begin
    if (rst || accept || (state_reg == ST_WAIT && wr_last)) begin
      item_count_reg <= 7'd0;
    end else if (rd_issue || ck_issue) begin
      item_count_reg <= item_count_reg + 7'd1;
    end
  end

  reg cmd_par_reg;

  always @(posedge clk) begin
    if (rst) begin
      acc_half_reg   <= 1'b0;
      stg_half_reg   <= 1'b0;
      par_half_reg   <= 1'b0;
      ntiles_reg     <= 4'd0;
      kb0_reg        <= {SK_KB_W{1'b0}};
      nkb_reg        <= {SK_NKB_W{1'b0}};
      cnt_expect_reg <= {SK_CNT_W{1'b0}};
      conv1_reg      <= 1'b0;
      cmd_par_reg    <= 1'b0;
    end else if (accept) begin
      // cfg_conv1 is taken with the command, because the job-level input
      // arrives late and fans out to every row select of the transform
      acc_half_reg <= dr_acc_half;
      stg_half_reg <= dr_stg_half;
      par_half_reg <= dr_par_half;
      ntiles_reg <= dr_ntiles;
      kb0_reg <= dr_kb0;
      nkb_reg <= dr_nkb;
      cnt_expect_reg <= dr_cnt_expect;
      conv1_reg <= cfg_conv1;
      cmd_par_reg    <= ^{cfg_conv1, dr_acc_half, dr_stg_half, dr_par_half, dr_ntiles, dr_kb0, dr_nkb,
                          dr_cnt_expect};
    end
  end

  // =========================================================================
  // Accumulator read issue
  // =========================================================================
  // Channels at or above K are forced to zero in the staging word
  wire    [SK_KB_W-1:0] kb_global = kb0_reg + {{(SK_KB_W - KBL_W) {1'b0}}, kb_reg};
  reg     [SK_NCOL-1:0] ch_mask;

  integer               j;

  always @(*) begin
    for (j = 0; j < SK_NCOL; j = j + 1) begin
      ch_mask[j] = ({kb_global, j[KBL_W-1:0]} < cfg_k);
    end
  end

  reg dacc_rd_en_reg;
  reg [ITEM_W-1:0] dacc_rd_addr_reg;
  reg dacc_rd_par_reg;
  reg dacc_kb_par_reg;
  reg dacc_guest_reg;
  reg [TAG_W-1:0] issue_tag_reg;

  // A sparse item reads its home word, then its guest word in the next cycle
  wire guest_issue = (SPARSE != 0) & dacc_rd_en_reg & ~dacc_guest_reg;
  wire home_read = dacc_rd_en_reg & ~dacc_guest_reg;

  // Home word slot x 8 + kb_local, guest word (slot + 4) x 8 + kb_local
  wire [ITEM_W-1:0] issue_addr = (SPARSE != 0) ? {1'b0, slot_reg[1:0], kb_reg} : {slot_reg, kb_reg};

  always @(posedge clk) begin
    if (rst) begin
      dacc_rd_en_reg <= 1'b0;
      dacc_guest_reg <= 1'b0;
    end else begin
      dacc_rd_en_reg <= rd_issue | guest_issue;
      dacc_guest_reg <= guest_issue;
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      dacc_rd_addr_reg <= issue_addr;
      dacc_rd_par_reg <= ^issue_addr;
      dacc_kb_par_reg <= ^kb_reg;
      issue_tag_reg <= {
        ^{ch_mask, last_item, kb_reg, slot_reg}, ch_mask, last_item, kb_reg, slot_reg
      };
    end else if (guest_issue) begin
      dacc_rd_addr_reg[ITEM_W-1] <= ~dacc_rd_addr_reg[ITEM_W-1];
      dacc_rd_par_reg <= ~dacc_rd_par_reg;
    end
  end

  assign dacc_rd_en   = dacc_rd_en_reg;
  assign dacc_rd_half = acc_half_reg;
  assign dacc_rd_addr = dacc_rd_addr_reg;

  // Data returns SK_SPAD_RD_LAT cycles after the request
  localparam integer RD_LAT = SK_SPAD_RD_LAT;

  reg [      RD_LAT-1:0] acc_pipe_valid;
  reg [      RD_LAT-1:0] acc_pipe_guest;
  reg [RD_LAT*TAG_W-1:0] acc_pipe_tag;

  always @(posedge clk) begin
    if (rst) begin
      acc_pipe_valid <= {RD_LAT{1'b0}};
      acc_pipe_guest <= {RD_LAT{1'b0}};
    end else begin
      acc_pipe_valid <= {acc_pipe_valid[RD_LAT-2:0], dacc_rd_en_reg};
      acc_pipe_guest <= {acc_pipe_guest[RD_LAT-2:0], dacc_guest_reg};
    end
  end

  always @(posedge clk) begin
    acc_pipe_tag <= {acc_pipe_tag[(RD_LAT-1)*TAG_W-1:0], issue_tag_reg};
  end

  wire             acc_capture = acc_pipe_valid[RD_LAT-1];
  wire             acc_guest = acc_pipe_guest[RD_LAT-1];
  wire [TAG_W-1:0] acc_tag = acc_pipe_tag[(RD_LAT-1)*TAG_W+:TAG_W];

  // Expected counts of the word, asked with its read. They return while the
  // scratchpad decodes the word, which drops the ECC flags of a word that no
  // block reaches, and are held one cycle to meet the data.
  reg [SK_NARR*SK_BLKCNT_W-1:0] cnt_data_reg;

  always @(posedge clk) begin
    cnt_data_reg <= cnt_rd_data;
  end

  assign cnt_rd_en    = (SPARSE != 0) & dacc_rd_en_reg;
  assign cnt_rd_kb    = dacc_rd_addr_reg[KBL_W-1:0];
  assign cnt_rd_guest = (SPARSE != 0) & dacc_guest_reg;

  // =========================================================================
  // Parameter read
  // =========================================================================
  reg [      PAR_LEAD-1:0] par_lead_valid;
  reg [PAR_LEAD*KBL_W-1:0] par_lead_kb;
  reg [      PAR_LEAD-1:0] par_lead_par;
  reg [        RD_LAT-1:0] par_pipe_valid;
  reg [     SK_PAR_DW-1:0] par_reg;

  always @(posedge clk) begin
    if (rst) begin
      par_lead_valid <= {PAR_LEAD{1'b0}};
      par_pipe_valid <= {RD_LAT{1'b0}};
    end else begin
      par_lead_valid <= {par_lead_valid[PAR_LEAD-2:0], home_read};
      par_pipe_valid <= {par_pipe_valid[RD_LAT-2:0], par_rd_en};
    end
  end

  always @(posedge clk) begin
    par_lead_kb  <= {par_lead_kb[(PAR_LEAD-1)*KBL_W-1:0], dacc_rd_addr_reg[KBL_W-1:0]};
    par_lead_par <= {par_lead_par[PAR_LEAD-2:0], dacc_kb_par_reg};
  end

  wire par_load = par_pipe_valid[RD_LAT-1];

  always @(posedge clk) begin
    if (par_load) begin
      par_reg <= par_rd_data;
    end
  end

  assign par_rd_en   = par_lead_valid[PAR_LEAD-1];
  assign par_rd_half = par_half_reg;
  assign par_rd_addr = par_lead_kb[(PAR_LEAD-1)*KBL_W+:KBL_W];

  // Bias, multiplier and shift fields of each channel
  wire [ SK_NCOL*SK_BIAS_W-1:0] par_bias;
  wire [ SK_NCOL*SK_MULT_W-1:0] par_mult;
  wire [SK_NCOL*SK_SHIFT_W-1:0] par_shift;

  genvar ch;

  generate
    for (ch = 0; ch < SK_NCOL; ch = ch + 1) begin : g_par
      assign par_bias[ch*SK_BIAS_W+:SK_BIAS_W] = par_reg[ch*SK_PARAM_W+:SK_BIAS_W];
      assign par_mult[ch*SK_MULT_W+:SK_MULT_W] = par_reg[ch*SK_PARAM_W+SK_BIAS_W+:SK_MULT_W];
      assign par_shift[ch*SK_SHIFT_W+:SK_SHIFT_W] =
          par_reg[ch*SK_PARAM_W+SK_BIAS_W+SK_MULT_W+:SK_SHIFT_W];
    end
  endgenerate

  // =========================================================================
  // Accumulator word decode
  // =========================================================================
  // The scratchpad passes the codeword on, and each word is decoded here,
  // where the output transform and the drain checks part. Each side then
  // registers its own copy, so no register holds decoded data that feeds
  // both.
  wire [SK_NARR*SK_ACCB_DW-1:0] acc_words;
  wire [SK_NARR*SK_ACCB_DW-1:0] drain_words;
  wire [M_W-1:0] acc_lanes;

  genvar p;
  genvar l;

  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_pos
      // The scratchpad port reports and counts errors, so the flags are unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SK_NLANE:0] single_unused;
      wire [SK_NLANE:0] double_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      sk_secded_word #(
          .LANES  (SK_NLANE),
          .LANE_DW(SK_ACC_W),
          .TAIL_DW(SK_CNT_W),
          .DW     (SK_ACCB_DW),
          .CW     (SK_ACCB_CW)
      ) u_dec (
          .code      (dacc_rd_data[p*SK_ACCB_CW+:SK_ACCB_CW]),
          .data      (acc_words[p*SK_ACCB_DW+:SK_ACCB_DW]),
          .single_err(single_unused),
          .double_err(double_unused)
      );

      // A sparse word that no block of the pass reaches holds stale data.
      // It is taken as zero, count included, so its checks pass.
      wire [SK_BLKCNT_W-1:0] blocks = cnt_data_reg[p*SK_BLKCNT_W+:SK_BLKCNT_W];
      wire                   unreached = (SPARSE != 0) && (blocks == {SK_BLKCNT_W{1'b0}});

      assign drain_words[p*SK_ACCB_DW+:SK_ACCB_DW] = unreached ? {SK_ACCB_DW{1'b0}} :
          acc_words[p*SK_ACCB_DW+:SK_ACCB_DW];

      for (l = 0; l < SK_NCOL; l = l + 1) begin : g_lane
        assign acc_lanes[(p*SK_NCOL+l)*SK_ACC_W+:SK_ACC_W] =
            drain_words[p*SK_ACCB_DW+l*SK_ACC_W+:SK_ACC_W];
      end
    end
  endgenerate

  // =========================================================================
  // Home and guest add, sparse build
  // =========================================================================
  // M of position p is the home word of array p plus the guest word of
  // array p + 1. Both words are registered after the decode, so the add has
  // its own stage, and the item enters the transform one cycle after its
  // guest word.
  wire             xf_in_valid;
  wire [TAG_W-1:0] xf_in_tag;
  wire [  M_W-1:0] xf_in_m;

  generate
    if (SPARSE != 0) begin : g_guest_add
      reg [  M_W-1:0] home_m_reg;
      reg [  M_W-1:0] guest_m_reg;
      reg             sum_valid_reg;
      reg [TAG_W-1:0] sum_tag_reg;

      always @(posedge clk) begin
        if (acc_capture && !acc_guest) begin
          home_m_reg <= acc_lanes;
        end
        if (acc_capture && acc_guest) begin
          guest_m_reg <= {acc_lanes[SK_NCOL*SK_ACC_W-1:0], acc_lanes[M_W-1:SK_NCOL*SK_ACC_W]};
          sum_tag_reg <= acc_tag;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          sum_valid_reg <= 1'b0;
        end else begin
          sum_valid_reg <= acc_capture & acc_guest;
        end
      end

      for (l = 0; l < SK_NARR * SK_NCOL; l = l + 1) begin : g_add
        assign xf_in_m[l*SK_ACC_W+:SK_ACC_W] = home_m_reg[l*SK_ACC_W+:SK_ACC_W] +
            guest_m_reg[l*SK_ACC_W+:SK_ACC_W];
      end

      assign xf_in_valid = sum_valid_reg;
      assign xf_in_tag   = sum_tag_reg;
    end else begin : g_dense_in
      assign xf_in_valid = acc_capture;
      assign xf_in_tag   = acc_tag;
      assign xf_in_m     = acc_lanes;
    end
  endgenerate

  // =========================================================================
  // Output transform
  // =========================================================================

  wire                     xf_y_valid;
  wire [        ROW_W-1:0] xf_y_row;
  wire [ ROW_N*SK_Y_W-1:0] xf_y_data;
  wire                     xf_q_valid;
  wire [        ROW_W-1:0] xf_q_row;
  wire [        TAG_W-1:0] xf_q_tag;
  wire [ROW_N*SK_YQ_W-1:0] xf_q_data;

  sk_out_xform #(
      .TAG_W(TAG_W)
  ) u_xform (
      .clk      (clk),
      .rst      (rst),
      .cfg_conv1(conv1_reg),
      .in_valid (xf_in_valid),
      .in_tag   (xf_in_tag),
      .in_m     (xf_in_m),
      .y_valid  (xf_y_valid),
      .y_row    (xf_y_row),
      .y_data   (xf_y_data),
      .q_valid  (xf_q_valid),
      .q_row    (xf_q_row),
      .q_tag    (xf_q_tag),
      .q_data   (xf_q_data)
  );

  // =========================================================================
  // Post-processing
  // =========================================================================
  wire                    rq_valid;
  wire [ TAG_W+ROW_W-1:0] rq_tag;
  wire [ROW_N*SK_D_W-1:0] rq_byte;

  sk_requant #(
      .TAG_W(TAG_W + ROW_W)
  ) u_requant (
      .clk      (clk),
      .rst      (rst),
      .cfg_relu (cfg_relu),
      .in_valid (xf_q_valid),
      .in_tag   ({xf_q_row, xf_q_tag}),
      .in_value (xf_q_data),
      .in_bias  (par_bias),
      .in_mult  (par_mult),
      .in_shift (par_shift),
      .out_valid(rq_valid),
      .out_tag  (rq_tag),
      .out_byte (rq_byte)
  );

  // =========================================================================
  // Staging write
  // =========================================================================
  wire [       ROW_W-1:0] rq_row = rq_tag[TAG_W+:ROW_W];
  wire                    rq_odd = rq_row[0];
  wire                    rq_last = rq_tag[TAG_LAST];
  wire [     SK_NCOL-1:0] rq_mask = rq_tag[TAG_MASK+:SK_NCOL];
  wire [ROW_N*SK_D_W-1:0] row_bytes;

  generate
    for (l = 0; l < ROW_N; l = l + 1) begin : g_mask
      assign row_bytes[l*SK_D_W+:SK_D_W] = rq_mask[l%SK_NCOL] ? rq_byte[l*SK_D_W+:SK_D_W] :
          {SK_D_W{1'b0}};
    end
  endgenerate

  reg [ROW_N*SK_D_W-1:0] row0_reg;
  reg stg_wr_en_reg;
  reg wr_last_reg;
  reg [SK_STG_AW-1:0] stg_wr_addr_reg;
  reg stg_wr_par_reg;
  reg [SK_STG_DW-1:0] stg_wr_data_reg;

  // Staging word slot x 8 + kb_local, or (slot x 8 + kb_local) x 4 + dy
  wire [ITEM_W-1:0] rq_item = {rq_tag[TAG_SLOT+:SK_SLOT_W], rq_tag[TAG_KB+:KBL_W]};
  wire [   SK_STG_AW-1:0] rq_addr = conv1_reg ? {rq_item, rq_row[ROW_W-1:1]} :
      {{(SK_STG_AW - ITEM_W) {1'b0}}, rq_item};

  always @(posedge clk) begin
    if (rst) begin
      stg_wr_en_reg <= 1'b0;
      wr_last_reg   <= 1'b0;
    end else begin
      stg_wr_en_reg <= rq_valid & rq_odd;
      wr_last_reg   <= rq_valid & rq_odd & rq_last & (rq_row == last_row);
    end
  end

  always @(posedge clk) begin
    if (rq_valid && !rq_odd) begin
      row0_reg <= row_bytes;
    end
    if (rq_valid && rq_odd) begin
      stg_wr_addr_reg <= rq_addr;
      stg_wr_par_reg  <= ^rq_addr;
      stg_wr_data_reg <= {row_bytes, row0_reg};
    end
  end

  assign wr_last     = wr_last_reg;
  assign stg_wr_en   = stg_wr_en_reg;
  assign stg_wr_half = stg_half_reg;
  assign stg_wr_addr = stg_wr_addr_reg;
  assign stg_wr_data = stg_wr_data_reg;

  // =========================================================================
  // Staging check
  // =========================================================================
  // A 1x1 drain, and a sparse 3x3 drain, write at most every second cycle,
  // so each word is read back 3 cycles after its write, between the next two
  // writes. The word has then left the bank's write buffer for the RAM. A
  // sparse pass is short, so a read-back after the last write would set the
  // pace of the pass pipeline.
  localparam integer CK_DLY = 2;

  reg  [          CK_DLY-1:0] wr_dly_valid;
  reg  [          CK_DLY-1:0] wr_dly_last;
  reg  [CK_DLY*SK_STG_AW-1:0] wr_dly_addr;
  reg                         ck_rd_en_reg;
  reg  [       SK_STG_AW-1:0] ck_rd_addr_reg;
  reg                         ck_last_reg;
  reg  [          RD_LAT-1:0] ck_pipe_valid;
  reg  [          RD_LAT-1:0] ck_pipe_last;
  reg  [RD_LAT*SK_STG_AW-1:0] ck_pipe_addr;

  wire                        ck_follow = check_follow & wr_dly_valid[CK_DLY-1];

  always @(posedge clk) begin
    if (rst) begin
      wr_dly_valid  <= {CK_DLY{1'b0}};
      wr_dly_last   <= {CK_DLY{1'b0}};
      ck_rd_en_reg  <= 1'b0;
      ck_last_reg   <= 1'b0;
      ck_pipe_valid <= {RD_LAT{1'b0}};
      ck_pipe_last  <= {RD_LAT{1'b0}};
    end else begin
      wr_dly_valid  <= {wr_dly_valid[CK_DLY-2:0], stg_wr_en_reg};
      wr_dly_last   <= {wr_dly_last[CK_DLY-2:0], wr_last_reg};
      ck_rd_en_reg  <= ck_issue | ck_follow;
      ck_last_reg   <= (ck_issue & last_item) | (ck_follow & wr_dly_last[CK_DLY-1]);
      ck_pipe_valid <= {ck_pipe_valid[RD_LAT-2:0], ck_rd_en_reg};
      ck_pipe_last  <= {ck_pipe_last[RD_LAT-2:0], ck_last_reg};
    end
  end

  always @(posedge clk) begin
    wr_dly_addr <= {wr_dly_addr[(CK_DLY-1)*SK_STG_AW-1:0], stg_wr_addr_reg};
    if (ck_issue) begin
      ck_rd_addr_reg <= {{(SK_STG_AW - ITEM_W) {1'b0}}, slot_reg, kb_reg};
    end else if (ck_follow) begin
      ck_rd_addr_reg <= wr_dly_addr[(CK_DLY-1)*SK_STG_AW+:SK_STG_AW];
    end
    ck_pipe_addr <= {ck_pipe_addr[(RD_LAT-1)*SK_STG_AW-1:0], ck_rd_addr_reg};
  end

  wire ck_sample = ck_pipe_valid[RD_LAT-1];
  wire [SK_STG_AW-1:0] ck_addr = ck_pipe_addr[(RD_LAT-1)*SK_STG_AW+:SK_STG_AW];
  wire [SK_SLOT_W-1:0] ck_slot = conv1_reg ? ck_addr[SK_STG_AW-1-:SK_SLOT_W] :
      ck_addr[KBL_W+:SK_SLOT_W];
  wire stg_dbe = ck_sample & stg_ck_rd_dbe;

  assign ck_last_sample = ck_pipe_last[RD_LAT-1];
  assign stg_ck_rd_en   = ck_rd_en_reg;
  assign stg_ck_rd_half = stg_half_reg;
  assign stg_ck_rd_addr = ck_rd_addr_reg;

  // =========================================================================
  // Address and tag checks
  // =========================================================================
  // Parity covers the held command, the accumulator and parameter read
  // addresses, the item tag and the staging write address. The loop
  // position must lie inside the pass and reach its last item after exactly
  // ntiles x nkb items, the last write must come within WAIT_BOUND, and the
  // rows of every item must leave the output transform in order.
  localparam integer AC_CMD = 0;
  localparam integer AC_LOOP = 1;
  localparam integer AC_ACC = 2;
  localparam integer AC_TAG = 3;
  localparam integer AC_ROW = 4;
  localparam integer AC_STG = 5;
  localparam integer AC_N = 6;

  reg [ROW_W-1:0] row_expect_reg;
  reg [AC_N-1:0] ac_fail_reg;
  reg [SK_SLOT_W-1:0] ac_slot_reg;
  reg ac_seen_reg;

  wire loop_issue = rd_issue | ck_issue;
  wire [7:0] items = ntiles_reg * nkb_reg;
  wire loop_out = ({1'b0, slot_reg} >= ntiles_reg) | ({1'b0, kb_reg} >= nkb_reg);
  wire loop_short = last_item & ({1'b0, item_count_reg} + 8'd1 != items);
  wire             cmd_bad = ^{conv1_reg, acc_half_reg, stg_half_reg, par_half_reg, ntiles_reg, kb0_reg,
                               nkb_reg, cnt_expect_reg, cmd_par_reg};
  wire [AC_N-1:0] ac_fail;

  // The command is checked until the last write or check read is issued, so
  // that its report still comes before dr_done
  wire cmd_live = (state_reg == ST_DRAIN) | (state_reg == ST_WAIT) | (state_reg == ST_CHECK);

  assign ac_fail[AC_CMD] = cmd_live & cmd_bad;
  assign ac_fail[AC_LOOP] = (loop_issue & (loop_out | loop_short)) | wait_lost;
  assign ac_fail[AC_ACC]  = (dacc_rd_en_reg & (^{dacc_rd_addr_reg, dacc_rd_par_reg})) |
      (par_rd_en & (^{par_rd_addr, par_lead_par[PAR_LEAD-1]}));
  assign ac_fail[AC_TAG] = rq_valid & (rq_tag[TAG_PAR] != ^rq_tag[TAG_PAR-1:0]);
  assign ac_fail[AC_ROW] = rq_valid & (rq_row != row_expect_reg);
  assign ac_fail[AC_STG] = stg_wr_en_reg & (^{stg_wr_addr_reg, stg_wr_par_reg});

  // A slot taken from a flipped field may lie outside the pass
  wire [SK_SLOT_W-1:0] stg_wr_slot = conv1_reg ? stg_wr_addr_reg[SK_STG_AW-1-:SK_SLOT_W] :
      stg_wr_addr_reg[KBL_W+:SK_SLOT_W];
  wire [SK_SLOT_W-1:0] ac_slot_raw = ac_fail[AC_STG] ? stg_wr_slot :
      (ac_fail[AC_TAG] | ac_fail[AC_ROW]) ? rq_tag[TAG_SLOT+:SK_SLOT_W] : slot_reg;
  wire [SK_SLOT_W-1:0] ac_slot = ({1'b0, ac_slot_raw} < ntiles_reg) ? ac_slot_raw :
      {SK_SLOT_W{1'b0}};

  always @(posedge clk) begin
    if (rst || accept) begin
      row_expect_reg <= {ROW_W{1'b0}};
    end else if (rq_valid) begin
      row_expect_reg <= (row_expect_reg == last_row) ? {ROW_W{1'b0}} : row_expect_reg + 1'b1;
    end
  end

  // One report per drain
  always @(posedge clk) begin
    if (rst || accept) begin
      ac_fail_reg <= {AC_N{1'b0}};
      ac_seen_reg <= 1'b0;
    end else begin
      ac_fail_reg <= ac_seen_reg ? {AC_N{1'b0}} : ac_fail;
      ac_seen_reg <= ac_seen_reg | (|ac_fail);
    end
  end

  always @(posedge clk) begin
    ac_slot_reg <= ac_slot;
  end

  wire                 ac_err_valid = |ac_fail_reg;

  // =========================================================================
  // Checks and fault report
  // =========================================================================
  wire                 chk_err_valid;
  wire [ SK_SRC_W-1:0] chk_err_src;
  wire [SK_KIND_W-1:0] chk_err_kind;
  wire [SK_SLOT_W-1:0] chk_err_slot;
  wire [         31:0] chk_err_syndrome;

  sk_out_check #(
      .SPARSE(SPARSE)
  ) u_check (
      .clk         (clk),
      .rst         (rst),
      .cfg_conv1   (conv1_reg),
      .cnt_expect  (cnt_expect_reg),
      .in_valid    (acc_capture),
      .in_guest    (acc_guest),
      .in_slot     (acc_tag[TAG_SLOT+:SK_SLOT_W]),
      .in_expect   (cnt_data_reg),
      .in_word     (drain_words),
      .y_valid     (xf_y_valid),
      .y_row       (xf_y_row),
      .y_data      (xf_y_data),
      .err_valid   (chk_err_valid),
      .err_src     (chk_err_src),
      .err_kind    (chk_err_kind),
      .err_slot    (chk_err_slot),
      .err_syndrome(chk_err_syndrome)
  );

  reg                 out_err_valid_reg;
  reg [ SK_SRC_W-1:0] out_err_src_reg;
  reg [SK_KIND_W-1:0] out_err_kind_reg;
  reg [SK_SLOT_W-1:0] out_err_slot_reg;
  reg [         31:0] out_err_syndrome_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_err_valid_reg <= 1'b0;
    end else begin
      out_err_valid_reg <= chk_err_valid | ac_err_valid | stg_dbe;
    end
  end

  // The syndrome of a staging double error is the word address
  always @(posedge clk) begin
    if (chk_err_valid) begin
      out_err_src_reg      <= chk_err_src;
      out_err_kind_reg     <= chk_err_kind;
      out_err_slot_reg     <= chk_err_slot;
      out_err_syndrome_reg <= chk_err_syndrome;
    end else if (ac_err_valid) begin
      out_err_src_reg      <= SK_SRC_OUT_XFORM;
      out_err_kind_reg     <= SK_KIND_ADDR;
      out_err_slot_reg     <= ac_slot_reg;
      out_err_syndrome_reg <= {{(32 - AC_N) {1'b0}}, ac_fail_reg};
    end else begin
      out_err_src_reg      <= SK_SRC_STG_RAM;
      out_err_kind_reg     <= SK_KIND_RAM_DBE;
      out_err_slot_reg     <= ck_slot;
      out_err_syndrome_reg <= {{(32 - SK_STG_AW) {1'b0}}, ck_addr};
    end
  end

  assign out_err_valid    = out_err_valid_reg;
  assign out_err_src      = out_err_src_reg;
  assign out_err_kind     = out_err_kind_reg;
  assign out_err_slot     = out_err_slot_reg;
  assign out_err_syndrome = out_err_syndrome_reg;

  assign dr_ready         = dr_ready_reg;
  assign dr_done          = dr_done_reg;

endmodule
