// ---------------------------------------------------------------------------
// sk_cluster.v : systolic cluster of 16 arrays and accumulate stage
// ---------------------------------------------------------------------------
module sk_cluster (
    clk,
    rst,
    wrow_valid,
    wrow_idx,
    wrow_u,
    wrow_uc,
    cl_in_valid,
    cl_in_v,
    cl_in_slot,
    cl_in_kb,
    cl_in_first,
    cl_in_swap,
    cl_in_last,
    cl_in_acc_half,
    cl_in_pass,
    acc_rd_en,
    acc_rd_half,
    acc_rd_addr,
    acc_rd_data,
    acc_wr_en,
    acc_wr_half,
    acc_wr_addr,
    acc_wr_data,
    cl_pass_done,
    cl_acc_pass,
    cl_err_valid,
    cl_err_src,
    cl_err_kind,
    cl_err_slot,
    cl_err_syndrome,
    cl_err_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_W = $clog2(SK_NROW);
  localparam integer KB_W = $clog2(SK_NKB_MAX);
  localparam integer LANES_W = SK_NLANE * SK_ACC_W;

  // Array latencies, input cycle to output cycle: V of row i reaches PE
  // (i, j) after i + j cycles, the product and the sum take one cycle each,
  // and the deskew aligns every column with the checksum column.
  localparam integer VPAR_LAT = SK_NROW + SK_NLANE;  // 17
  localparam integer LANES_LAT = SK_NROW + SK_NLANE + 1;  // 18

  // The accumulate stage takes the tag early so that the read data returns
  // together with the lanes.
  localparam integer ISSUE_LAT = LANES_LAT - SK_SPAD_RD_LAT - 1;  // 15

  input wire clk;
  input wire rst;
  input wire wrow_valid;
  input wire [ROW_W-1:0] wrow_idx;
  input wire [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  input wire [SK_NARR*SK_UC_W-1:0] wrow_uc;
  input wire cl_in_valid;
  input wire [SK_NARR*SK_VB_DW-1:0] cl_in_v;
  input wire [SK_SLOT_W-1:0] cl_in_slot;
  input wire [KB_W-1:0] cl_in_kb;
  input wire cl_in_first;
  input wire cl_in_swap;
  input wire cl_in_last;
  input wire cl_in_acc_half;
  input wire [SK_PASS_W-1:0] cl_in_pass;
  output wire acc_rd_en;
  output wire acc_rd_half;
  output wire [SK_ACCB_AW-1:0] acc_rd_addr;
  input wire [SK_NARR*SK_ACCB_DW-1:0] acc_rd_data;
  output wire acc_wr_en;
  output wire acc_wr_half;
  output wire [SK_ACCB_AW-1:0] acc_wr_addr;
  output wire [SK_NARR*SK_ACCB_DW-1:0] acc_wr_data;
  output wire cl_pass_done;
  output wire [SK_PASS_W-1:0] cl_acc_pass;
  output wire cl_err_valid;
  output wire [SK_SRC_W-1:0] cl_err_src;
  output wire [SK_KIND_W-1:0] cl_err_kind;
  output wire [SK_SLOT_W-1:0] cl_err_slot;
  output wire [31:0] cl_err_syndrome;
  output wire [SK_PASS_W-1:0] cl_err_pass;

  genvar p;

  // ===========================================================================
  // Tag delay
  // ===========================================================================
  reg [  ISSUE_LAT:1] tag_valid_reg;
  reg [  ISSUE_LAT:1] tag_first_reg;
  reg [  ISSUE_LAT:1] tag_last_reg;
  reg [  ISSUE_LAT:1] tag_half_reg;
  reg [  ISSUE_LAT:1] tag_par_reg;
  reg [     KB_W-1:0] tag_kb_reg    [1:ISSUE_LAT];
  reg [SK_SLOT_W-1:0] tag_slot_reg  [ 1:VPAR_LAT];
  reg [SK_PASS_W-1:0] tag_pass_reg  [ 1:VPAR_LAT];

  always @(posedge clk) begin : tag_valid_shift
    integer stage;

    if (rst) begin
      tag_valid_reg <= {ISSUE_LAT{1'b0}};
    end else begin
      tag_valid_reg[1] <= cl_in_valid;
      for (stage = 2; stage <= ISSUE_LAT; stage = stage + 1) begin
        tag_valid_reg[stage] <= tag_valid_reg[stage-1];
      end
    end
  end

  // The tag parity is formed here from the issue and checked in the
  // accumulate stage, where the tag is used
  wire tag_par_in = ^{cl_in_first, cl_in_last, cl_in_acc_half, cl_in_slot, cl_in_kb, cl_in_pass};

  always @(posedge clk) begin : tag_shift
    integer stage;

    tag_first_reg[1] <= cl_in_first;
    tag_last_reg[1]  <= cl_in_last;
    tag_half_reg[1]  <= cl_in_acc_half;
    tag_par_reg[1]   <= tag_par_in;
    tag_kb_reg[1]    <= cl_in_kb;
    for (stage = 2; stage <= ISSUE_LAT; stage = stage + 1) begin
      tag_first_reg[stage] <= tag_first_reg[stage-1];
      tag_last_reg[stage]  <= tag_last_reg[stage-1];
      tag_half_reg[stage]  <= tag_half_reg[stage-1];
      tag_par_reg[stage]   <= tag_par_reg[stage-1];
      tag_kb_reg[stage]    <= tag_kb_reg[stage-1];
    end
  end

  always @(posedge clk) begin : slot_shift
    integer stage;

    tag_slot_reg[1] <= cl_in_slot;
    tag_pass_reg[1] <= cl_in_pass;
    for (stage = 2; stage <= VPAR_LAT; stage = stage + 1) begin
      tag_slot_reg[stage] <= tag_slot_reg[stage-1];
      tag_pass_reg[stage] <= tag_pass_reg[stage-1];
    end
  end

  // ===========================================================================
  // Arrays
  // ===========================================================================
  wire [SK_NARR*LANES_W-1:0] lanes;
  wire [SK_NARR*SK_NROW-1:0] vpar_fail;

  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_array
      sk_array u_array (
          .clk       (clk),
          .rst       (rst),
          .in_valid  (cl_in_valid),
          .in_swap   (cl_in_swap),
          .in_v      (cl_in_v[p*SK_VB_DW+:SK_VB_DW]),
          .wrow_valid(wrow_valid),
          .wrow_idx  (wrow_idx),
          .wrow_u    (wrow_u[p*SK_NCOL*SK_U_W+:SK_NCOL*SK_U_W]),
          .wrow_uc   (wrow_uc[p*SK_UC_W+:SK_UC_W]),
          .lanes     (lanes[p*LANES_W+:LANES_W]),
          .vpar_fail (vpar_fail[p*SK_NROW+:SK_NROW])
      );
    end
  endgenerate

  // ===========================================================================
  // Accumulate stage
  // ===========================================================================
  wire [         SK_NARR-1:0] lane_fail;
  wire [SK_NARR*SK_ACC_W-1:0] lane_syndrome;
  wire [       SK_SLOT_W-1:0] lane_slot;
  wire [       SK_PASS_W-1:0] lane_pass;
  wire [                 2:0] tag_fail;
  wire [       SK_SLOT_W-1:0] tag_fail_slot;
  wire [       SK_PASS_W-1:0] tag_fail_pass;

  sk_acc_stage u_acc_stage (
      .clk          (clk),
      .rst          (rst),
      .issue_valid  (tag_valid_reg[ISSUE_LAT]),
      .issue_slot   (tag_slot_reg[ISSUE_LAT]),
      .issue_kb     (tag_kb_reg[ISSUE_LAT]),
      .issue_first  (tag_first_reg[ISSUE_LAT]),
      .issue_last   (tag_last_reg[ISSUE_LAT]),
      .issue_half   (tag_half_reg[ISSUE_LAT]),
      .issue_pass   (tag_pass_reg[ISSUE_LAT]),
      .issue_par    (tag_par_reg[ISSUE_LAT]),
      .lanes        (lanes),
      .acc_rd_en    (acc_rd_en),
      .acc_rd_half  (acc_rd_half),
      .acc_rd_addr  (acc_rd_addr),
      .acc_rd_data  (acc_rd_data),
      .acc_rd_pass  (cl_acc_pass),
      .acc_wr_en    (acc_wr_en),
      .acc_wr_half  (acc_wr_half),
      .acc_wr_addr  (acc_wr_addr),
      .acc_wr_data  (acc_wr_data),
      .pass_done    (cl_pass_done),
      .lane_fail    (lane_fail),
      .lane_syndrome(lane_syndrome),
      .lane_slot    (lane_slot),
      .lane_pass    (lane_pass),
      .tag_fail     (tag_fail),
      .tag_fail_slot(tag_fail_slot),
      .tag_fail_pass(tag_fail_pass)
  );

  // ===========================================================================
  // Fault report
  // ===========================================================================
  // One report per cycle. Lane failures belong to older items than tag and V
  // parity failures in the same cycle and win, then tag failures, and the
  // lowest array wins within a kind. The V parity syndrome is the mask of
  // failing channels, and the tag syndrome the mask of failing tag checks.
  reg                 err_valid_reg;
  reg [ SK_SRC_W-1:0] err_src_reg;
  reg [SK_KIND_W-1:0] err_kind_reg;
  reg [SK_SLOT_W-1:0] err_slot_reg;
  reg [         31:0] err_syndrome_reg;
  reg [SK_PASS_W-1:0] err_pass_reg;

  reg                 err_valid_next;
  reg [ SK_SRC_W-1:0] err_src_next;
  reg [SK_KIND_W-1:0] err_kind_next;
  reg [SK_SLOT_W-1:0] err_slot_next;
  reg [         31:0] err_syndrome_next;
  reg [SK_PASS_W-1:0] err_pass_next;

  always @* begin : report_select
    integer array;

    err_valid_next    = 1'b0;
    err_src_next      = {SK_SRC_W{1'b0}};
    err_kind_next     = SK_KIND_LANE;
    err_slot_next     = {SK_SLOT_W{1'b0}};
    err_syndrome_next = 32'd0;
    err_pass_next     = {SK_PASS_W{1'b0}};

    for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
      if (|vpar_fail[array*SK_NROW+:SK_NROW]) begin
        err_valid_next    = 1'b1;
        err_src_next      = array[SK_SRC_W-1:0];
        err_kind_next     = SK_KIND_VPAR;
        err_slot_next     = tag_slot_reg[VPAR_LAT];
        err_syndrome_next = {{(32 - SK_NROW) {1'b0}}, vpar_fail[array*SK_NROW+:SK_NROW]};
        err_pass_next     = tag_pass_reg[VPAR_LAT];
      end
    end

    if (|tag_fail) begin
      err_valid_next    = 1'b1;
      err_src_next      = SK_SRC_ACC_TAG;
      err_kind_next     = SK_KIND_ADDR;
      err_slot_next     = tag_fail_slot;
      err_syndrome_next = {29'd0, tag_fail};
      err_pass_next     = tag_fail_pass;
    end

    for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
      if (lane_fail[array]) begin
        err_valid_next    = 1'b1;
        err_src_next      = array[SK_SRC_W-1:0];
        err_kind_next     = SK_KIND_LANE;
        err_slot_next     = lane_slot;
        err_syndrome_next = lane_syndrome[array*SK_ACC_W+:SK_ACC_W];
        err_pass_next     = lane_pass;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= err_valid_next;
    end
  end

  always @(posedge clk) begin
    err_src_reg      <= err_src_next;
    err_kind_reg     <= err_kind_next;
    err_slot_reg     <= err_slot_next;
    err_syndrome_reg <= err_syndrome_next;
    err_pass_reg     <= err_pass_next;
  end

  assign cl_err_valid    = err_valid_reg;
  assign cl_err_src      = err_src_reg;
  assign cl_err_kind     = err_kind_reg;
  assign cl_err_slot     = err_slot_reg;
  assign cl_err_syndrome = err_syndrome_reg;
  assign cl_err_pass     = err_pass_reg;

endmodule
