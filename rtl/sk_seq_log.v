// ---------------------------------------------------------------------------
// sk_seq_log.v : fault attribution and error log entries
// ---------------------------------------------------------------------------
module sk_seq_log #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    active,
    sp_err_valid,
    sp_err_src,
    sp_err_half,
    sp_err_addr,
    xf_err_valid,
    xf_err_src,
    xf_err_kind,
    xf_err_slot,
    xf_err_syndrome,
    cl_err_valid,
    cl_err_src,
    cl_err_kind,
    cl_err_slot,
    cl_err_syndrome,
    cl_err_pass,
    out_err_valid,
    out_err_src,
    out_err_kind,
    out_err_slot,
    out_err_syndrome,
    bus_err_valid,
    bus_err_addr,
    lost_valid,
    lost_drain,
    lost_syndrome,
    lost_pass,
    xf_pass,
    act_pass,
    act_slot,
    acc_pass,
    wx_pass,
    cl_pass,
    dr_pass,
    dr_busy,
    wo_pass,
    commit_pass,
    rd_ptr,
    rd_ty0,
    rd_tx0,
    rd_ly,
    rd_lx,
    charge,
    rerun,
    drain_fault,
    fail_limit,
    third,
    fatal,
    stop_src,
    ref_act,
    ref_wt,
    ref_par,
    ref_load,
    ref_block,
    ref_pass,
    ref_slot,
    pending,
    log_valid,
    log_tile_y,
    log_tile_x,
    log_src,
    log_kind,
    log_syndrome
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer RING_AW = 4;
  localparam integer RING_DEPTH = 1 << RING_AW;
  localparam integer LOC_W = 3;
  localparam integer BLOCK_W = SK_WT_AW - 3;  // weight block of a store half

  // Report sources, in priority order for the log
  localparam integer SRC_SP = 0;
  localparam integer SRC_XF = 1;
  localparam integer SRC_CL = 2;
  localparam integer SRC_OUT = 3;
  localparam integer SRC_BUS = 4;
  localparam integer SRC_SEQ = 5;
  localparam integer NSRC = 6;

  input wire clk;
  input wire rst;
  input wire active;
  input wire sp_err_valid;
  input wire [SK_SRC_W-1:0] sp_err_src;
  input wire sp_err_half;
  input wire [31:0] sp_err_addr;
  input wire xf_err_valid;
  input wire [SK_SRC_W-1:0] xf_err_src;
  input wire [SK_KIND_W-1:0] xf_err_kind;
  input wire [SK_SLOT_W-1:0] xf_err_slot;
  input wire [31:0] xf_err_syndrome;
  input wire cl_err_valid;
  input wire [SK_SRC_W-1:0] cl_err_src;
  input wire [SK_KIND_W-1:0] cl_err_kind;
  input wire [SK_SLOT_W-1:0] cl_err_slot;
  input wire [31:0] cl_err_syndrome;
  input wire [RING_AW-1:0] cl_err_pass;
  input wire out_err_valid;
  input wire [SK_SRC_W-1:0] out_err_src;
  input wire [SK_KIND_W-1:0] out_err_kind;
  input wire [SK_SLOT_W-1:0] out_err_slot;
  input wire [31:0] out_err_syndrome;
  input wire bus_err_valid;
  input wire [31:0] bus_err_addr;
  input wire lost_valid;
  input wire lost_drain;
  input wire [31:0] lost_syndrome;
  input wire [RING_AW-1:0] lost_pass;
  input wire [RING_AW-1:0] xf_pass;
  input wire [RING_AW-1:0] act_pass;
  input wire [SK_SLOT_W-1:0] act_slot;
  input wire [RING_AW-1:0] acc_pass;
  input wire [RING_AW-1:0] wx_pass;
  input wire [RING_AW-1:0] cl_pass;
  input wire [RING_AW-1:0] dr_pass;
  input wire dr_busy;
  input wire [RING_AW-1:0] wo_pass;
  input wire [RING_AW-1:0] commit_pass;
  output wire [RING_AW-1:0] rd_ptr;
  input wire [SK_TILE_W-1:0] rd_ty0;
  input wire [SK_TILE_W-1:0] rd_tx0;
  input wire [SK_SLOTS*LOC_W-1:0] rd_ly;
  input wire [SK_SLOTS*LOC_W-1:0] rd_lx;
  output wire [RING_DEPTH-1:0] charge;
  output wire rerun;
  output wire drain_fault;
  input wire [RING_DEPTH-1:0] fail_limit;
  output wire third;
  output wire fatal;
  output wire [SK_SRC_W-1:0] stop_src;
  output wire ref_act;
  output wire ref_wt;
  output wire ref_par;
  output wire ref_load;
  output wire [BLOCK_W-1:0] ref_block;
  output wire [RING_AW-1:0] ref_pass;
  output wire [SK_SLOT_W-1:0] ref_slot;
  output wire pending;
  output wire log_valid;
  output wire [SK_TILE_W-1:0] log_tile_y;
  output wire [SK_TILE_W-1:0] log_tile_x;
  output wire [SK_SRC_W-1:0] log_src;
  output wire [SK_KIND_W-1:0] log_kind;
  output wire [31:0] log_syndrome;

  integer i;
  integer j;
  integer k;
  integer m;

  // =========================================================================
  // RAM double errors
  // =========================================================================
  // The failing word's address gives the slot where the RAM is indexed by it,
  // and the transform names the slot of an activation read. Accumulator and
  // staging halves alternate per pass, so the half tells a drain read from
  // an accumulate read or a write-out read. A staging word read for the
  // write-out belongs to a committed pass, which can no longer be retried.
  reg [RING_AW-1:0] sp_pass;
  reg [SK_SLOT_W-1:0] sp_slot;
  reg sp_retry;
  wire dr_half_hit = dr_busy & (sp_err_half == dr_pass[0]);
  wire [SK_SLOT_W-1:0] v_slot = (SPARSE != 0) ? {1'b0, sp_err_addr[1:0]} :
      sp_err_addr[SK_SLOT_W-1:0];

  always @(*) begin
    sp_pass  = commit_pass;
    sp_slot  = {SK_SLOT_W{1'b0}};
    sp_retry = 1'b1;
    case (sp_err_src)
      SK_SRC_ACT_RAM: begin
        sp_pass = act_pass;
        sp_slot = act_slot;
      end
      // A sparse V word address is {cb_local, slot[1:0]}
      SK_SRC_V_RAM: begin
        sp_pass = cl_pass;
        sp_slot = v_slot;
      end
      SK_SRC_WT_RAM: begin
        sp_pass = wx_pass;
      end
      SK_SRC_LIST_RAM: begin
        sp_pass = wx_pass;
      end
      SK_SRC_ACC_RAM: begin
        sp_pass = dr_half_hit ? dr_pass : acc_pass;
        sp_slot = sp_err_addr[2*SK_SLOT_W-1:SK_SLOT_W];
      end
      SK_SRC_STG_RAM: begin
        sp_pass  = dr_half_hit ? dr_pass : wo_pass;
        sp_slot  = sp_err_addr[2*SK_SLOT_W-1:SK_SLOT_W];
        sp_retry = dr_half_hit;
      end
      SK_SRC_PAR_RAM: begin
        sp_pass = dr_pass;
      end
      default: begin
        sp_pass = commit_pass;
      end
    endcase
  end

  // =========================================================================
  // Reports of this cycle
  // =========================================================================
  reg [     NSRC-1:0] new_valid;
  reg [     NSRC-1:0] new_has_pass;
  reg [     NSRC-1:0] new_charge;
  reg [     NSRC-1:0] new_repeat;
  reg [  RING_AW-1:0] new_pass     [0:NSRC-1];
  reg [SK_SLOT_W-1:0] new_slot     [0:NSRC-1];
  reg [ SK_SRC_W-1:0] new_src      [0:NSRC-1];
  reg [SK_KIND_W-1:0] new_kind     [0:NSRC-1];
  reg [         31:0] new_syndrome [0:NSRC-1];

  always @(*) begin
    new_valid[SRC_SP]     = active & sp_err_valid;
    new_has_pass[SRC_SP]  = 1'b1;
    new_charge[SRC_SP]    = sp_retry;
    new_pass[SRC_SP]      = sp_pass;
    new_slot[SRC_SP]      = sp_slot;
    new_src[SRC_SP]       = sp_err_src;
    new_kind[SRC_SP]      = SK_KIND_RAM_DBE;
    new_syndrome[SRC_SP]  = sp_err_addr;
    new_repeat[SRC_SP]    = 1'b0;

    new_valid[SRC_XF]     = active & xf_err_valid;
    new_has_pass[SRC_XF]  = 1'b1;
    new_charge[SRC_XF]    = 1'b1;
    new_pass[SRC_XF]      = xf_pass;
    new_slot[SRC_XF]      = xf_err_slot;
    new_src[SRC_XF]       = xf_err_src;
    new_kind[SRC_XF]      = xf_err_kind;
    new_syndrome[SRC_XF]  = xf_err_syndrome;
    new_repeat[SRC_XF]    = 1'b0;

    new_valid[SRC_CL]     = active & cl_err_valid;
    new_has_pass[SRC_CL]  = 1'b1;
    new_charge[SRC_CL]    = 1'b1;
    new_pass[SRC_CL]      = cl_err_pass;
    new_slot[SRC_CL]      = cl_err_slot;
    new_src[SRC_CL]       = cl_err_src;
    new_kind[SRC_CL]      = cl_err_kind;
    new_syndrome[SRC_CL]  = cl_err_syndrome;
    new_repeat[SRC_CL]    = 1'b0;

    new_valid[SRC_OUT]    = active & out_err_valid;
    new_has_pass[SRC_OUT] = 1'b1;
    new_charge[SRC_OUT]   = 1'b1;
    new_pass[SRC_OUT]     = dr_pass;
    new_slot[SRC_OUT]     = out_err_slot;
    new_src[SRC_OUT]      = out_err_src;
    new_kind[SRC_OUT]     = out_err_kind;
    new_syndrome[SRC_OUT] = out_err_syndrome;
    new_repeat[SRC_OUT]   = (out_err_kind != SK_KIND_COUNT);

    new_valid[SRC_BUS]    = active & bus_err_valid;
    new_has_pass[SRC_BUS] = 1'b0;
    new_charge[SRC_BUS]   = 1'b0;
    new_pass[SRC_BUS]     = commit_pass;
    new_slot[SRC_BUS]     = {SK_SLOT_W{1'b0}};
    new_src[SRC_BUS]      = SK_SRC_BUS;
    new_kind[SRC_BUS]     = SK_KIND_BUS;
    new_syndrome[SRC_BUS] = bus_err_addr;
    new_repeat[SRC_BUS]   = 1'b0;

    new_valid[SRC_SEQ]    = active & lost_valid;
    new_has_pass[SRC_SEQ] = 1'b1;
    new_charge[SRC_SEQ]   = 1'b1;
    new_pass[SRC_SEQ]     = lost_pass;
    new_slot[SRC_SEQ]     = {SK_SLOT_W{1'b0}};
    new_src[SRC_SEQ]      = SK_SRC_SEQ;
    new_kind[SRC_SEQ]     = SK_KIND_ADDR;
    new_syndrome[SRC_SEQ] = lost_syndrome;
    new_repeat[SRC_SEQ]   = lost_drain;
  end

  // A failure is charged to the pass in whose stage it was found. The
  // source of the report that charges a pass its third failure, or of an
  // unrecoverable one, is the suspect. A failure of the drain stage alone
  // (lane relation or output-transform check on the drained words, a
  // staging double error in the check, a lost drain) repeats the drain,
  // and every other failure reruns the passes from the commit point.
  reg [RING_DEPTH-1:0] charge_mask;
  reg                  rerun_any;
  reg                  repeat_any;
  reg                  third_any;
  reg [  SK_SRC_W-1:0] third_src;

  always @(*) begin
    charge_mask = {RING_DEPTH{1'b0}};
    rerun_any   = 1'b0;
    repeat_any  = 1'b0;
    third_any   = 1'b0;
    third_src   = {SK_SRC_W{1'b0}};
    for (i = NSRC - 1; i >= 0; i = i - 1) begin
      if (new_valid[i] & new_charge[i]) begin
        charge_mask[new_pass[i]] = 1'b1;
        if (new_repeat[i]) repeat_any = 1'b1;
        else rerun_any = 1'b1;
        if (fail_limit[new_pass[i]]) begin
          third_any = 1'b1;
          third_src = new_src[i];
        end
      end
    end
  end

  wire sp_fatal = new_valid[SRC_SP] & ~sp_retry;

  assign charge = charge_mask;
  assign rerun = rerun_any;
  assign drain_fault = repeat_any;
  assign third = third_any;
  assign fatal = sp_fatal;
  assign stop_src = sp_fatal ? sp_err_src : third_src;

  // Refetch requests: an activation patch, the weight block holding the
  // failing row, or a k-group's parameters. A sparse bank or list word is
  // restored by reloading the whole k-group.
  wire sparse_bank = (sp_err_src == SK_SRC_WT_RAM) | (sp_err_src == SK_SRC_LIST_RAM);

  assign ref_act   = new_valid[SRC_SP] & (sp_err_src == SK_SRC_ACT_RAM);
  assign ref_wt    = (SPARSE == 0) & new_valid[SRC_SP] & (sp_err_src == SK_SRC_WT_RAM);
  assign ref_par   = new_valid[SRC_SP] & (sp_err_src == SK_SRC_PAR_RAM);
  assign ref_load  = (SPARSE != 0) & new_valid[SRC_SP] & sparse_bank;
  assign ref_pass  = sp_pass;
  assign ref_slot  = sp_slot;
  assign ref_block = sp_err_addr[SK_WT_AW-1:SK_WT_AW-BLOCK_W];

  // =========================================================================
  // Pending reports
  // =========================================================================
  // One entry per source waits for the log port. A source that reports again
  // while its entry still waits loses the newer report.
  reg [     NSRC-1:0] held_valid_reg;
  reg [     NSRC-1:0] held_has_pass_reg;
  reg [  RING_AW-1:0] held_pass_reg     [0:NSRC-1];
  reg [SK_SLOT_W-1:0] held_slot_reg     [0:NSRC-1];
  reg [ SK_SRC_W-1:0] held_src_reg      [0:NSRC-1];
  reg [SK_KIND_W-1:0] held_kind_reg     [0:NSRC-1];
  reg [         31:0] held_syndrome_reg [0:NSRC-1];

  reg [     NSRC-1:0] grant;
  reg [  RING_AW-1:0] sel_pass;
  reg [SK_SLOT_W-1:0] sel_slot;
  reg                 sel_has_pass;
  reg [ SK_SRC_W-1:0] sel_src;
  reg [SK_KIND_W-1:0] sel_kind;
  reg [         31:0] sel_syndrome;

  always @(*) begin
    grant        = {NSRC{1'b0}};
    sel_pass     = {RING_AW{1'b0}};
    sel_slot     = {SK_SLOT_W{1'b0}};
    sel_has_pass = 1'b0;
    sel_src      = {SK_SRC_W{1'b0}};
    sel_kind     = {SK_KIND_W{1'b0}};
    sel_syndrome = 32'd0;
    for (j = NSRC - 1; j >= 0; j = j - 1) begin
      if (held_valid_reg[j]) begin
        grant        = {NSRC{1'b0}};
        grant[j]     = 1'b1;
        sel_pass     = held_pass_reg[j];
        sel_slot     = held_slot_reg[j];
        sel_has_pass = held_has_pass_reg[j];
        sel_src      = held_src_reg[j];
        sel_kind     = held_kind_reg[j];
        sel_syndrome = held_syndrome_reg[j];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= {NSRC{1'b0}};
    end else begin
      for (k = 0; k < NSRC; k = k + 1) begin
        if (new_valid[k] & (~held_valid_reg[k] | grant[k])) begin
          held_valid_reg[k] <= 1'b1;
        end else if (grant[k]) begin
          held_valid_reg[k] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < NSRC; m = m + 1) begin
      if (new_valid[m] & (~held_valid_reg[m] | grant[m])) begin
        held_has_pass_reg[m] <= new_has_pass[m];
        held_pass_reg[m]     <= new_pass[m];
        held_slot_reg[m]     <= new_slot[m];
        held_src_reg[m]      <= new_src[m];
        held_kind_reg[m]     <= new_kind[m];
        held_syndrome_reg[m] <= new_syndrome[m];
      end
    end
  end

  assign pending = |held_valid_reg;

  // =========================================================================
  // Log entry
  // =========================================================================
  reg                 log_valid_reg;
  reg [SK_TILE_W-1:0] log_tile_y_reg;
  reg [SK_TILE_W-1:0] log_tile_x_reg;
  reg [ SK_SRC_W-1:0] log_src_reg;
  reg [SK_KIND_W-1:0] log_kind_reg;
  reg [         31:0] log_syndrome_reg;

  assign rd_ptr = sel_pass;

  // The region origin is a multiple of the region side, so OR adds the
  // tile's offset within the region.
  wire [LOC_W-1:0] sel_ly = rd_ly[sel_slot*LOC_W+:LOC_W];
  wire [LOC_W-1:0] sel_lx = rd_lx[sel_slot*LOC_W+:LOC_W];
  wire [SK_TILE_W-1:0] tile_y = rd_ty0 | {{(SK_TILE_W - LOC_W) {1'b0}}, sel_ly};
  wire [SK_TILE_W-1:0] tile_x = rd_tx0 | {{(SK_TILE_W - LOC_W) {1'b0}}, sel_lx};

  always @(posedge clk) begin
    if (rst) begin
      log_valid_reg <= 1'b0;
    end else begin
      log_valid_reg <= |grant;
    end
  end

  always @(posedge clk) begin
    log_tile_y_reg   <= sel_has_pass ? tile_y : {SK_TILE_W{1'b0}};
    log_tile_x_reg   <= sel_has_pass ? tile_x : {SK_TILE_W{1'b0}};
    log_src_reg      <= sel_src;
    log_kind_reg     <= sel_kind;
    log_syndrome_reg <= sel_syndrome;
  end

  assign log_valid    = log_valid_reg;
  assign log_tile_y   = log_tile_y_reg;
  assign log_tile_x   = log_tile_x_reg;
  assign log_src      = log_src_reg;
  assign log_kind     = log_kind_reg;
  assign log_syndrome = log_syndrome_reg;

endmodule
