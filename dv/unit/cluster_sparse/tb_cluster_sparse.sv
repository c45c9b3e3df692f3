// ---------------------------------------------------------------------------
// tb_cluster_sparse.sv : sparse cluster self-checking unit testbench
// ---------------------------------------------------------------------------
module tb_cluster_sparse;

  /* verilator lint_off UNUSEDPARAM */
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int KB_W = $clog2(SK_NKB_MAX);
  localparam int ROW_W = $clog2(SK_NROW);
  localparam int WORDS = 1 << SK_ACCB_AW;
  localparam int BUS_W = SK_NARR * SK_ACCB_DW;
  localparam int CNT_LSB = SK_NLANE * SK_ACC_W;
  localparam int V_MIN = -(1 << (SK_V_W - 1));
  localparam int U_MIN = -(1 << (SK_U_W - 1));
  localparam int SLOTS = SK_SP_SLOTS;
  localparam int LIST_MAX = SK_BLK_MAX;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    forever #1 clk = ~clk;
  end

  logic                               sw_valid;
  wire                                sw_ready;
  logic                               sw_first;
  logic                               sw_last;
  logic [             SK_CHUNK_W-1:0] sw_chunk;
  logic [                        2:0] sw_ntiles;
  logic                               sw_v_half;
  logic                               sw_acc_half;
  logic [              SK_PASS_W-1:0] sw_pass;
  logic                               sw_tag;
  wire                                sw_done;
  wire                                sw_done_tag;
  logic [  SK_NARR*SK_BLKCNT_W-1:0]   sd_len;
  wire  [                SK_NARR-1:0] bl_rd_en;
  wire  [       SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  logic [       SK_NARR*SK_BL_DW-1:0] bl_rd_data;
  wire  [                SK_NARR-1:0] wb_rd_en;
  wire  [       SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  wire  [       SK_NARR*SK_WB_CW-1:0] wb_rd_data;
  wire  [                SK_NARR-1:0] svb_rd_en;
  wire                                svb_rd_half;
  wire  [                SK_NARR-1:0] svb_rd_guest;
  wire  [      SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  logic [       SK_NARR*SK_VB_DW-1:0] cl_in_v;
  wire  [                SK_NARR-1:0] sacc_rd_en;
  wire  [     SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  wire  [                SK_NARR-1:0] sacc_wr_en;
  wire  [     SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  wire                                acc_rd_en;
  wire                                acc_rd_half;
  wire  [             SK_ACCB_AW-1:0] acc_rd_addr;
  logic [                  BUS_W-1:0] acc_rd_data;
  wire                                acc_wr_en;
  wire                                acc_wr_half;
  wire  [             SK_ACCB_AW-1:0] acc_wr_addr;
  wire  [                  BUS_W-1:0] acc_wr_data;
  wire                                cl_pass_done;
  wire  [              SK_PASS_W-1:0] cl_acc_pass;
  wire  [              SK_PASS_W-1:0] cl_rd_pass;
  wire                                cl_err_valid;
  wire  [               SK_SRC_W-1:0] cl_err_src;
  wire  [              SK_KIND_W-1:0] cl_err_kind;
  wire  [              SK_SLOT_W-1:0] cl_err_slot;
  wire  [                       31:0] cl_err_syndrome;
  wire  [              SK_PASS_W-1:0] cl_err_pass;
  logic                               cl_stop;
  wire                                cl_busy;
  logic [                SK_NARR-1:0] bl_wr_en;

  sk_cluster #(
      .SPARSE(1)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .wrow_valid     (1'b0),
      .wrow_idx       ({ROW_W{1'b0}}),
      .wrow_u         ({(SK_NARR * SK_NCOL * SK_U_W) {1'b0}}),
      .wrow_uc        ({(SK_NARR * SK_UC_W) {1'b0}}),
      .cl_in_valid    (1'b0),
      .cl_in_v        (cl_in_v),
      .cl_in_slot     ({SK_SLOT_W{1'b0}}),
      .cl_in_kb       ({KB_W{1'b0}}),
      .cl_in_first    (1'b0),
      .cl_in_swap     (1'b0),
      .cl_in_last     (1'b0),
      .cl_in_acc_half (1'b0),
      .cl_in_pass     ({SK_PASS_W{1'b0}}),
      .acc_rd_en      (acc_rd_en),
      .acc_rd_half    (acc_rd_half),
      .acc_rd_addr    (acc_rd_addr),
      .acc_rd_data    (acc_rd_data),
      .acc_wr_en      (acc_wr_en),
      .acc_wr_half    (acc_wr_half),
      .acc_wr_addr    (acc_wr_addr),
      .acc_wr_data    (acc_wr_data),
      .cl_pass_done   (cl_pass_done),
      .cl_acc_pass    (cl_acc_pass),
      .cl_err_valid   (cl_err_valid),
      .cl_err_src     (cl_err_src),
      .cl_err_kind    (cl_err_kind),
      .cl_err_slot    (cl_err_slot),
      .cl_err_syndrome(cl_err_syndrome),
      .cl_err_pass    (cl_err_pass),
      .sw_valid       (sw_valid),
      .sw_ready       (sw_ready),
      .sw_first       (sw_first),
      .sw_last        (sw_last),
      .sw_chunk       (sw_chunk),
      .sw_ntiles      (sw_ntiles),
      .sw_v_half      (sw_v_half),
      .sw_acc_half    (sw_acc_half),
      .sw_pass        (sw_pass),
      .sw_tag         (sw_tag),
      .sw_done        (sw_done),
      .sw_done_tag    (sw_done_tag),
      .cl_stop        (cl_stop),
      .cl_busy        (cl_busy),
      .sd_len         (sd_len),
      .bl_wr_en       (bl_wr_en),
      .bl_rd_en       (bl_rd_en),
      .bl_rd_addr     (bl_rd_addr),
      .bl_rd_data     (bl_rd_data),
      .wb_rd_en       (wb_rd_en),
      .wb_rd_addr     (wb_rd_addr),
      .wb_rd_data     (wb_rd_data),
      .svb_rd_en      (svb_rd_en),
      .svb_rd_half    (svb_rd_half),
      .svb_rd_guest   (svb_rd_guest),
      .svb_rd_addr    (svb_rd_addr),
      .sacc_rd_en     (sacc_rd_en),
      .sacc_rd_addr   (sacc_rd_addr),
      .sacc_wr_en     (sacc_wr_en),
      .sacc_wr_addr   (sacc_wr_addr),
      .cl_rd_pass     (cl_rd_pass)
  );

  // ===========================================================================
  // Tally
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  function automatic void result(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // Weights, lists and V
  // ===========================================================================
  // Block (p, kb, cb) of the k-group: u[p][kb][cb][row][col]. Every block
  // exists in the model. The lists name the nonzero ones.
  int u_blk [SK_NARR][SK_NKB_MAX][24][SK_NROW][SK_NCOL];
  int v_val [2][SK_NARR][SK_CHUNK_CB][SLOTS][SK_NROW];

  typedef struct {
    bit guest;
    int kb;
    int cb;
  } entry_t;

  entry_t list_q [SK_NARR][$];
  int     cb_total;
  int     nkb;

  function automatic int position(int array, bit guest);
    return guest ? (array + SK_NARR - 1) % SK_NARR : array;
  endfunction

  // List order: chunk, kb, cb, then position
  function automatic longint order_key(int array, entry_t e);
    return ((longint'(e.cb / SK_CHUNK_CB) * SK_NKB_MAX + e.kb) * 256 + e.cb) * SK_NARR
        + position(array, e.guest);
  endfunction

  function automatic void sort_list(int array);
    entry_t pick[$] = list_q[array];
    list_q[array].delete();
    foreach (pick[k]) begin
      int at = list_q[array].size();
      while (at > 0 && order_key(array, list_q[array][at-1]) > order_key(array, pick[k])) at--;
      list_q[array].insert(at, pick[k]);
    end
    sd_len[array*SK_BLKCNT_W+:SK_BLKCNT_W] = SK_BLKCNT_W'(list_q[array].size());
  endfunction

  // Moves every block of a list to the next cb and kb, keeping its length,
  // so that entry 0 names another block and another slot
  function automatic void shift_list(int array);
    foreach (list_q[array][k]) begin
      list_q[array][k].cb = (list_q[array][k].cb + 1) % cb_total;
      list_q[array][k].kb = (list_q[array][k].kb + 1) % nkb;
    end
    sort_list(array);
  endfunction

  // Adds one block that the list does not hold yet
  function automatic bit add_block(int array);
    for (int kb = 0; kb < nkb; kb++) begin
      for (int cb = 0; cb < cb_total; cb++) begin
        for (int g = 0; g < 2; g++) begin
          bit held = 1'b0;
          foreach (list_q[array][k]) begin
            if (list_q[array][k].kb == kb && list_q[array][k].cb == cb
                && list_q[array][k].guest == g[0]) held = 1'b1;
          end
          if (!held && list_q[array].size() < LIST_MAX) begin
            entry_t e;
            e.guest = g[0];
            e.kb = kb;
            e.cb = cb;
            list_q[array].push_back(e);
            sort_list(array);
            return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void new_kgroup(int density_pct, int cbs = 0, int kbs = 0);
    cb_total = (cbs > 0) ? cbs : $urandom_range(1, 24);
    nkb = (kbs > 0) ? kbs : $urandom_range(1, SK_NKB_MAX);
    foreach (u_blk[p, kb, cb, i, j]) u_blk[p][kb][cb][i][j] = int'($urandom_range(0, 4095)) + U_MIN;
    for (int array = 0; array < SK_NARR; array++) begin
      entry_t pick[$];
      pick.delete();
      for (int kb = 0; kb < nkb; kb++) begin
        for (int cb = 0; cb < cb_total; cb++) begin
          for (int g = 0; g < 2; g++) begin
            if ($urandom_range(0, 99) < density_pct && pick.size() < LIST_MAX) begin
              entry_t e;
              e.guest = g[0];
              e.kb = kb;
              e.cb = cb;
              pick.push_back(e);
            end
          end
        end
      end
      // insertion sort by list order
      list_q[array].delete();
      foreach (pick[k]) begin
        int at = list_q[array].size();
        while (at > 0 && order_key(array, list_q[array][at-1]) > order_key(array, pick[k])) at--;
        list_q[array].insert(at, pick[k]);
      end
      sd_len[array*SK_BLKCNT_W+:SK_BLKCNT_W] = SK_BLKCNT_W'(list_q[array].size());
    end
  endfunction

  // ===========================================================================
  // Scratchpad model
  // ===========================================================================
  // Every read port returns its data SK_SPAD_RD_LAT cycles after the request.
  // The weight banks return codewords, and a random bit of some codewords is
  // flipped so that the walker's own decode must correct it.
  int flip_pct = 0;
  bit verbose = 0;

  function automatic logic [SK_BL_DW-1:0] list_word(int array, int index);
    entry_t e;
    if (index >= list_q[array].size()) return {$urandom} [SK_BL_DW-1:0];
    e = list_q[array][index];
    return {e.guest, 3'(e.kb), 8'(e.cb)};
  endfunction

  function automatic logic [SK_WB_DW-1:0] bank_word(int array, int addr);
    entry_t e;
    int p;
    logic [SK_WB_DW-1:0] word;
    int index = addr / 4;
    int q = addr % 4;
    if (index >= list_q[array].size()) return {6{$urandom}};
    e = list_q[array][index];
    p = position(array, e.guest);
    for (int j = 0; j < SK_NCOL; j++) begin
      word[j*SK_U_W+:SK_U_W] = 12'(u_blk[p][e.kb][e.cb][q][j]);
      word[SK_WB_ROW_DW+j*SK_U_W+:SK_U_W] = 12'(u_blk[p][e.kb][e.cb][q+4][j]);
    end
    return word;
  endfunction

  function automatic logic [SK_VB_DW-1:0] v_word(bit half, int array, bit guest, int addr);
    logic [SK_VB_DW-1:0] word;
    int p = position(array, guest);
    for (int i = 0; i < SK_NROW; i++) begin
      logic [SK_V_W-1:0] v = 11'(v_val[half][p][addr/SLOTS][addr%SLOTS][i]);
      word[i*SK_VE_W+:SK_VE_W] = {^v, v};
    end
    return word;
  endfunction

  logic [SK_NARR*SK_BL_DW-1:0] bl_stage;
  logic [SK_NARR*SK_WB_DW-1:0] wb_stage;
  logic [SK_NARR*SK_WB_DW-1:0] wb_data;
  logic [SK_NARR*SK_VB_DW-1:0] v_stage;

  always @(posedge clk) begin
    for (int array = 0; array < SK_NARR; array++) begin
      if (bl_rd_en[array]) begin
        bl_stage[array*SK_BL_DW+:SK_BL_DW] <=
            list_word(array, int'(bl_rd_addr[array*SK_BL_AW+:SK_BL_AW]));
      end
      if (wb_rd_en[array]) begin
        wb_stage[array*SK_WB_DW+:SK_WB_DW] <=
            bank_word(array, int'(wb_rd_addr[array*SK_WB_AW+:SK_WB_AW]));
      end
      if (svb_rd_en[array]) begin
        v_stage[array*SK_VB_DW+:SK_VB_DW] <= v_word(svb_rd_half, array, svb_rd_guest[array],
                                                     int'(svb_rd_addr[array*SK_SVB_AW+:SK_SVB_AW]));
      end
    end
    bl_rd_data <= bl_stage;
    wb_data    <= wb_stage;
    cl_in_v    <= v_stage;
  end

  // Codewords of both rows, with an occasional single-bit flip
  wire [SK_NARR*SK_WB_CW-1:0] wb_code;

  for (genvar a = 0; a < SK_NARR; a++) begin : g_enc
    for (genvar r = 0; r < 2; r++) begin : g_row
      wire [SK_WB_ROW_DW-1:0] data = wb_data[a*SK_WB_DW+r*SK_WB_ROW_DW+:SK_WB_ROW_DW];
      wire [7:0] check;

      sk_secded_enc #(
          .DW(SK_WB_ROW_DW)
      ) u_enc (
          .data (data),
          .check(check)
      );

      assign wb_code[a*SK_WB_CW+r*SK_WB_ROW_CW+:SK_WB_ROW_CW] = {check, data};
    end
  end

  int flips_made = 0;
  logic [SK_NARR*SK_WB_CW-1:0] flip_mask;

  assign wb_rd_data = wb_code ^ flip_mask;

  always @(negedge clk) begin
    flip_mask <= '0;
    if (flip_pct > 0 && $urandom_range(0, 99) < flip_pct) begin
      flip_mask[$urandom_range(0, SK_NARR*SK_WB_CW-1)] <= 1'b1;
      flips_made++;
    end
  end

  // Accumulator: a write lands one cycle after it is presented, so a read
  // in the next cycle still sees the old word
  logic [SK_ACCB_DW-1:0] acc_mem      [2][SK_NARR][WORDS];
  bit                    acc_written  [2][SK_NARR][WORDS];
  logic [     BUS_W-1:0] acc_stage;
  logic                  wr_pend_half;
  logic [SK_NARR-1:0]    wr_pend_en;
  logic [SK_NARR*SK_ACCB_AW-1:0] wr_pend_addr;
  logic [     BUS_W-1:0] wr_pend_data;

  always @(posedge clk) begin
    for (int array = 0; array < SK_NARR; array++) begin
      acc_stage[array*SK_ACCB_DW+:SK_ACCB_DW] <= sacc_rd_en[array] ?
          acc_mem[acc_rd_half][array][sacc_rd_addr[array*SK_ACCB_AW+:SK_ACCB_AW]] :
          {10{$urandom}};
    end
    acc_rd_data  <= acc_stage;
    wr_pend_en   <= sacc_wr_en;
    wr_pend_half <= acc_wr_half;
    wr_pend_addr <= sacc_wr_addr;
    wr_pend_data <= acc_wr_data;
    for (int array = 0; array < SK_NARR; array++) begin
      if (wr_pend_en[array]) begin
        acc_mem[wr_pend_half][array][wr_pend_addr[array*SK_ACCB_AW+:SK_ACCB_AW]] <=
            wr_pend_data[array*SK_ACCB_DW+:SK_ACCB_DW];
      end
    end
  end

  always @(posedge clk) begin
    for (int array = 0; array < SK_NARR; array++) begin
      if (!rst && sacc_wr_en[array]) begin
        acc_written[acc_wr_half][array][sacc_wr_addr[array*SK_ACCB_AW+:SK_ACCB_AW]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reference
  // ===========================================================================
  // Word (slot, kb, guest) of array r: the sum over the pass's chunks of the
  // blocks of r's list with that kb and guest, V of the block's position.
  typedef struct {
    longint lane[SK_NLANE];
    int count;
  } ref_t;

  ref_t ref_acc [2][SK_NARR][WORDS];

  function automatic void ref_clear(bit half);
    foreach (ref_acc[half][a, w]) begin
      ref_acc[half][a][w].count = 0;
      foreach (ref_acc[half][a][w].lane[l]) ref_acc[half][a][w].lane[l] = 0;
    end
  endfunction

  function automatic void ref_chunk(bit half, int chunk, int ntiles, bit v_half);
    for (int array = 0; array < SK_NARR; array++) begin
      foreach (list_q[array][k]) begin
        entry_t e = list_q[array][k];
        int p = position(array, e.guest);
        if (e.cb / SK_CHUNK_CB != chunk) continue;
        for (int s = 0; s < ntiles; s++) begin
          int w = (int'(e.guest) * SLOTS + s) * SK_NKB_MAX + e.kb;
          for (int j = 0; j < SK_NLANE; j++) begin
            longint sum = 0;
            for (int i = 0; i < SK_NROW; i++) begin
              longint weight = 0;
              if (j < SK_NCOL) begin
                weight = u_blk[p][e.kb][e.cb][i][j];
              end else begin
                for (int c = 0; c < SK_NCOL; c++) weight += u_blk[p][e.kb][e.cb][i][c];
              end
              sum += longint'(v_val[v_half][p][e.cb%SK_CHUNK_CB][s][i]) * weight;
            end
            ref_acc[half][array][w].lane[j] += sum;
          end
          ref_acc[half][array][w].count++;
        end
      end
    end
  endfunction

  function automatic void check_half(bit half, string tag);
    int bad = 0;
    int words = 0;
    for (int array = 0; array < SK_NARR; array++) begin
      for (int w = 0; w < WORDS; w++) begin
        bit expect_write = ref_acc[half][array][w].count > 0;
        if (acc_written[half][array][w] != expect_write) begin
          if (bad < 5) begin
            $display("  %s array %0d word %0d written %0d expected %0d", tag, array, w,
                     acc_written[half][array][w], expect_write);
          end
          bad++;
          continue;
        end
        if (!expect_write) continue;
        words++;
        for (int l = 0; l < SK_NLANE; l++) begin
          if (acc_mem[half][array][w][l*SK_ACC_W+:SK_ACC_W] != 32'(ref_acc[half][array][w].lane[l])) begin
            if (bad < 5 || (l == 0 && verbose)) begin
              $display("  %s array %0d word %0d lane %0d got %h expected %h", tag, array, w, l,
                       acc_mem[half][array][w][l*SK_ACC_W+:SK_ACC_W],
                       32'(ref_acc[half][array][w].lane[l]));
            end
            bad++;
          end
        end
        if (int'(acc_mem[half][array][w][CNT_LSB+:SK_CNT_W]) != ref_acc[half][array][w].count) begin
          if (bad < 5) begin
            $display("  %s array %0d word %0d count %0d expected %0d", tag, array, w,
                     acc_mem[half][array][w][CNT_LSB+:SK_CNT_W], ref_acc[half][array][w].count);
          end
          bad++;
        end
      end
    end
    result(bad == 0, $sformatf("%s: %0d mismatches in %0d words", tag, bad, words));
  endfunction

  // ===========================================================================
  // Read, pass and report monitors
  // ===========================================================================
  // Every bank and V read is tagged with its command from per-array queues
  // filled when the command is taken, in list order. Where the returns of
  // two commands meet, cl_rd_pass must name the older; it may also name the
  // command of a bank read still at the array input, which is older still.
  int cycle = 0;
  int cmd_pass  [int];
  int cmd_first [int];
  int cmd_last  [int];
  int cmd_take  [int];
  int cmd_done  [int];
  int bank_tag  [SK_NARR][$];
  int v_tag     [SK_NARR][$];
  int bank_pipe [1:7];
  int v_pipe    [1:SK_SPAD_RD_LAT];
  int rd_pass_bad = 0;
  int rd_pass_seen = 0;
  int rd_tag_bad = 0;
  int err_count = 0;
  int err_src_last = -1;
  int err_kind_last = -1;
  int err_pass_last = -1;
  int err_syn_last = 0;
  int pass_done_count = 0;
  int pass_done_cycle = 0;
  int done_count = 0;
  int sw_done_cycle = 0;
  int cmd_count = 0;
  int done_tag_bad = 0;

  function automatic void tag_command(int n, int chunk, int ntiles);
    for (int array = 0; array < SK_NARR; array++) begin
      int blocks = blocks_in(array, chunk);
      repeat (4 * blocks) bank_tag[array].push_back(n);
      repeat (ntiles * blocks) v_tag[array].push_back(n);
    end
  endfunction

  function automatic void tags_clear();
    foreach (bank_tag[a]) bank_tag[a].delete();
    foreach (v_tag[a]) v_tag[a].delete();
    foreach (bank_pipe[k]) bank_pipe[k] = -1;
    foreach (v_pipe[k]) v_pipe[k] = -1;
  endfunction

  always @(posedge clk) begin
    int bank_now;
    int v_now;
    int oldest;
    if (rst) begin
      tags_clear();
    end else begin
      bank_now = -1;
      v_now = -1;
      for (int array = 0; array < SK_NARR; array++) begin
        if (wb_rd_en[array]) begin
          int n = -1;
          if (bank_tag[array].size() == 0) rd_tag_bad++;
          else n = bank_tag[array].pop_front();
          if (n >= 0) begin
            if (!cmd_first.exists(n) || cycle < cmd_first[n]) cmd_first[n] = cycle;
            if (!cmd_last.exists(n) || cycle > cmd_last[n]) cmd_last[n] = cycle;
            if (bank_now < 0 || n < bank_now) bank_now = n;
          end
        end
        if (svb_rd_en[array]) begin
          int n = -1;
          if (v_tag[array].size() == 0) rd_tag_bad++;
          else n = v_tag[array].pop_front();
          if (n >= 0 && (v_now < 0 || n < v_now)) v_now = n;
        end
      end
      oldest = -1;
      if (bank_pipe[SK_SPAD_RD_LAT] >= 0) oldest = bank_pipe[SK_SPAD_RD_LAT];
      if (v_pipe[SK_SPAD_RD_LAT] >= 0 && (oldest < 0 || v_pipe[SK_SPAD_RD_LAT] < oldest)) begin
        oldest = v_pipe[SK_SPAD_RD_LAT];
      end
      if (oldest >= 0) begin
        rd_pass_seen++;
        if (int'(cl_rd_pass) != cmd_pass[oldest]
            && !(bank_pipe[7] >= 0 && bank_pipe[7] <= oldest
                 && int'(cl_rd_pass) == cmd_pass[bank_pipe[7]])) begin
          rd_pass_bad++;
        end
      end
      for (int k = 7; k > 1; k--) bank_pipe[k] = bank_pipe[k-1];
      bank_pipe[1] = bank_now;
      for (int k = SK_SPAD_RD_LAT; k > 1; k--) v_pipe[k] = v_pipe[k-1];
      v_pipe[1] = v_now;

      if (cl_err_valid) begin
        err_count++;
        err_src_last  <= int'(cl_err_src);
        err_kind_last <= int'(cl_err_kind);
        err_pass_last <= int'(cl_err_pass);
        err_syn_last  <= int'(cl_err_syndrome);
      end
      if (cl_pass_done) begin
        pass_done_count++;
        pass_done_cycle <= cycle;
      end
      if (sw_done) begin
        if (sw_done_tag != done_count[0]) done_tag_bad++;
        cmd_done[done_count] = cycle;
        done_count++;
        sw_done_cycle <= cycle;
      end
    end
  end

  // Every array's blocks of one chunk must follow each other with no gap
  int first_rd  [SK_NARR];
  int last_rd   [SK_NARR];
  int rd_cycles [SK_NARR];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int array = 0; array < SK_NARR; array++) begin
      if (wb_rd_en[array]) begin
        if (first_rd[array] < 0) first_rd[array] <= cycle;
        last_rd[array] <= cycle;
        rd_cycles[array] <= rd_cycles[array] + 1;
      end
    end
  end

  // ===========================================================================
  // Chunk driver
  // ===========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  int pass_count = 0;
  int chunk_count = 0;
  bit lists_fresh = 1'b1;
  int total_cycles = 0;
  int total_blocks = 0;

  function automatic int blocks_in(int array, int chunk);
    int n = 0;
    foreach (list_q[array][k]) if (list_q[array][k].cb / SK_CHUNK_CB == chunk) n++;
    return n;
  endfunction

  // One chunk: fill its V half, take the command, check the barrier
  task automatic run_chunk(int chunk, bit first, bit last, int ntiles, bit acc_half, int pass_id,
                           int gap, output bit ok);
    bit v_half = chunk_count[0];
    int take_cycle;
    int done_cycle;
    int max_blocks = 0;
    int latest_rd = -1;
    int start_lat;

    foreach (v_val[, p, cbl, s, i]) v_val[v_half][p][cbl][s][i] = int'($urandom_range(0, 2047)) + V_MIN;
    for (int array = 0; array < SK_NARR; array++) begin
      first_rd[array]  = -1;
      rd_cycles[array] = 0;
      if (blocks_in(array, chunk) > max_blocks) max_blocks = blocks_in(array, chunk);
      total_blocks += blocks_in(array, chunk);
    end

    wait_cycles(gap);
    sw_valid    <= 1'b1;
    sw_first    <= first;
    sw_last     <= last;
    sw_chunk    <= SK_CHUNK_W'(chunk);
    sw_ntiles   <= 3'(ntiles);
    sw_v_half   <= v_half;
    sw_acc_half <= acc_half;
    sw_pass     <= SK_PASS_W'(pass_id);
    sw_tag      <= cmd_count[0];
    @(posedge clk);
    while (!sw_ready) @(posedge clk);
    take_cycle = cycle;
    sw_valid <= 1'b0;
    cmd_pass[cmd_count] = pass_id;
    tag_command(cmd_count, chunk, ntiles);
    cmd_count++;
    ref_chunk(acc_half, chunk, ntiles, v_half);
    chunk_count++;

    while (!sw_done) @(posedge clk);
    done_cycle = cycle;

    // every array read exactly 4 words per block, back to back
    ok = 1'b1;
    for (int array = 0; array < SK_NARR; array++) begin
      int n = blocks_in(array, chunk);
      if (rd_cycles[array] != 4 * n) ok = 1'b0;
      if (n > 0 && last_rd[array] - first_rd[array] + 1 != 4 * n) ok = 1'b0;
      if (n > 0 && last_rd[array] > latest_rd) latest_rd = last_rd[array];
    end
    result(ok, $sformatf("pass %0d chunk %0d: blocks back to back", pass_id, chunk));

    // barrier: sw_done 2 cycles after the latest read, or 1 cycle after
    // the start when no array has a block. A pass start reads its list
    // again from entry 0 only where the read-ahead was dropped.
    if (max_blocks > 0) begin
      start_lat = (first && lists_fresh) ? 6 : 2;
      result(done_cycle == latest_rd + 2,
             $sformatf("pass %0d chunk %0d: sw_done at %0d, last read %0d", pass_id, chunk,
                       done_cycle, latest_rd));
      for (int array = 0; array < SK_NARR; array++) begin
        if (blocks_in(array, chunk) > 0 && first_rd[array] != take_cycle + start_lat) begin
          result(1'b0, $sformatf("pass %0d chunk %0d array %0d: first read %0d, taken %0d",
                                 pass_id, chunk, array, first_rd[array], take_cycle));
        end
      end
    end
    total_cycles += done_cycle - take_cycle;
    if (first) lists_fresh = 1'b0;
  endtask

  // One pass: every chunk of the k-group, then the check of its half
  task automatic run_pass(int ntiles, int max_gap, bit inject);
    int pass_id = pass_count % (1 << SK_PASS_W);
    bit acc_half = pass_count[0];
    int nchunks = (cb_total + SK_CHUNK_CB - 1) / SK_CHUNK_CB;
    int done_before = pass_done_count;
    int err_before = err_count;
    int inject_choice[4] = '{0, 5, 9, 15};
    int inject_array = inject_choice[$urandom_range(0, 3)];
    bit ok;

    ref_clear(acc_half);
    foreach (acc_written[, a, w]) acc_written[acc_half][a][w] = 1'b0;
    pass_count++;

    if (inject) begin
      fork
        inject_flip(inject_array);
      join_none
    end

    for (int chunk = 0; chunk < nchunks; chunk++) begin
      run_chunk(chunk, chunk == 0, chunk == nchunks - 1, ntiles, acc_half, pass_id,
                $urandom_range(0, max_gap), ok);
    end

    while (pass_done_count == done_before) @(posedge clk);
    wait_cycles(8);
    result(pass_done_cycle == sw_done_cycle + 25,
           $sformatf("pass %0d: cl_pass_done %0d cycles after the last sw_done", pass_id,
                     pass_done_cycle - sw_done_cycle));

    if (inject) begin
      result(err_count > err_before && err_src_last == inject_array
             && err_kind_last == int'(SK_KIND_LANE) && err_pass_last == pass_id,
             $sformatf("pass %0d: flip in array %0d reported (src %0d kind %0d pass %0d)",
                       pass_id, inject_array, err_src_last, err_kind_last, err_pass_last));
    end else begin
      result(err_count == err_before, $sformatf("pass %0d: no fault report", pass_id));
      check_half(acc_half, $sformatf("pass %0d (ntiles %0d)", pass_id, ntiles));
    end
  endtask

  // An active weight flip in PE (3, 2) of the given array, after a block's
  // swap has passed that PE, so that its later slots use the bad weight
  task automatic inject_flip(int array);
    int bit_at = $urandom_range(0, SK_U_W - 1);
    do @(posedge clk); while (!(dut.arr_in_valid[array] && dut.arr_in_swap[array]));
    wait_cycles(5);
    #0.5;
    case (array)
      0: dut.g_array[0].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at] = ~dut.g_array[0].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at];
      5: dut.g_array[5].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at] = ~dut.g_array[5].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at];
      9: dut.g_array[9].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at] = ~dut.g_array[9].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at];
      default: dut.g_array[15].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at] = ~dut.g_array[15].u_array.g_row[3].g_col[2].u_pe.w_active_reg[bit_at];
    endcase
  endtask

  // ===========================================================================
  // List writes and stop
  // ===========================================================================
  // A list write strobes the arrays whose lists the decoder writes, as the
  // decoder does at a k-group load or a list repair.
  task automatic write_lists(logic [SK_NARR-1:0] mask);
    @(posedge clk);
    bl_wr_en <= mask;
    @(posedge clk);
    bl_wr_en <= '0;
    wait_cycles(2);
    lists_fresh = 1'b1;
  endtask

  function automatic logic [SK_NARR-1:0] filled_lists();
    logic [SK_NARR-1:0] mask = '0;
    for (int array = 0; array < SK_NARR; array++) mask[array] = list_q[array].size() > 0;
    return mask;
  endfunction

  task automatic load_kgroup(int density_pct, int cbs = 0, int kbs = 0);
    new_kgroup(density_pct, cbs, kbs);
    write_lists(filled_lists());
  endtask

  task automatic pulse_stop();
    @(posedge clk);
    cl_stop <= 1'b1;
    @(posedge clk);
    cl_stop <= 1'b0;
  endtask

  // A stop in traffic holds cl_stop, as the sequencer holds its DMA stop,
  // until every command taken has been answered and the issue has been
  // quiet for the sequencer's 64 cycles. After a shorter stop the waiting
  // command's walk may read the unchanged lists ahead again.
  localparam int STOP_QUIET = 64;

  int stop_cycle = -1;
  bit stop_ended = 1'b0;

  task automatic hold_stop(int commands);
    @(posedge clk);
    cl_stop <= 1'b1;
    stop_cycle = cycle;
    while (cmd_count < commands || done_count < cmd_count) @(posedge clk);
    wait_cycles(STOP_QUIET);
    cl_stop <= 1'b0;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Stream driver
  // ===========================================================================
  // Each command is offered as soon as the cluster can take it, so it waits
  // behind the running one. A V half is rewritten only 10 cycles after the
  // done of the last command that read it, and a pass is issued only after
  // the pass two back, on the same accumulator half, has ended and been
  // checked, as the sequencer orders them.
  int half_user[2] = '{-1, -1};
  int release_cycle = -1;
  realtime take_time = -1.0;

  task automatic stream_command(int chunk, bit first, bit last, int ntiles, bit acc_half,
                                int pass_id, bit v_half, bit keep_v, bit at_release);
    int prior = half_user[v_half];
    if (prior >= 0) begin
      while (done_count <= prior) @(posedge clk);
      while (cycle < cmd_done[prior] + 10) @(posedge clk);
    end
    if (!keep_v) begin
      foreach (v_val[, p, cbl, s, i]) v_val[v_half][p][cbl][s][i] = int'($urandom_range(0, 2047)) + V_MIN;
    end
    ref_chunk(acc_half, chunk, ntiles, v_half);

    // The simulator keeps the first of two non-blocking writes to one
    // variable in one time step of a suspended process, so sw_valid cleared
    // at a take and set again for the next command stayed low and that
    // command was lost. The next command is therefore raised one edge after
    // the take.
    if ($realtime == take_time) @(posedge clk);

    if (at_release) begin
      rst <= 1'b0;
      release_cycle = cycle;
    end
    sw_valid    <= 1'b1;
    sw_first    <= first;
    sw_last     <= last;
    sw_chunk    <= SK_CHUNK_W'(chunk);
    sw_ntiles   <= 3'(ntiles);
    sw_v_half   <= v_half;
    sw_acc_half <= acc_half;
    sw_pass     <= SK_PASS_W'(pass_id);
    sw_tag      <= cmd_count[0];
    @(posedge clk);
    while (!sw_ready) @(posedge clk);
    sw_valid <= 1'b0;
    take_time = $realtime;
    cmd_take[cmd_count] = cycle;
    cmd_pass[cmd_count] = pass_id;
    tag_command(cmd_count, chunk, ntiles);
    half_user[v_half] = cmd_count;
    cmd_count++;
  endtask

  // Runs passes back to back and checks each accumulator half. Passes named
  // in skip are not checked, and keep_v reruns them on the V halves they
  // had. Where a command was taken before the last bank read of the one
  // ahead of it, its first read must follow that read directly.
  typedef struct {
    int seq;
    int ntiles;
    bit keep_v;
    bit skip;
  } stream_pass_t;

  task automatic run_stream(stream_pass_t passes[$], string tag, bit check_gap,
                            bit at_release = 1'b0);
    int nchunks = (cb_total + SK_CHUNK_CB - 1) / SK_CHUNK_CB;
    int done_base = pass_done_count;
    int cmd_base = cmd_count;
    int gaps = 0;
    int joined = 0;
    int overlaps = 0;

    foreach (passes[k]) begin
      bit acc_half = passes[k].seq[0];
      int pass_id = passes[k].seq % (1 << SK_PASS_W);

      if (k >= 2) begin
        while (pass_done_count < done_base + k - 1) @(posedge clk);
        wait_cycles(3);
        if (!passes[k-2].skip) begin
          check_half(passes[k-2].seq[0], $sformatf("%s: pass %0d", tag, passes[k-2].seq));
        end
      end
      ref_clear(acc_half);
      foreach (acc_written[, a, w]) acc_written[acc_half][a][w] = 1'b0;

      for (int chunk = 0; chunk < nchunks; chunk++) begin
        bit v_half = (nchunks == 1) ? acc_half : cmd_count[0];
        stream_command(chunk, chunk == 0, chunk == nchunks - 1, passes[k].ntiles, acc_half,
                       pass_id, v_half, passes[k].keep_v, at_release && k == 0 && chunk == 0);
      end
      if (passes[k].seq >= pass_count) pass_count = passes[k].seq + 1;
    end

    while (pass_done_count < done_base + passes.size()) @(posedge clk);
    while (done_count < cmd_count) @(posedge clk);
    wait_cycles(3);
    for (int k = (passes.size() > 2) ? passes.size() - 2 : 0; k < passes.size(); k++) begin
      if (!passes[k].skip) begin
        check_half(passes[k].seq[0], $sformatf("%s: pass %0d", tag, passes[k].seq));
      end
    end

    // barrier between commands
    for (int n = cmd_base; n + 1 < cmd_count; n++) begin
      if (!cmd_last.exists(n) || !cmd_first.exists(n + 1)) continue;
      if (cmd_first[n+1] <= cmd_last[n]) overlaps++;
      if (check_gap && cmd_take[n+1] < cmd_last[n]) begin
        joined++;
        if (cmd_first[n+1] != cmd_last[n] + 1) begin
          gaps++;
          $display("  %s: command %0d first read %0d, command %0d last read %0d", tag, n + 1,
                   cmd_first[n+1], n, cmd_last[n]);
        end
      end
    end
    result(overlaps == 0, $sformatf("%s: no command reads before the one ahead has ended", tag));
    if (check_gap) begin
      result(joined > 0 && gaps == 0, $sformatf(
             "%s: %0d of %0d waiting commands started in the cycle after the last read",
             tag, joined - gaps, joined));
    end
  endtask

  function automatic stream_pass_t plain_pass(int ntiles = SLOTS);
    stream_pass_t sp;
    sp.seq = pass_count;
    sp.ntiles = ntiles;
    sp.keep_v = 1'b0;
    sp.skip = 1'b0;
    pass_count++;
    return sp;
  endfunction

  // ===========================================================================
  // Passes back to back
  // ===========================================================================
  task automatic back_to_back();
    stream_pass_t passes[$];
    for (int group = 0; group < 3; group++) begin
      load_kgroup(int'($urandom_range(20, 60)), (group == 0) ? 8 : 0);
      passes.delete();
      for (int k = 0; k < 6; k++) passes.push_back(plain_pass($urandom_range(1, SLOTS)));
      run_stream(passes, $sformatf("back to back, group %0d (%0d cbs)", group, cb_total), 1'b1);
    end
  endtask

  // ===========================================================================
  // Read-ahead invalidation
  // ===========================================================================
  // Each case leaves a read-ahead of the old lists in the walkers and then
  // moves entry 0 of some lists. A k-group load and a list repair write the
  // moved lists; a stop moves them without a write, so that only the stop
  // can have dropped the read-ahead.
  task automatic read_ahead_cases();
    stream_pass_t passes[$];
    logic [SK_NARR-1:0] mask;
    int array;
    int n;

    // k-group change, same lengths, other first blocks
    load_kgroup(50, 8, 4);
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "before a k-group load", 1'b1);
    for (int a = 0; a < SK_NARR; a++) shift_list(a);
    write_lists(filled_lists());
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "after a k-group load", 1'b0);

    // list repair of one array
    array = $urandom_range(0, SK_NARR - 1);
    while (list_q[array].size() == 0) array = (array + 1) % SK_NARR;
    shift_list(array);
    mask = '0;
    mask[array] = 1'b1;
    write_lists(mask);
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, $sformatf("after a repair of list %0d", array), 1'b0);

    // stop while idle
    pulse_stop();
    for (int a = 0; a < SK_NARR; a++) shift_list(a);
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "after a stop", 1'b0);

    // stop while a pass reads its blocks and the next pass waits
    n = cmd_count;
    stop_cycle = -1;
    stop_ended = 1'b0;
    fork
      begin
        int held = n;
        while (!cmd_first.exists(held)) @(posedge clk);
        wait_cycles(3);
        hold_stop(held + 2);
        stop_ended = 1'b1;
      end
    join_none
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "stop in a pass", 1'b0);
    while (!stop_ended) @(posedge clk);
    result(cmd_take.exists(n + 1) && cmd_take[n+1] < stop_cycle, $sformatf(
           "stop in a pass: both commands held by the cluster when the stop came (%0d)",
           stop_cycle));
    for (int a = 0; a < SK_NARR; a++) shift_list(a);
    n = cmd_count;
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "after a stop in a pass", 1'b0);
    result(cmd_first.exists(n) && cmd_first[n] == cmd_take[n] + 6, $sformatf(
           "after a stop in a pass: first pass read from entry 0 (taken %0d, first read %0d)",
           cmd_take[n], cmd_first[n]));
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Two commands are taken, and reset arrives while the first reads its
  // blocks. The lists are moved during reset without a write, and a command
  // is presented in the first cycle after reset.
  task automatic reset_mid_traffic();
    stream_pass_t passes[$];
    int n;
    int ready_in_reset = 0;

    load_kgroup(50, 8, 4);
    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "before reset", 1'b0);
    n = cmd_count;
    passes = '{plain_pass(), plain_pass()};
    foreach (passes[k]) begin
      bit half = passes[k].seq[0];
      ref_clear(half);
      stream_command(0, 1'b1, 1'b1, SLOTS, half, passes[k].seq % (1 << SK_PASS_W), half, 1'b0,
                     1'b0);
    end
    while (!cmd_first.exists(n)) @(posedge clk);
    wait_cycles(4);
    rst <= 1'b1;
    @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      @(posedge clk);
      if (sw_ready) ready_in_reset++;
    end
    result(ready_in_reset == 0, "sw_ready stays low in reset");

    // commands and passes cut by reset end here
    for (int k = done_count; k < cmd_count; k++) cmd_done[k] = cycle;
    done_count = cmd_count;
    pass_done_count = pass_count;
    half_user = '{-1, -1};
    for (int a = 0; a < SK_NARR; a++) shift_list(a);

    passes = '{plain_pass(), plain_pass()};
    run_stream(passes, "after reset", 1'b1, 1'b1);
    result(cmd_take[n+2] == release_cycle + 1 && cmd_first[n+2] == cmd_take[n+2] + 6,
           $sformatf({"command taken in the first cycle after reset and read from entry 0 ",
                      "(released %0d, taken %0d, first read %0d)"},
                     release_cycle, cmd_take[n+2], cmd_first[n+2]));
  endtask

  // ===========================================================================
  // Lane failure at the pass barrier
  // ===========================================================================
  // The slowest array fails in its last block while every other array has
  // ended and the next pass waits. The report names the failing pass, the
  // next pass starts in the cycle after that block, and a rerun of both
  // passes on their held V halves gives exact halves.
  event flip_ev;
  int   flip_array;
  int   flip_bit;

  for (genvar a = 0; a < SK_NARR; a++) begin : g_flip
    always @(flip_ev) begin
      if (flip_array == a) begin
        dut.g_array[a].u_array.g_row[3].g_col[2].u_pe.w_active_reg[flip_bit] =
            ~dut.g_array[a].u_array.g_row[3].g_col[2].u_pe.w_active_reg[flip_bit];
      end
    end
  end

  task automatic barrier_fault();
    stream_pass_t passes[$];
    int most = 0;
    int slowest = 0;
    int ties = 0;
    int n;
    int err_before;
    int fail_id;
    int swaps = 0;

    load_kgroup(40, 8, 4);
    for (int a = 0; a < SK_NARR; a++) begin
      if (list_q[a].size() > most) begin
        most = list_q[a].size();
        slowest = a;
      end
    end
    void'(add_block(slowest));
    most = list_q[slowest].size();
    for (int a = 0; a < SK_NARR; a++) if (a != slowest && list_q[a].size() == most) ties++;
    write_lists(filled_lists());

    // a clean pass leaves the read-ahead in place
    passes = '{plain_pass()};
    run_stream(passes, "before the barrier fault", 1'b0);

    n = cmd_count;
    err_before = err_count;
    passes = '{plain_pass(), plain_pass()};
    passes[0].skip = 1'b1;
    passes[1].skip = 1'b1;
    fail_id = passes[0].seq % (1 << SK_PASS_W);
    flip_array = slowest;
    flip_bit = $urandom_range(0, SK_U_W - 1);
    fork
      begin
        while (!cmd_first.exists(n)) @(posedge clk);
        while (swaps < most) begin
          @(posedge clk);
          if (dut.arr_in_valid[slowest] && dut.arr_in_swap[slowest]) swaps++;
        end
        wait_cycles(5);
        #0.5;
        ->flip_ev;
      end
    join_none
    run_stream(passes, "barrier fault", 1'b1);
    result(ties == 0 && err_count > err_before && err_src_last == slowest
           && err_kind_last == int'(SK_KIND_LANE) && err_pass_last == fail_id,
           $sformatf("lane failure of array %0d in pass %0d reported (src %0d kind %0d pass %0d)",
                     slowest, fail_id, err_src_last, err_kind_last, err_pass_last));
    result(cmd_first[n+1] == cmd_last[n] + 1 && cmd_take[n+1] < cmd_last[n], $sformatf(
           "the next pass started in the cycle after the failing block (last %0d, next %0d)",
           cmd_last[n], cmd_first[n+1]));

    // rerun of both passes from the failing one
    passes[0].keep_v = 1'b1;
    passes[1].keep_v = 1'b1;
    passes[0].skip = 1'b0;
    passes[1].skip = 1'b0;
    err_before = err_count;
    run_stream(passes, "rerun after the barrier fault", 1'b1);
    result(err_count == err_before, "rerun: no fault report");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    sw_valid = 1'b0;
    sw_first = 1'b0;
    sw_last = 1'b0;
    sw_chunk = '0;
    sw_ntiles = 3'd1;
    sw_v_half = 1'b0;
    sw_acc_half = 1'b0;
    sw_pass = '0;
    sw_tag = 1'b0;
    sd_len = '0;
    cl_stop = 1'b0;
    bl_wr_en = '0;
    foreach (acc_mem[h, a, w]) acc_mem[h][a][w] = '0;
    foreach (acc_written[h, a, w]) acc_written[h][a][w] = 1'b0;
    wait_cycles(5);
    rst = 1'b0;
    wait_cycles(3);

    // k-groups of several densities, back-to-back passes on alternating halves
    for (int group = 0; group < 6; group++) begin
      int density = (group == 0) ? 100 : (group == 1) ? 2 : int'($urandom_range(10, 60));
      load_kgroup(density);
      flip_pct = (group >= 3) ? 10 : 0;
      for (int k = 0; k < 4; k++) begin
        run_pass($urandom_range(1, SLOTS), (k % 2) ? 3 : 0, 1'b0);
      end
    end

    // a PE flip gives a lane report from its own array
    load_kgroup(60);
    flip_pct = 0;
    run_pass(SLOTS, 0, 1'b1);
    run_pass(SLOTS, 0, 1'b0);

    // commands behind running ones, list writes, stop, reset
    back_to_back();
    read_ahead_cases();
    reset_mid_traffic();
    barrier_fault();
    flip_pct = 10;
    back_to_back();
    flip_pct = 0;

    result(rd_pass_bad == 0 && rd_tag_bad == 0, $sformatf(
           "cl_rd_pass matched %0d of %0d returns, %0d reads outside a command",
           rd_pass_seen - rd_pass_bad, rd_pass_seen, rd_tag_bad));
    result(flips_made > 0, $sformatf("codeword flips corrected in the walk: %0d", flips_made));
    result(done_tag_bad == 0, $sformatf("%0d of %0d sw_done with the tag of their command",
                                        done_count - done_tag_bad, done_count));
    $display("blocks %0d in %0d chunk cycles", total_blocks, total_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
