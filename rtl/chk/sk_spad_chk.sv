// ---------------------------------------------------------------------------
// sk_spad_chk.sv : scratchpad request and report assertions
// ---------------------------------------------------------------------------
module sk_spad_chk #(
    parameter integer SPARSE = 0
) (
    clk,
    rst,
    act_wr_en,
    act_wr_half,
    act_rd_en,
    act_rd_half,
    vb_wr_en,
    vb_wr_half,
    vb_wr_addr,
    vb_rd_en,
    vb_rd_half,
    vb_rd_addr,
    svb_rd_en,
    svb_rd_addr,
    wt_wr_en,
    wt_wr_half,
    wt_rd_en,
    wt_rd_half,
    wb_wr_en,
    wb_rd_en,
    bl_wr_en,
    bl_rd_en,
    par_wr_en,
    par_wr_half,
    par_rd_en,
    par_rd_half,
    acc_rd_en,
    acc_rd_half,
    sacc_rd_en,
    dacc_rd_en,
    dacc_rd_half,
    stg_wr_en,
    stg_wr_half,
    stg_ck_rd_en,
    stg_ck_rd_half,
    stg_rd_en,
    stg_rd_half,
    stg_ck_rd_dbe,
    corr_inc,
    sp_err_valid,
    sp_err_src,
    sp_err_half
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst;
  input logic [SK_ACT_BANKS-1:0] act_wr_en;
  input logic act_wr_half;
  input logic [SK_ACT_BANKS-1:0] act_rd_en;
  input logic act_rd_half;
  input logic vb_wr_en;
  input logic vb_wr_half;
  input logic [SK_VB_AW-1:0] vb_wr_addr;
  input logic vb_rd_en;
  input logic vb_rd_half;
  input logic [SK_VB_AW-1:0] vb_rd_addr;
  input logic [SK_NARR-1:0] svb_rd_en;
  input logic [SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  input logic wt_wr_en;
  input logic wt_wr_half;
  input logic wt_rd_en;
  input logic wt_rd_half;
  input logic [SK_NARR-1:0] wb_wr_en;
  input logic [SK_NARR-1:0] wb_rd_en;
  input logic [SK_NARR-1:0] bl_wr_en;
  input logic [SK_NARR-1:0] bl_rd_en;
  input logic par_wr_en;
  input logic par_wr_half;
  input logic par_rd_en;
  input logic par_rd_half;
  input logic acc_rd_en;
  input logic acc_rd_half;
  input logic [SK_NARR-1:0] sacc_rd_en;
  input logic dacc_rd_en;
  input logic dacc_rd_half;
  input logic stg_wr_en;
  input logic stg_wr_half;
  input logic stg_ck_rd_en;
  input logic stg_ck_rd_half;
  input logic stg_rd_en;
  input logic stg_rd_half;
  input logic stg_ck_rd_dbe;
  input logic [4:0] corr_inc;
  input logic sp_err_valid;
  input logic [SK_SRC_W-1:0] sp_err_src;
  input logic sp_err_half;

  // =========================================================================
  // One request per half and cycle
  // =========================================================================
  a_act_half :
  assert property (@(posedge clk) disable iff (rst)
    |act_wr_en && |act_rd_en |-> act_wr_half != act_rd_half);

  a_vb_half :
  assert property (@(posedge clk) disable iff (rst)
    vb_wr_en && vb_rd_en |-> vb_wr_half != vb_rd_half);

  // A V fill writes a half between the reads of two chunks. The first write
  // after a read of the half starts a new chunk's words, and every read
  // must find its word written since then, so a read of the old chunk after
  // that point or a read ahead of its word's write fails here.
  logic [(1<<SK_VB_AW)-1:0] vb_written[2];
  logic [1:0] vb_read_since;

  always_ff @(posedge clk) begin
    if (rst) begin
      vb_written[0] <= '0;
      vb_written[1] <= '0;
      vb_read_since <= 2'b11;
    end else begin
      if (vb_wr_en) begin
        if (vb_read_since[vb_wr_half]) vb_written[vb_wr_half] <= '0;
        vb_written[vb_wr_half][vb_wr_addr] <= 1'b1;
        vb_read_since[vb_wr_half] <= 1'b0;
      end
      if (vb_rd_en) vb_read_since[vb_rd_half] <= 1'b1;
    end
  end

  a_vb_written :
  assert property (@(posedge clk) disable iff (rst)
    vb_rd_en |-> vb_written[vb_rd_half][vb_rd_addr]);

  // =========================================================================
  // Sparse build
  // =========================================================================
  generate
    if (SPARSE != 0) begin : g_sparse
      genvar array;

      // The sparse V RAMs take the same fill rule, with the write address
      // folded to {cb_local, slot} and a read per array.
      logic [(1<<SK_SVB_AW)-1:0] svb_written[2];
      logic [1:0] svb_read_since;
      logic [SK_SVB_AW-1:0] svb_wr_word;

      assign svb_wr_word = {vb_wr_addr[SK_VB_AW-1:3], vb_wr_addr[1:0]};

      always_ff @(posedge clk) begin
        if (rst) begin
          svb_written[0] <= '0;
          svb_written[1] <= '0;
          svb_read_since <= 2'b11;
        end else begin
          if (vb_wr_en) begin
            if (svb_read_since[vb_wr_half]) svb_written[vb_wr_half] <= '0;
            svb_written[vb_wr_half][svb_wr_word] <= 1'b1;
            svb_read_since[vb_wr_half] <= 1'b0;
          end
          if (|svb_rd_en) svb_read_since[vb_rd_half] <= 1'b1;
        end
      end

      a_svb_half :
      assert property (@(posedge clk) disable iff (rst)
        vb_wr_en && |svb_rd_en |-> vb_wr_half != vb_rd_half);

      a_svb_slot :
      assert property (@(posedge clk) disable iff (rst) vb_wr_en |-> !vb_wr_addr[2]);

      a_sacc_read_half :
      assert property (@(posedge clk) disable iff (rst)
        |sacc_rd_en && dacc_rd_en |-> acc_rd_half != dacc_rd_half);

      // A weight bank or list has one port and no halves. A decoder load
      // and a walker read of one array must not meet, because a held write
      // would then be lost.
      a_wb_one_port :
      assert property (@(posedge clk) disable iff (rst) (wb_wr_en & wb_rd_en) == '0);

      a_bl_one_port :
      assert property (@(posedge clk) disable iff (rst) (bl_wr_en & bl_rd_en) == '0);

      for (array = 0; array < SK_NARR; array = array + 1) begin : g_array
        a_svb_written :
        assert property (@(posedge clk) disable iff (rst)
          svb_rd_en[array] |->
            svb_written[vb_rd_half][svb_rd_addr[array*SK_SVB_AW+:SK_SVB_AW]]);
      end
    end
  endgenerate

  a_wt_half :
  assert property (@(posedge clk) disable iff (rst)
    wt_wr_en && wt_rd_en |-> wt_wr_half != wt_rd_half);

  a_par_half :
  assert property (@(posedge clk) disable iff (rst)
    par_wr_en && par_rd_en |-> par_wr_half != par_rd_half);

  a_acc_read_half :
  assert property (@(posedge clk) disable iff (rst)
    acc_rd_en && dacc_rd_en |-> acc_rd_half != dacc_rd_half);

  a_stg_wr_ck :
  assert property (@(posedge clk) disable iff (rst)
    stg_wr_en && stg_ck_rd_en |-> stg_wr_half != stg_ck_rd_half);

  a_stg_wr_rd :
  assert property (@(posedge clk) disable iff (rst)
    stg_wr_en && stg_rd_en |-> stg_wr_half != stg_rd_half);

  a_stg_ck_rd :
  assert property (@(posedge clk) disable iff (rst)
    stg_ck_rd_en && stg_rd_en |-> stg_ck_rd_half != stg_rd_half);

  // =========================================================================
  // Reports
  // =========================================================================
  // Double errors come only with read data, two cycles after the request,
  // or up to eight cycles later when other ports report in the same cycle
  logic [1:0] any_read_pipe;
  logic [1:0] ck_read_pipe;
  logic [1:0] corr_read_pipe;
  logic [7:0] late_read_pipe;

  wire any_read = |act_rd_en | vb_rd_en | wt_rd_en | par_rd_en | acc_rd_en | dacc_rd_en | stg_rd_en |
      ((SPARSE != 0) && (|{svb_rd_en, wb_rd_en, bl_rd_en, sacc_rd_en}));

  always_ff @(posedge clk) begin
    if (rst) begin
      any_read_pipe  <= 2'b00;
      ck_read_pipe   <= 2'b00;
      corr_read_pipe <= 2'b00;
      late_read_pipe <= 8'd0;
    end else begin
      any_read_pipe  <= {any_read_pipe[0], any_read};
      late_read_pipe <= {late_read_pipe[6:0], any_read_pipe[1]};
      ck_read_pipe   <= {ck_read_pipe[0], stg_ck_rd_en};
      corr_read_pipe <= {corr_read_pipe[0], any_read_pipe[1] | ck_read_pipe[1]};
    end
  end

  a_err_with_data :
  assert property (@(posedge clk) disable iff (rst) sp_err_valid |-> any_read_pipe[1] ||
      |late_read_pipe[7:0]);

  // A report that waits is sent ahead of any new one, so two reports can
  // come in a row only while a port holds one
  a_err_held :
  assert property (@(posedge clk) disable iff (rst) sp_err_valid && !any_read_pipe[1] |->
      $past(sp_err_valid));

  a_ck_dbe_with_read :
  assert property (@(posedge clk) disable iff (rst) stg_ck_rd_dbe |-> ck_read_pipe[1]);

  a_corr_with_data :
  assert property (@(posedge clk) disable iff (rst) corr_inc != 5'd0 |-> corr_read_pipe[1]);

  a_err_src :
  assert property (@(posedge clk) disable iff (rst)
    sp_err_valid |-> sp_err_src inside {SK_SRC_ACT_RAM, SK_SRC_V_RAM, SK_SRC_WT_RAM,
                                        SK_SRC_ACC_RAM, SK_SRC_STG_RAM, SK_SRC_PAR_RAM,
                                        SK_SRC_LIST_RAM});

  a_list_sparse :
  assert property (@(posedge clk) disable iff (rst)
    sp_err_valid && sp_err_src == SK_SRC_LIST_RAM |-> SPARSE != 0);

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {sp_err_valid, sp_err_half, stg_ck_rd_dbe, corr_inc}
  ));

endmodule

bind sk_spad sk_spad_chk #(
    .SPARSE(SPARSE)
) u_chk (
    .clk           (clk),
    .rst           (rst),
    .act_wr_en     (act_wr_en),
    .act_wr_half   (act_wr_half),
    .act_rd_en     (act_rd_en),
    .act_rd_half   (act_rd_half),
    .vb_wr_en      (vb_wr_en),
    .vb_wr_half    (vb_wr_half),
    .vb_wr_addr    (vb_wr_addr),
    .vb_rd_en      (vb_rd_en),
    .vb_rd_half    (vb_rd_half),
    .vb_rd_addr    (vb_rd_addr),
    .svb_rd_en     (svb_rd_en),
    .svb_rd_addr   (svb_rd_addr),
    .wt_wr_en      (wt_wr_en),
    .wt_wr_half    (wt_wr_half),
    .wt_rd_en      (wt_rd_en),
    .wt_rd_half    (wt_rd_half),
    .wb_wr_en      (wb_wr_en),
    .wb_rd_en      (wb_rd_en),
    .bl_wr_en      (bl_wr_en),
    .bl_rd_en      (bl_rd_en),
    .par_wr_en     (par_wr_en),
    .par_wr_half   (par_wr_half),
    .par_rd_en     (par_rd_en),
    .par_rd_half   (par_rd_half),
    .acc_rd_en     (acc_rd_en),
    .acc_rd_half   (acc_rd_half),
    .sacc_rd_en    (sacc_rd_en),
    .dacc_rd_en    (dacc_rd_en),
    .dacc_rd_half  (dacc_rd_half),
    .stg_wr_en     (stg_wr_en),
    .stg_wr_half   (stg_wr_half),
    .stg_ck_rd_en  (stg_ck_rd_en),
    .stg_ck_rd_half(stg_ck_rd_half),
    .stg_rd_en     (stg_rd_en),
    .stg_rd_half   (stg_rd_half),
    .stg_ck_rd_dbe (stg_ck_rd_dbe),
    .corr_inc      (corr_inc),
    .sp_err_valid  (sp_err_valid),
    .sp_err_src    (sp_err_src),
    .sp_err_half   (sp_err_half)
);
