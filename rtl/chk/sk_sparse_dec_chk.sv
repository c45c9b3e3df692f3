// ---------------------------------------------------------------------------
// sk_sparse_dec_chk.sv : sparse decoder handshake and write assertions
// ---------------------------------------------------------------------------
module sk_sparse_dec_chk (
    clk,
    rst,
    flush,
    sd_valid,
    sd_ready,
    sd_done,
    sd_rd_valid,
    sd_rd_ready,
    sd_rd_addr,
    sd_rd_beats,
    sd_beat_valid,
    sd_beat_ready,
    wb_wr_en,
    wb_wr_lane,
    wb_wr_addr,
    bl_wr_en,
    bl_wr_lane,
    bl_wr_addr
);

  `include "sk_defs.vh"

  input logic clk;
  input logic rst;
  input logic flush;
  input logic sd_valid;
  input logic sd_ready;
  input logic sd_done;
  input logic sd_rd_valid;
  input logic sd_rd_ready;
  input logic [SK_ADDR_W-1:0] sd_rd_addr;
  input logic [15:0] sd_rd_beats;
  input logic sd_beat_valid;
  input logic sd_beat_ready;
  input logic [SK_NARR-1:0] wb_wr_en;
  input logic [SK_NARR-1:0] wb_wr_lane;
  input logic [2*SK_WB_AW-1:0] wb_wr_addr;
  input logic [SK_NARR-1:0] bl_wr_en;
  input logic [SK_NARR-1:0] bl_wr_lane;
  input logic [2*SK_BL_AW-1:0] bl_wr_addr;

  // =========================================================================
  // Command
  // =========================================================================
  logic busy;

  always_ff @(posedge clk) begin
    if (rst || flush) busy <= 1'b0;
    else if (sd_valid && sd_ready) busy <= 1'b1;
    else if (sd_done) busy <= 1'b0;
  end

  a_done_busy :
  assert property (@(posedge clk) disable iff (rst || flush) sd_done |-> busy);
  a_done_pulse :
  assert property (@(posedge clk) disable iff (rst || flush) sd_done |=> !sd_done);
  a_ready_idle :
  assert property (@(posedge clk) disable iff (rst || flush) sd_ready |-> !busy);

  // =========================================================================
  // Run requests and beats
  // =========================================================================
  a_run_hold :
  assert property (@(posedge clk) disable iff (rst || flush)
      sd_rd_valid && !sd_rd_ready |=> sd_rd_valid && $stable(
      sd_rd_addr
  ) && $stable(
      sd_rd_beats
  ));
  a_run_aligned :
  assert property (@(posedge clk) disable iff (rst || flush)
      sd_rd_valid |-> sd_rd_addr[4:0] == 5'd0 && sd_rd_beats != 16'd0);
  a_run_busy :
  assert property (@(posedge clk) disable iff (rst || flush) sd_rd_valid |-> busy);
  a_beat_ready :
  assert property (@(posedge clk) disable iff (rst || flush) sd_beat_valid |-> sd_beat_ready);

  // =========================================================================
  // Bank and list writes
  // =========================================================================
  // Each writer holds one array or, for a 1x1 block, all of them
  logic [SK_NARR-1:0] en_a;
  logic [SK_NARR-1:0] en_b;
  logic [SK_NARR-1:0] list_a;
  logic [SK_NARR-1:0] list_b;

  assign en_a   = wb_wr_en & ~wb_wr_lane;
  assign en_b   = wb_wr_en & wb_wr_lane;
  assign list_a = bl_wr_en & ~bl_wr_lane;
  assign list_b = bl_wr_en & bl_wr_lane;

  a_bank_one_or_all :
  assert property (@(posedge clk) disable iff (rst || flush) ($onehot0(
      en_a
  ) || en_a == {SK_NARR{1'b1}}) && $onehot0(
      en_b
  ));
  a_list_one :
  assert property (@(posedge clk) disable iff (rst || flush) $onehot0(
      list_b
  ) && ($onehot0(
      list_a
  ) || list_a == {SK_NARR{1'b1}}));

  // A load writes the list entry with the first word of its block; a list
  // repair writes the list alone on the first port
  a_list_with_word0 :
  assert property (@(posedge clk) disable iff (rst || flush)
      list_b != '0 |-> (en_b & list_b) == list_b && wb_wr_addr[SK_WB_AW+:SK_WB_AW] ==
      {bl_wr_addr[SK_BL_AW+:SK_BL_AW], 2'd0});
  a_list_with_word0_a :
  assert property (@(posedge clk) disable iff (rst || flush)
      list_a != '0 && wb_wr_en != '0 |-> list_a == en_a && wb_wr_addr[0+:SK_WB_AW] ==
      {bl_wr_addr[0+:SK_BL_AW], 2'd0});
  a_write_busy :
  assert property (@(posedge clk) disable iff (rst || flush) wb_wr_en != '0 |-> busy);

endmodule

bind sk_sparse_dec sk_sparse_dec_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .sd_valid     (sd_valid),
    .sd_ready     (sd_ready),
    .sd_done      (sd_done),
    .sd_rd_valid  (sd_rd_valid),
    .sd_rd_ready  (sd_rd_ready),
    .sd_rd_addr   (sd_rd_addr),
    .sd_rd_beats  (sd_rd_beats),
    .sd_beat_valid(sd_beat_valid),
    .sd_beat_ready(sd_beat_ready),
    .wb_wr_en     (wb_wr_en),
    .wb_wr_lane   (wb_wr_lane),
    .wb_wr_addr   (wb_wr_addr),
    .bl_wr_en     (bl_wr_en),
    .bl_wr_lane   (bl_wr_lane),
    .bl_wr_addr   (bl_wr_addr)
);
