// ---------------------------------------------------------------------------
// sk_spad.v : scratchpad RAMs with SECDED and error reports
// ---------------------------------------------------------------------------
module sk_spad #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    act_wr_en,
    act_wr_half,
    act_wr_addr,
    act_wr_data,
    act_rd_en,
    act_rd_half,
    act_rd_addr,
    act_rd_data,
    vb_wr_en,
    vb_wr_half,
    vb_wr_addr,
    vb_wr_data,
    vb_rd_en,
    vb_rd_half,
    vb_rd_addr,
    vb_rd_data,
    svb_rd_en,
    svb_rd_guest,
    svb_rd_addr,
    wt_wr_en,
    wt_wr_half,
    wt_wr_row,
    wt_wr_data,
    wt_rd_en,
    wt_rd_half,
    wt_rd_row,
    wt_rd_data,
    wb_wr_en,
    wb_wr_lane,
    wb_wr_addr,
    wb_wr_data,
    wb_rd_en,
    wb_rd_addr,
    wb_rd_data,
    bl_wr_en,
    bl_wr_lane,
    bl_wr_addr,
    bl_wr_data,
    bl_rd_en,
    bl_rd_addr,
    bl_rd_data,
    wb_array_dbe,
    wb_array_addr,
    bl_array_dbe,
    par_wr_en,
    par_wr_half,
    par_wr_addr,
    par_wr_data,
    par_rd_en,
    par_rd_half,
    par_rd_addr,
    par_rd_data,
    acc_rd_en,
    acc_rd_half,
    acc_rd_addr,
    acc_rd_data,
    acc_wr_en,
    acc_wr_half,
    acc_wr_addr,
    acc_wr_data,
    sacc_rd_en,
    sacc_rd_addr,
    sacc_wr_en,
    sacc_wr_addr,
    dacc_rd_en,
    dacc_rd_half,
    dacc_rd_addr,
    dacc_rd_data,
    dacc_rd_skip,
    stg_wr_en,
    stg_wr_half,
    stg_wr_addr,
    stg_wr_data,
    stg_ck_rd_en,
    stg_ck_rd_half,
    stg_ck_rd_addr,
    stg_ck_rd_dbe,
    stg_rd_en,
    stg_rd_half,
    stg_rd_addr,
    stg_rd_data,
    corr_inc,
    sp_err_valid,
    sp_err_src,
    sp_err_half,
    sp_err_addr
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst;

  // Activation
  input wire [SK_ACT_BANKS-1:0] act_wr_en;
  input wire act_wr_half;
  input wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
  input wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
  input wire [SK_ACT_BANKS-1:0] act_rd_en;
  input wire act_rd_half;
  input wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_rd_addr;
  output wire [SK_ACT_BANKS*SK_ACT_CW-1:0] act_rd_data;

  // V buffer
  input wire vb_wr_en;
  input wire vb_wr_half;
  input wire [SK_VB_AW-1:0] vb_wr_addr;
  input wire [SK_NARR*SK_VB_DW-1:0] vb_wr_data;
  input wire vb_rd_en;
  input wire vb_rd_half;
  input wire [SK_VB_AW-1:0] vb_rd_addr;
  output wire [SK_NARR*SK_VB_DW-1:0] vb_rd_data;
  input wire [SK_NARR-1:0] svb_rd_en;
  input wire [SK_NARR-1:0] svb_rd_guest;
  input wire [SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;

  // Weight store
  input wire wt_wr_en;
  input wire wt_wr_half;
  input wire [SK_WT_AW-1:0] wt_wr_row;
  input wire [SK_WT_DW-1:0] wt_wr_data;
  input wire wt_rd_en;
  input wire wt_rd_half;
  input wire [SK_WT_AW-1:0] wt_rd_row;
  output wire [SK_WT_CW-1:0] wt_rd_data;

  // Sparse weight banks and block lists
  input wire [SK_NARR-1:0] wb_wr_en;
  input wire [SK_NARR-1:0] wb_wr_lane;
  input wire [2*SK_WB_AW-1:0] wb_wr_addr;
  input wire [2*SK_WB_DW-1:0] wb_wr_data;
  input wire [SK_NARR-1:0] wb_rd_en;
  input wire [SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  output wire [SK_NARR*SK_WB_CW-1:0] wb_rd_data;
  input wire [SK_NARR-1:0] bl_wr_en;
  input wire [SK_NARR-1:0] bl_wr_lane;
  input wire [2*SK_BL_AW-1:0] bl_wr_addr;
  input wire [2*SK_BL_DW-1:0] bl_wr_data;
  input wire [SK_NARR-1:0] bl_rd_en;
  input wire [SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  output wire [SK_NARR*SK_BL_DW-1:0] bl_rd_data;
  output wire [SK_NARR-1:0] wb_array_dbe;
  output wire [SK_NARR*SK_WB_AW-1:0] wb_array_addr;
  output wire [SK_NARR-1:0] bl_array_dbe;

  // Parameters
  input wire par_wr_en;
  input wire par_wr_half;
  input wire [SK_PAR_AW-1:0] par_wr_addr;
  input wire [SK_PAR_DW-1:0] par_wr_data;
  input wire par_rd_en;
  input wire par_rd_half;
  input wire [SK_PAR_AW-1:0] par_rd_addr;
  output wire [SK_PAR_DW-1:0] par_rd_data;

  // Accumulator
  input wire acc_rd_en;
  input wire acc_rd_half;
  input wire [SK_ACCB_AW-1:0] acc_rd_addr;
  output wire [SK_NARR*SK_ACCB_DW-1:0] acc_rd_data;
  input wire acc_wr_en;
  input wire acc_wr_half;
  input wire [SK_ACCB_AW-1:0] acc_wr_addr;
  input wire [SK_NARR*SK_ACCB_DW-1:0] acc_wr_data;
  input wire [SK_NARR-1:0] sacc_rd_en;
  input wire [SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  input wire [SK_NARR-1:0] sacc_wr_en;
  input wire [SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  input wire dacc_rd_en;
  input wire dacc_rd_half;
  input wire [SK_ACCB_AW-1:0] dacc_rd_addr;
  output wire [SK_NARR*SK_ACCB_CW-1:0] dacc_rd_data;
  input wire [SK_NARR-1:0] dacc_rd_skip;

  // Staging
  input wire stg_wr_en;
  input wire stg_wr_half;
  input wire [SK_STG_AW-1:0] stg_wr_addr;
  input wire [SK_STG_DW-1:0] stg_wr_data;
  input wire stg_ck_rd_en;
  input wire stg_ck_rd_half;
  input wire [SK_STG_AW-1:0] stg_ck_rd_addr;
  output wire stg_ck_rd_dbe;
  input wire stg_rd_en;
  input wire stg_rd_half;
  input wire [SK_STG_AW-1:0] stg_rd_addr;
  output wire [SK_STG_DW-1:0] stg_rd_data;

  // Error reports
  output wire [4:0] corr_inc;
  output wire sp_err_valid;
  output wire [SK_SRC_W-1:0] sp_err_src;
  output wire sp_err_half;
  output wire [31:0] sp_err_addr;

  function integer check_bits;
    input integer width;
    begin
      if (width <= 4) check_bits = 4;
      else if (width <= 11) check_bits = 5;
      else if (width <= 26) check_bits = 6;
      else if (width <= 57) check_bits = 7;
      else if (width <= 120) check_bits = 8;
      else if (width <= 247) check_bits = 9;
      else check_bits = 10;
    end
  endfunction

  // Lowest set flag of up to 16
  function [3:0] first_set;
    input [15:0] flags;
    integer index;
    begin
      first_set = 4'd0;
      for (index = 15; index >= 0; index = index - 1) begin
        if (flags[index]) first_set = index[3:0];
      end
    end
  endfunction

  // =========================================================================
  // Word formats
  // =========================================================================
  localparam integer ACT_CW = SK_ACT_DW + check_bits(SK_ACT_DW);
  localparam integer VB_CW = SK_VB_DW + check_bits(SK_VB_DW);

  localparam integer WT_LANE_DW = 64;
  localparam integer WT_LANES = SK_WT_DW / WT_LANE_DW;
  localparam integer WT_CW = WT_LANES * (WT_LANE_DW + check_bits(WT_LANE_DW));

  localparam integer PAR_LANES = SK_NCOL;
  localparam integer PAR_CW = PAR_LANES * (SK_PARAM_W + check_bits(SK_PARAM_W));

  localparam integer ACC_CODES = SK_NLANE + 1;
  localparam integer ACC_LANE_CW = SK_ACC_W + check_bits(SK_ACC_W);
  localparam integer ACC_CNT_CW = SK_CNT_W + check_bits(SK_CNT_W);
  localparam integer ACC_CW = SK_NLANE * ACC_LANE_CW + ACC_CNT_CW;

  localparam integer STG_LANE_DW = 64;
  localparam integer STG_LANES = SK_STG_DW / STG_LANE_DW;
  localparam integer STG_CW = STG_LANES * (STG_LANE_DW + check_bits(STG_LANE_DW));

  localparam integer ACT_DEPTH = 1 << SK_ACT_AW;
  localparam integer VB_BANK_AW = (SPARSE != 0) ? SK_SVB_AW : SK_VB_AW;
  localparam integer VB_BANK_DEPTH = 1 << VB_BANK_AW;
  localparam integer WT_DEPTH = 1 << SK_WT_AW;
  localparam integer PAR_DEPTH = 1 << SK_PAR_AW;
  localparam integer ACCB_DEPTH = 1 << SK_ACCB_AW;
  localparam integer STG_DEPTH = 1 << SK_STG_AW;

  genvar b;

  // RAM arrays, where a testbench can flip stored bits (b bank or array, h
  // half). Codeword n of a word sits at [n x its width +: its width] as
  // {check, data}.
  //   g_act[b].u_bank.g_one_port.g_half[h].u_ram.mem   1 x 72 bits
  //   g_vb[b].u_bank.g_one_port.g_half[h].u_ram.mem    1 x 104 bits, dense
  //                                                    2 x 104 bits, sparse
  //   u_wt.g_one_port.g_half[h].u_ram.mem              9 x 72 bits
  //   u_par.g_one_port.g_half[h].u_ram.mem             8 x 78 bits
  //   g_acc[b].u_bank.g_two_port.g_half[h].u_ram.mem   9 x 39 + 14 bits
  //   u_stg.g_one_port.g_half[h].u_ram.mem             4 x 72 bits
  //   g_sparse.u_sparse.g_array[b].u_wb and u_bl       in sk_spad_sparse
  // In the sparse build g_vb[b].u_bank holds 32 words, home V in codeword 0
  // and guest V in codeword 1.

  // =========================================================================
  // Activation banks
  // =========================================================================
  wire [SK_ACT_BANKS-1:0] act_dec_dbe;
  wire [SK_ACT_BANKS-1:0] act_dec_half;
  wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_dec_addr;
  wire [SK_ACT_BANKS-1:0] act_sbe;

  generate
    for (b = 0; b < SK_ACT_BANKS; b = b + 1) begin : g_act
      wire [2*ACT_CW-1:0] code;
      wire                port_dbe_unused;

      sk_spad_bank #(
          .LANES   (1),
          .LANE_DW (SK_ACT_DW),
          .TAIL_DW (0),
          .DW      (SK_ACT_DW),
          .CW      (ACT_CW),
          .AW      (SK_ACT_AW),
          .DEPTH   (ACT_DEPTH),
          .TWO_PORT(0)
      ) u_bank (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (act_wr_en[b]),
          .wr_half(act_wr_half),
          .wr_addr(act_wr_addr[b*SK_ACT_AW+:SK_ACT_AW]),
          .wr_data(act_wr_data[b*SK_ACT_DW+:SK_ACT_DW]),
          .rd_en  ({act_rd_en[b] & act_rd_half, act_rd_en[b] & ~act_rd_half}),
          .rd_addr({2{act_rd_addr[b*SK_ACT_AW+:SK_ACT_AW]}}),
          .rd_code(code)
      );

      sk_spad_port #(
          .LANES    (1),
          .LANE_DW  (SK_ACT_DW),
          .TAIL_DW  (0),
          .DW       (SK_ACT_DW),
          .CW       (ACT_CW),
          .NCODE    (1),
          .AW       (SK_ACT_AW),
          .ZERO_IDLE(1),
          .CODE_OUT (1),
          .OUT_W    (ACT_CW)
      ) u_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (act_rd_en[b]),
          .req_half(act_rd_half),
          .req_addr(act_rd_addr[b*SK_ACT_AW+:SK_ACT_AW]),
          .code    (code),
          .dec_dbe (act_dec_dbe[b]),
          .dec_half(act_dec_half[b]),
          .dec_addr(act_dec_addr[b*SK_ACT_AW+:SK_ACT_AW]),
          .data    (act_rd_data[b*ACT_CW+:ACT_CW]),
          .sbe     (act_sbe[b]),
          .dbe     (port_dbe_unused)
      );
    end
  endgenerate

  // =========================================================================
  // V buffer
  // =========================================================================
  // In the sparse build a word of array b holds two codewords, its home V
  // (codeword 0) and the guest V of position b - 1 (codeword 1), addressed
  // {cb_local, slot}. Both come from one window and are written together.
  // The fill and the walk never share a half, so a walk read never waits on
  // a write.
  wire [SK_NARR-1:0] vb_dec_dbe;
  wire [SK_NARR-1:0] vb_dec_half;
  wire [SK_NARR*SK_VB_AW-1:0] vb_dec_addr;
  wire [SK_NARR-1:0] vb_sbe;

  localparam integer VB_WORD_CODES = (SPARSE != 0) ? 2 : 1;

  generate
    for (b = 0; b < SK_NARR; b = b + 1) begin : g_vb
      wire [VB_WORD_CODES*SK_VB_DW-1:0] wr_data;
      wire [ 2*VB_WORD_CODES*VB_CW-1:0] word_code;
      wire [               2*VB_CW-1:0] code;
      wire [            VB_BANK_AW-1:0] wr_addr;
      wire [                       1:0] bank_rd_en;
      wire                              port_rd_en;
      wire [            VB_BANK_AW-1:0] port_rd_addr;
      wire [            VB_BANK_AW-1:0] port_dec_addr;
      wire                              port_dbe_unused;

      if (SPARSE != 0) begin : g_sparse
        localparam integer GUEST = (b + SK_NARR - 1) % SK_NARR;

        wire wr_slot_high_unused = vb_wr_addr[2];
        reg  guest_d1_reg;

        assign wr_addr = {vb_wr_addr[SK_VB_AW-1:3], vb_wr_addr[1:0]};
        assign wr_data = {vb_wr_data[GUEST*SK_VB_DW+:SK_VB_DW], vb_wr_data[b*SK_VB_DW+:SK_VB_DW]};
        assign bank_rd_en = {svb_rd_en[b] & vb_rd_half, svb_rd_en[b] & ~vb_rd_half};
        assign port_rd_en = svb_rd_en[b];
        assign port_rd_addr = svb_rd_addr[b*SK_SVB_AW+:SK_SVB_AW];

        always @(posedge clk) begin
          if (svb_rd_en[b]) guest_d1_reg <= svb_rd_guest[b];
        end

        // Codeword select, in the decode cycle
        assign code = guest_d1_reg ?
            {word_code[3*VB_CW+:VB_CW], word_code[VB_CW+:VB_CW]} :
            {word_code[2*VB_CW+:VB_CW], word_code[0+:VB_CW]};
        assign vb_dec_addr[b*SK_VB_AW+:SK_VB_AW] = {guest_d1_reg, port_dec_addr};
      end else begin : g_dense
        assign wr_addr                           = vb_wr_addr;
        assign wr_data                           = vb_wr_data[b*SK_VB_DW+:SK_VB_DW];
        assign bank_rd_en                        = {vb_rd_en & vb_rd_half, vb_rd_en & ~vb_rd_half};
        assign port_rd_en                        = vb_rd_en;
        assign port_rd_addr                      = vb_rd_addr;
        assign code                              = word_code;
        assign vb_dec_addr[b*SK_VB_AW+:SK_VB_AW] = port_dec_addr;
      end

      sk_spad_bank #(
          .LANES   (VB_WORD_CODES),
          .LANE_DW (SK_VB_DW),
          .TAIL_DW (0),
          .DW      (VB_WORD_CODES * SK_VB_DW),
          .CW      (VB_WORD_CODES * VB_CW),
          .AW      (VB_BANK_AW),
          .DEPTH   (VB_BANK_DEPTH),
          .TWO_PORT(0)
      ) u_bank (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (vb_wr_en),
          .wr_half(vb_wr_half),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (bank_rd_en),
          .rd_addr({2{port_rd_addr}}),
          .rd_code(word_code)
      );

      sk_spad_port #(
          .LANES    (1),
          .LANE_DW  (SK_VB_DW),
          .TAIL_DW  (0),
          .DW       (SK_VB_DW),
          .CW       (VB_CW),
          .NCODE    (1),
          .AW       (VB_BANK_AW),
          .ZERO_IDLE(0)
      ) u_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (port_rd_en),
          .req_half(vb_rd_half),
          .req_addr(port_rd_addr),
          .code    (code),
          .dec_dbe (vb_dec_dbe[b]),
          .dec_half(vb_dec_half[b]),
          .dec_addr(port_dec_addr),
          .data    (vb_rd_data[b*SK_VB_DW+:SK_VB_DW]),
          .sbe     (vb_sbe[b]),
          .dbe     (port_dbe_unused)
      );
    end
  endgenerate

  // =========================================================================
  // Weight store
  // =========================================================================
  // The sparse build has no dense weight store. Its enables are held low and
  // its data reads zero, so that synthesis removes it, and the instance stays
  // to keep one hierarchy for both builds.
  localparam [0:0] DENSE_WT = (SPARSE == 0);

  wire wt_wr_on = wt_wr_en & DENSE_WT;
  wire wt_rd_on = wt_rd_en & DENSE_WT;
  wire [SK_WT_CW-1:0] wt_port_data;
  wire [2*WT_CW-1:0] wt_code;
  wire [WT_LANES-1:0] wt_dec_dbe;
  wire wt_dec_half;
  wire [SK_WT_AW-1:0] wt_dec_addr;
  wire [WT_LANES-1:0] wt_sbe;
  wire wt_dbe_unused;

  sk_spad_bank #(
      .LANES   (WT_LANES),
      .LANE_DW (WT_LANE_DW),
      .TAIL_DW (0),
      .DW      (SK_WT_DW),
      .CW      (WT_CW),
      .AW      (SK_WT_AW),
      .DEPTH   (WT_DEPTH),
      .TWO_PORT(0)
  ) u_wt (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (wt_wr_on),
      .wr_half(wt_wr_half),
      .wr_addr(wt_wr_row),
      .wr_data(wt_wr_data),
      .rd_en  ({wt_rd_on & wt_rd_half, wt_rd_on & ~wt_rd_half}),
      .rd_addr({2{wt_rd_row}}),
      .rd_code(wt_code)
  );

  sk_spad_port #(
      .LANES    (WT_LANES),
      .LANE_DW  (WT_LANE_DW),
      .TAIL_DW  (0),
      .DW       (SK_WT_DW),
      .CW       (WT_CW),
      .NCODE    (WT_LANES),
      .AW       (SK_WT_AW),
      .ZERO_IDLE(0),
      .CODE_OUT (1),
      .OUT_W    (WT_CW)
  ) u_wt_port (
      .clk     (clk),
      .rst     (rst),
      .req_en  (wt_rd_on),
      .req_half(wt_rd_half),
      .req_addr(wt_rd_row),
      .code    (wt_code),
      .dec_dbe (wt_dec_dbe),
      .dec_half(wt_dec_half),
      .dec_addr(wt_dec_addr),
      .data    (wt_port_data),
      .sbe     (wt_sbe),
      .dbe     (wt_dbe_unused)
  );

  assign wt_rd_data = DENSE_WT ? wt_port_data : {SK_WT_CW{1'b0}};

  // =========================================================================
  // Sparse weight banks and block lists
  // =========================================================================
  wire [SK_NARR*2-1:0] wb_dec_dbe;
  wire [SK_NARR*SK_WB_AW-1:0] wb_dec_addr;
  wire [SK_NARR*2-1:0] wb_sbe;
  wire [SK_NARR-1:0] bl_dec_dbe;
  wire [SK_NARR*SK_BL_AW-1:0] bl_dec_addr;
  wire [SK_NARR-1:0] bl_sbe;

  generate
    if (SPARSE != 0) begin : g_sparse
      sk_spad_sparse u_sparse (
          .clk        (clk),
          .rst        (rst),
          .wb_wr_en   (wb_wr_en),
          .wb_wr_lane (wb_wr_lane),
          .wb_wr_addr (wb_wr_addr),
          .wb_wr_data (wb_wr_data),
          .wb_rd_en   (wb_rd_en),
          .wb_rd_addr (wb_rd_addr),
          .wb_rd_data (wb_rd_data),
          .bl_wr_en   (bl_wr_en),
          .bl_wr_lane (bl_wr_lane),
          .bl_wr_addr (bl_wr_addr),
          .bl_wr_data (bl_wr_data),
          .bl_rd_en   (bl_rd_en),
          .bl_rd_addr (bl_rd_addr),
          .bl_rd_data (bl_rd_data),
          .wb_dec_dbe (wb_dec_dbe),
          .wb_dec_addr(wb_dec_addr),
          .wb_sbe     (wb_sbe),
          .bl_dec_dbe (bl_dec_dbe),
          .bl_dec_addr(bl_dec_addr),
          .bl_sbe     (bl_sbe)
      );

      // Dense-only ports of the V buffer and the accumulator
      wire dense_unused = &{1'b0, vb_rd_en, vb_rd_addr, acc_rd_en, acc_rd_addr, acc_wr_en,
                            acc_wr_addr};
    end else begin : g_dense
      assign wb_rd_data  = {SK_NARR * SK_WB_CW{1'b0}};
      assign bl_rd_data  = {SK_NARR * SK_BL_DW{1'b0}};
      assign wb_dec_dbe  = {SK_NARR * 2{1'b0}};
      assign wb_dec_addr = {SK_NARR * SK_WB_AW{1'b0}};
      assign wb_sbe      = {SK_NARR * 2{1'b0}};
      assign bl_dec_dbe  = {SK_NARR{1'b0}};
      assign bl_dec_addr = {SK_NARR * SK_BL_AW{1'b0}};
      assign bl_sbe      = {SK_NARR{1'b0}};

      // Sparse-only ports
      wire sparse_unused = &{1'b0, svb_rd_en, svb_rd_guest, svb_rd_addr, wb_wr_en, wb_wr_lane,
                             wb_wr_addr, wb_wr_data, wb_rd_en, wb_rd_addr, bl_wr_en, bl_wr_lane,
                             bl_wr_addr, bl_wr_data,
                             bl_rd_en, bl_rd_addr, sacc_rd_en, sacc_rd_addr, sacc_wr_en, sacc_wr_addr};
    end
  endgenerate

  // Per-array double errors for the decoder's list repair
  genvar sp_array;
  generate
    for (sp_array = 0; sp_array < SK_NARR; sp_array = sp_array + 1) begin : g_array_dbe
      assign wb_array_dbe[sp_array] = |wb_dec_dbe[sp_array*2+:2];
    end
  endgenerate

  assign wb_array_addr = wb_dec_addr;
  assign bl_array_dbe  = bl_dec_dbe;

  // =========================================================================
  // Parameters
  // =========================================================================
  wire [2*PAR_CW-1:0] par_code;
  wire [PAR_LANES-1:0] par_dec_dbe;
  wire par_dec_half;
  wire [SK_PAR_AW-1:0] par_dec_addr;
  wire [PAR_LANES-1:0] par_sbe;
  wire par_dbe_unused;

  sk_spad_bank #(
      .LANES   (PAR_LANES),
      .LANE_DW (SK_PARAM_W),
      .TAIL_DW (0),
      .DW      (SK_PAR_DW),
      .CW      (PAR_CW),
      .AW      (SK_PAR_AW),
      .DEPTH   (PAR_DEPTH),
      .TWO_PORT(0)
  ) u_par (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (par_wr_en),
      .wr_half(par_wr_half),
      .wr_addr(par_wr_addr),
      .wr_data(par_wr_data),
      .rd_en  ({par_rd_en & par_rd_half, par_rd_en & ~par_rd_half}),
      .rd_addr({2{par_rd_addr}}),
      .rd_code(par_code)
  );

  sk_spad_port #(
      .LANES    (PAR_LANES),
      .LANE_DW  (SK_PARAM_W),
      .TAIL_DW  (0),
      .DW       (SK_PAR_DW),
      .CW       (PAR_CW),
      .NCODE    (PAR_LANES),
      .AW       (SK_PAR_AW),
      .ZERO_IDLE(0)
  ) u_par_port (
      .clk     (clk),
      .rst     (rst),
      .req_en  (par_rd_en),
      .req_half(par_rd_half),
      .req_addr(par_rd_addr),
      .code    (par_code),
      .dec_dbe (par_dec_dbe),
      .dec_half(par_dec_half),
      .dec_addr(par_dec_addr),
      .data    (par_rd_data),
      .sbe     (par_sbe),
      .dbe     (par_dbe_unused)
  );

  // =========================================================================
  // Accumulator
  // =========================================================================
  // The accumulate port takes a half when it names it; the drain port gets
  // the half otherwise. In the sparse build every array has its own
  // accumulate addresses, and the halves stay shared.
  wire [ SK_NARR*ACC_CODES-1:0] acc_dec_dbe;
  wire [           SK_NARR-1:0] acc_dec_half;
  wire [SK_NARR*SK_ACCB_AW-1:0] acc_dec_addr;
  wire [ SK_NARR*ACC_CODES-1:0] acc_sbe;
  wire [ SK_NARR*ACC_CODES-1:0] dacc_dec_dbe;
  wire [           SK_NARR-1:0] dacc_dec_half;
  wire [SK_NARR*SK_ACCB_AW-1:0] dacc_dec_addr;
  wire [ SK_NARR*ACC_CODES-1:0] dacc_sbe;

  // Drain words that no block of the pass reaches are never used, and after
  // reset they can hold any bits, so their ECC flags are dropped. The mask
  // comes in the decode cycle, one cycle after the read.
  reg  [           SK_NARR-1:0] dacc_skip_reg;
  wire [ SK_NARR*ACC_CODES-1:0] dacc_dbe_kept;
  wire [ SK_NARR*ACC_CODES-1:0] dacc_sbe_kept;

  always @(posedge clk) begin
    dacc_skip_reg <= dacc_rd_skip;
  end

  generate
    for (b = 0; b < SK_NARR; b = b + 1) begin : g_dacc_skip
      assign dacc_dbe_kept[b*ACC_CODES+:ACC_CODES] = dacc_dec_dbe[b*ACC_CODES+:ACC_CODES] &
          {ACC_CODES{~dacc_rd_skip[b]}};
      assign dacc_sbe_kept[b*ACC_CODES+:ACC_CODES] = dacc_sbe[b*ACC_CODES+:ACC_CODES] &
          {ACC_CODES{~dacc_skip_reg[b]}};
    end
  endgenerate

  generate
    for (b = 0; b < SK_NARR; b = b + 1) begin : g_acc
      wire [  2*ACC_CW-1:0] code;
      wire                  acc_dbe_unused;
      wire                  dacc_dbe_unused;
      wire                  rd_en;
      wire [SK_ACCB_AW-1:0] rd_addr;
      wire                  wr_en;
      wire [SK_ACCB_AW-1:0] wr_addr;

      if (SPARSE != 0) begin : g_own_addr
        assign rd_en   = sacc_rd_en[b];
        assign rd_addr = sacc_rd_addr[b*SK_ACCB_AW+:SK_ACCB_AW];
        assign wr_en   = sacc_wr_en[b];
        assign wr_addr = sacc_wr_addr[b*SK_ACCB_AW+:SK_ACCB_AW];
      end else begin : g_shared_addr
        assign rd_en   = acc_rd_en;
        assign rd_addr = acc_rd_addr;
        assign wr_en   = acc_wr_en;
        assign wr_addr = acc_wr_addr;
      end

      wire [1:0] take = {rd_en & acc_rd_half, rd_en & ~acc_rd_half};
      wire [1:0] drain_take = {dacc_rd_en & dacc_rd_half, dacc_rd_en & ~dacc_rd_half} & ~take;
      wire [2*SK_ACCB_AW-1:0] half_addr = {
        take[1] ? rd_addr : dacc_rd_addr, take[0] ? rd_addr : dacc_rd_addr
      };

      sk_spad_bank #(
          .LANES   (SK_NLANE),
          .LANE_DW (SK_ACC_W),
          .TAIL_DW (SK_CNT_W),
          .DW      (SK_ACCB_DW),
          .CW      (ACC_CW),
          .AW      (SK_ACCB_AW),
          .DEPTH   (ACCB_DEPTH),
          .TWO_PORT(1)
      ) u_bank (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (wr_en),
          .wr_half(acc_wr_half),
          .wr_addr(wr_addr),
          .wr_data(acc_wr_data[b*SK_ACCB_DW+:SK_ACCB_DW]),
          .rd_en  (take | drain_take),
          .rd_addr(half_addr),
          .rd_code(code)
      );

      sk_spad_port #(
          .LANES    (SK_NLANE),
          .LANE_DW  (SK_ACC_W),
          .TAIL_DW  (SK_CNT_W),
          .DW       (SK_ACCB_DW),
          .CW       (ACC_CW),
          .NCODE    (ACC_CODES),
          .AW       (SK_ACCB_AW),
          .ZERO_IDLE(0)
      ) u_acc_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (rd_en),
          .req_half(acc_rd_half),
          .req_addr(rd_addr),
          .code    (code),
          .dec_dbe (acc_dec_dbe[b*ACC_CODES+:ACC_CODES]),
          .dec_half(acc_dec_half[b]),
          .dec_addr(acc_dec_addr[b*SK_ACCB_AW+:SK_ACCB_AW]),
          .data    (acc_rd_data[b*SK_ACCB_DW+:SK_ACCB_DW]),
          .sbe     (acc_sbe[b*ACC_CODES+:ACC_CODES]),
          .dbe     (acc_dbe_unused)
      );

      sk_spad_port #(
          .LANES    (SK_NLANE),
          .LANE_DW  (SK_ACC_W),
          .TAIL_DW  (SK_CNT_W),
          .DW       (SK_ACCB_DW),
          .CW       (ACC_CW),
          .NCODE    (ACC_CODES),
          .AW       (SK_ACCB_AW),
          .ZERO_IDLE(0),
          .CODE_OUT (1),
          .OUT_W    (ACC_CW)
      ) u_dacc_port (
          .clk     (clk),
          .rst     (rst),
          .req_en  (dacc_rd_en),
          .req_half(dacc_rd_half),
          .req_addr(dacc_rd_addr),
          .code    (code),
          .dec_dbe (dacc_dec_dbe[b*ACC_CODES+:ACC_CODES]),
          .dec_half(dacc_dec_half[b]),
          .dec_addr(dacc_dec_addr[b*SK_ACCB_AW+:SK_ACCB_AW]),
          .data    (dacc_rd_data[b*ACC_CW+:ACC_CW]),
          .sbe     (dacc_sbe[b*ACC_CODES+:ACC_CODES]),
          .dbe     (dacc_dbe_unused)
      );
    end
  endgenerate

  // =========================================================================
  // Staging
  // =========================================================================
  // The check port and the write-out port never share a half; the check
  // port takes it if they do.
  wire [1:0] ck_take = {stg_ck_rd_en & stg_ck_rd_half, stg_ck_rd_en & ~stg_ck_rd_half};
  wire [1:0] out_take = {stg_rd_en & stg_rd_half, stg_rd_en & ~stg_rd_half} & ~ck_take;
  wire [1:0] stg_half_rd = ck_take | out_take;
  wire [2*SK_STG_AW-1:0] stg_half_addr = {
    ck_take[1] ? stg_ck_rd_addr : stg_rd_addr, ck_take[0] ? stg_ck_rd_addr : stg_rd_addr
  };

  wire [2*STG_CW-1:0] stg_code;
  wire [STG_LANES-1:0] stg_dec_dbe;
  wire stg_dec_half;
  wire [SK_STG_AW-1:0] stg_dec_addr;
  wire [STG_LANES-1:0] stg_sbe;
  wire stg_dbe_unused;
  wire [STG_LANES-1:0] ck_dec_dbe_unused;
  wire ck_dec_half_unused;
  wire [SK_STG_AW-1:0] ck_dec_addr_unused;
  wire [SK_STG_DW-1:0] ck_data_unused;
  wire [STG_LANES-1:0] ck_sbe;

  sk_spad_bank #(
      .LANES   (STG_LANES),
      .LANE_DW (STG_LANE_DW),
      .TAIL_DW (0),
      .DW      (SK_STG_DW),
      .CW      (STG_CW),
      .AW      (SK_STG_AW),
      .DEPTH   (STG_DEPTH),
      .TWO_PORT(0)
  ) u_stg (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (stg_wr_en),
      .wr_half(stg_wr_half),
      .wr_addr(stg_wr_addr),
      .wr_data(stg_wr_data),
      .rd_en  (stg_half_rd),
      .rd_addr(stg_half_addr),
      .rd_code(stg_code)
  );

  sk_spad_port #(
      .LANES    (STG_LANES),
      .LANE_DW  (STG_LANE_DW),
      .TAIL_DW  (0),
      .DW       (SK_STG_DW),
      .CW       (STG_CW),
      .NCODE    (STG_LANES),
      .AW       (SK_STG_AW),
      .ZERO_IDLE(0)
  ) u_stg_port (
      .clk     (clk),
      .rst     (rst),
      .req_en  (stg_rd_en),
      .req_half(stg_rd_half),
      .req_addr(stg_rd_addr),
      .code    (stg_code),
      .dec_dbe (stg_dec_dbe),
      .dec_half(stg_dec_half),
      .dec_addr(stg_dec_addr),
      .data    (stg_rd_data),
      .sbe     (stg_sbe),
      .dbe     (stg_dbe_unused)
  );

  // Check reads return only the double error flag
  sk_spad_port #(
      .LANES    (STG_LANES),
      .LANE_DW  (STG_LANE_DW),
      .TAIL_DW  (0),
      .DW       (SK_STG_DW),
      .CW       (STG_CW),
      .NCODE    (STG_LANES),
      .AW       (SK_STG_AW),
      .ZERO_IDLE(0)
  ) u_stg_ck_port (
      .clk     (clk),
      .rst     (rst),
      .req_en  (stg_ck_rd_en),
      .req_half(stg_ck_rd_half),
      .req_addr(stg_ck_rd_addr),
      .code    (stg_code),
      .dec_dbe (ck_dec_dbe_unused),
      .dec_half(ck_dec_half_unused),
      .dec_addr(ck_dec_addr_unused),
      .data    (ck_data_unused),
      .sbe     (ck_sbe),
      .dbe     (stg_ck_rd_dbe)
  );

  // =========================================================================
  // Double error report
  // =========================================================================
  // Ports in priority order: activation, V, weight, weight bank, block list,
  // accumulate port, drain port, staging write-out port, parameters. The
  // address word holds the bank or array in bits 31:24, the codeword in bits
  // 23:16 and the word address below. A sparse V address is {guest,
  // cb_local, slot}. Several banks of one port in one cycle give one report,
  // for the lowest bank.
  reg [3:0] act_first;
  reg [3:0] vb_first;
  reg [3:0] wt_first;
  reg [3:0] par_first;
  reg [3:0] stg_first;
  reg [SK_NARR-1:0] acc_any;
  reg [SK_NARR*4-1:0] acc_lane;
  reg [SK_NARR-1:0] dacc_any;
  reg [SK_NARR*4-1:0] dacc_lane;
  reg [3:0] acc_first;
  reg [3:0] dacc_first;
  reg [SK_NARR-1:0] wb_any;
  reg [3:0] wb_first;
  reg [3:0] bl_first;

  always @* begin : p_first_dbe
    integer array;
    act_first = first_set(act_dec_dbe);
    vb_first  = first_set(vb_dec_dbe);
    wt_first  = first_set({{(16 - WT_LANES) {1'b0}}, wt_dec_dbe});
    par_first = first_set({{(16 - PAR_LANES) {1'b0}}, par_dec_dbe});
    stg_first = first_set({{(16 - STG_LANES) {1'b0}}, stg_dec_dbe});
    for (array = 0; array < SK_NARR; array = array + 1) begin
      acc_any[array] = |acc_dec_dbe[array*ACC_CODES+:ACC_CODES];
      acc_lane[array*4+:4] =
          first_set({{(16 - ACC_CODES) {1'b0}}, acc_dec_dbe[array*ACC_CODES+:ACC_CODES]});
      dacc_any[array] = |dacc_dbe_kept[array*ACC_CODES+:ACC_CODES];
      dacc_lane[array*4+:4] =
          first_set({{(16 - ACC_CODES) {1'b0}}, dacc_dbe_kept[array*ACC_CODES+:ACC_CODES]});
    end
    acc_first  = first_set(acc_any);
    dacc_first = first_set(dacc_any);
    for (array = 0; array < SK_NARR; array = array + 1) begin
      wb_any[array] = |wb_dec_dbe[array*2+:2];
    end
    wb_first = first_set(wb_any);
    bl_first = first_set(bl_dec_dbe);
  end

  // Report of each port this cycle
  localparam integer ERR_PORTS = 9;
  localparam integer PORT_ACT = 0;
  localparam integer PORT_V = 1;
  localparam integer PORT_WT = 2;
  localparam integer PORT_WB = 3;
  localparam integer PORT_LIST = 4;
  localparam integer PORT_ACC = 5;
  localparam integer PORT_DRAIN = 6;
  localparam integer PORT_STG = 7;
  localparam integer PORT_PAR = 8;

  reg [   ERR_PORTS-1:0] port_dbe;
  reg [   ERR_PORTS-1:0] port_half;
  reg [ERR_PORTS*32-1:0] port_addr;

  always @* begin
    port_dbe = {
      |par_dec_dbe,
      |stg_dec_dbe,
      |dacc_any,
      |acc_any,
      |bl_dec_dbe,
      |wb_any,
      |wt_dec_dbe,
      |vb_dec_dbe,
      |act_dec_dbe
    };
    port_half = {
      par_dec_half,
      stg_dec_half,
      dacc_dec_half[dacc_first],
      acc_dec_half[acc_first],
      1'b0,
      1'b0,
      wt_dec_half,
      vb_dec_half[vb_first],
      act_dec_half[act_first]
    };
    port_addr[PORT_ACT*32+:32] = {
      4'd0, act_first, 8'd0, {(16 - SK_ACT_AW) {1'b0}}, act_dec_addr[act_first*SK_ACT_AW+:SK_ACT_AW]
    };
    port_addr[PORT_V*32+:32] = {
      4'd0, vb_first, 8'd0, {(16 - SK_VB_AW) {1'b0}}, vb_dec_addr[vb_first*SK_VB_AW+:SK_VB_AW]
    };
    port_addr[PORT_WT*32+:32] = {8'd0, 4'd0, wt_first, {(16 - SK_WT_AW) {1'b0}}, wt_dec_addr};
    port_addr[PORT_WB*32+:32] = {
      4'd0,
      wb_first,
      7'd0,
      ~wb_dec_dbe[wb_first*2],
      {(16 - SK_WB_AW) {1'b0}},
      wb_dec_addr[wb_first*SK_WB_AW+:SK_WB_AW]
    };
    port_addr[PORT_LIST*32+:32] = {
      4'd0, bl_first, 8'd0, {(16 - SK_BL_AW) {1'b0}}, bl_dec_addr[bl_first*SK_BL_AW+:SK_BL_AW]
    };
    port_addr[PORT_ACC*32+:32] = {
      4'd0,
      acc_first,
      4'd0,
      acc_lane[acc_first*4+:4],
      {(16 - SK_ACCB_AW) {1'b0}},
      acc_dec_addr[acc_first*SK_ACCB_AW+:SK_ACCB_AW]
    };
    port_addr[PORT_DRAIN*32+:32] = {
      4'd0,
      dacc_first,
      4'd0,
      dacc_lane[dacc_first*4+:4],
      {(16 - SK_ACCB_AW) {1'b0}},
      dacc_dec_addr[dacc_first*SK_ACCB_AW+:SK_ACCB_AW]
    };
    port_addr[PORT_STG*32+:32] = {8'd0, 4'd0, stg_first, {(16 - SK_STG_AW) {1'b0}}, stg_dec_addr};
    port_addr[PORT_PAR*32+:32] = {8'd0, 4'd0, par_first, {(16 - SK_PAR_AW) {1'b0}}, par_dec_addr};
  end

  function [SK_SRC_W-1:0] port_src;
    input integer port;
    begin
      case (port)
        PORT_ACT:             port_src = SK_SRC_ACT_RAM;
        PORT_V:               port_src = SK_SRC_V_RAM;
        PORT_WT, PORT_WB:     port_src = SK_SRC_WT_RAM;
        PORT_LIST:            port_src = SK_SRC_LIST_RAM;
        PORT_ACC, PORT_DRAIN: port_src = SK_SRC_ACC_RAM;
        PORT_STG:             port_src = SK_SRC_STG_RAM;
        default:              port_src = SK_SRC_PAR_RAM;
      endcase
    end
  endfunction

  // Source of each port, fixed at elaboration
  wire [ERR_PORTS*SK_SRC_W-1:0] port_src_all;
  genvar src_port;

  generate
    for (src_port = 0; src_port < ERR_PORTS; src_port = src_port + 1) begin : g_port_src
      assign port_src_all[src_port*SK_SRC_W+:SK_SRC_W] = port_src(src_port);
    end
  endgenerate

  // Ports that lose a cycle hold their report, one per port, and every held
  // report goes out before any new one, so a report waits at most eight
  // cycles. A port that reports again while its report still waits loses
  // the newer one, which names the same pass.
  reg  [   ERR_PORTS-1:0] held_valid_reg;
  reg  [   ERR_PORTS-1:0] held_half_reg;
  reg  [ERR_PORTS*32-1:0] held_addr_reg;

  wire                    held_any = |held_valid_reg;
  wire [   ERR_PORTS-1:0] err_ready = held_any ? held_valid_reg : port_dbe;
  reg  [   ERR_PORTS-1:0] err_grant;
  reg                     err_valid_next;
  reg  [    SK_SRC_W-1:0] err_src_next;
  reg                     err_half_next;
  reg  [            31:0] err_addr_next;

  always @* begin : p_err_select
    integer port;
    err_grant      = {ERR_PORTS{1'b0}};
    err_valid_next = 1'b0;
    err_src_next   = SK_SRC_PAR_RAM;
    err_half_next  = 1'b0;
    err_addr_next  = 32'd0;
    for (port = ERR_PORTS - 1; port >= 0; port = port - 1) begin
      if (err_ready[port]) begin
        err_grant       = {ERR_PORTS{1'b0}};
        err_grant[port] = 1'b1;
        err_valid_next  = 1'b1;
        err_src_next    = port_src_all[port*SK_SRC_W+:SK_SRC_W];
        err_half_next   = held_any ? held_half_reg[port] : port_half[port];
        err_addr_next   = held_any ? held_addr_reg[port*32+:32] : port_addr[port*32+:32];
      end
    end
  end

  wire [ERR_PORTS-1:0] held_sent = held_any ? err_grant : {ERR_PORTS{1'b0}};
  wire [ERR_PORTS-1:0] new_sent = held_any ? {ERR_PORTS{1'b0}} : err_grant;
  wire [ERR_PORTS-1:0] held_load = port_dbe & ~new_sent & (~held_valid_reg | held_sent);

  always @(posedge clk) begin
    if (rst) held_valid_reg <= {ERR_PORTS{1'b0}};
    else held_valid_reg <= (held_valid_reg & ~held_sent) | held_load;
  end

  always @(posedge clk) begin : p_held
    integer port;
    for (port = 0; port < ERR_PORTS; port = port + 1) begin
      if (held_load[port]) begin
        held_half_reg[port] <= port_half[port];
        held_addr_reg[port*32+:32] <= port_addr[port*32+:32];
      end
    end
  end

  reg                err_valid_reg;
  reg [SK_SRC_W-1:0] err_src_reg;
  reg                err_half_reg;
  reg [        31:0] err_addr_reg;

  always @(posedge clk) begin
    if (rst) err_valid_reg <= 1'b0;
    else err_valid_reg <= err_valid_next;
  end

  always @(posedge clk) begin
    if (err_valid_next) begin
      err_src_reg  <= err_src_next;
      err_half_reg <= err_half_next;
      err_addr_reg <= err_addr_next;
    end
  end

  assign sp_err_valid = err_valid_reg;
  assign sp_err_src   = err_src_reg;
  assign sp_err_half  = err_half_reg;
  assign sp_err_addr  = err_addr_reg;

  // =========================================================================
  // Correction count
  // =========================================================================
  // Counted over two stages, one cycle after the corrected data. The count of
  // an array holds its accumulator codewords on both ports and, in the
  // sparse build, its weight bank and block list codewords.
  localparam integer MISC_FLAGS = 2 * SK_NARR + WT_LANES + PAR_LANES + 2 * STG_LANES;

  wire [MISC_FLAGS-1:0] misc_sbe = {ck_sbe, stg_sbe, par_sbe, wt_sbe, vb_sbe, act_sbe};

  reg [SK_NARR*5-1:0] array_count_next;
  reg [6:0] misc_count_next;
  reg [SK_NARR*5-1:0] array_count_reg;
  reg [6:0] misc_count_reg;

  always @* begin : p_count
    integer array;
    integer code;
    integer flag;
    array_count_next = {SK_NARR * 5{1'b0}};
    misc_count_next  = 7'd0;
    for (array = 0; array < SK_NARR; array = array + 1) begin
      for (code = 0; code < ACC_CODES; code = code + 1) begin
        array_count_next[array*5+:5] = array_count_next[array*5+:5] +
            {4'd0, acc_sbe[array*ACC_CODES+code]} + {4'd0, dacc_sbe_kept[array*ACC_CODES+code]};
      end
      array_count_next[array*5+:5] = array_count_next[array*5+:5] +
          {4'd0, wb_sbe[array*2]} + {4'd0, wb_sbe[array*2+1]} + {4'd0, bl_sbe[array]};
    end
    for (flag = 0; flag < MISC_FLAGS; flag = flag + 1) begin
      misc_count_next = misc_count_next + {6'd0, misc_sbe[flag]};
    end
  end

  reg [9:0] corr_total;

  always @* begin : p_total
    integer array;
    corr_total = {3'd0, misc_count_reg};
    for (array = 0; array < SK_NARR; array = array + 1) begin
      corr_total = corr_total + {5'd0, array_count_reg[array*5+:5]};
    end
  end

  reg [4:0] corr_inc_reg;

  always @(posedge clk) begin
    if (rst) begin
      array_count_reg <= {SK_NARR * 5{1'b0}};
      misc_count_reg  <= 7'd0;
      corr_inc_reg    <= 5'd0;
    end else begin
      array_count_reg <= array_count_next;
      misc_count_reg  <= misc_count_next;
      corr_inc_reg    <= (corr_total > 10'd31) ? 5'd31 : corr_total[4:0];
    end
  end

  assign corr_inc = corr_inc_reg;

endmodule
