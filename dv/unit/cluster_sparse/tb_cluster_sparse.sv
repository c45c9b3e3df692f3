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
  wire                                sw_done;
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
      .sw_done        (sw_done),
      .sd_len         (sd_len),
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

  function automatic void new_kgroup(int density_pct);
    cb_total = $urandom_range(1, 24);
    nkb = $urandom_range(1, SK_NKB_MAX);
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

  ref_t ref_acc [SK_NARR][WORDS];

  function automatic void ref_clear();
    foreach (ref_acc[a, w]) begin
      ref_acc[a][w].count = 0;
      foreach (ref_acc[a][w].lane[l]) ref_acc[a][w].lane[l] = 0;
    end
  endfunction

  function automatic void ref_chunk(int chunk, int ntiles, bit v_half);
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
            ref_acc[array][w].lane[j] += sum;
          end
          ref_acc[array][w].count++;
        end
      end
    end
  endfunction

  function automatic void check_half(bit half, string tag);
    int bad = 0;
    int words = 0;
    for (int array = 0; array < SK_NARR; array++) begin
      for (int w = 0; w < WORDS; w++) begin
        bit expect_write = ref_acc[array][w].count > 0;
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
          if (acc_mem[half][array][w][l*SK_ACC_W+:SK_ACC_W] != 32'(ref_acc[array][w].lane[l])) begin
            if (bad < 5 || (l == 0 && verbose)) begin
              $display("  %s array %0d word %0d lane %0d got %h expected %h", tag, array, w, l,
                       acc_mem[half][array][w][l*SK_ACC_W+:SK_ACC_W],
                       32'(ref_acc[array][w].lane[l]));
            end
            bad++;
          end
        end
        if (int'(acc_mem[half][array][w][CNT_LSB+:SK_CNT_W]) != ref_acc[array][w].count) begin
          if (bad < 5) begin
            $display("  %s array %0d word %0d count %0d expected %0d", tag, array, w,
                     acc_mem[half][array][w][CNT_LSB+:SK_CNT_W], ref_acc[array][w].count);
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
  // The pass of every bank and V read is noted at the request, and
  // cl_rd_pass must name it when the data returns.
  int cur_pass = 0;
  int rd_pass_pipe[SK_SPAD_RD_LAT+1];
  bit rd_any_pipe[SK_SPAD_RD_LAT+1];
  int rd_pass_bad = 0;
  int rd_pass_seen = 0;
  int err_count = 0;
  int err_src_last = -1;
  int err_kind_last = -1;
  int err_pass_last = -1;
  int pass_done_count = 0;
  int pass_done_cycle = 0;
  int sw_done_cycle = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (rd_any_pipe[k]) rd_any_pipe[k] <= 1'b0;
    end else begin
      rd_any_pipe[1] <= (|wb_rd_en) | (|svb_rd_en);
      rd_pass_pipe[1] <= cur_pass;
      for (int k = 2; k <= SK_SPAD_RD_LAT; k++) begin
        rd_any_pipe[k] <= rd_any_pipe[k-1];
        rd_pass_pipe[k] <= rd_pass_pipe[k-1];
      end
      if (rd_any_pipe[SK_SPAD_RD_LAT]) begin
        rd_pass_seen++;
        if (int'(cl_rd_pass) != rd_pass_pipe[SK_SPAD_RD_LAT]) rd_pass_bad++;
      end
      if (cl_err_valid) begin
        err_count++;
        err_src_last  <= int'(cl_err_src);
        err_kind_last <= int'(cl_err_kind);
        err_pass_last <= int'(cl_err_pass);
      end
      if (cl_pass_done) begin
        pass_done_count++;
        pass_done_cycle <= cycle;
      end
      if (sw_done) sw_done_cycle <= cycle;
    end
  end

  // Every array's blocks of one chunk must follow each other with no gap
  int first_rd  [SK_NARR];
  int last_rd   [SK_NARR];
  int rd_cycles [SK_NARR];
  int cycle = 0;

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
    @(posedge clk);
    while (!sw_ready) @(posedge clk);
    take_cycle = cycle;
    cur_pass   = pass_id;
    sw_valid <= 1'b0;
    ref_chunk(chunk, ntiles, v_half);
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
    // the start when no array has a block
    if (max_blocks > 0) begin
      start_lat = first ? 6 : 2;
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

    ref_clear();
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
    sd_len = '0;
    foreach (acc_mem[h, a, w]) acc_mem[h][a][w] = '0;
    foreach (acc_written[h, a, w]) acc_written[h][a][w] = 1'b0;
    wait_cycles(5);
    rst = 1'b0;
    wait_cycles(3);

    // k-groups of several densities, back-to-back passes on alternating halves
    for (int group = 0; group < 6; group++) begin
      int density = (group == 0) ? 100 : (group == 1) ? 2 : int'($urandom_range(10, 60));
      new_kgroup(density);
      flip_pct = (group >= 3) ? 10 : 0;
      for (int k = 0; k < 4; k++) begin
        run_pass($urandom_range(1, SLOTS), (k % 2) ? 3 : 0, 1'b0);
      end
    end

    // a PE flip gives a lane report from its own array
    new_kgroup(60);
    flip_pct = 0;
    run_pass(SLOTS, 0, 1'b1);
    run_pass(SLOTS, 0, 1'b0);

    result(rd_pass_bad == 0, $sformatf("cl_rd_pass matched %0d of %0d returns",
                                       rd_pass_seen - rd_pass_bad, rd_pass_seen));
    result(flips_made > 0, $sformatf("codeword flips corrected in the walk: %0d", flips_made));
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
