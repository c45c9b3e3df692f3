// ---------------------------------------------------------------------------
// tb_cluster.sv : systolic cluster self-checking unit testbench
// ---------------------------------------------------------------------------
module tb_cluster;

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

  logic                              wrow_valid;
  logic [                 ROW_W-1:0] wrow_idx;
  logic [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  logic [       SK_NARR*SK_UC_W-1:0] wrow_uc;
  logic                              cl_in_valid;
  logic [      SK_NARR*SK_VB_DW-1:0] cl_in_v;
  logic [             SK_SLOT_W-1:0] cl_in_slot;
  logic [                  KB_W-1:0] cl_in_kb;
  logic                              cl_in_first;
  logic                              cl_in_swap;
  logic                              cl_in_last;
  logic                              cl_in_acc_half;
  logic [             SK_PASS_W-1:0] cl_in_pass;
  wire                               acc_rd_en;
  wire                               acc_rd_half;
  wire  [            SK_ACCB_AW-1:0] acc_rd_addr;
  logic [                 BUS_W-1:0] acc_rd_data;
  wire                               acc_wr_en;
  wire                               acc_wr_half;
  wire  [            SK_ACCB_AW-1:0] acc_wr_addr;
  wire  [                 BUS_W-1:0] acc_wr_data;
  wire                               cl_pass_done;
  wire                               cl_err_valid;
  wire  [              SK_SRC_W-1:0] cl_err_src;
  wire  [             SK_KIND_W-1:0] cl_err_kind;
  wire  [             SK_SLOT_W-1:0] cl_err_slot;
  wire  [                      31:0] cl_err_syndrome;
  wire  [             SK_PASS_W-1:0] cl_err_pass;
  wire  [             SK_PASS_W-1:0] cl_acc_pass;

  // Sparse-build ports, idle here
  wire                               sw_ready;
  wire                               sw_done;
  wire  [               SK_NARR-1:0] bl_rd_en;
  wire  [      SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  wire  [               SK_NARR-1:0] wb_rd_en;
  wire  [      SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  wire  [               SK_NARR-1:0] svb_rd_en;
  wire                               svb_rd_half;
  wire  [               SK_NARR-1:0] svb_rd_guest;
  wire  [     SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  wire  [               SK_NARR-1:0] sacc_rd_en;
  wire  [    SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  wire  [               SK_NARR-1:0] sacc_wr_en;
  wire  [    SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  wire  [             SK_PASS_W-1:0] cl_rd_pass;
  wire                               cl_busy;

  sk_cluster dut (
      .clk            (clk),
      .rst            (rst),
      .wrow_valid     (wrow_valid),
      .wrow_idx       (wrow_idx),
      .wrow_u         (wrow_u),
      .wrow_uc        (wrow_uc),
      .cl_in_valid    (cl_in_valid),
      .cl_in_v        (cl_in_v),
      .cl_in_slot     (cl_in_slot),
      .cl_in_kb       (cl_in_kb),
      .cl_in_first    (cl_in_first),
      .cl_in_swap     (cl_in_swap),
      .cl_in_last     (cl_in_last),
      .cl_in_acc_half (cl_in_acc_half),
      .cl_in_pass     (cl_in_pass),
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
      .sw_valid       (1'b0),
      .sw_ready       (sw_ready),
      .sw_first       (1'b0),
      .sw_last        (1'b0),
      .sw_chunk       ({SK_CHUNK_W{1'b0}}),
      .sw_ntiles      (3'd0),
      .sw_v_half      (1'b0),
      .sw_acc_half    (1'b0),
      .sw_pass        ({SK_PASS_W{1'b0}}),
      .sw_tag         (1'b0),
      .sw_done        (sw_done),
      .sw_done_tag    (),
      .cl_stop        (1'b0),
      .cl_busy        (cl_busy),
      .sd_len         ({(SK_NARR * SK_BLKCNT_W) {1'b0}}),
      .bl_wr_en       ({SK_NARR{1'b0}}),
      .bl_rd_en       (bl_rd_en),
      .bl_rd_addr     (bl_rd_addr),
      .bl_rd_data     ({(SK_NARR * SK_BL_DW) {1'b0}}),
      .wb_rd_en       (wb_rd_en),
      .wb_rd_addr     (wb_rd_addr),
      .wb_rd_data     ({(SK_NARR * SK_WB_CW) {1'b0}}),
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
  // Accumulator memory
  // ===========================================================================
  // Read data returns SK_SPAD_RD_LAT cycles after the request. A write lands
  // one cycle after it is presented, so a read in the next cycle still sees
  // the old word and a read two cycles later sees the new one. The words are
  // held per array in dynamic arrays, which keeps loops over them compact in
  // the generated model.
  logic [SK_ACCB_DW-1:0] acc_mem      [];
  logic [SK_ACCB_DW-1:0] exp_mem      [];
  logic [     BUS_W-1:0] rd_stage;
  logic                  wr_pend_en;
  logic                  wr_pend_half;
  logic [SK_ACCB_AW-1:0] wr_pend_addr;
  logic [     BUS_W-1:0] wr_pend_data;

  function automatic int mem_index(bit half, int addr, int p);
    return (int'(half) * WORDS + addr) * SK_NARR + p;
  endfunction

  function automatic logic [BUS_W-1:0] garbage();
    logic [BUS_W-1:0] word;
    logic [31:0] chunk;
    chunk = 32'd0;
    for (int k = 0; k < BUS_W; k++) begin
      if (k % 32 == 0) chunk = $urandom;
      word[k] = chunk[k%32];
    end
    return word;
  endfunction

  // The write is placed after the read, so the read still sees the old word.
  /* verilator lint_off BLKSEQ */  // a dynamic array takes no nonblocking write
  always @(posedge clk) begin
    automatic logic [BUS_W-1:0] noise = garbage();
    for (int p = 0; p < SK_NARR; p++) begin
      rd_stage[p*SK_ACCB_DW+:SK_ACCB_DW] <= acc_rd_en ?
          acc_mem[mem_index(acc_rd_half, int'(acc_rd_addr), p)] : noise[p*SK_ACCB_DW+:SK_ACCB_DW];
    end
    acc_rd_data  <= rd_stage;
    wr_pend_en   <= acc_wr_en;
    wr_pend_half <= acc_wr_half;
    wr_pend_addr <= acc_wr_addr;
    wr_pend_data <= acc_wr_data;
    if (wr_pend_en) begin
      for (int p = 0; p < SK_NARR; p++) begin
        acc_mem[mem_index(wr_pend_half, int'(wr_pend_addr), p)] =
            wr_pend_data[p*SK_ACCB_DW+:SK_ACCB_DW];
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Pass data and reference
  // ===========================================================================
  class pass_c;
    int id;
    int ncb;
    int nkb;
    int ntiles;
    bit half;
    bit faulty;
    int v[];
    int u[];

    function new(int id_in, int ncb_in, int nkb_in, int ntiles_in, bit half_in, bit extreme);
      id = id_in;
      ncb = ncb_in;
      nkb = nkb_in;
      ntiles = ntiles_in;
      half = half_in;
      faulty = 1'b0;
      v = new[ncb * SK_SLOTS * SK_NARR * SK_NROW];
      u = new[nkb * ncb * SK_NARR * SK_NROW * SK_NCOL];
      foreach (v[k]) v[k] = extreme ? V_MIN : int'($urandom_range(0, (1 << SK_V_W) - 1)) + V_MIN;
      foreach (u[k]) u[k] = extreme ? U_MIN : int'($urandom_range(0, (1 << SK_U_W) - 1)) + U_MIN;
    endfunction

    function int vidx(int cb, int slot, int p, int i);
      return ((cb * SK_SLOTS + slot) * SK_NARR + p) * SK_NROW + i;
    endfunction

    function int uidx(int kb, int cb, int p, int i, int j);
      return (((kb * ncb + cb) * SK_NARR + p) * SK_NROW + i) * SK_NCOL + j;
    endfunction

    // Checksum weight: sum of the row over the 8 columns
    function int uc(int kb, int cb, int p, int i);
      int sum = 0;
      for (int j = 0; j < SK_NCOL; j++) sum += u[uidx(kb, cb, p, i, j)];
      return sum;
    endfunction

    // Weight of column j, the checksum column for j = SK_NCOL
    function int weight(int kb, int cb, int p, int i, int j);
      return (j < SK_NCOL) ? u[uidx(kb, cb, p, i, j)] : uc(kb, cb, p, i);
    endfunction

    // Lane l of word (slot, kb) of array p: sum over cbs of V times U
    function logic [31:0] lane(int p, int slot, int kb, int l);
      longint sum = 0;
      for (int cb = 0; cb < ncb; cb++) begin
        for (int i = 0; i < SK_NROW; i++) begin
          sum += longint'(v[vidx(cb, slot, p, i)]) * longint'(weight(kb, cb, p, i, l));
        end
      end
      return sum[31:0];
    endfunction
  endclass

  pass_c passes[$];
  pass_c inflight[$];
  pass_c check_pass_q[$];
  int check_due_q[$];
  bit next_half = 1'b0;

  function automatic pass_c new_pass(int ncb, int nkb, int ntiles, bit extreme);
    pass_c ps = new(passes.size(), ncb, nkb, ntiles, next_half, extreme);
    next_half = ~next_half;
    passes.push_back(ps);
    return ps;
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================
  int passed = 0;
  int failed = 0;

  function automatic void result(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ===========================================================================
  // Issue schedule
  // ===========================================================================
  typedef struct {
    bit w_valid;
    int w_pass;
    int w_kb;
    int w_cb;
    int w_row;
    bit i_valid;
    int i_pass;
    int i_kb;
    int i_cb;
    int i_slot;
    bit first;
    bit swap;
    bit last;
    bit target;
  } cycle_t;

  typedef struct {
    int pass;
    int kb;
    int cb;
  } block_t;

  cycle_t sched[$];

  function automatic cycle_t idle_cycle();
    cycle_t c;
    c.w_valid = 1'b0;
    c.i_valid = 1'b0;
    c.target  = 1'b0;
    return c;
  endfunction

  function automatic void push_cycle(cycle_t c, int pause_pct);
    while (int'($urandom_range(0, 99)) < pause_pct) sched.push_back(idle_cycle());
    sched.push_back(c);
  endfunction

  // Loop order cb, kb, slot. Row r of block n + 1 goes with slot r of block
  // n, and the first block is preceded by its rows alone.
  function automatic void add_stream(pass_c stream[$], int pause_pct);
    block_t blocks[$];
    foreach (stream[s]) begin
      for (int cb = 0; cb < stream[s].ncb; cb++) begin
        for (int kb = 0; kb < stream[s].nkb; kb++) begin
          blocks.push_back('{pass: stream[s].id, kb: kb, cb: cb});
        end
      end
      inflight.push_back(stream[s]);
    end

    for (int r = 0; r < SK_NROW; r++) begin
      cycle_t c = idle_cycle();
      c.w_valid = 1'b1;
      c.w_pass = blocks[0].pass;
      c.w_kb = blocks[0].kb;
      c.w_cb = blocks[0].cb;
      c.w_row = r;
      push_cycle(c, pause_pct);
    end

    foreach (blocks[n]) begin
      pass_c ps = passes[blocks[n].pass];
      bit last_block = (blocks[n].cb == ps.ncb - 1) && (blocks[n].kb == ps.nkb - 1);
      for (int r = 0; r < SK_SLOTS; r++) begin
        cycle_t c = idle_cycle();
        if (n + 1 < blocks.size()) begin
          c.w_valid = 1'b1;
          c.w_pass = blocks[n+1].pass;
          c.w_kb = blocks[n+1].kb;
          c.w_cb = blocks[n+1].cb;
          c.w_row = r;
        end
        c.i_valid = r < ps.ntiles;
        c.i_pass = ps.id;
        c.i_kb = blocks[n].kb;
        c.i_cb = blocks[n].cb;
        c.i_slot = r;
        c.first = blocks[n].cb == 0;
        c.swap = r == 0;
        c.last = last_block && (r == ps.ntiles - 1);
        push_cycle(c, pause_pct);
      end
    end
  endfunction

  // Marks the issue cycle of one item for fault injection
  function automatic bit mark_target(int pass, int kb, int cb, int slot);
    foreach (sched[k]) begin
      if (sched[k].i_valid && sched[k].i_pass == pass && sched[k].i_kb == kb &&
          sched[k].i_cb == cb && sched[k].i_slot == slot) begin
        sched[k].target = 1'b1;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Fault injection
  // ===========================================================================
  typedef enum int {
    INJ_V,
    INJ_PSUM,
    INJ_SHADOW,
    INJ_ACTIVE,
    INJ_SKEW,
    INJ_SUM
  } inj_kind_e;

  inj_kind_e inj_kind;
  int inj_array;
  int inj_row;
  int inj_col;
  int inj_bit;
  int inj_offset;
  int inj_at;
  bit inj_armed;
  bit inj_hit;
  longint inj_old;
  longint inj_new;
  event inj_ev;

  // Flips reach every PE of arrays 0, 5, 10 and 15. The arrays are copies of
  // one module, and each reachable register adds generated code.
  localparam int INJ_STRIDE = 5;
  localparam int INJ_ARRAYS = 4;

  for (genvar gk = 0; gk < INJ_ARRAYS; gk++) begin : g_inj_array
    localparam int ARRAY = gk * INJ_STRIDE;
    for (genvar gi = 0; gi < SK_NROW; gi++) begin : g_inj_row
      for (genvar gj = 0; gj < SK_NLANE; gj++) begin : g_inj_col
        always @(inj_ev) begin
          if (inj_array == ARRAY && inj_row == gi && inj_col == gj) begin
            inj_hit = 1'b1;
            case (inj_kind)
              INJ_V: begin
                inj_old = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.v_reg);
                dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.v_reg[inj_bit] =
                    ~dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.v_reg[inj_bit];
                inj_new = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.v_reg);
              end
              INJ_PSUM: begin
                inj_old = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.psum_reg);
                dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.psum_reg[inj_bit] =
                    ~dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.psum_reg[inj_bit];
                inj_new = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.psum_reg);
              end
              INJ_SHADOW: begin
                inj_old = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_shadow_reg);
                dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_shadow_reg[inj_bit] =
                    ~dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_shadow_reg[inj_bit];
                inj_new = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_shadow_reg);
              end
              default: begin
                inj_old = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_active_reg);
                dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_active_reg[inj_bit] =
                    ~dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_active_reg[inj_bit];
                inj_new = longint'(dut.g_array[ARRAY].u_array.g_row[gi].g_col[gj].u_pe.w_active_reg);
              end
            endcase
          end
        end
      end
    end

    // Swap tags: the row skew of rows 1 to 7 and the checksum column's chain
    always @(inj_ev) begin
      if (inj_array == ARRAY && inj_kind == INJ_SUM) begin
        inj_hit = 1'b1;
        inj_old = longint'(dut.g_array[ARRAY].u_array.sum_swap_reg[inj_bit]);
        dut.g_array[ARRAY].u_array.sum_swap_reg[inj_bit] =
            ~dut.g_array[ARRAY].u_array.sum_swap_reg[inj_bit];
        inj_new = longint'(dut.g_array[ARRAY].u_array.sum_swap_reg[inj_bit]);
      end
    end

    for (genvar gi = 1; gi < SK_NROW; gi++) begin : g_inj_skew
      always @(inj_ev) begin
        if (inj_array == ARRAY && inj_row == gi && inj_kind == INJ_SKEW) begin
          inj_hit = 1'b1;
          inj_old = longint'(dut.g_array[ARRAY].u_array.g_skew[gi].g_delay.swap_skew_reg[inj_bit]);
          dut.g_array[ARRAY].u_array.g_skew[gi].g_delay.swap_skew_reg[inj_bit] =
              ~dut.g_array[ARRAY].u_array.g_skew[gi].g_delay.swap_skew_reg[inj_bit];
          inj_new = longint'(dut.g_array[ARRAY].u_array.g_skew[gi].g_delay.swap_skew_reg[inj_bit]);
        end
      end
    end
  end

  // ===========================================================================
  // Cycle loop: monitor, drive, inject
  // ===========================================================================
  // Everything on the testbench side happens at the falling edge. A value
  // driven there is taken by the next rising edge, and a register flipped
  // there is flipped for the rest of its cycle. The reset is driven from the
  // same process, so a stream queued while it is released starts in the
  // first cycle out of reset.
  typedef struct {
    int cycle;
    int src;
    int kind;
    int slot;
    int pass;
    logic [31:0] syndrome;
  } err_t;

  int cycle;
  int items_sent = 0;
  int writes_seen = 0;
  int stray_done = 0;
  err_t errs[$];

  function automatic void check_pass(pass_c ps);
    int bad = 0;
    for (int k = 0; k < acc_mem.size() / 2; k++) begin
      int addr = k / SK_NARR;
      int p = k % SK_NARR;
      int slot = addr / SK_NKB_MAX;
      int kb = addr % SK_NKB_MAX;
      int index = mem_index(ps.half, addr, p);
      logic [SK_ACCB_DW-1:0] got = acc_mem[index];
      logic [SK_ACCB_DW-1:0] want = exp_mem[index];
      if ((slot < ps.ntiles) && (kb < ps.nkb)) begin
        for (int l = 0; l < SK_NLANE; l++) want[l*SK_ACC_W+:SK_ACC_W] = ps.lane(p, slot, kb, l);
        want[CNT_LSB+:SK_CNT_W] = SK_CNT_W'(ps.ncb);
      end
      if (!ps.faulty && got !== want) begin
        bad++;
        if (bad <= 4) begin
          $display("  pass %0d half %0d word %0d array %0d: got %h want %h", ps.id, ps.half, addr,
                   p, got, want);
        end
      end
      exp_mem[index] = ps.faulty ? got : want;
    end
    if (!ps.faulty) begin
      result(bad == 0, $sformatf(
             "pass %0d (cb %0d, kb %0d, tiles %0d): %0d words differ",
             ps.id,
             ps.ncb,
             ps.nkb,
             ps.ntiles,
             bad
             ));
    end
  endfunction

  function automatic void monitor();
    if (cl_err_valid) begin
      errs.push_back('{cycle: cycle, src: int'(cl_err_src), kind: int'(cl_err_kind),
                     slot: int'(cl_err_slot), pass: int'(cl_err_pass), syndrome: cl_err_syndrome
                     });
    end
    if (acc_wr_en) writes_seen++;
    if (cl_pass_done) begin
      if (inflight.size() == 0) begin
        stray_done++;
      end else begin
        check_pass_q.push_back(inflight.pop_front());
        check_due_q.push_back(cycle + SK_SPAD_WR_LAT + 1);
      end
    end
    while (check_due_q.size() > 0 && check_due_q[0] <= cycle) begin
      void'(check_due_q.pop_front());
      check_pass(check_pass_q.pop_front());
    end
  endfunction

  function automatic void drive(cycle_t c);
    logic [BUS_W-1:0] noise = garbage();
    wrow_valid = c.w_valid;
    wrow_idx = ROW_W'($urandom);
    wrow_u = noise[SK_NARR*SK_NCOL*SK_U_W-1:0];
    wrow_uc = noise[BUS_W-1-:SK_NARR*SK_UC_W];
    if (c.w_valid) begin
      pass_c ps = passes[c.w_pass];
      wrow_idx = ROW_W'(c.w_row);
      for (int p = 0; p < SK_NARR; p++) begin
        for (int j = 0; j < SK_NCOL; j++) begin
          wrow_u[(p*SK_NCOL+j)*SK_U_W+:SK_U_W] =
              SK_U_W'(ps.u[ps.uidx(c.w_kb, c.w_cb, p, c.w_row, j)]);
        end
        wrow_uc[p*SK_UC_W+:SK_UC_W] = SK_UC_W'(ps.uc(c.w_kb, c.w_cb, p, c.w_row));
      end
    end

    cl_in_valid = c.i_valid;
    noise = garbage();
    cl_in_v = noise[SK_NARR*SK_VB_DW-1:0];
    cl_in_slot = SK_SLOT_W'($urandom);
    cl_in_kb = KB_W'($urandom);
    cl_in_first = 1'($urandom);
    cl_in_swap = 1'($urandom);
    cl_in_last = 1'($urandom);
    cl_in_acc_half = 1'($urandom);
    cl_in_pass = SK_PASS_W'($urandom);
    if (c.i_valid) begin
      pass_c ps = passes[c.i_pass];
      for (int p = 0; p < SK_NARR; p++) begin
        for (int i = 0; i < SK_NROW; i++) begin
          logic [SK_V_W-1:0] value = SK_V_W'(ps.v[ps.vidx(c.i_cb, c.i_slot, p, i)]);
          cl_in_v[p*SK_VB_DW+i*SK_VE_W+:SK_VE_W] = {^value, value};
        end
      end
      cl_in_slot = SK_SLOT_W'(c.i_slot);
      cl_in_kb = KB_W'(c.i_kb);
      cl_in_first = c.first;
      cl_in_swap = c.swap;
      cl_in_last = c.last;
      cl_in_acc_half = ps.half;
      cl_in_pass = SK_PASS_W'(ps.id);
      items_sent++;
    end
    if (c.target) begin
      inj_at = cycle + inj_offset;
      inj_armed = 1'b1;
    end
  endfunction

  bit hold_reset = 1'b1;
  bit monitor_on = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (monitor_on) monitor();
      rst = hold_reset;
      drive(sched.size() > 0 ? sched.pop_front() : idle_cycle());
      if (inj_armed && cycle == inj_at) begin
        inj_armed = 1'b0;
        ->inj_ev;
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Runs until every scheduled item is written and checked, then lets the
  // error pipeline drain
  task automatic run_idle(string what);
    int limit = cycle + sched.size() + 400;
    while ((sched.size() > 0 || inflight.size() > 0 || check_pass_q.size() > 0) && cycle < limit) begin
      wait_cycles(1);
    end
    wait_cycles(40);
    result(sched.size() == 0 && inflight.size() == 0 && check_pass_q.size() == 0, $sformatf(
           "%s: every pass ends with cl_pass_done", what));
    result(writes_seen == items_sent && stray_done == 0, $sformatf(
           "%s: %0d items, %0d writes, %0d stray cl_pass_done",
           what,
           items_sent,
           writes_seen,
           stray_done
           ));
  endtask

  function automatic void sync_memory();
    exp_mem = acc_mem;
  endfunction

  // ===========================================================================
  // Clean traffic
  // ===========================================================================
  function automatic int pick_nkb();
    case ($urandom_range(
        0, 3
    ))
      0: return 1;
      1: return SK_NKB_MAX;
      default: return $urandom_range(1, SK_NKB_MAX);
    endcase
  endfunction

  task automatic clean_streams(int streams, string what);
    for (int s = 0; s < streams; s++) begin
      pass_c stream[$];
      int npass = $urandom_range(1, 3);
      int pause_pct = (s % 3 == 0) ? 0 : ((s % 3 == 1) ? 10 : 40);
      for (int k = 0; k < npass; k++) begin
        stream.push_back(new_pass(
                         $urandom_range(1, 6), pick_nkb(), $urandom_range(1, SK_SLOTS), 1'b0));
      end
      add_stream(stream, pause_pct);
      wait_cycles($urandom_range(0, 12));
    end
    errs.delete();
    run_idle(what);
    result(errs.size() == 0, $sformatf(
           "%s: no fault reports on clean data (%0d seen)", what, errs.size()));
  endtask

  task automatic single_pass(int ncb, int nkb, int ntiles, bit extreme, int pause_pct, string what);
    pass_c stream[$];
    stream.push_back(new_pass(ncb, nkb, ntiles, extreme));
    errs.delete();
    add_stream(stream, pause_pct);
    run_idle(what);
    result(errs.size() == 0, $sformatf("%s: no fault reports on clean data", what));
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  task automatic reset_mid_traffic();
    pass_c stream[$];
    for (int k = 0; k < 2; k++) stream.push_back(new_pass(4, SK_NKB_MAX, SK_SLOTS, 1'b0));
    add_stream(stream, 10);
    wait_cycles($urandom_range(20, 300));

    // Abandon the stream with items still arriving at the reset edge. Passes
    // that end before that edge are checked.
    hold_reset = 1'b1;
    wait_cycles(2);
    sched.delete();
    wait_cycles(6);
    inflight.delete();
    sync_memory();
    items_sent  = 0;
    writes_seen = 0;
    errs.delete();

    // New stream from the first cycle out of reset
    stream.delete();
    stream.push_back(new_pass(3, 2, 5, 1'b0));
    add_stream(stream, 0);
    hold_reset = 1'b0;
    run_idle("reset in mid-traffic");
    result(errs.size() == 0, "reset in mid-traffic: no fault reports");
  endtask

  // ===========================================================================
  // Fault cases
  // ===========================================================================
  function automatic logic [31:0] sext_delta(longint old_value, longint new_value, int width);
    longint old_signed = (old_value << (64 - width)) >>> (64 - width);
    longint new_signed = (new_value << (64 - width)) >>> (64 - width);
    longint delta = new_signed - old_signed;
    return delta[31:0];
  endfunction

  // Prints the reports of a failed case
  function automatic void fault_result(bit ok, string what);
    if (!ok) begin
      foreach (errs[e]) begin
        $display("  report cycle %0d src %0d kind %0d slot %0d syndrome %h", errs[e].cycle,
                 errs[e].src, errs[e].kind, errs[e].slot, errs[e].syndrome);
      end
    end
    result(ok, what);
  endfunction

  task automatic fault_case(inj_kind_e kind, int p, int i, int j, int bit_index);
    pass_c stream[$];
    pass_c ps;
    int kb;
    int cb;
    int slot;
    int first_slot;
    int vpar_count;
    bit ok;
    string what;
    logic [31:0] want_syndrome;
    bit data_kept = (kind == INJ_V) && (bit_index == SK_V_W);

    ps = new_pass(
        $urandom_range(
            1, 3
        ),
        ($urandom_range(
            0, 1
        ) == 1) ? SK_NKB_MAX : 1,
        $urandom_range(
            1, SK_SLOTS
        ),
        1'b0
    );
    ps.faulty = !data_kept;
    kb = $urandom_range(0, ps.nkb - 1);
    cb = $urandom_range(0, ps.ncb - 1);
    slot = (kind == INJ_SHADOW || kind == INJ_ACTIVE) ? 0 : $urandom_range(0, ps.ntiles - 1);

    // Cycles from issue to the cycle the register holds the item: V reaches
    // PE (i, j) after i + j cycles, the sum leaves two cycles later, and a
    // shadow weight is taken on the edge that brings in the first slot.
    case (kind)
      INJ_V: inj_offset = i + j + 1;
      INJ_PSUM: inj_offset = i + j + 3;
      INJ_SHADOW: inj_offset = i + j;
      default: inj_offset = i + j + 1;
    endcase
    inj_kind  = kind;
    inj_array = p;
    inj_row   = i;
    inj_col   = j;
    inj_bit   = bit_index;
    inj_hit   = 1'b0;

    stream.push_back(ps);
    errs.delete();
    add_stream(stream, ($urandom_range(0, 1) == 1) ? 20 : 0);
    void'(mark_target(ps.id, kb, cb, slot));
    what = $sformatf(
        "%s flip, array %0d PE (%0d, %0d) bit %0d, block (kb %0d, cb %0d) slot %0d",
        kind.name(),
        p,
        i,
        j,
        bit_index,
        kb,
        cb,
        slot
    );
    run_idle(what);

    ok = inj_hit;
    if (!inj_hit) $display("  flip was not applied");
    foreach (errs[e]) begin
      if (errs[e].src != p) ok = 1'b0;
      if (errs[e].pass != (ps.id % (1 << SK_PASS_W))) begin
        ok = 1'b0;
        $display("  report tagged pass %0d, expected %0d", errs[e].pass, ps.id % (1 << SK_PASS_W));
      end
    end

    case (kind)
      INJ_V: begin
        // V parity must report the item; a flip in column 0 keeps the lane
        // relation, so nothing else may be reported
        vpar_count = 0;
        foreach (errs[e]) begin
          if (errs[e].kind == int'(SK_KIND_VPAR)) begin
            vpar_count++;
            if (errs[e].slot != slot || errs[e].syndrome != (32'd1 << i)) ok = 1'b0;
          end else if (errs[e].kind != int'(SK_KIND_LANE) || j == 0 || bit_index == SK_V_W) begin
            ok = 1'b0;
          end
        end
        if (vpar_count != 1) ok = 1'b0;
      end
      INJ_PSUM: begin
        want_syndrome = sext_delta(inj_old, inj_new, SK_ACC_W);
        if (j < SK_NCOL) want_syndrome = -want_syndrome;
        if (errs.size() == 0) ok = 1'b0;
        foreach (errs[e]) begin
          if (errs[e].kind != int'(SK_KIND_LANE)) ok = 1'b0;
        end
        if (errs.size() > 0 && (errs[0].slot != slot || errs[0].syndrome != want_syndrome)) begin
          ok = 1'b0;
        end
      end
      default: begin
        // The wrong weight meets every slot of the block; the first slot
        // with a nonzero V on that row is the first to break the relation
        first_slot = -1;
        for (int s = ps.ntiles - 1; s >= 0; s--) begin
          if (ps.v[ps.vidx(cb, s, p, i)] != 0) first_slot = s;
        end
        foreach (errs[e]) begin
          if (errs[e].kind != int'(SK_KIND_LANE)) ok = 1'b0;
        end
        if (first_slot < 0) begin
          if (errs.size() != 0) ok = 1'b0;
        end else begin
          want_syndrome = sext_delta(inj_old, inj_new, (j < SK_NCOL) ? SK_U_W : SK_UC_W) *
              32'(ps.v[ps.vidx(cb, first_slot, p, i)]);
          if (j < SK_NCOL) want_syndrome = -want_syndrome;
          if (errs.size() == 0) ok = 1'b0;
          else if (errs[0].slot != first_slot || errs[0].syndrome != want_syndrome) ok = 1'b0;
        end
      end
    endcase

    fault_result(ok, what);
  endtask

  // ===========================================================================
  // Swap tag cases
  // ===========================================================================
  // A flip in the row skew moves the swap of the row's data columns, and one
  // in the checksum chain that of the checksum column of every row tapped
  // after the flipped stage. A flip at the tag of slot 0 clears the swap,
  // and those columns keep the block before. A flip at a later slot makes a
  // swap, and from that slot on those columns take the block after, whose
  // row is already in the shadow. The issue runs without pauses, so the
  // shadow load order is known.
  task automatic swap_case(inj_kind_e kind, int p, int i, int stage, bit made);
    pass_c stream[$];
    pass_c ps;
    int nblocks;
    int n;
    int other;
    int kb;
    int cb;
    int other_kb;
    int other_cb;
    int slot;
    int first_slot;
    bit ok;
    bit rows[SK_NROW];
    string what;
    logic [31:0] want_syndrome;

    cb = $urandom_range(2, 3);
    kb = ($urandom_range(0, 1) == 1) ? SK_NKB_MAX : 1;
    slot = $urandom_range(2, SK_SLOTS);
    ps = new_pass(cb, kb, slot, 1'b0);
    ps.faulty = 1'b1;
    nblocks = ps.ncb * ps.nkb;
    n = made ? $urandom_range(0, nblocks - 2) : $urandom_range(1, nblocks - 1);
    other = made ? n + 1 : n - 1;
    kb = n % ps.nkb;
    cb = n / ps.nkb;
    other_kb = other % ps.nkb;
    other_cb = other / ps.nkb;
    slot = made ? $urandom_range(1, ps.ntiles - 1) : 0;

    // The register holds the item's tag after stage + 1 edges in the row
    // skew and after stage edges in the checksum chain, whose stages count
    // from 1. The checksum PE of row r is tapped at stage r + 8.
    inj_offset = (kind == INJ_SKEW) ? stage + 1 : stage;
    foreach (rows[r]) rows[r] = (kind == INJ_SKEW) ? (r == i) : (r + SK_NCOL >= stage);
    inj_kind  = kind;
    inj_array = p;
    inj_row   = i;
    inj_col   = -1;
    inj_bit   = stage;
    inj_hit   = 1'b0;

    stream.push_back(ps);
    errs.delete();
    add_stream(stream, 0);
    void'(mark_target(ps.id, kb, cb, slot));
    what = $sformatf(
        "%s %s, array %0d row %0d stage %0d, block %0d of %0d slot %0d",
        kind.name(),
        made ? "made" : "cleared",
        p,
        i,
        stage,
        n,
        nblocks,
        slot
    );
    run_idle(what);

    ok = inj_hit && (inj_old == (made ? 0 : 1));
    if (!ok) $display("  flip not applied (hit %0b, old tag %0d)", inj_hit, inj_old);

    // Checksum lane minus the data lanes, for each slot from the flip on
    first_slot = -1;
    want_syndrome = 32'd0;
    for (int s = ps.ntiles - 1; s >= slot; s--) begin
      logic [31:0] syndrome = 32'd0;
      for (int r = 0; r < SK_NROW; r++) begin
        if (rows[r]) begin
          int delta = ps.uc(kb, cb, p, r) - ps.uc(other_kb, other_cb, p, r);
          if (kind == INJ_SUM) delta = -delta;
          syndrome += 32'(ps.v[ps.vidx(cb, s, p, r)]) * 32'(delta);
        end
      end
      if (syndrome != 32'd0) begin
        first_slot = s;
        want_syndrome = syndrome;
      end
    end

    foreach (errs[e]) begin
      if (errs[e].src != p || errs[e].kind != int'(SK_KIND_LANE) ||
          errs[e].pass != (ps.id % (1 << SK_PASS_W))) begin
        ok = 1'b0;
      end
    end
    if (first_slot < 0) begin
      if (errs.size() != 0) ok = 1'b0;
    end else if (errs.size() == 0) begin
      ok = 1'b0;
      $display("  no report, expected slot %0d syndrome %h", first_slot, want_syndrome);
    end else if (errs[0].slot != first_slot || errs[0].syndrome != want_syndrome) begin
      ok = 1'b0;
      $display("  expected slot %0d syndrome %h", first_slot, want_syndrome);
    end

    fault_result(ok, what);
  endtask

  // ===========================================================================
  // Test plan
  // ===========================================================================
  // Each case runs through one call site, which keeps the generated model
  // small.
  typedef enum int {
    CASE_PASS,
    CASE_STREAMS,
    CASE_RESET,
    CASE_FAULT,
    CASE_SWAP
  } case_kind_e;

  typedef struct {
    case_kind_e kind;
    int ncb;
    int nkb;
    int ntiles;
    bit extreme;
    int pause_pct;
    inj_kind_e inj;
    int array;
    int row;
    int col;
    int bit_index;
    bit made;
    string what;
  } case_t;

  case_t plan[$];

  function automatic void plan_pass(int ncb, int nkb, int ntiles, bit extreme, int pause_pct,
                                    string what);
    case_t c;
    c.kind = CASE_PASS;
    c.ncb = ncb;
    c.nkb = nkb;
    c.ntiles = ntiles;
    c.extreme = extreme;
    c.pause_pct = pause_pct;
    c.what = what;
    plan.push_back(c);
  endfunction

  function automatic void plan_other(case_kind_e kind, int count, string what);
    case_t c;
    c.kind = kind;
    c.ncb  = count;
    c.what = what;
    plan.push_back(c);
  endfunction

  function automatic void plan_fault(inj_kind_e inj, int col, int bit_index);
    case_t c;
    c.kind = CASE_FAULT;
    c.inj = inj;
    c.array = INJ_STRIDE * $urandom_range(0, INJ_ARRAYS - 1);
    c.row = $urandom_range(0, SK_NROW - 1);
    c.col = col;
    c.bit_index = bit_index;
    plan.push_back(c);
  endfunction

  // Row 1 to 7 and a skew stage below it, or a checksum chain stage 1 to 15
  function automatic void plan_swap(inj_kind_e inj, bit made);
    case_t c;
    c.kind = CASE_SWAP;
    c.inj = inj;
    c.array = INJ_STRIDE * $urandom_range(0, INJ_ARRAYS - 1);
    c.row = $urandom_range(1, SK_NROW - 1);
    c.bit_index = (inj == INJ_SKEW) ? $urandom_range(0, c.row - 1) :
        $urandom_range(1, SK_NROW + SK_NCOL - 1);
    c.made = made;
    plan.push_back(c);
  endfunction

  function automatic void build_plan();
    plan_pass(1, 1, SK_SLOTS, 1'b0, 0, "one block");
    plan_pass(2, 1, SK_SLOTS, 1'b0, 0, "same word every 8 cycles");
    plan_pass(3, SK_NKB_MAX, 3, 1'b0, 0, "full k-group, 3 tiles");
    plan_other(CASE_STREAMS, 30, "random streams");
    plan_pass(SK_CB_MAX, 1, SK_SLOTS, 1'b0, 0, "256 cbs");
    plan_pass(SK_CB_MAX, 1, SK_SLOTS, 1'b1, 0, "256 cbs at full scale, checksum lane wraps");
    plan_pass(8, SK_NKB_MAX, SK_SLOTS, 1'b0, 30, "8 cbs by 8 kbs with pauses");
    plan_other(CASE_RESET, 0, "reset in mid-traffic");

    // V register, column 0 included, and its parity bit
    for (int k = 0; k < 8; k++) plan_fault(INJ_V, 0, $urandom_range(0, SK_V_W - 1));
    plan_fault(INJ_V, 0, SK_V_W);
    for (int k = 0; k < 6; k++) begin
      plan_fault(INJ_V, $urandom_range(1, SK_NCOL), $urandom_range(0, SK_V_W));
    end

    // Partial sums, data and checksum columns
    for (int k = 0; k < 6; k++) begin
      plan_fault(INJ_PSUM, $urandom_range(0, SK_NCOL - 1), $urandom_range(0, SK_ACC_W - 1));
    end
    for (int k = 0; k < 4; k++) plan_fault(INJ_PSUM, SK_NCOL, $urandom_range(0, SK_ACC_W - 1));

    // Shadow weights, data and checksum columns
    for (int k = 0; k < 6; k++) begin
      plan_fault(INJ_SHADOW, $urandom_range(0, SK_NCOL - 1), $urandom_range(0, SK_U_W - 1));
    end
    for (int k = 0; k < 4; k++) plan_fault(INJ_SHADOW, SK_NCOL, $urandom_range(0, SK_UC_W - 1));

    // Active checksum weight
    for (int k = 0; k < 3; k++) plan_fault(INJ_ACTIVE, SK_NCOL, $urandom_range(0, SK_UC_W - 1));

    // Swap tags in the row skew and in the checksum column's chain
    for (int k = 0; k < 8; k++) plan_swap((k < 4) ? INJ_SKEW : INJ_SUM, k[0]);

    plan_other(CASE_STREAMS, 10, "random streams after faults");
  endfunction

  task automatic run_case(case_t c);
    case (c.kind)
      CASE_PASS: single_pass(c.ncb, c.nkb, c.ntiles, c.extreme, c.pause_pct, c.what);
      CASE_STREAMS: clean_streams(c.ncb, c.what);
      CASE_RESET: reset_mid_traffic();
      CASE_SWAP: swap_case(c.inj, c.array, c.row, c.bit_index, c.made);
      default: fault_case(c.inj, c.array, c.row, c.col, c.bit_index);
    endcase
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    automatic int seed = 1;
    cycle = 0;
    inj_armed = 1'b0;
    inj_at = -1;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    build_plan();
    acc_mem = new[2 * WORDS * SK_NARR];

    // Outputs are random until the first reset edge, so the memory is
    // filled and copied only once reset has taken effect.
    wait_cycles(5);
    foreach (acc_mem[k]) begin
      automatic logic [BUS_W-1:0] noise = garbage();
      acc_mem[k] = noise[SK_ACCB_DW-1:0];
    end
    sync_memory();
    monitor_on = 1'b1;
    hold_reset = 1'b0;

    foreach (plan[k]) run_case(plan[k]);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "cluster unit test failed");
    $finish;
  end

endmodule
