// ---------------------------------------------------------------------------
// sk_out_chk.sv : drain protocol and staging port assertions
// ---------------------------------------------------------------------------
module sk_out_chk #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    clear,
    cfg_conv1,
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
    dacc_rd_addr,
    cnt_rd_en,
    cnt_rd_kb,
    cnt_rd_guest,
    par_rd_en,
    par_rd_addr,
    stg_wr_en,
    stg_wr_addr,
    stg_ck_rd_en,
    stg_ck_rd_addr,
    out_err_valid,
    out_err_src,
    out_err_kind,
    out_err_slot,
    out_err_syndrome,
    xf_q_valid,
    xf_q_row,
    par_load
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst;
  input logic clear;
  input logic cfg_conv1;
  input logic dr_valid;
  input logic dr_ready;
  input logic dr_acc_half;
  input logic dr_stg_half;
  input logic dr_par_half;
  input logic [3:0] dr_ntiles;
  input logic [SK_KB_W-1:0] dr_kb0;
  input logic [SK_NKB_W-1:0] dr_nkb;
  input logic [SK_CNT_W-1:0] dr_cnt_expect;
  input logic dr_done;
  input logic dacc_rd_en;
  input logic [SK_ACCB_AW-1:0] dacc_rd_addr;
  input logic cnt_rd_en;
  input logic [2:0] cnt_rd_kb;
  input logic cnt_rd_guest;
  input logic par_rd_en;
  input logic [SK_PAR_AW-1:0] par_rd_addr;
  input logic stg_wr_en;
  input logic [SK_STG_AW-1:0] stg_wr_addr;
  input logic stg_ck_rd_en;
  input logic [SK_STG_AW-1:0] stg_ck_rd_addr;
  input logic out_err_valid;
  input logic [SK_SRC_W-1:0] out_err_src;
  input logic [SK_KIND_W-1:0] out_err_kind;
  input logic [SK_SLOT_W-1:0] out_err_slot;
  input logic [31:0] out_err_syndrome;
  input logic xf_q_valid;
  input logic [2:0] xf_q_row;
  input logic par_load;

  // =========================================================================
  // Reference state
  // =========================================================================
  logic       busy;
  logic [3:0] ntiles;
  logic [3:0] nkb;
  logic [8:0] wr_count;
  logic [8:0] ck_count;
  logic [3:0] wr_age;
  logic [3:0] rd_age;

  wire        accept = dr_valid && dr_ready;

  // A sparse item reads its home word and its guest word, 32 words higher,
  // in back-to-back cycles
  wire        home_rd = dacc_rd_en && (SPARSE == 0 || !dacc_rd_addr[5]);

  always_ff @(posedge clk) begin
    if (rst) begin
      busy     <= 1'b0;
      ntiles   <= 4'd0;
      nkb      <= 4'd0;
      wr_count <= 9'd0;
      ck_count <= 9'd0;
      wr_age   <= 4'hf;
      rd_age   <= 4'hf;
    end else begin
      if (accept) begin
        busy     <= 1'b1;
        ntiles   <= dr_ntiles;
        nkb      <= dr_nkb;
        wr_count <= 9'd0;
        ck_count <= 9'd0;
      end else begin
        if (dr_done) begin
          busy <= 1'b0;
        end
        wr_count <= wr_count + 9'(stg_wr_en);
        ck_count <= ck_count + 9'(stg_ck_rd_en);
      end
      if (stg_wr_en) begin
        wr_age <= 4'd1;
      end else if (wr_age != 4'hf) begin
        wr_age <= wr_age + 4'd1;
      end
      if (home_rd) begin
        rd_age <= 4'd1;
      end else if (rd_age != 4'hf) begin
        rd_age <= rd_age + 4'd1;
      end
    end
  end

  function automatic logic item_ok(input logic [7:0] addr);
    return addr[7:6] == 2'd0 && 4'(addr[5:3]) < ntiles && 4'(addr[2:0]) < nkb;
  endfunction

  // Staging words of a 1x1 drain are (slot x 8 + kb_local) x 4 + dy
  function automatic logic word_ok(input logic [7:0] addr);
    return cfg_conv1 ? 4'(addr[7:5]) < ntiles && 4'(addr[4:2]) < nkb : item_ok(addr);
  endfunction

  wire [8:0] words = cfg_conv1 ? 9'(ntiles * nkb * 4) : 9'(ntiles * nkb);

  // =========================================================================
  // Command handshake
  // =========================================================================
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (rst) dr_valid && !dr_ready |=> dr_valid && $stable(
      {dr_acc_half, dr_stg_half, dr_par_half, dr_ntiles, dr_kb0, dr_nkb, dr_cnt_expect}
  ));

  a_cmd_range :
  assert property (@(posedge clk) disable iff (rst)
    dr_valid |-> dr_ntiles >= 4'd1 && dr_ntiles <= ((SPARSE != 0) ? 4'd4 : 4'd8) &&
      dr_nkb >= 4'd1 && dr_nkb <= 4'd8);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (rst) dr_ready |-> !busy);

  a_done_busy :
  assert property (@(posedge clk) disable iff (rst) dr_done |-> busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst) dr_done |=> !dr_done);

  a_done_counts :
  assert property (@(posedge clk) disable iff (rst)
    dr_done |-> wr_count == words && ck_count == words);

  // =========================================================================
  // Reads, writes and reports only inside a drain
  // =========================================================================
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (rst)
    dacc_rd_en || par_rd_en || stg_wr_en || stg_ck_rd_en || out_err_valid |-> busy);

  // =========================================================================
  // Accumulator reads
  // =========================================================================
  a_dacc_rate :
  assert property (@(posedge clk) disable iff (rst) home_rd |=> !home_rd);

  a_dacc_rate_1x1 :
  assert property (@(posedge clk) disable iff (rst) home_rd && cfg_conv1 |-> rd_age >= 4'd8);

  generate
    if (SPARSE != 0) begin : g_sparse
      a_dacc_pair :
      assert property (@(posedge clk) disable iff (rst)
        home_rd |=> dacc_rd_en && dacc_rd_addr == ($past(
          dacc_rd_addr
      ) | 6'h20));

      a_dacc_guest :
      assert property (@(posedge clk) disable iff (rst) dacc_rd_en && dacc_rd_addr[5] |-> $past(
          home_rd
      ));
    end
  endgenerate

  // Expected counts are asked with the read, for its kb and side
  generate
    if (SPARSE != 0) begin : g_sparse_cnt
      a_cnt_rd :
      assert property (@(posedge clk) disable iff (rst) cnt_rd_en == dacc_rd_en);

      a_cnt_rd_word :
      assert property (@(posedge clk) disable iff (rst) cnt_rd_en |-> cnt_rd_kb == dacc_rd_addr[2:0]
          && cnt_rd_guest == dacc_rd_addr[5]);
    end else begin : g_dense_cnt
      a_cnt_idle :
      assert property (@(posedge clk) disable iff (rst) !cnt_rd_en);
    end
  endgenerate

  a_dacc_addr :
  assert property (@(posedge clk) disable iff (rst) dacc_rd_en |-> (SPARSE != 0) ? item_ok(
      {3'd0, dacc_rd_addr[4:0]}
  ) : item_ok(
      {2'd0, dacc_rd_addr}
  ));

  a_par_addr :
  assert property (@(posedge clk) disable iff (rst) par_rd_en |-> 4'(par_rd_addr) < nkb);

  a_stg_addr :
  assert property (@(posedge clk) disable iff (rst) stg_wr_en |-> word_ok(stg_wr_addr));

  a_ck_addr :
  assert property (@(posedge clk) disable iff (rst) stg_ck_rd_en |-> word_ok(stg_ck_rd_addr));

  // =========================================================================
  // Staging port
  // =========================================================================
  a_stg_port :
  assert property (@(posedge clk) disable iff (rst) !(stg_wr_en && stg_ck_rd_en));

  a_ck_after_wr :
  assert property (@(posedge clk) disable iff (rst)
    stg_ck_rd_en && !cfg_conv1 && (SPARSE == 0) |-> wr_age >= 4'(SK_SPAD_WR_LAT));

  // A 1x1 or sparse read-back takes the word written 3 cycles before
  a_ck_follows_wr :
  assert property (@(posedge clk) disable iff (rst)
    stg_ck_rd_en && (cfg_conv1 || (SPARSE != 0)) |-> $past(
      stg_wr_en, 3
  ) && stg_ck_rd_addr == $past(
      stg_wr_addr, 3
  ));

  // =========================================================================
  // Internal alignment
  // =========================================================================
  // The requantizer takes bias, multiplier and shift from the parameter
  // register with each item's first row.
  a_par_align :
  assert property (@(posedge clk) disable iff (rst) xf_q_valid && xf_q_row == 3'd0 |-> $past(
      par_load
  ));

  // =========================================================================
  // Fault reports
  // =========================================================================
  a_err_known :
  assert property (@(posedge clk) disable iff (rst) out_err_valid |-> !$isunknown(
      {out_err_src, out_err_kind, out_err_slot, out_err_syndrome}
  ));

  a_err_code :
  assert property (@(posedge clk) disable iff (rst)
    out_err_valid |->
      ((out_err_kind == SK_KIND_LANE || out_err_kind == SK_KIND_COUNT) && out_err_src < 5'd16) ||
      ((out_err_kind == SK_KIND_OUT_SUM || out_err_kind == SK_KIND_ADDR) &&
       out_err_src == SK_SRC_OUT_XFORM) ||
      (out_err_kind == SK_KIND_RAM_DBE && out_err_src == SK_SRC_STG_RAM));

  a_err_slot :
  assert property (@(posedge clk) disable iff (rst) out_err_valid |-> 4'(out_err_slot) < ntiles);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {dr_ready, dr_done, dacc_rd_en, par_rd_en, stg_wr_en, stg_ck_rd_en, out_err_valid}
  ));

  // =========================================================================
  // Units' clear
  // =========================================================================
  // The sequencer's proof takes this as given of the output unit
  a_clear_drain :
  assert property (@(posedge clk) disable iff (rst) clear |=> !dr_ready);

endmodule

bind sk_out sk_out_chk #(
    .SPARSE(SPARSE)
) u_out_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .cfg_conv1       (cfg_conv1),
    .dr_valid        (dr_valid),
    .dr_ready        (dr_ready),
    .dr_acc_half     (dr_acc_half),
    .dr_stg_half     (dr_stg_half),
    .dr_par_half     (dr_par_half),
    .dr_ntiles       (dr_ntiles),
    .dr_kb0          (dr_kb0),
    .dr_nkb          (dr_nkb),
    .dr_cnt_expect   (dr_cnt_expect),
    .dr_done         (dr_done),
    .dacc_rd_en      (dacc_rd_en),
    .dacc_rd_addr    (dacc_rd_addr),
    .cnt_rd_en       (cnt_rd_en),
    .cnt_rd_kb       (cnt_rd_kb),
    .cnt_rd_guest    (cnt_rd_guest),
    .par_rd_en       (par_rd_en),
    .par_rd_addr     (par_rd_addr),
    .stg_wr_en       (stg_wr_en),
    .stg_wr_addr     (stg_wr_addr),
    .stg_ck_rd_en    (stg_ck_rd_en),
    .stg_ck_rd_addr  (stg_ck_rd_addr),
    .out_err_valid   (out_err_valid),
    .out_err_src     (out_err_src),
    .out_err_kind    (out_err_kind),
    .out_err_slot    (out_err_slot),
    .out_err_syndrome(out_err_syndrome),
    .xf_q_valid      (xf_q_valid),
    .xf_q_row        (xf_q_row),
    .par_load        (par_load)
);
