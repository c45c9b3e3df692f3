// ---------------------------------------------------------------------------
// tb_out.sv : output unit testbench
// ---------------------------------------------------------------------------
module tb_out #(
    parameter int SPARSE = 0
);

  `include "sk_defs.vh"

  localparam int ACC_WORDS = 1 << SK_ACCB_AW;
  localparam int STG_WORDS = 1 << SK_STG_AW;
  localparam int PAR_WORDS = 1 << SK_PAR_AW;
  localparam int DONE_TIMEOUT = 1500;
  localparam int N_CLEAN = 120;
  localparam int N_FAULTS = 80;
  localparam int N_RESETS = 6;
  localparam int N_WRAP = 6;
  localparam int N_ADDR = 48;

  // Latency allowance of a drain beyond its item slots, in cycles
  localparam int DRAIN_TAIL = 40;

  typedef enum int {
    F_NONE,
    F_LANE,
    F_COUNT,
    F_XFORM,
    F_STAGING,
    F_ADD,
    F_DBE
  } fault_t;

  // Sub-block slots, and the first guest slot of the sparse accumulator
  localparam int SLOTS = SPARSE ? SK_SP_SLOTS : SK_SLOTS;
  localparam int GUEST_SLOT = 4;

  typedef struct {
    bit conv1;
    bit relu;
    int k;
    bit acc_half;
    bit stg_half;
    bit par_half;
    int ntiles;
    int kb0;
    int nkb;
    int cnt_expect;
  } cmd_t;

  typedef struct {
    int src;
    int kind;
    int slot;
    int syndrome;
  } report_t;

  // =========================================================================
  // Clock, reset and DUT
  // =========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  logic cfg_conv1 = 1'b0;
  logic cfg_relu = 1'b0;
  logic [SK_K_W-1:0] cfg_k = '0;

  logic dr_valid = 1'b0;
  wire dr_ready;
  logic dr_acc_half;
  logic dr_stg_half;
  logic dr_par_half;
  logic [3:0] dr_ntiles;
  logic [SK_KB_W-1:0] dr_kb0;
  logic [SK_NKB_W-1:0] dr_nkb;
  logic [SK_CNT_W-1:0] dr_cnt_expect;
  wire dr_done;

  wire dacc_rd_en;
  wire dacc_rd_half;
  wire [SK_ACCB_AW-1:0] dacc_rd_addr;
  wire [SK_NARR*SK_ACCB_CW-1:0] dacc_rd_data;
  wire cnt_rd_en;
  wire [2:0] cnt_rd_kb;
  wire cnt_rd_guest;
  logic [SK_NARR*SK_BLKCNT_W-1:0] cnt_rd_data;
  wire par_rd_en;
  wire par_rd_half;
  wire [SK_PAR_AW-1:0] par_rd_addr;
  logic [SK_PAR_DW-1:0] par_rd_data;
  wire stg_wr_en;
  wire stg_wr_half;
  wire [SK_STG_AW-1:0] stg_wr_addr;
  wire [SK_STG_DW-1:0] stg_wr_data;
  wire stg_ck_rd_en;
  wire stg_ck_rd_half;
  wire [SK_STG_AW-1:0] stg_ck_rd_addr;
  wire stg_ck_rd_dbe;
  wire out_err_valid;
  wire [SK_SRC_W-1:0] out_err_src;
  wire [SK_KIND_W-1:0] out_err_kind;
  wire [SK_SLOT_W-1:0] out_err_slot;
  wire [31:0] out_err_syndrome;

  sk_out #(
      .SPARSE(SPARSE)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .clear           (1'b0),
      .cfg_conv1       (cfg_conv1),
      .cfg_relu        (cfg_relu),
      .cfg_k           (cfg_k),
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
      .dacc_rd_half    (dacc_rd_half),
      .dacc_rd_addr    (dacc_rd_addr),
      .dacc_rd_data    (dacc_rd_data),
      .cnt_rd_en       (cnt_rd_en),
      .cnt_rd_kb       (cnt_rd_kb),
      .cnt_rd_guest    (cnt_rd_guest),
      .cnt_rd_data     (cnt_rd_data),
      .par_rd_en       (par_rd_en),
      .par_rd_half     (par_rd_half),
      .par_rd_addr     (par_rd_addr),
      .par_rd_data     (par_rd_data),
      .stg_wr_en       (stg_wr_en),
      .stg_wr_half     (stg_wr_half),
      .stg_wr_addr     (stg_wr_addr),
      .stg_wr_data     (stg_wr_data),
      .stg_ck_rd_en    (stg_ck_rd_en),
      .stg_ck_rd_half  (stg_ck_rd_half),
      .stg_ck_rd_addr  (stg_ck_rd_addr),
      .stg_ck_rd_dbe   (stg_ck_rd_dbe),
      .out_err_valid   (out_err_valid),
      .out_err_src     (out_err_src),
      .out_err_kind    (out_err_kind),
      .out_err_slot    (out_err_slot),
      .out_err_syndrome(out_err_syndrome)
  );

  // =========================================================================
  // Tally
  // =========================================================================
  int n_pass = 0;
  int n_fail = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 30) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // =========================================================================
  // Accumulator and parameter RAMs, two cycles to data
  // =========================================================================
  logic [SK_ACCB_DW-1:0] acc_mem[2][ACC_WORDS][SK_NARR];
  logic [SK_PAR_DW-1:0] par_mem[2][PAR_WORDS];
  logic [SK_NARR*SK_ACCB_DW-1:0] acc_out;
  logic acc_out_half;
  logic [SK_ACCB_AW-1:0] acc_out_addr;
  logic acc_req_valid = 1'b0;
  logic acc_req_half;
  logic [SK_ACCB_AW-1:0] acc_req_addr;
  logic par_req_valid = 1'b0;
  logic par_req_half;
  logic [SK_PAR_AW-1:0] par_req_addr;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    acc_req_valid <= dacc_rd_en;
    acc_req_half <= dacc_rd_half;
    acc_req_addr <= dacc_rd_addr;
    par_req_valid <= par_rd_en;
    par_req_half <= par_rd_half;
    par_req_addr <= par_rd_addr;
    if (acc_req_valid) begin
      for (int p = 0; p < SK_NARR; p++) begin
        acc_out[p*SK_ACCB_DW+:SK_ACCB_DW] <= acc_mem[acc_req_half][acc_req_addr][p];
      end
      acc_out_half <= acc_req_half;
      acc_out_addr <= acc_req_addr;
    end
    if (par_req_valid) par_rd_data <= par_mem[par_req_half][par_req_addr];
  end

  // =========================================================================
  // Expected counts of the sparse decoder, one cycle to data
  // =========================================================================
  // Counts per array, kb_local and side. Outside a request the data is
  // scrambled, so that a read in the wrong cycle is seen.
  int cnt_table[SK_NARR][8][2];

  always @(posedge clk) begin
    for (int p = 0; p < SK_NARR; p++) begin
      cnt_rd_data[p*SK_BLKCNT_W+:SK_BLKCNT_W] <= cnt_rd_en ?
          SK_BLKCNT_W'(cnt_table[p][cnt_rd_kb][cnt_rd_guest]) : SK_BLKCNT_W'(cycle * 37 + p * 11);
    end
  end

  // Two data bits flipped in one lane of one drained codeword
  int dbe_acc_half = -1;
  int dbe_acc_addr = -1;
  int dbe_acc_array = -1;
  logic [SK_NARR*SK_ACCB_CW-1:0] dbe_mask;

  always @(*) begin
    dbe_mask = '0;
    if (int'(acc_out_half) == dbe_acc_half && int'(acc_out_addr) == dbe_acc_addr) begin
      dbe_mask[dbe_acc_array*SK_ACCB_CW+3]  = 1'b1;
      dbe_mask[dbe_acc_array*SK_ACCB_CW+20] = 1'b1;
    end
  end

  wire [SK_NARR*SK_ACCB_CW-1:0] acc_code;

  assign dacc_rd_data = acc_code ^ dbe_mask;

  // The drain port passes codewords on, as the scratchpad does
  for (genvar p = 0; p < SK_NARR; p++) begin : g_enc
    for (genvar l = 0; l < SK_NLANE; l++) begin : g_lane
      wire [SK_ACC_LANE_CW-SK_ACC_W-1:0] check_bits;
      wire [SK_ACC_W-1:0] lane = acc_out[p*SK_ACCB_DW+l*SK_ACC_W+:SK_ACC_W];
      sk_secded_enc #(
          .DW(SK_ACC_W)
      ) u_enc (
          .data (lane),
          .check(check_bits)
      );
      assign acc_code[p*SK_ACCB_CW+l*SK_ACC_LANE_CW+:SK_ACC_LANE_CW] = {check_bits, lane};
    end

    wire [SK_CNT_CW-SK_CNT_W-1:0] cnt_check;
    wire [SK_CNT_W-1:0] count = acc_out[p*SK_ACCB_DW+SK_NLANE*SK_ACC_W+:SK_CNT_W];
    sk_secded_enc #(
        .DW(SK_CNT_W)
    ) u_cnt_enc (
        .data (count),
        .check(cnt_check)
    );
    assign acc_code[p*SK_ACCB_CW+SK_NLANE*SK_ACC_LANE_CW+:SK_CNT_CW] = {cnt_check, count};
  end

  // =========================================================================
  // Staging RAM
  // =========================================================================
  // The drain writes and reads back through the scratchpad's own staging
  // bank and check port, so that a read-back racing the held write is seen.
  // Every word is poisoned with a double error before a drain.
  localparam int STG_LANE_DW = 64;
  localparam int STG_LANES = SK_STG_DW / STG_LANE_DW;
  localparam int STG_LANE_CW = STG_LANE_DW + 8;
  localparam int STG_CW = STG_LANES * STG_LANE_CW;

  wire [2*STG_CW-1:0] stg_code;
  wire [SK_STG_DW-1:0] ck_data;
  wire bank_dbe;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [STG_LANES-1:0] ck_dec_dbe;
  wire ck_dec_half;
  wire [SK_STG_AW-1:0] ck_dec_addr;
  wire [STG_LANES-1:0] ck_sbe;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_spad_bank #(
      .LANES   (STG_LANES),
      .LANE_DW (STG_LANE_DW),
      .TAIL_DW (0),
      .DW      (SK_STG_DW),
      .CW      (STG_CW),
      .AW      (SK_STG_AW),
      .DEPTH   (STG_WORDS),
      .TWO_PORT(0)
  ) u_stg (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (stg_wr_en),
      .wr_half(stg_wr_half),
      .wr_addr(stg_wr_addr),
      .wr_data(stg_wr_data),
      .rd_en  ({stg_ck_rd_en & stg_ck_rd_half, stg_ck_rd_en & ~stg_ck_rd_half}),
      .rd_addr({stg_ck_rd_addr, stg_ck_rd_addr}),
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
  ) u_stg_ck_port (
      .clk     (clk),
      .rst     (rst),
      .req_en  (stg_ck_rd_en),
      .req_half(stg_ck_rd_half),
      .req_addr(stg_ck_rd_addr),
      .code    (stg_code),
      .dec_dbe (ck_dec_dbe),
      .dec_half(ck_dec_half),
      .dec_addr(ck_dec_addr),
      .data    (ck_data),
      .sbe     (ck_sbe),
      .dbe     (bank_dbe)
  );

  // Two flipped bits in every codeword of a word
  localparam logic [STG_CW-1:0] POISON = {STG_LANES{{(STG_LANE_CW - 2) {1'b0}}, 2'b11}};

  task automatic poison_staging();
    for (int n = 0; n < STG_WORDS; n++) begin
      u_stg.g_one_port.g_half[0].u_ram.mem[n] = POISON;
      u_stg.g_one_port.g_half[1].u_ram.mem[n] = POISON;
    end
  endtask

  // =========================================================================
  // Staging monitor
  // =========================================================================
  logic [SK_STG_DW-1:0] stg_mem[2][STG_WORDS];
  int stg_writes[2][STG_WORDS];
  int stg_write_cycle[2][STG_WORDS];
  int stg_checks[2][STG_WORDS];
  int ck_early = 0;
  int ck_stale = 0;
  int dbe_half = -1;
  int dbe_addr = -1;
  logic [1:0] ck_hit_pipe = 2'b00;
  logic [1:0] ck_pipe_valid = 2'b00;
  logic [SK_STG_DW-1:0] ck_pipe_word[2];

  always @(posedge clk) begin
    if (!rst && stg_wr_en) begin
      stg_mem[stg_wr_half][stg_wr_addr] <= stg_wr_data;
      stg_writes[stg_wr_half][stg_wr_addr]++;
      stg_write_cycle[stg_wr_half][stg_wr_addr] = cycle;
    end
    if (!rst && stg_ck_rd_en) begin
      stg_checks[stg_ck_rd_half][stg_ck_rd_addr]++;
      if (stg_writes[stg_ck_rd_half][stg_ck_rd_addr] == 0 ||
          cycle < stg_write_cycle[stg_ck_rd_half][stg_ck_rd_addr] + SK_SPAD_WR_LAT) begin
        ck_early++;
      end
    end
    ck_hit_pipe <= {
      ck_hit_pipe[0],
      stg_ck_rd_en && int'(stg_ck_rd_half) == dbe_half && int'(stg_ck_rd_addr) == dbe_addr
    };

    // The read-back returns the word last written to its address
    ck_pipe_valid <= {ck_pipe_valid[0], !rst && stg_ck_rd_en};
    ck_pipe_word[0] <= stg_mem[stg_ck_rd_half][stg_ck_rd_addr];
    ck_pipe_word[1] <= ck_pipe_word[0];
    if (ck_pipe_valid[1] && ck_data !== ck_pipe_word[1]) ck_stale++;
  end

  assign stg_ck_rd_dbe = bank_dbe | ck_hit_pipe[1];

  task automatic clear_staging();
    for (int h = 0; h < 2; h++) begin
      for (int n = 0; n < STG_WORDS; n++) begin
        stg_writes[h][n] = 0;
        stg_checks[h][n] = 0;
      end
    end
    ck_early = 0;
    ck_stale = 0;
    poison_staging();
  endtask

  // =========================================================================
  // Report monitor
  // =========================================================================
  report_t reports[$];
  int done_count = 0;
  int done_cycle = 0;
  int late_reports = 0;
  bit draining = 0;

  always @(posedge clk) begin
    if (rst) begin
      draining = 0;
    end else begin
      if (out_err_valid) begin
        reports.push_back('{int'(out_err_src), int'(out_err_kind), int'(out_err_slot),
                          int'(out_err_syndrome)});
        if (!draining) late_reports++;
      end
      if (dr_done) begin
        done_count++;
        done_cycle = cycle;
        draining   = 0;
      end
      if (dr_valid && dr_ready) draining = 1;
    end
  end

  // =========================================================================
  // Reference: output transform and post-processing of the interface
  // specification, written from the text
  // =========================================================================
  function automatic longint lane_value(input logic [SK_ACCB_DW-1:0] word, input int lane);
    return longint'($signed(word[lane*SK_ACC_W+:SK_ACC_W]));
  endfunction

  // Row i of A^T for F(2x2, 3x3)
  function automatic int at(input int i, input int k);
    int rows[2][4] = '{'{1, 1, 1, 0}, '{0, 1, -1, -1}};
    return rows[i][k];
  endfunction

  function automatic logic [7:0] post(input longint acc, input int bias, input int mult,
                                      input int shift, input bit relu);
    longint t = acc + longint'(bias);
    logic signed [65:0] p;
    logic signed [65:0] q;
    if (t > 64'sd2147483647) t = 64'sd2147483647;
    if (t < -64'sd2147483648) t = -64'sd2147483648;
    p = 66'(t) * 66'(longint'(mult));
    if (shift == 0) q = p;
    else q = (p + (66'sd1 <<< (shift - 1))) >>> shift;
    if (relu && q < 0) q = 0;
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return q[7:0];
  endfunction

  // M of position q, channel j. In the sparse build it is the home word of
  // array q plus the guest word of array q + 1, modulo 2^32, and a word that
  // no block reaches counts as zero.
  function automatic longint m_value(input cmd_t c, input int item, input int q, input int j);
    int slot = item / 8;
    int kbl = item % 8;
    int guest = (q + 1) % SK_NARR;
    longint home_part;
    longint guest_part;
    if (!SPARSE) return lane_value(acc_mem[c.acc_half][item][q], j);
    home_part = (cnt_table[q][kbl][0] == 0) ? 0 : lane_value(acc_mem[c.acc_half][item][q], j);
    guest_part = (cnt_table[guest][kbl][1] == 0) ? 0 :
        lane_value(acc_mem[c.acc_half][(slot+GUEST_SLOT)*8+kbl][guest], j);
    return longint'(int'(home_part + guest_part));
  endfunction

  // Result of position p (pixel p of a 1x1 tile, or pixel 2 dy + dx of a 3x3
  // tile), channel j of one accumulator item
  function automatic longint expect_acc(input cmd_t c, input int item, input int pixel,
                                        input int j);
    if (c.conv1) begin
      return m_value(c, item, pixel, j);
    end else begin
      longint y = 0;
      for (int a = 0; a < 4; a++) begin
        for (int b = 0; b < 4; b++) begin
          y += longint'(at(pixel / 2, a) * at(pixel % 2, b)) * m_value(c, item, 4 * a + b, j);
        end
      end
      return (y + 2) >>> 2;
    end
  endfunction

  function automatic logic [7:0] expect_byte(input cmd_t c, input int slot, input int kbl,
                                             input int pixel, input int j);
    int k = 8 * (c.kb0 + kbl) + j;
    logic [SK_PARAM_W-1:0] par = par_mem[c.par_half][kbl][j*SK_PARAM_W+:SK_PARAM_W];
    if (k >= c.k) return 8'd0;
    return post(
        expect_acc(
            c, slot * 8 + kbl, pixel, j
        ),
        int'(par[31:0]),
        int'(par[63:32]),
        int'(par[69:64]),
        c.relu
    );
  endfunction

  // Staging word of (slot, kb_local) and the pixels it holds
  function automatic logic [SK_STG_DW-1:0] expect_word(input cmd_t c, input int slot, input int kbl,
                                                       input int dy);
    logic [SK_STG_DW-1:0] word = '0;
    for (int dx = 0; dx < 4; dx++) begin
      int pixel = c.conv1 ? 4 * dy + dx : dx;
      for (int j = 0; j < SK_NCOL; j++) begin
        word[(8*dx+j)*8+:8] = expect_byte(c, slot, kbl, pixel, j);
      end
    end
    return word;
  endfunction

  function automatic int word_addr(input cmd_t c, input int slot, input int kbl, input int dy);
    return c.conv1 ? (slot * 8 + kbl) * 4 + dy : slot * 8 + kbl;
  endfunction

  // =========================================================================
  // Stimulus
  // =========================================================================
  // Style 3 gives every lane a magnitude of 2^30 or more, with one sign per
  // lane for the whole pass, so that most home and guest pairs of a lane add
  // past the int32 range
  bit [SK_NCOL-1:0] wrap_negative;

  function automatic int rand_lane(input int style, input int lane);
    int magnitude;
    case (style)
      0: return $urandom_range(0, 4000) - 2000;
      1: return $urandom_range(0, 2000000) - 1000000;
      2: return int'($urandom);
      default: begin
        magnitude = int'($urandom_range(32'h4000_0000, 32'h7fff_ffff));
        return wrap_negative[lane] ? -magnitude - int'($urandom_range(0, 1)) : magnitude;
      end
    endcase
  endfunction

  // A word with consistent lanes, or the stale content of a word that no
  // block reaches
  function automatic logic [SK_ACCB_DW-1:0] make_word(input int style, input bit stale,
                                                      input int count);
    logic [SK_ACCB_DW-1:0] word;
    logic [  SK_ACC_W-1:0] sum = '0;
    for (int j = 0; j < SK_NCOL; j++) begin
      word[j*SK_ACC_W+:SK_ACC_W] = stale ? $urandom : rand_lane(style, j);
      sum += word[j*SK_ACC_W+:SK_ACC_W];
    end
    word[SK_NCOL*SK_ACC_W+:SK_ACC_W]  = stale ? $urandom : sum;
    word[SK_NLANE*SK_ACC_W+:SK_CNT_W] = stale ? SK_CNT_W'($urandom) : SK_CNT_W'(count);
    return word;
  endfunction

  task automatic gen_cmd(output cmd_t c, input bit conv1);
    int kb_count;
    c.conv1 = conv1;
    c.relu = $urandom_range(0, 1);
    c.k = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4096) : $urandom_range(1, 80);
    kb_count = (c.k + 7) / 8;
    c.kb0 = $urandom_range(0, kb_count - 1);
    c.nkb = $urandom_range(1, (kb_count - c.kb0 < 8) ? kb_count - c.kb0 : 8);
    if ($urandom_range(0, 3) == 0 && kb_count - c.kb0 >= 8) c.nkb = 8;
    c.ntiles = ($urandom_range(0, 2) == 0) ? SLOTS : $urandom_range(1, SLOTS);
    c.acc_half = $urandom_range(0, 1);
    c.stg_half = $urandom_range(0, 1);
    c.par_half = $urandom_range(0, 1);
    c.cnt_expect = $urandom_range(1, 256);
  endtask

  task automatic fill_memories(input cmd_t c, input int style = $urandom_range(0, 2));
    // Sparse counts: a third of the (array, kb, side) words are not reached
    for (int p = 0; p < SK_NARR && SPARSE; p++) begin
      for (int kbl = 0; kbl < 8; kbl++) begin
        for (int side = 0; side < 2; side++) begin
          cnt_table[p][kbl][side] = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 64);
        end
      end
    end
    for (int n = 0; n < ACC_WORDS; n++) begin
      for (int p = 0; p < SK_NARR; p++) begin
        int count = SPARSE ? cnt_table[p][n%8][n/(GUEST_SLOT*8)] : c.cnt_expect;
        acc_mem[c.acc_half][n][p] = make_word(style, count == 0, count);
      end
    end
    for (int n = 0; n < PAR_WORDS; n++) begin
      for (int j = 0; j < SK_NCOL; j++) begin
        logic [SK_PARAM_W-1:0] par;
        par[31:0] = (style == 2) ? $urandom : $urandom_range(0, 20000) - 10000;
        par[63:32] = ($urandom_range(0, 3) == 0) ? $urandom : $urandom_range(1, 1 << 20);
        par[69:64] = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 63) : $urandom_range(10, 36);
        par_mem[c.par_half][n][j*SK_PARAM_W+:SK_PARAM_W] = par;
      end
    end
  endtask

  // =========================================================================
  // Drain command
  // =========================================================================
  task automatic issue(input cmd_t c, input bit now = 0);
    int waited = 0;
    if (!now) @(negedge clk);
    cfg_conv1 = c.conv1;
    cfg_relu = c.relu;
    cfg_k = SK_K_W'(c.k);
    dr_acc_half = c.acc_half;
    dr_stg_half = c.stg_half;
    dr_par_half = c.par_half;
    dr_ntiles = 4'(c.ntiles);
    dr_kb0 = SK_KB_W'(c.kb0);
    dr_nkb = SK_NKB_W'(c.nkb);
    dr_cnt_expect = SK_CNT_W'(c.cnt_expect);
    dr_valid = 1'b1;
    while (!dr_ready && waited < 50) begin
      @(negedge clk);
      waited++;
    end
    check(dr_ready, "drain command taken");
    @(negedge clk);
    dr_valid = 1'b0;
  endtask

  // Returns the cycles from the command to dr_done, or -1
  task automatic wait_done(output int cycles);
    int start = cycle;
    int target = done_count + 1;
    cycles = -1;
    for (int n = 0; n < DONE_TIMEOUT; n++) begin
      @(negedge clk);
      if (done_count == target) begin
        cycles = done_cycle - start;
        return;
      end
    end
  endtask

  // Staging contents, one write and one read-back per word
  task automatic check_staging(input cmd_t c, input string name);
    int bad = 0;
    int unwritten = 0;
    int unchecked = 0;
    int stray = 0;
    bit expected[STG_WORDS];
    for (int n = 0; n < STG_WORDS; n++) expected[n] = 0;
    for (int slot = 0; slot < c.ntiles; slot++) begin
      for (int kbl = 0; kbl < c.nkb; kbl++) begin
        for (int dy = 0; dy < (c.conv1 ? 4 : 1); dy++) begin
          int addr = word_addr(c, slot, kbl, dy);
          expected[addr] = 1;
          if (stg_writes[c.stg_half][addr] != 1) unwritten++;
          else if (stg_mem[c.stg_half][addr] !== expect_word(c, slot, kbl, dy)) begin
            bad++;
            if (bad <= 2) begin
              $display("  %s word %0d: seen %h", name, addr, stg_mem[c.stg_half][addr]);
              $display("  %s word %0d: want %h", name, addr, expect_word(c, slot, kbl, dy));
            end
          end
          if (stg_checks[c.stg_half][addr] != 1) unchecked++;
        end
      end
    end
    for (int h = 0; h < 2; h++) begin
      for (int n = 0; n < STG_WORDS; n++) begin
        if ((h != int'(c.stg_half) || !expected[n]) && (stg_writes[h][n] != 0 ||
                                                        stg_checks[h][n] != 0)) begin
          stray++;
        end
      end
    end
    check(bad == 0 && unwritten == 0, $sformatf(
          "%s: %0d words wrong, %0d not written once", name, bad, unwritten));
    check(unchecked == 0 && ck_early == 0 && ck_stale == 0, $sformatf(
          "%s: %0d words not read back once, %0d read back before their write, %0d read back with other data",
          name,
          unchecked,
          ck_early,
          ck_stale
          ));
    check(stray == 0, $sformatf("%s: %0d writes or reads outside the pass", name, stray));
  endtask

  int clean_runs[2] = '{0, 0};
  int max_extra [2] = '{0, 0};
  int full_drain[2] = '{0, 0};

  // Lanes of the sparse drains whose home and guest values add past the
  // int32 range, where both words are reached
  int wrapped_lanes = 0;

  function automatic int count_wrapped(input cmd_t c);
    int count = 0;
    for (int slot = 0; slot < c.ntiles; slot++) begin
      for (int kbl = 0; kbl < c.nkb; kbl++) begin
        for (int q = 0; q < SK_NARR; q++) begin
          int guest = (q + 1) % SK_NARR;
          if (cnt_table[q][kbl][0] == 0 || cnt_table[guest][kbl][1] == 0) continue;
          for (int j = 0; j < SK_NCOL; j++) begin
            longint sum = lane_value(acc_mem[c.acc_half][slot*8+kbl][q], j) +
                lane_value(acc_mem[c.acc_half][(slot+GUEST_SLOT)*8+kbl][guest], j);
            if (sum > 64'sd2147483647 || sum < -64'sd2147483648) count++;
          end
        end
      end
    end
    return count;
  endfunction

  task automatic run_clean(input bit conv1, input bit full = 0, input bit wrap = 0);
    cmd_t c;
    int cycles;
    int items;
    string name;
    gen_cmd(c, conv1);
    if (full) begin
      c.k = 64 + $urandom_range(0, 1) * $urandom_range(1, 4000);
      c.kb0 = 0;
      c.nkb = 8;
      c.ntiles = SLOTS;
    end
    if (wrap) begin
      wrap_negative = SK_NCOL'($urandom);
      fill_memories(c, 3);
      if (SPARSE) begin
        int count = count_wrapped(c);
        check(count > 0, "wrap drain: some home and guest lanes add past the int32 range");
        wrapped_lanes += count;
      end
    end else begin
      fill_memories(c);
    end
    clear_staging();
    reports.delete();
    dbe_half = -1;
    issue(c);
    wait_done(cycles);
    items = c.ntiles * c.nkb;
    name = $sformatf("%s drain %0d x %0d kb0 %0d K %0d", conv1 ? "1x1" : "3x3", c.ntiles, c.nkb,
                     c.kb0, c.k);
    check(cycles > 0, {name, ": dr_done"});
    check(reports.size() == 0, $sformatf("%s: %0d reports on clean data", name, reports.size()));
    check_staging(c, name);
    if (cycles > 0) begin
      int extra = cycles - items * (conv1 ? 8 : 2);
      if (!conv1) extra -= items;  // the 3x3 staging check runs after the writes
      if (extra > max_extra[conv1]) max_extra[conv1] = extra;
      if (items == SLOTS * 8) full_drain[conv1] = cycles;
      check(extra <= DRAIN_TAIL, $sformatf("%s: %0d cycles for %0d items", name, cycles, items));
    end
    clean_runs[conv1]++;
  endtask

  // =========================================================================
  // Faults
  // =========================================================================
  string fault_name[7] = '{"none", "lane", "count", "xform", "staging", "add", "dbe"};
  int fault_seen[7];
  int fault_runs[7];
  localparam int N_KINDS = SPARSE ? 6 : 4;

  // A flip in the home and guest add register of one item, sparse build
  int add_flip_item = -1;
  int add_flip_index = 0;
  bit add_flip_done = 0;

  if (SPARSE) begin : g_add_flip
    always @(negedge clk) begin
      if (add_flip_item >= 0 && dut.g_guest_add.sum_valid_reg &&
          int'(dut.g_guest_add.sum_tag_reg[5:0]) == add_flip_item) begin
        dut.g_guest_add.guest_m_reg[add_flip_index] = ~dut.g_guest_add.guest_m_reg[add_flip_index];
        add_flip_item = -1;
        add_flip_done = 1;
      end
    end
  end

  // The faulted word must be reached, or the drain takes it as zero. The
  // count holds for every slot of the array, kb and side, so all those
  // words are refilled.
  task automatic reach(input cmd_t c, input int addr, input int array);
    int kbl = addr % 8;
    int side = addr / (GUEST_SLOT * 8);
    if (SPARSE && cnt_table[array][kbl][side] == 0) begin
      cnt_table[array][kbl][side] = $urandom_range(1, 64);
      for (int slot = 0; slot < SLOTS; slot++) begin
        acc_mem[c.acc_half][(side*GUEST_SLOT+slot)*8+kbl][array] =
            make_word(0, 0, cnt_table[array][kbl][side]);
      end
    end
  endtask

  task automatic run_fault(input bit conv1, input fault_t f);
    cmd_t c;
    int cycles;
    int slot;
    int kbl;
    int pixel;
    int lane;
    report_t want;
    string name;
    bit match = 0;
    bit placed = 0;
    int matching = 0;

    gen_cmd(c, conv1);
    fill_memories(c);
    clear_staging();
    reports.delete();
    dbe_half = -1;
    dbe_acc_half = -1;
    add_flip_item = -1;
    add_flip_done = 0;
    slot = $urandom_range(0, c.ntiles - 1);
    kbl = $urandom_range(0, c.nkb - 1);
    pixel = $urandom_range(0, SK_NARR - 1);
    lane = $urandom_range(0, SK_NCOL - 1);
    name = $sformatf("%s %s slot %0d kb %0d array %0d", conv1 ? "1x1" : "3x3", f.name(), slot, kbl,
                     pixel);

    case (f)
      F_LANE: begin
        // Data lane of a home word changed after its checksum was formed
        int delta = $urandom_range(1, 1000);
        logic [SK_ACC_W-1:0] old;
        reach(c, slot * 8 + kbl, pixel);
        old = acc_mem[c.acc_half][slot*8+kbl][pixel][lane*SK_ACC_W+:SK_ACC_W];
        acc_mem[c.acc_half][slot*8+kbl][pixel][lane*SK_ACC_W+:SK_ACC_W] = old + SK_ACC_W'(delta);
        want = '{pixel, int'(SK_KIND_LANE), slot, -delta};
      end
      F_COUNT: begin
        // Count of a guest word in the sparse build
        int addr = SPARSE ? (slot + GUEST_SLOT) * 8 + kbl : slot * 8 + kbl;
        int count;
        reach(c, addr, pixel);
        count = ((SPARSE ? cnt_table[pixel][kbl][1] : c.cnt_expect) + $urandom_range(1, 255)) % 512;
        acc_mem[c.acc_half][addr][pixel][SK_NLANE*SK_ACC_W+:SK_CNT_W] = SK_CNT_W'(count);
        want = '{pixel, int'(SK_KIND_COUNT), slot, count};
      end
      F_ADD: begin
        add_flip_index = (pixel * SK_NCOL + lane) * SK_ACC_W + $urandom_range(0, SK_ACC_W - 1);
        want = '{int'(SK_SRC_OUT_XFORM), int'(SK_KIND_OUT_SUM), slot, 0};
      end
      F_DBE: begin
        // Double error in a data lane of a guest word, which breaks its lanes
        dbe_acc_addr  = SPARSE ? (slot + GUEST_SLOT) * 8 + kbl : slot * 8 + kbl;
        dbe_acc_array = pixel;
        reach(c, dbe_acc_addr, pixel);
        want = '{pixel, int'(SK_KIND_LANE), slot, 0};
      end
      F_XFORM: begin
        want = '{int'(SK_SRC_OUT_XFORM), int'(SK_KIND_OUT_SUM), slot, 0};
      end
      F_STAGING: begin
        int dy = conv1 ? $urandom_range(0, 3) : 0;
        dbe_half = c.stg_half;
        dbe_addr = word_addr(c, slot, kbl, dy);
        want = '{int'(SK_SRC_STG_RAM), int'(SK_KIND_RAM_DBE), slot, dbe_addr};
      end
      default: ;
    endcase

    if (f == F_DBE) dbe_acc_half = c.acc_half;
    if (f == F_ADD) add_flip_item = (kbl << 3) | slot;
    issue(c);
    if (f == F_XFORM) begin
      // Flip one accumulator bit in the output transform's own copy, in the
      // first cycle that the item is held there
      int bit_index = $urandom_range(0, SK_ACC_W - 1);
      int index = (pixel * SK_NCOL + lane) * SK_ACC_W + bit_index;
      int n = 0;
      while (n < DONE_TIMEOUT) begin
        @(negedge clk);
        n++;
        if (dut.u_xform.valid_reg[0] && dut.u_xform.row_reg[2:0] == 3'd0 &&
            int'(dut.u_xform.tag_reg[5:0]) == ((kbl << 3) | slot)) begin
          dut.u_xform.m_reg[index] = ~dut.u_xform.m_reg[index];
          placed = 1;
          break;
        end
      end
      check(placed, {name, ": flip placed"});
    end
    wait_done(cycles);
    dbe_acc_half = -1;
    check(cycles > 0, {name, ": dr_done"});
    check(late_reports == 0, {name, ": no report after dr_done"});
    if (f == F_ADD) check(add_flip_done, {name, ": flip placed"});

    // A flip in the output transform can fail both rows of a 3x3 item
    foreach (reports[i]) begin
      if (reports[i].src == want.src && reports[i].kind == want.kind &&
          reports[i].slot == want.slot &&
          (f == F_XFORM || f == F_ADD || f == F_DBE || reports[i].syndrome == want.syndrome)) begin
        matching++;
      end
    end
    match = (matching == reports.size()) &&
        (matching == 1 || ((f == F_XFORM || f == F_ADD) && matching >= 1));
    check(match, $sformatf(
          "%s: %0d reports, first src %0d kind %0d slot %0d syndrome %h",
          name,
          reports.size(),
          reports.size() ? reports[0].src : -1,
          reports.size() ? reports[0].kind : -1,
          reports.size() ? reports[0].slot : -1,
          reports.size() ? reports[0].syndrome : 0
          ));
    if (match) fault_seen[f]++;
    fault_runs[f]++;

    // Lane and count faults leave the data path alone
    if (f == F_LANE || f == F_COUNT || f == F_STAGING) check_staging(c, name);
  endtask

  // =========================================================================
  // Address and tag flips
  // =========================================================================
  // One bit of a routing register is flipped in mid-drain. The drain must
  // end, and exactly one address report (kind 7) must name the check. A
  // flipped count can fail the loop check in the same cycle, so other
  // syndrome bits may be set as well.
  typedef enum int {
    A_CMD,
    A_LOOP,
    A_ACC,
    A_TAG,
    A_ROW,
    A_STG
  } addr_site_t;

  string addr_name[6] = '{"command", "loop", "acc address", "tag", "row", "staging address"};
  int addr_seen[6];
  int addr_runs[6];

  task automatic run_addr(input bit conv1, input addr_site_t site);
    cmd_t c;
    int cycles;
    int n = 0;
    int found = 0;
    int other = 0;
    int bit_index;
    bit placed = 0;
    string name;

    // At least two items, so that the flip lands before the last read
    gen_cmd(c, conv1);
    if (c.ntiles < 2) c.ntiles = 2;
    fill_memories(c);
    clear_staging();
    reports.delete();
    dbe_half = -1;
    late_reports = 0;
    name = $sformatf("%s %s flip, drain %0d x %0d", conv1 ? "1x1" : "3x3", addr_name[site],
                     c.ntiles, c.nkb);

    // Checkers would see the flipped values first
    $assertoff;
    issue(c);
    repeat ($urandom_range(0, (c.ntiles * c.nkb - 1) * (conv1 ? 8 : 2) / 2)) @(negedge clk);
    while (!placed && n < DONE_TIMEOUT) begin
      case (site)
        A_CMD:
        if (dut.state_reg == 3'd1 || dut.state_reg == 3'd2) begin
          bit_index = $urandom_range(0, 3);
          case ($urandom_range(
              0, 2
          ))
            0: dut.ntiles_reg[bit_index] = ~dut.ntiles_reg[bit_index];
            1: dut.nkb_reg[bit_index] = ~dut.nkb_reg[bit_index];
            default: dut.stg_half_reg = ~dut.stg_half_reg;
          endcase
          placed = 1;
        end
        A_LOOP:
        if (dut.state_reg == 3'd1) begin
          bit_index = $urandom_range(0, 2);
          if ($urandom_range(0, 1)) dut.slot_reg[bit_index] = ~dut.slot_reg[bit_index];
          else dut.kb_reg[bit_index] = ~dut.kb_reg[bit_index];
          placed = 1;
        end
        A_ACC:
        if (dut.dacc_rd_en_reg) begin
          bit_index = $urandom_range(0, SK_ACCB_AW - 1);
          dut.dacc_rd_addr_reg[bit_index] = ~dut.dacc_rd_addr_reg[bit_index];
          placed = 1;
        end
        A_TAG:
        if (dut.u_xform.valid_reg[0]) begin
          bit_index = $urandom_range(0, dut.TAG_W - 1);
          dut.u_xform.tag_reg[bit_index] = ~dut.u_xform.tag_reg[bit_index];
          placed = 1;
        end
        A_ROW:
        if (dut.u_xform.valid_reg[0]) begin
          bit_index = conv1 ? $urandom_range(0, 2) : 0;
          dut.u_xform.row_reg[bit_index] = ~dut.u_xform.row_reg[bit_index];
          placed = 1;
        end
        default:
        if (dut.stg_wr_en_reg) begin
          bit_index = $urandom_range(0, SK_STG_AW - 1);
          dut.stg_wr_addr_reg[bit_index] = ~dut.stg_wr_addr_reg[bit_index];
          placed = 1;
        end
      endcase
      if (!placed) begin
        @(negedge clk);
        n++;
      end
    end
    check(placed, {name, ": flip placed"});
    wait_done(cycles);
    repeat (4) @(negedge clk);
    $asserton;

    foreach (reports[i]) begin
      if (reports[i].kind == int'(SK_KIND_ADDR)) begin
        if (reports[i].src == int'(SK_SRC_OUT_XFORM) && reports[i].slot < c.ntiles &&
            (reports[i].syndrome & (1 << int'(site))) != 0) begin
          found++;
        end else begin
          other++;
        end
      end
    end
    check(cycles > 0, {name, ": dr_done"});
    check(late_reports == 0, {name, ": no report after dr_done"});
    check(found == 1 && other == 0, $sformatf(
          "%s: %0d address reports as expected, %0d others, %0d reports in all",
          name,
          found,
          other,
          reports.size()
          ));
    if (found == 1 && other == 0) addr_seen[site]++;
    addr_runs[site]++;
  endtask

  // =========================================================================
  // Reset in mid-drain, then a command in the first cycle after it
  // =========================================================================
  task automatic run_reset(input bit conv1);
    cmd_t c;
    int   cycles;
    gen_cmd(c, conv1);
    c.ntiles = SLOTS;
    fill_memories(c);
    issue(c);
    repeat ($urandom_range(1, conv1 ? 500 : 120)) @(negedge clk);
    rst = 1'b1;
    dr_valid = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);

    // The next command is raised in the first cycle after reset and taken
    // once ready rises
    gen_cmd(c, $urandom_range(0, 1));
    fill_memories(c);
    clear_staging();
    reports.delete();
    dbe_half = -1;
    late_reports = 0;
    rst = 1'b0;
    issue(c, 1);
    wait_done(cycles);
    check(cycles > 0 && reports.size() == 0 && late_reports == 0, "drain after reset ends cleanly");
    check_staging(c, "drain after reset");
  endtask

  // =========================================================================
  // Quotient register flips
  // =========================================================================
  // One bit of a quotient register is flipped while it holds a valid row,
  // so that post-processing takes the flipped value. The output-transform
  // check must report it for the item's slot before dr_done.
  localparam int N_QUOT = 24;
  localparam int ST_Q = 5;

  int quot_seen[2];
  int quot_runs[2];

  task automatic flip_quotient(input int lane, input bit row1, input int bit_index);
    case (lane)
      0: if (row1) dut.u_xform.g_lane[0].yq1_reg[bit_index] = ~dut.u_xform.g_lane[0].yq1_reg[bit_index];
         else dut.u_xform.g_lane[0].yq0_reg[bit_index] = ~dut.u_xform.g_lane[0].yq0_reg[bit_index];
      1: if (row1) dut.u_xform.g_lane[1].yq1_reg[bit_index] = ~dut.u_xform.g_lane[1].yq1_reg[bit_index];
         else dut.u_xform.g_lane[1].yq0_reg[bit_index] = ~dut.u_xform.g_lane[1].yq0_reg[bit_index];
      2: if (row1) dut.u_xform.g_lane[2].yq1_reg[bit_index] = ~dut.u_xform.g_lane[2].yq1_reg[bit_index];
         else dut.u_xform.g_lane[2].yq0_reg[bit_index] = ~dut.u_xform.g_lane[2].yq0_reg[bit_index];
      3: if (row1) dut.u_xform.g_lane[3].yq1_reg[bit_index] = ~dut.u_xform.g_lane[3].yq1_reg[bit_index];
         else dut.u_xform.g_lane[3].yq0_reg[bit_index] = ~dut.u_xform.g_lane[3].yq0_reg[bit_index];
      4: if (row1) dut.u_xform.g_lane[4].yq1_reg[bit_index] = ~dut.u_xform.g_lane[4].yq1_reg[bit_index];
         else dut.u_xform.g_lane[4].yq0_reg[bit_index] = ~dut.u_xform.g_lane[4].yq0_reg[bit_index];
      5: if (row1) dut.u_xform.g_lane[5].yq1_reg[bit_index] = ~dut.u_xform.g_lane[5].yq1_reg[bit_index];
         else dut.u_xform.g_lane[5].yq0_reg[bit_index] = ~dut.u_xform.g_lane[5].yq0_reg[bit_index];
      6: if (row1) dut.u_xform.g_lane[6].yq1_reg[bit_index] = ~dut.u_xform.g_lane[6].yq1_reg[bit_index];
         else dut.u_xform.g_lane[6].yq0_reg[bit_index] = ~dut.u_xform.g_lane[6].yq0_reg[bit_index];
      default:
         if (row1) dut.u_xform.g_lane[7].yq1_reg[bit_index] = ~dut.u_xform.g_lane[7].yq1_reg[bit_index];
         else dut.u_xform.g_lane[7].yq0_reg[bit_index] = ~dut.u_xform.g_lane[7].yq0_reg[bit_index];
    endcase
  endtask

  task automatic run_quotient(input bit conv1);
    cmd_t c;
    int cycles;
    int n = 0;
    int slot = -1;
    int found = 0;
    int other = 0;
    int lane = $urandom_range(0, SK_NCOL - 1);
    bit row1 = $urandom_range(0, 1);
    int bit_index = $urandom_range(0, SK_Y_W - 1);
    string name;

    gen_cmd(c, conv1);
    fill_memories(c);
    clear_staging();
    reports.delete();
    dbe_half = -1;
    late_reports = 0;
    name = $sformatf("%s quotient flip, lane %0d row %0d bit %0d", conv1 ? "1x1" : "3x3", lane,
                     row1, bit_index);

    issue(c);
    repeat ($urandom_range(0, (c.ntiles * c.nkb - 1) * (conv1 ? 8 : 2))) @(negedge clk);
    while (slot < 0 && n < DONE_TIMEOUT) begin
      if (dut.u_xform.valid_reg[ST_Q]) begin
        slot = int'(dut.u_xform.tag_reg[ST_Q*dut.TAG_W+:3]);
        flip_quotient(lane, row1, bit_index);
      end else begin
        @(negedge clk);
        n++;
      end
    end
    check(slot >= 0, {name, ": flip placed"});
    wait_done(cycles);
    repeat (4) @(negedge clk);

    foreach (reports[i]) begin
      if (reports[i].src == int'(SK_SRC_OUT_XFORM) && reports[i].kind == int'(SK_KIND_OUT_SUM) &&
          reports[i].slot == slot) begin
        found++;
      end else begin
        other++;
      end
    end
    check(cycles > 0, {name, ": dr_done"});
    check(late_reports == 0, {name, ": no report after dr_done"});
    check(found == 1 && other == 0, $sformatf(
          "%s: %0d output-transform reports for slot %0d, %0d others", name, found, slot, other));
    if (found == 1 && other == 0) quot_seen[conv1]++;
    quot_runs[conv1]++;
  endtask

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    for (int n = 0; n < N_CLEAN; n++) run_clean(n % 2, n < 4);
    for (int n = 0; n < N_WRAP; n++) run_clean(n % 2, n < 2, 1);
    for (int n = 0; n < N_FAULTS; n++) begin
      late_reports = 0;
      run_fault(n % 2, fault_t'(1 + (n / 2) % N_KINDS));
    end
    for (int n = 0; n < N_ADDR; n++) run_addr(n % 2, addr_site_t'((n / 2) % 6));
    for (int n = 0; n < N_RESETS; n++) run_reset(n % 2);
    for (int n = 0; n < N_QUOT; n++) run_quotient(n % 2);

    check(full_drain[0] > 0 && full_drain[1] > 0, "full 8 x 8 drains seen in both modes");
    $display("Drain of %0d items: 3x3 %0d cycles, 1x1 %0d cycles", SLOTS * 8, full_drain[0],
             full_drain[1]);
    $display("Largest latency beyond the item slots: 3x3 %0d, 1x1 %0d cycles", max_extra[0],
             max_extra[1]);
    if (SPARSE) $display("Wrap drains: %0d lanes with home plus guest past the int32 range",
                         wrapped_lanes);
    $display("Faults reported as expected (runs):");
    for (int f = 1; f <= N_KINDS; f++) begin
      $display("  %-8s %3d of %3d", fault_name[f], fault_seen[f], fault_runs[f]);
    end
    $display("Address flips reported as expected (runs):");
    for (int a = 0; a < 6; a++) begin
      $display("  %-16s %3d of %3d", addr_name[a], addr_seen[a], addr_runs[a]);
    end
    $display("Quotient flips reported: 3x3 %0d of %0d, 1x1 %0d of %0d", quot_seen[0], quot_runs[0],
             quot_seen[1], quot_runs[1]);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_out failed");
    $finish;
  end

endmodule
