// ---------------------------------------------------------------------------
// sk_xform_chk.sv : transform unit protocol assertions
// ---------------------------------------------------------------------------
module sk_xform_chk (
    clk,
    rst,
    clear,
    vf_valid,
    vf_ready,
    vf_act_half,
    vf_v_half,
    vf_ntiles,
    vf_reg_ty0,
    vf_reg_tx0,
    vf_tile_y,
    vf_tile_x,
    vf_cb0,
    vf_ncb,
    vf_done,
    act_rd_en,
    act_rd_half,
    vb_wr_en,
    vb_wr_half,
    vb_wr_addr,
    wx_valid,
    wx_row,
    wrow_valid,
    wrow_idx,
    xf_err_valid,
    xf_err_src,
    xf_err_kind
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most unused here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst;
  input logic clear;
  input logic vf_valid;
  input logic vf_ready;
  input logic vf_act_half;
  input logic vf_v_half;
  input logic [3:0] vf_ntiles;
  input logic [SK_TILE_W-1:0] vf_reg_ty0;
  input logic [SK_TILE_W-1:0] vf_reg_tx0;
  input logic [SK_SLOTS*SK_TILE_W-1:0] vf_tile_y;
  input logic [SK_SLOTS*SK_TILE_W-1:0] vf_tile_x;
  input logic [SK_CB_W-1:0] vf_cb0;
  input logic [3:0] vf_ncb;
  input logic vf_done;
  input logic [SK_ACT_BANKS-1:0] act_rd_en;
  input logic act_rd_half;
  input logic vb_wr_en;
  input logic vb_wr_half;
  input logic [SK_VB_AW-1:0] vb_wr_addr;
  input logic wx_valid;
  input logic [2:0] wx_row;
  input logic wrow_valid;
  input logic [2:0] wrow_idx;
  input logic xf_err_valid;
  input logic [SK_SRC_W-1:0] xf_err_src;
  input logic [SK_KIND_W-1:0] xf_err_kind;

  // =========================================================================
  // Commands in flight
  // =========================================================================
  // The next fill is taken once the windows of the last one are issued, so
  // several can be in flight. Writes go to the oldest command that still
  // expects writes, and each vf_done ends the oldest command. The end of a
  // job clears the issue state, so the model starts again from empty.
  localparam int QD = 4;

  logic [1:0] head;
  logic [1:0] wr_ptr;
  logic [2:0] open;
  logic       act_half [QD];
  logic       v_half   [QD];
  logic [3:0] ntiles   [QD];
  logic [3:0] ncb      [QD];
  logic [7:0] expect_w [QD];
  logic [7:0] writes   [QD];

  wire        accept = vf_valid & vf_ready;
  wire  [1:0] tail = head + open[1:0];
  wire  [7:0] writes_now = writes[head] + {7'd0, vb_wr_en && wr_ptr == head};
  wire  [7:0] writes_expect = expect_w[head];
  wire        busy = open != 3'd0;
  wire        wr_open = (wr_ptr - head) < open[1:0] || open == 3'(QD);

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      head   <= '0;
      wr_ptr <= '0;
      open   <= '0;
    end else begin
      if (accept) begin
        act_half[tail] <= vf_act_half;
        v_half[tail]   <= vf_v_half;
        ntiles[tail]   <= vf_ntiles;
        ncb[tail]      <= vf_ncb;
        expect_w[tail] <= vf_ntiles * vf_ncb;
        writes[tail]   <= 8'd0;
      end
      if (vb_wr_en) writes[wr_ptr] <= writes[wr_ptr] + 8'd1;
      if (wr_open && (writes[wr_ptr] + {7'd0, vb_wr_en}) >= expect_w[wr_ptr]) wr_ptr <= wr_ptr + 2'd1;
      if (vf_done) head <= head + 2'd1;
      open <= open + 3'(accept) - 3'(vf_done);
    end
  end

  // Weight rows expected at the output
  logic [  SK_WX_LAT-1:0] row_pipe;
  logic [3*SK_WX_LAT-1:0] idx_pipe;

  always_ff @(posedge clk) begin
    if (rst) begin
      row_pipe <= '0;
      idx_pipe <= '0;
    end else begin
      row_pipe <= {row_pipe[SK_WX_LAT-2:0], wx_valid};
      idx_pipe <= {idx_pipe[3*(SK_WX_LAT-1)-1:0], wx_row};
    end
  end

  // =========================================================================
  // V fill command
  // =========================================================================
  a_open_bound :
  assert property (@(posedge clk) disable iff (rst) accept |-> open < 3'(QD));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (rst) vf_valid && !vf_ready |=> vf_valid);

  a_fields_held :
  assert property (@(posedge clk) disable iff (rst) vf_valid && !vf_ready |=> $stable(
      {
        vf_act_half,
        vf_v_half,
        vf_ntiles,
        vf_reg_ty0,
        vf_reg_tx0,
        vf_tile_y,
        vf_tile_x,
        vf_cb0,
        vf_ncb
      }
  ));

  a_cmd_size :
  assert property (@(posedge clk) disable iff (rst)
    vf_valid |-> vf_ntiles <= 4'(SK_SLOTS) && vf_ncb <= 4'(SK_CHUNK_CB));

  a_done_in_cmd :
  assert property (@(posedge clk) disable iff (rst) vf_done |-> busy);

  a_done_count :
  assert property (@(posedge clk) disable iff (rst) vf_done |-> writes_now == writes_expect);

  // =========================================================================
  // RAM requests
  // =========================================================================
  a_read_in_cmd :
  assert property (@(posedge clk) disable iff (rst)
    |act_rd_en |-> busy && (act_rd_half == act_half[head] || act_rd_half == act_half[head+2'd1]));

  a_write_in_cmd :
  assert property (@(posedge clk) disable iff (rst)
    vb_wr_en |-> wr_open && vb_wr_half == v_half[wr_ptr]);

  a_write_addr :
  assert property (@(posedge clk) disable iff (rst)
    vb_wr_en |-> {1'b0, vb_wr_addr[2:0]} < ntiles[wr_ptr] && {1'b0, vb_wr_addr[5:3]} < ncb[wr_ptr]);

  // =========================================================================
  // Weight rows and fault reports
  // =========================================================================
  a_row_latency :
  assert property (@(posedge clk) disable iff (rst) wrow_valid == row_pipe[SK_WX_LAT-1]);

  a_row_index :
  assert property (@(posedge clk) disable iff (rst)
    wrow_valid |-> wrow_idx == idx_pipe[3*SK_WX_LAT-1-:3]);

  a_err_in_cmd :
  assert property (@(posedge clk) disable iff (rst) xf_err_valid |-> busy);

  a_err_code :
  assert property (@(posedge clk) disable iff (rst)
    xf_err_valid |-> xf_err_src == SK_SRC_IN_XFORM
        && (xf_err_kind == SK_KIND_IN_SUM || xf_err_kind == SK_KIND_ADDR));

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {vf_ready, vf_done, act_rd_en, vb_wr_en, wrow_valid, xf_err_valid}
  ));

  // =========================================================================
  // Units' clear
  // =========================================================================
  // The sequencer's proof takes this as given of the transform
  a_clear_fill :
  assert property (@(posedge clk) disable iff (rst) clear |=> !vf_ready);

endmodule

bind sk_xform sk_xform_chk u_chk (
    .clk         (clk),
    .rst         (rst),
    .clear       (clear),
    .vf_valid    (vf_valid),
    .vf_ready    (vf_ready),
    .vf_act_half (vf_act_half),
    .vf_v_half   (vf_v_half),
    .vf_ntiles   (vf_ntiles),
    .vf_reg_ty0  (vf_reg_ty0),
    .vf_reg_tx0  (vf_reg_tx0),
    .vf_tile_y   (vf_tile_y),
    .vf_tile_x   (vf_tile_x),
    .vf_cb0      (vf_cb0),
    .vf_ncb      (vf_ncb),
    .vf_done     (vf_done),
    .act_rd_en   (act_rd_en),
    .act_rd_half (act_rd_half),
    .vb_wr_en    (vb_wr_en),
    .vb_wr_half  (vb_wr_half),
    .vb_wr_addr  (vb_wr_addr),
    .wx_valid    (wx_valid),
    .wx_row      (wx_row),
    .wrow_valid  (wrow_valid),
    .wrow_idx    (wrow_idx),
    .xf_err_valid(xf_err_valid),
    .xf_err_src  (xf_err_src),
    .xf_err_kind (xf_err_kind)
);
