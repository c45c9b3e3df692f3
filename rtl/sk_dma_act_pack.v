// ---------------------------------------------------------------------------
// sk_dma_act_pack.v : byte realignment and activation bank mapping
// ---------------------------------------------------------------------------
module sk_dma_act_pack (
    clk,
    rst,
    flush,
    cfg_cb,
    cfg_bank_cols,
    grp_last,
    c_tail,
    cb_tail,
    half,
    run_push,
    run_entry,
    runs_full,
    beat_valid,
    beat_ready,
    beat_data,
    empty_done,
    af_done,
    act_wr_en,
    act_wr_half,
    act_wr_addr,
    act_wr_data,
    idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PW = SK_PATCH_W;
  localparam integer RUN_W = 1 + 5 + 3 * PW;
  localparam integer WORD_W = SK_ACT_DW;
  localparam integer GROUP_W = 4 * WORD_W;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [SK_BCOL_W-1:0] cfg_bank_cols;
  input wire [5:0] grp_last;
  input wire [5:0] c_tail;
  input wire [2:0] cb_tail;
  input wire half;
  input wire run_push;
  input wire [RUN_W-1:0] run_entry;
  output wire runs_full;
  input wire beat_valid;
  output wire beat_ready;
  input wire [SK_AXI_DW-1:0] beat_data;
  input wire empty_done;
  output wire af_done;
  output wire [SK_ACT_BANKS-1:0] act_wr_en;
  output wire act_wr_half;
  output wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
  output wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
  output wire idle;

  // =========================================================================
  // Run and beat queues
  // =========================================================================
  wire [RUN_W-1:0] run_head;
  wire             runs_empty;
  wire [      4:0] runs_count;
  wire             run_pop;

  sk_fifo #(
      .WIDTH(RUN_W),
      .DEPTH(16),
      .AW   (4),
      .PEEK (1),
      .PW   (1)
  ) u_runs (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (run_push),
      .push_data(run_entry),
      .pop      (run_pop),
      .peek_data(run_head),
      .count    (runs_count)
  );

  assign runs_full  = runs_count == 5'd16;
  assign runs_empty = runs_count == 5'd0;


  wire [            1:0] beat_pops;
  wire [2*SK_AXI_DW-1:0] window;
  wire [            2:0] beat_count;
  wire                   beats_full;
  wire                   beats_empty;

  sk_fifo #(
      .WIDTH(SK_AXI_DW),
      .DEPTH(4),
      .AW   (2),
      .PEEK (2),
      .PW   (2)
  ) u_beats (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .push     (beat_valid),
      .push_data(beat_data),
      .pop      (beat_pops),
      .peek_data(window),
      .count    (beat_count)
  );

  assign beats_full  = beat_count == 3'd4;
  assign beats_empty = beat_count == 3'd0;


  wire [PW-1:0] run_ly = run_head[0+:PW];
  wire [PW-1:0] run_lx = run_head[PW+:PW];
  wire [PW-1:0] run_npix = run_head[2*PW+:PW];
  wire [   4:0] run_s0 = run_head[3*PW+:5];
  wire          run_last = run_head[RUN_W-1];

  // =========================================================================
  // Stepper, one group of up to four words of a pixel per cycle
  // =========================================================================
  reg           started_reg;
  reg  [   4:0] ptr_reg;
  reg  [PW-1:0] lx_reg;
  reg  [PW-1:0] pix_reg;
  reg  [   5:0] grp_reg;

  wire [   4:0] ptr = started_reg ? ptr_reg : run_s0;
  wire [PW-1:0] lx = started_reg ? lx_reg : run_lx;
  wire          grp_end = grp_reg == grp_last;
  wire [   5:0] take = grp_end ? c_tail : 6'd32;
  wire [   2:0] nwords = grp_end ? cb_tail : 3'd4;
  wire          run_end = grp_end && pix_reg == run_npix - 1'b1;
  wire [   5:0] sum = {1'b0, ptr} + take;
  wire          need_two = sum > 6'd32;
  wire          have = need_two ? beat_count >= 3'd2 : !beats_empty;
  wire          step = !runs_empty && have && !flush;

  // The tail beat of a run is dropped even when partly used
  assign beat_pops = !step ? 2'd0 : run_end ? (need_two ? 2'd2 : 2'd1) : {1'b0, sum[5]};
  assign run_pop   = step && run_end;

  always @(posedge clk) begin
    if (rst || flush) begin
      started_reg <= 1'b0;
      pix_reg     <= {PW{1'b0}};
      grp_reg     <= 6'd0;
    end else if (step) begin
      started_reg <= !run_end;
      if (run_end) begin
        pix_reg <= {PW{1'b0}};
        grp_reg <= 6'd0;
      end else if (grp_end) begin
        pix_reg <= pix_reg + 1'b1;
        grp_reg <= 6'd0;
      end else begin
        grp_reg <= grp_reg + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (step) begin
      ptr_reg <= sum[4:0];
      lx_reg  <= grp_end ? lx + 1'b1 : lx;
    end
  end

  // =========================================================================
  // Stage 1: barrel shift
  // =========================================================================
  reg                s1_valid_reg;
  reg                s1_last_reg;
  reg  [GROUP_W-1:0] s1_data_reg;
  reg  [        5:0] s1_take_reg;
  reg  [        2:0] s1_nwords_reg;
  reg  [        1:0] s1_row_reg;
  reg  [        1:0] s1_rot_reg;
  reg  [        6:0] s1_pixgrp_reg;
  reg  [        5:0] s1_grp_reg;

  // A bank half holds at most 8 bank rows of 8 groups (a 1x1 8X8 region), so
  // the group index fits 6 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        7:0] row_start = {1'b0, run_ly[PW-1:2]} * {1'b0, cfg_bank_cols};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        6:0] pixgrp = {1'b0, row_start[5:0]} + {3'd0, lx[PW-1:2]};

  always @(posedge clk) begin
    if (rst || flush) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= step;
  end

  always @(posedge clk) begin
    if (step) begin
      s1_data_reg   <= window[ptr*8+:GROUP_W];
      s1_last_reg   <= run_end && run_last;
      s1_take_reg   <= take;
      s1_nwords_reg <= nwords;
      s1_row_reg    <= run_ly[1:0];
      s1_rot_reg    <= lx[1:0];
      s1_pixgrp_reg <= pixgrp;
      s1_grp_reg    <= grp_reg;
    end
  end

  // =========================================================================
  // Stage 2: channel mask and word address
  // =========================================================================
  reg                  s2_valid_reg;
  reg                  s2_last_reg;
  reg  [  GROUP_W-1:0] s2_data_reg;
  reg  [          3:0] s2_wen_reg;
  reg  [          1:0] s2_row_reg;
  reg  [          1:0] s2_rot_reg;
  reg  [SK_ACT_AW-1:0] s2_addr_reg;

  wire [  GROUP_W-1:0] byte_mask;
  wire [         15:0] pixel_base = {9'd0, s1_pixgrp_reg} * {7'd0, cfg_cb};
  /* verilator lint_off UNUSEDSIGNAL */  // the region shape keeps a patch inside one bank half
  wire [         15:0] word_addr = pixel_base + {8'd0, s1_grp_reg, 2'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  genvar i;
  generate
    for (i = 0; i < SK_BEAT_BYTES; i = i + 1) begin : g_mask
      assign byte_mask[i*8+:8] = {8{i < s1_take_reg}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_data_reg <= s1_data_reg & byte_mask;
      s2_wen_reg  <= {s1_nwords_reg > 3'd3, s1_nwords_reg > 3'd2, s1_nwords_reg > 3'd1, 1'b1};
      s2_row_reg  <= s1_row_reg;
      s2_rot_reg  <= s1_rot_reg;
      s2_addr_reg <= word_addr[SK_ACT_AW-1:0];
      s2_last_reg <= s1_last_reg;
    end
  end

  // =========================================================================
  // Stage 3: bank mux
  // =========================================================================
  // The four banks of one column receive the same word and address, so data
  // and address are registered per column and only the enables per bank.
  reg [SK_ACT_BANKS-1:0] wr_en_reg;
  reg [4*SK_ACT_AW-1:0] col_addr_reg;
  reg [4*SK_ACT_DW-1:0] col_data_reg;
  reg done_reg;

  // Bank column c takes word (c - lx) mod 4 of the group
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_col
      wire [1:0] word = i[1:0] - s2_rot_reg;

      always @(posedge clk) begin
        col_addr_reg[i*SK_ACT_AW+:SK_ACT_AW] <= s2_addr_reg + {{(SK_ACT_AW - 2) {1'b0}}, word};
        col_data_reg[i*SK_ACT_DW+:SK_ACT_DW] <= s2_data_reg[word*WORD_W+:WORD_W];
      end
    end

    for (i = 0; i < SK_ACT_BANKS; i = i + 1) begin : g_bank
      localparam integer BANK_ROW = i / 4;
      localparam integer BANK_COL = i % 4;
      wire [1:0] word = BANK_COL[1:0] - s2_rot_reg;

      always @(posedge clk) begin
        if (rst || flush) wr_en_reg[i] <= 1'b0;
        else wr_en_reg[i] <= s2_valid_reg && s2_row_reg == BANK_ROW[1:0] && s2_wen_reg[word];
      end

      assign act_wr_addr[i*SK_ACT_AW+:SK_ACT_AW] = col_addr_reg[BANK_COL*SK_ACT_AW+:SK_ACT_AW];
      assign act_wr_data[i*SK_ACT_DW+:SK_ACT_DW] = col_data_reg[BANK_COL*SK_ACT_DW+:SK_ACT_DW];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush) done_reg <= 1'b0;
    else done_reg <= (s2_valid_reg && s2_last_reg) || empty_done;
  end

  assign beat_ready  = !beats_full;
  assign af_done     = done_reg;
  assign act_wr_en   = wr_en_reg;
  assign act_wr_half = half;
  assign idle        = runs_empty && beats_empty && !s1_valid_reg && !s2_valid_reg && !done_reg;

endmodule
