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
    cl_err_pass,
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
    cl_stop,
    cl_busy,
    sd_len,
    bl_wr_en,
    bl_rd_en,
    bl_rd_addr,
    bl_rd_data,
    wb_rd_en,
    wb_rd_addr,
    wb_rd_data,
    svb_rd_en,
    svb_rd_half,
    svb_rd_guest,
    svb_rd_addr,
    sacc_rd_en,
    sacc_rd_addr,
    sacc_wr_en,
    sacc_wr_addr,
    cl_rd_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sparse build: list walk per array in place of the shared issue
  parameter integer SPARSE = 0;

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
  input wire sw_valid;
  output wire sw_ready;
  input wire sw_first;
  input wire sw_last;
  input wire [SK_CHUNK_W-1:0] sw_chunk;
  input wire [2:0] sw_ntiles;
  input wire sw_v_half;
  input wire sw_acc_half;
  input wire [SK_PASS_W-1:0] sw_pass;
  input wire sw_tag;
  output wire sw_done;
  output wire sw_done_tag;
  input wire cl_stop;
  output wire cl_busy;
  input wire [SK_NARR*SK_BLKCNT_W-1:0] sd_len;
  input wire [SK_NARR-1:0] bl_wr_en;
  output wire [SK_NARR-1:0] bl_rd_en;
  output wire [SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  input wire [SK_NARR*SK_BL_DW-1:0] bl_rd_data;
  output wire [SK_NARR-1:0] wb_rd_en;
  output wire [SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  input wire [SK_NARR*SK_WB_CW-1:0] wb_rd_data;
  output wire [SK_NARR-1:0] svb_rd_en;
  output wire svb_rd_half;
  output wire [SK_NARR-1:0] svb_rd_guest;
  output wire [SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  output wire [SK_NARR-1:0] sacc_rd_en;
  output wire [SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  output wire [SK_NARR-1:0] sacc_wr_en;
  output wire [SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  output wire [SK_PASS_W-1:0] cl_rd_pass;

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
  wire [       SK_NARR*LANES_W-1:0] lanes;
  wire [       SK_NARR*SK_NROW-1:0] vpar_fail;
  wire [               SK_NARR-1:0] ridx_fail;

  // Array inputs, from the shared issue (dense) or the walkers (sparse)
  wire [               SK_NARR-1:0] arr_in_valid;
  wire [               SK_NARR-1:0] arr_in_swap;
  wire [               SK_NARR-1:0] arr_wrow_valid;
  wire [         SK_NARR*ROW_W-1:0] arr_wrow_idx;
  wire [SK_NARR*SK_NCOL*SK_U_W-1:0] arr_wrow_u;
  wire [       SK_NARR*SK_UC_W-1:0] arr_wrow_uc;
  wire [               SK_NARR-1:0] arr_wrow_ipar;
  wire [               SK_NARR-1:0] arr_wrowb_valid;
  wire [         SK_NARR*ROW_W-1:0] arr_wrowb_idx;
  wire [SK_NARR*SK_NCOL*SK_U_W-1:0] arr_wrowb_u;
  wire [       SK_NARR*SK_UC_W-1:0] arr_wrowb_uc;
  wire [               SK_NARR-1:0] arr_wrowb_ipar;

  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_array
      sk_array #(
          .SPARSE(SPARSE)
      ) u_array (
          .clk        (clk),
          .rst        (rst),
          .in_valid   (arr_in_valid[p]),
          .in_swap    (arr_in_swap[p]),
          .in_v       (cl_in_v[p*SK_VB_DW+:SK_VB_DW]),
          .wrow_valid (arr_wrow_valid[p]),
          .wrow_idx   (arr_wrow_idx[p*ROW_W+:ROW_W]),
          .wrow_u     (arr_wrow_u[p*SK_NCOL*SK_U_W+:SK_NCOL*SK_U_W]),
          .wrow_uc    (arr_wrow_uc[p*SK_UC_W+:SK_UC_W]),
          .wrow_ipar  (arr_wrow_ipar[p]),
          .wrowb_valid(arr_wrowb_valid[p]),
          .wrowb_idx  (arr_wrowb_idx[p*ROW_W+:ROW_W]),
          .wrowb_u    (arr_wrowb_u[p*SK_NCOL*SK_U_W+:SK_NCOL*SK_U_W]),
          .wrowb_uc   (arr_wrowb_uc[p*SK_UC_W+:SK_UC_W]),
          .wrowb_ipar (arr_wrowb_ipar[p]),
          .lanes      (lanes[p*LANES_W+:LANES_W]),
          .vpar_fail  (vpar_fail[p*SK_NROW+:SK_NROW]),
          .ridx_fail  (ridx_fail[p])
      );
    end
  endgenerate

  // ===========================================================================
  // Accumulate stage
  // ===========================================================================
  wire [           SK_NARR-1:0] lane_fail;
  wire [  SK_NARR*SK_ACC_W-1:0] lane_syndrome;
  /* verilator lint_off UNUSEDSIGNAL */  // lane_slots carries the same slot in the dense build
  wire [         SK_SLOT_W-1:0] lane_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         SK_PASS_W-1:0] lane_pass;
  wire [                   2:0] tag_fail;
  wire [         SK_SLOT_W-1:0] tag_fail_slot;
  wire [         SK_PASS_W-1:0] tag_fail_pass;

  wire                          acc_issue_valid;
  wire [         SK_SLOT_W-1:0] acc_issue_slot;
  wire [              KB_W-1:0] acc_issue_kb;
  wire                          acc_issue_first;
  wire                          acc_issue_last;
  wire                          acc_issue_half;
  wire [         SK_PASS_W-1:0] acc_issue_pass;
  wire                          acc_issue_par;
  wire [           SK_NARR-1:0] item_issue_valid;
  wire [SK_NARR*SK_ACCB_AW-1:0] item_issue_addr;
  wire [           SK_NARR-1:0] item_issue_first;
  wire [           SK_NARR-1:0] item_issue_par;
  wire [ SK_NARR*SK_SLOT_W-1:0] lane_slots;

  sk_acc_stage #(
      .SPARSE(SPARSE)
  ) u_acc_stage (
      .clk          (clk),
      .rst          (rst),
      .issue_valid  (acc_issue_valid),
      .issue_slot   (acc_issue_slot),
      .issue_kb     (acc_issue_kb),
      .issue_first  (acc_issue_first),
      .issue_last   (acc_issue_last),
      .issue_half   (acc_issue_half),
      .issue_pass   (acc_issue_pass),
      .issue_par    (acc_issue_par),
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
      .tag_fail_pass(tag_fail_pass),
      .sissue_valid (item_issue_valid),
      .sissue_addr  (item_issue_addr),
      .sissue_first (item_issue_first),
      .sissue_par   (item_issue_par),
      .sacc_rd_en   (sacc_rd_en),
      .sacc_rd_addr (sacc_rd_addr),
      .sacc_wr_en   (sacc_wr_en),
      .sacc_wr_addr (sacc_wr_addr),
      .slane_slot   (lane_slots)
  );

  // ===========================================================================
  // Issue by build
  // ===========================================================================
  // Walker address failures (sparse build): bank address in syndrome bit 3,
  // V address in bit 4
  wire [                  1:0] walk_fail;
  wire [        SK_PASS_W-1:0] walk_fail_pass;
  wire [SK_NARR*SK_SLOT_W-1:0] vpar_slots;
  wire [        SK_PASS_W-1:0] vpar_pass;
  wire [        SK_PASS_W-1:0] ridx_pass;
  wire [          SK_NARR-1:0] ridx_report;

  generate
    if (SPARSE == 0) begin : g_dense
      assign arr_in_valid     = {SK_NARR{cl_in_valid}};
      assign arr_in_swap      = {SK_NARR{cl_in_swap}};
      assign arr_wrow_valid   = {SK_NARR{wrow_valid}};
      assign arr_wrow_idx     = {SK_NARR{wrow_idx}};
      assign arr_wrow_u       = wrow_u;
      assign arr_wrow_uc      = wrow_uc;
      assign arr_wrow_ipar    = {SK_NARR{^wrow_idx}};
      assign arr_wrowb_valid  = {SK_NARR{1'b0}};
      assign arr_wrowb_idx    = {(SK_NARR * ROW_W) {1'b0}};
      assign arr_wrowb_u      = {(SK_NARR * SK_NCOL * SK_U_W) {1'b0}};
      assign arr_wrowb_uc     = {(SK_NARR * SK_UC_W) {1'b0}};
      assign arr_wrowb_ipar   = {SK_NARR{1'b0}};

      assign acc_issue_valid  = tag_valid_reg[ISSUE_LAT];
      assign acc_issue_slot   = tag_slot_reg[ISSUE_LAT];
      assign acc_issue_kb     = tag_kb_reg[ISSUE_LAT];
      assign acc_issue_first  = tag_first_reg[ISSUE_LAT];
      assign acc_issue_last   = tag_last_reg[ISSUE_LAT];
      assign acc_issue_half   = tag_half_reg[ISSUE_LAT];
      assign acc_issue_pass   = tag_pass_reg[ISSUE_LAT];
      assign acc_issue_par    = tag_par_reg[ISSUE_LAT];
      assign item_issue_valid = {SK_NARR{1'b0}};
      assign item_issue_addr  = {(SK_NARR * SK_ACCB_AW) {1'b0}};
      assign item_issue_first = {SK_NARR{1'b0}};
      assign item_issue_par   = {SK_NARR{1'b0}};

      assign vpar_slots       = {SK_NARR{tag_slot_reg[VPAR_LAT]}};
      assign vpar_pass        = tag_pass_reg[VPAR_LAT];

      // A row index failure belongs to a block whose swap is no more than 8
      // cycles away. It is charged to the oldest item taken in the last 8
      // cycles, or held until the next item when there is none, because the
      // pass tag of an idle input names no pass.
      reg                 ridx_held_reg;
      reg [  SK_NARR-1:0] ridx_held_mask_reg;
      reg                 ridx_recent;
      reg [SK_PASS_W-1:0] ridx_recent_pass;

      always @* begin : ridx_recent_select
        integer stage;

        ridx_recent      = 1'b0;
        ridx_recent_pass = tag_pass_reg[1];
        for (stage = 1; stage <= SK_NROW; stage = stage + 1) begin
          if (tag_valid_reg[stage]) begin
            ridx_recent      = 1'b1;
            ridx_recent_pass = tag_pass_reg[stage];
          end
        end
      end

      wire ridx_release = ridx_held_reg & tag_valid_reg[1];

      always @(posedge clk) begin
        if (rst) begin
          ridx_held_reg <= 1'b0;
        end else if ((|ridx_fail) & ~ridx_recent) begin
          ridx_held_reg <= 1'b1;
        end else if (ridx_release) begin
          ridx_held_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if ((|ridx_fail) & ~ridx_recent) begin
          ridx_held_mask_reg <= ridx_fail | (ridx_held_reg ? ridx_held_mask_reg : {SK_NARR{1'b0}});
        end
      end

      assign ridx_report      = (ridx_recent ? ridx_fail : {SK_NARR{1'b0}})
          | (ridx_release ? ridx_held_mask_reg : {SK_NARR{1'b0}});
      assign ridx_pass = ridx_release ? tag_pass_reg[1] : ridx_recent_pass;
      assign walk_fail = 2'b00;
      assign walk_fail_pass = {SK_PASS_W{1'b0}};

      assign sw_ready = 1'b0;
      assign sw_done = 1'b0;
      assign sw_done_tag = 1'b0;
      assign bl_rd_en = {SK_NARR{1'b0}};
      assign bl_rd_addr = {(SK_NARR * SK_BL_AW) {1'b0}};
      assign wb_rd_en = {SK_NARR{1'b0}};
      assign wb_rd_addr = {(SK_NARR * SK_WB_AW) {1'b0}};
      assign svb_rd_en = {SK_NARR{1'b0}};
      assign svb_rd_half = 1'b0;
      assign svb_rd_guest = {SK_NARR{1'b0}};
      assign svb_rd_addr = {(SK_NARR * SK_SVB_AW) {1'b0}};
      assign cl_rd_pass = {SK_PASS_W{1'b0}};
      assign cl_busy = cl_in_valid;

      /* verilator lint_off UNUSEDSIGNAL */  // the chunk command and its ports exist for the sparse build only
      wire unused_sparse = ^{sw_valid, sw_first, sw_last, sw_chunk, sw_ntiles, sw_v_half,
                             sw_acc_half, sw_pass, sw_tag, sd_len, bl_rd_data, wb_rd_data, cl_stop,
                             bl_wr_en};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_sparse
      // Stages counted from the bank read of a slot's row: V read (5), array
      // input (7), accumulate issue (22) and V parity flags (24)
      localparam integer VRD_STAGE = 5;
      localparam integer IN_STAGE = VRD_STAGE + SK_SPAD_RD_LAT;
      localparam integer ACC_STAGE = IN_STAGE + ISSUE_LAT;
      localparam integer VPAR_STAGE = IN_STAGE + VPAR_LAT;
      localparam integer RIDX_FIRST = SK_SPAD_RD_LAT + 2;
      localparam integer RIDX_STAGE = IN_STAGE + SK_NLANE;

      // Chunk commands: one running and one waiting behind it
      reg                   busy_reg;
      reg                   end_reg;
      reg                   done_reg;
      reg                   pass_end_reg;
      reg                   cmd_last_reg;
      reg  [SK_CHUNK_W-1:0] cmd_chunk_reg;
      reg  [           2:0] cmd_ntiles_reg;
      reg                   cmd_v_half_reg;
      reg                   cmd_acc_half_reg;
      reg  [ SK_PASS_W-1:0] cmd_pass_reg;
      reg                   cmd_tag_reg;
      reg                   end_tag_reg;
      reg                   done_tag_reg;

      reg                   next_valid_reg;
      reg                   next_first_reg;
      reg                   next_last_reg;
      reg  [SK_CHUNK_W-1:0] next_chunk_reg;
      reg  [           2:0] next_ntiles_reg;
      reg                   next_v_half_reg;
      reg                   next_acc_half_reg;
      reg  [ SK_PASS_W-1:0] next_pass_reg;
      reg                   next_tag_reg;

      wire [   SK_NARR-1:0] walk_finish;
      wire [   SK_NARR-1:0] walk_rd_en;
      wire [   SK_NARR-1:0] walk_in_valid;
      wire [   SK_NARR-1:0] walk_waddr_fail;
      wire [   SK_NARR-1:0] walk_vaddr_fail;
      reg  [  RIDX_STAGE:1] any_rd_reg;

      // Every walker starts the waiting command together, in the cycle after
      // the last bank read of the running one, so the cluster never holds two
      // commands in one stage. sw_done and the pass-end marker keep their
      // timing from that last read.
      wire                  take = sw_valid & sw_ready;
      wire                  all_finish = &walk_finish;
      wire                  chunk_end = busy_reg & all_finish;
      wire                  start_now = next_valid_reg & (~busy_reg | all_finish);

      assign sw_ready = ~rst & ~next_valid_reg;
      assign sw_done = done_reg;
      assign sw_done_tag = done_tag_reg;

      always @(posedge clk) begin
        if (rst) begin
          busy_reg       <= 1'b0;
          next_valid_reg <= 1'b0;
          end_reg        <= 1'b0;
          done_reg       <= 1'b0;
          pass_end_reg   <= 1'b0;
        end else begin
          end_reg      <= chunk_end;
          done_reg     <= end_reg;
          pass_end_reg <= chunk_end & cmd_last_reg;
          if (start_now) begin
            busy_reg <= 1'b1;
          end else if (chunk_end) begin
            busy_reg <= 1'b0;
          end
          if (take) begin
            next_valid_reg <= 1'b1;
          end else if (start_now) begin
            next_valid_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (take) begin
          next_first_reg    <= sw_first;
          next_last_reg     <= sw_last;
          next_chunk_reg    <= sw_chunk;
          next_ntiles_reg   <= sw_ntiles;
          next_v_half_reg   <= sw_v_half;
          next_acc_half_reg <= sw_acc_half;
          next_pass_reg     <= sw_pass;
          next_tag_reg      <= sw_tag;
        end
        if (start_now) begin
          cmd_last_reg     <= next_last_reg;
          cmd_chunk_reg    <= next_chunk_reg;
          cmd_ntiles_reg   <= next_ntiles_reg;
          cmd_v_half_reg   <= next_v_half_reg;
          cmd_acc_half_reg <= next_acc_half_reg;
          cmd_pass_reg     <= next_pass_reg;
          cmd_tag_reg      <= next_tag_reg;
        end
      end

      // The done returns the tag of the command that ended
      always @(posedge clk) begin
        if (rst) begin
          end_tag_reg  <= 1'b0;
          done_tag_reg <= 1'b0;
        end else begin
          if (chunk_end) end_tag_reg <= cmd_tag_reg;
          done_tag_reg <= end_tag_reg;
        end
      end

      // Busy cycles: an array takes a valid (tile, block) pair
      reg busy_out_reg;

      always @(posedge clk) begin
        if (rst) begin
          busy_out_reg <= 1'b0;
        end else begin
          busy_out_reg <= |walk_in_valid;
        end
      end

      assign cl_busy = busy_out_reg;

      // Context of the reads, by stage. Every read of one cycle belongs to
      // the command held in that cycle, so one shared copy serves all arrays.
      reg [  ACC_STAGE:1] ctx_acc_half_reg;
      reg [  ACC_STAGE:1] ctx_last_reg;
      reg [  ACC_STAGE:1] ctx_par_reg;
      reg [  VRD_STAGE:1] ctx_v_half_reg;
      reg [          2:0] ctx_ntiles_reg   [1:VRD_STAGE-1];
      reg [SK_PASS_W-1:0] ctx_pass_reg     [ 1:VPAR_STAGE];

      always @(posedge clk) begin : ctx_control_shift
        integer stage;

        if (rst) begin
          any_rd_reg   <= {RIDX_STAGE{1'b0}};
          ctx_last_reg <= {ACC_STAGE{1'b0}};
        end else begin
          any_rd_reg[1]   <= |walk_rd_en;
          ctx_last_reg[1] <= pass_end_reg;
          for (stage = 2; stage <= RIDX_STAGE; stage = stage + 1) begin
            any_rd_reg[stage] <= any_rd_reg[stage-1];
          end
          for (stage = 2; stage <= ACC_STAGE; stage = stage + 1) begin
            ctx_last_reg[stage] <= ctx_last_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : ctx_shift
        integer stage;

        ctx_acc_half_reg[1] <= cmd_acc_half_reg;
        ctx_par_reg[1]      <= ^{cmd_acc_half_reg, cmd_pass_reg, pass_end_reg};
        ctx_v_half_reg[1]   <= cmd_v_half_reg;
        ctx_ntiles_reg[1]   <= cmd_ntiles_reg;
        ctx_pass_reg[1]     <= cmd_pass_reg;
        for (stage = 2; stage <= ACC_STAGE; stage = stage + 1) begin
          ctx_acc_half_reg[stage] <= ctx_acc_half_reg[stage-1];
          ctx_par_reg[stage]      <= ctx_par_reg[stage-1];
        end
        for (stage = 2; stage <= VRD_STAGE; stage = stage + 1) begin
          ctx_v_half_reg[stage] <= ctx_v_half_reg[stage-1];
        end
        for (stage = 2; stage < VRD_STAGE; stage = stage + 1) begin
          ctx_ntiles_reg[stage] <= ctx_ntiles_reg[stage-1];
        end
        for (stage = 2; stage <= VPAR_STAGE; stage = stage + 1) begin
          ctx_pass_reg[stage] <= ctx_pass_reg[stage-1];
        end
      end

      // Where the V data of one pass returns together with the bank data of
      // the next, the older pass is named. Its rerun rewinds the newer one too.
      assign svb_rd_half = ctx_v_half_reg[VRD_STAGE];
      assign cl_rd_pass  = any_rd_reg[IN_STAGE] ? ctx_pass_reg[IN_STAGE]
                                                : ctx_pass_reg[SK_SPAD_RD_LAT];

      // Walkers
      wire [SK_NARR-1:0] walk_first;
      wire [SK_NARR*SK_ACCB_AW-1:0] walk_addr;
      wire [SK_NARR-1:0] walk_par;
      wire [SK_NARR*SK_SLOT_W-1:0] walk_slot;

      for (p = 0; p < SK_NARR; p = p + 1) begin : g_walk
        sk_sparse_walk u_walk (
            .clk         (clk),
            .rst         (rst),
            .start       (start_now),
            .start_first (next_first_reg),
            .chunk       (cmd_chunk_reg),
            .next_chunk  (next_chunk_reg),
            .inval       (cl_stop | bl_wr_en[p]),
            .len         (sd_len[p*SK_BLKCNT_W+:SK_BLKCNT_W]),
            .ntiles      (ctx_ntiles_reg[VRD_STAGE-1]),
            .bl_rd_en    (bl_rd_en[p]),
            .bl_rd_addr  (bl_rd_addr[p*SK_BL_AW+:SK_BL_AW]),
            .bl_rd_data  (bl_rd_data[p*SK_BL_DW+:SK_BL_DW]),
            .wb_rd_en    (walk_rd_en[p]),
            .wb_rd_addr  (wb_rd_addr[p*SK_WB_AW+:SK_WB_AW]),
            .wb_rd_data  (wb_rd_data[p*SK_WB_CW+:SK_WB_CW]),
            .svb_rd_en   (svb_rd_en[p]),
            .svb_rd_guest(svb_rd_guest[p]),
            .svb_rd_addr (svb_rd_addr[p*SK_SVB_AW+:SK_SVB_AW]),
            .in_valid    (walk_in_valid[p]),
            .in_swap     (arr_in_swap[p]),
            .wrow_valid  (arr_wrow_valid[p]),
            .wrow_idx    (arr_wrow_idx[p*ROW_W+:ROW_W]),
            .wrow_u      (arr_wrow_u[p*SK_NCOL*SK_U_W+:SK_NCOL*SK_U_W]),
            .wrow_uc     (arr_wrow_uc[p*SK_UC_W+:SK_UC_W]),
            .wrow_ipar   (arr_wrow_ipar[p]),
            .wrowb_valid (arr_wrowb_valid[p]),
            .wrowb_idx   (arr_wrowb_idx[p*ROW_W+:ROW_W]),
            .wrowb_u     (arr_wrowb_u[p*SK_NCOL*SK_U_W+:SK_NCOL*SK_U_W]),
            .wrowb_uc    (arr_wrowb_uc[p*SK_UC_W+:SK_UC_W]),
            .wrowb_ipar  (arr_wrowb_ipar[p]),
            .item_first  (walk_first[p]),
            .item_addr   (walk_addr[p*SK_ACCB_AW+:SK_ACCB_AW]),
            .item_par    (walk_par[p]),
            .item_slot   (walk_slot[p*SK_SLOT_W+:SK_SLOT_W]),
            .finish      (walk_finish[p]),
            .waddr_fail  (walk_waddr_fail[p]),
            .vaddr_fail  (walk_vaddr_fail[p])
        );
      end

      assign wb_rd_en     = walk_rd_en;
      assign arr_in_valid = walk_in_valid;

      // Item tags from the array input to the accumulate issue
      reg [           SK_NARR-1:0] item_valid_reg[1:ISSUE_LAT];
      reg [           SK_NARR-1:0] item_first_reg[1:ISSUE_LAT];
      reg [           SK_NARR-1:0] item_par_reg  [1:ISSUE_LAT];
      reg [SK_NARR*SK_ACCB_AW-1:0] item_addr_reg [1:ISSUE_LAT];
      reg [ SK_NARR*SK_SLOT_W-1:0] item_slot_reg [ 1:VPAR_LAT];

      always @(posedge clk) begin : item_valid_shift
        integer stage;

        if (rst) begin
          for (stage = 1; stage <= ISSUE_LAT; stage = stage + 1) begin
            item_valid_reg[stage] <= {SK_NARR{1'b0}};
          end
        end else begin
          item_valid_reg[1] <= arr_in_valid;
          for (stage = 2; stage <= ISSUE_LAT; stage = stage + 1) begin
            item_valid_reg[stage] <= item_valid_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : item_shift
        integer stage;

        item_first_reg[1] <= walk_first;
        item_par_reg[1]   <= walk_par;
        item_addr_reg[1]  <= walk_addr;
        item_slot_reg[1]  <= walk_slot;
        for (stage = 2; stage <= ISSUE_LAT; stage = stage + 1) begin
          item_first_reg[stage] <= item_first_reg[stage-1];
          item_par_reg[stage]   <= item_par_reg[stage-1];
          item_addr_reg[stage]  <= item_addr_reg[stage-1];
        end
        for (stage = 2; stage <= VPAR_LAT; stage = stage + 1) begin
          item_slot_reg[stage] <= item_slot_reg[stage-1];
        end
      end

      assign acc_issue_valid  = 1'b0;
      assign acc_issue_slot   = {SK_SLOT_W{1'b0}};
      assign acc_issue_kb     = {KB_W{1'b0}};
      assign acc_issue_first  = 1'b0;
      assign acc_issue_last   = ctx_last_reg[ACC_STAGE];
      assign acc_issue_half   = ctx_acc_half_reg[ACC_STAGE];
      assign acc_issue_pass   = ctx_pass_reg[ACC_STAGE];
      assign acc_issue_par    = ctx_par_reg[ACC_STAGE];
      assign item_issue_valid = item_valid_reg[ISSUE_LAT];
      assign item_issue_addr  = item_addr_reg[ISSUE_LAT];
      assign item_issue_first = item_first_reg[ISSUE_LAT];
      assign item_issue_par   = item_par_reg[ISSUE_LAT];

      assign vpar_slots       = item_slot_reg[VPAR_LAT];
      assign vpar_pass        = ctx_pass_reg[VPAR_STAGE];

      // Walker address failures: the bank address check is one stage after
      // the read and the V address check one stage after the V read
      reg [1:0] walk_fail_reg;
      reg [SK_PASS_W-1:0] walk_fail_pass_reg;

      always @(posedge clk) begin
        if (rst) begin
          walk_fail_reg <= 2'b00;
        end else begin
          walk_fail_reg <= {|walk_vaddr_fail, |walk_waddr_fail};
        end
      end

      always @(posedge clk) begin
        walk_fail_pass_reg <= (|walk_waddr_fail) ? ctx_pass_reg[1] : ctx_pass_reg[VRD_STAGE+1];
      end

      assign walk_fail      = walk_fail_reg;
      assign walk_fail_pass = walk_fail_pass_reg;

      // A row index failure comes from a bank read 4 to 16 cycles back. It
      // is charged to the oldest pass with a read in that window, which has
      // not committed and is no newer than the row's own pass.
      reg [SK_PASS_W-1:0] ridx_pass_pick;

      always @* begin : ridx_pass_select
        integer stage;

        ridx_pass_pick = ctx_pass_reg[RIDX_FIRST];
        for (stage = RIDX_FIRST; stage <= RIDX_STAGE; stage = stage + 1) begin
          if (any_rd_reg[stage]) begin
            ridx_pass_pick = ctx_pass_reg[stage];
          end
        end
      end

      assign ridx_report = ridx_fail;
      assign ridx_pass   = ridx_pass_pick;

      /* verilator lint_off UNUSEDSIGNAL */  // the shared issue carries nothing in the sparse build
      wire unused_dense = ^{cl_in_valid, cl_in_swap, wrow_valid, wrow_idx, wrow_u, wrow_uc,
                            tag_valid_reg, tag_first_reg, tag_last_reg, tag_half_reg, tag_par_reg,
                            tag_kb_reg[ISSUE_LAT], tag_slot_reg[VPAR_LAT], tag_pass_reg[VPAR_LAT],
                            tag_slot_reg[ISSUE_LAT], tag_pass_reg[ISSUE_LAT]};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ===========================================================================
  // Fault report
  // ===========================================================================
  // One report per cycle. Lane failures belong to older items than tag and V
  // parity failures in the same cycle and win, then tag failures, and the
  // lowest array wins within a kind. The V parity syndrome is the mask of
  // failing channels, and the tag syndrome the mask of failing tag checks.
  // A row index parity failure is reported as a lane failure of its array
  // with syndrome 0, which a broken lane relation never gives.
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
        err_slot_next     = vpar_slots[array*SK_SLOT_W+:SK_SLOT_W];
        err_syndrome_next = {{(32 - SK_NROW) {1'b0}}, vpar_fail[array*SK_NROW+:SK_NROW]};
        err_pass_next     = vpar_pass;
      end
    end

    for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
      if (ridx_report[array]) begin
        err_valid_next    = 1'b1;
        err_src_next      = array[SK_SRC_W-1:0];
        err_kind_next     = SK_KIND_LANE;
        err_slot_next     = {SK_SLOT_W{1'b0}};
        err_syndrome_next = 32'd0;
        err_pass_next     = ridx_pass;
      end
    end

    if (|walk_fail) begin
      err_valid_next    = 1'b1;
      err_src_next      = SK_SRC_ACC_TAG;
      err_kind_next     = SK_KIND_ADDR;
      err_slot_next     = {SK_SLOT_W{1'b0}};
      err_syndrome_next = {27'd0, walk_fail, 3'd0};
      err_pass_next     = walk_fail_pass;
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
        err_slot_next     = lane_slots[array*SK_SLOT_W+:SK_SLOT_W];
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
