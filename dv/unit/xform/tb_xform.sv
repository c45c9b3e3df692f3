// ---------------------------------------------------------------------------
// tb_xform.sv : transform unit testbench
// ---------------------------------------------------------------------------
module tb_xform;

  `include "sk_defs.vh"

  localparam int BANK_WORDS = 1 << SK_ACT_AW;
  localparam int VB_WORDS = 1 << SK_VB_AW;
  localparam int CMD_TIMEOUT = 400;
  localparam int N_LAYERS = 60;
  localparam int CMDS_PER_LAYER = 6;
  localparam int N_RESETS = 8;
  localparam int N_FAULTS = 160;

  // Region shapes: tiles wide, tiles high, bank columns, largest CB
  localparam int SHAPES = 5;
  localparam int SHAPE_TW[SHAPES] = '{8, 8, 4, 4, 2};
  localparam int SHAPE_TH[SHAPES] = '{8, 4, 4, 2, 2};
  localparam int SHAPE_COLS[SHAPES] = '{5, 5, 3, 3, 2};
  localparam int SHAPE_CB[SHAPES] = '{40, 68, 113, 170, 256};

  // Fault targets
  typedef enum int {
    F_WINDOW,
    F_ROWS,
    F_VALUE,
    F_PARITY,
    F_PATCH_QUAD,
    F_PATCH_SUM,
    F_SIGN,
    F_MASK,
    F_COUNT
  } fault_t;

  // =========================================================================
  // Clock, reset and DUT
  // =========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  logic cfg_pad;
  logic [SK_DIM_W-1:0] cfg_h;
  logic [SK_DIM_W-1:0] cfg_w;
  logic [SK_CB_W-1:0] cfg_cb;
  logic [2:0] cfg_bank_cols;

  logic vf_valid = 1'b0;
  wire vf_ready;
  logic vf_act_half;
  logic vf_v_half;
  logic [3:0] vf_ntiles;
  logic [SK_TILE_W-1:0] vf_reg_ty0;
  logic [SK_TILE_W-1:0] vf_reg_tx0;
  logic [SK_SLOTS*SK_TILE_W-1:0] vf_tile_y;
  logic [SK_SLOTS*SK_TILE_W-1:0] vf_tile_x;
  logic [SK_CB_W-1:0] vf_cb0;
  logic [3:0] vf_ncb;
  wire vf_done;
  wire vf_near;

  wire [SK_ACT_BANKS-1:0] act_rd_en;
  wire act_rd_half;
  wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_rd_addr;
  logic [SK_ACT_BANKS*SK_ACT_DW-1:0] act_rd_data;

  wire vb_wr_en;
  wire [SK_SLOT_W-1:0] act_rd_slot;
  wire act_rd_tag;
  wire xf_err_tag;
  wire vb_wr_half;
  wire [SK_VB_AW-1:0] vb_wr_addr;
  wire [SK_NARR*SK_VB_DW-1:0] vb_wr_data;

  logic wx_valid = 1'b0;
  logic [2:0] wx_row;
  logic [SK_WT_DW-1:0] wt_rd_data;

  // The scratchpad returns codewords, which the transform decodes
  wire [SK_ACT_BANKS*SK_ACT_CW-1:0] act_rd_code;
  wire [SK_WT_CW-1:0] wt_rd_code;

  for (genvar k = 0; k < SK_ACT_BANKS; k++) begin : g_act_enc
    wire [SK_ACT_CW-SK_ACT_DW-1:0] check;
    sk_secded_enc #(
        .DW(SK_ACT_DW)
    ) u_enc (
        .data (act_rd_data[k*SK_ACT_DW+:SK_ACT_DW]),
        .check(check)
    );
    assign act_rd_code[k*SK_ACT_CW+:SK_ACT_CW] = {check, act_rd_data[k*SK_ACT_DW+:SK_ACT_DW]};
  end

  for (genvar k = 0; k < SK_WT_DW / SK_WT_LANE_DW; k++) begin : g_wt_enc
    wire [SK_WT_LANE_CW-SK_WT_LANE_DW-1:0] check;
    sk_secded_enc #(
        .DW(SK_WT_LANE_DW)
    ) u_enc (
        .data (wt_rd_data[k*SK_WT_LANE_DW+:SK_WT_LANE_DW]),
        .check(check)
    );
    assign wt_rd_code[k*SK_WT_LANE_CW+:SK_WT_LANE_CW] = {
      check, wt_rd_data[k*SK_WT_LANE_DW+:SK_WT_LANE_DW]
    };
  end
  wire wrow_valid;
  wire [2:0] wrow_idx;
  wire [SK_NARR*SK_NCOL*SK_U_W-1:0] wrow_u;
  wire [SK_NARR*SK_UC_W-1:0] wrow_uc;

  wire xf_err_valid;
  wire [SK_SRC_W-1:0] xf_err_src;
  wire [SK_KIND_W-1:0] xf_err_kind;
  wire [SK_SLOT_W-1:0] xf_err_slot;
  wire [31:0] xf_err_syndrome;

  sk_xform dut (
      .clk            (clk),
      .rst            (rst),
      .cfg_pad        (cfg_pad),
      .cfg_h          (cfg_h),
      .cfg_w          (cfg_w),
      .cfg_cb         (cfg_cb),
      .cfg_bank_cols  (cfg_bank_cols),
      .vf_valid       (vf_valid),
      .vf_ready       (vf_ready),
      .vf_act_half    (vf_act_half),
      .vf_v_half      (vf_v_half),
      .vf_ntiles      (vf_ntiles),
      .vf_reg_ty0     (vf_reg_ty0),
      .vf_reg_tx0     (vf_reg_tx0),
      .vf_tile_y      (vf_tile_y),
      .vf_tile_x      (vf_tile_x),
      .vf_cb0         (vf_cb0),
      .vf_ncb         (vf_ncb),
      .vf_done        (vf_done),
      .vf_near        (vf_near),
      .act_rd_en      (act_rd_en),
      .act_rd_half    (act_rd_half),
      .act_rd_addr    (act_rd_addr),
      .act_rd_data    (act_rd_code),
      .act_rd_slot    (act_rd_slot),
      .act_rd_tag     (act_rd_tag),
      .vb_wr_en       (vb_wr_en),
      .vb_wr_half     (vb_wr_half),
      .vb_wr_addr     (vb_wr_addr),
      .vb_wr_data     (vb_wr_data),
      .wx_valid       (wx_valid),
      .wx_row         (wx_row),
      .wt_rd_data     (wt_rd_code),
      .wrow_valid     (wrow_valid),
      .wrow_idx       (wrow_idx),
      .wrow_u         (wrow_u),
      .wrow_uc        (wrow_uc),
      .xf_err_valid   (xf_err_valid),
      .xf_err_src     (xf_err_src),
      .xf_err_kind    (xf_err_kind),
      .xf_err_slot    (xf_err_slot),
      .xf_err_tag     (xf_err_tag),
      .xf_err_syndrome(xf_err_syndrome)
  );

  // =========================================================================
  // Results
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
  // Activation banks, two-cycle read
  // =========================================================================
  logic [SK_ACT_DW-1:0] bank_mem[2][SK_ACT_BANKS][BANK_WORDS];
  logic [SK_ACT_BANKS-1:0] rd_en_q;
  logic rd_half_q;
  logic [SK_ACT_BANKS*SK_ACT_AW-1:0] rd_addr_q;
  longint reads;

  // A bank that is not enabled returns noise, so padding must be masked
  always @(posedge clk) begin
    rd_en_q   <= act_rd_en;
    rd_half_q <= act_rd_half;
    rd_addr_q <= act_rd_addr;
    for (int k = 0; k < SK_ACT_BANKS; k++) begin
      if (rd_en_q[k]) begin
        act_rd_data[k*SK_ACT_DW+:SK_ACT_DW] <=
            bank_mem[rd_half_q][k][rd_addr_q[k*SK_ACT_AW+:SK_ACT_AW]];
      end else begin
        act_rd_data[k*SK_ACT_DW+:SK_ACT_DW] <= {$urandom, $urandom};
      end
    end
  end

  task automatic fill_banks();
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < SK_ACT_BANKS; k++) begin
        for (int n = 0; n < BANK_WORDS; n++) begin
          bank_mem[h][k][n] = {$urandom, $urandom};
        end
      end
    end
  endtask

  // =========================================================================
  // Output monitors
  // =========================================================================
  logic [SK_NARR*SK_VB_DW-1:0] vbuf[2][VB_WORDS];
  int vbuf_writes[2][VB_WORDS];
  int err_slot[$];
  int err_syndrome[$];
  int done_count;
  int late_errors;
  longint cycle;
  longint accept_cycle;
  longint done_cycle;
  longint near_cycle;
  longint first_write_cycle;
  longint last_write_cycle;
  int writes_seen;
  bit accepted_q;

  // Read enables and returned-read slots of the last cycles, by cycle mod 8.
  // The V word of a window is written 3 cycles after its read data returns.
  bit read_hist[8];
  int slot_hist[8];
  bit tag_hist[8];

  always @(posedge clk) begin
    cycle++;
    accepted_q <= vf_valid & vf_ready & ~rst;
    if (!rst) begin
      if (vf_valid && vf_ready) accept_cycle = cycle;
      reads += longint'($countones(act_rd_en));
      read_hist[cycle%8] = |act_rd_en;
      slot_hist[cycle%8] = int'(act_rd_slot);
      tag_hist[cycle%8] = act_rd_tag;
      if (vb_wr_en && read_hist[(cycle-5)%8]) begin
        check(slot_hist[(cycle-3)%8] == int'(vb_wr_addr[SK_SLOT_W-1:0]), $sformatf(
              "act_rd_slot %0d with the read data of the window of slot %0d",
              slot_hist[(cycle-3)%8],
              vb_wr_addr[SK_SLOT_W-1:0]
              ));
        check(tag_hist[(cycle-3)%8] == vb_wr_half, $sformatf(
              "act_rd_tag %0d with the read data of a window written to V half %0d",
              tag_hist[(cycle-3)%8],
              vb_wr_half
              ));
      end
      if (vb_wr_en) begin
        vbuf[vb_wr_half][vb_wr_addr] = vb_wr_data;
        vbuf_writes[vb_wr_half][vb_wr_addr]++;
        if (writes_seen == 0) first_write_cycle = cycle;
        last_write_cycle = cycle;
        writes_seen++;
      end
      if (xf_err_valid) begin
        err_slot.push_back(int'(xf_err_slot));
        err_syndrome.push_back(int'($signed(xf_err_syndrome)));
        if (done_count != 0) late_errors++;
      end
      if (vf_done) begin
        done_count++;
        done_cycle = cycle;
      end
      if (vf_near) begin
        near_cycle = cycle;
      end
    end
  end

  task automatic clear_monitors();
    for (int h = 0; h < 2; h++) begin
      for (int n = 0; n < VB_WORDS; n++) vbuf_writes[h][n] = 0;
    end
    err_slot.delete();
    err_syndrome.delete();
    done_count = 0;
    late_errors = 0;
    writes_seen = 0;
    reads = 0;
  endtask

  // =========================================================================
  // Reference arithmetic
  // =========================================================================
  function automatic int bt(input int i, input int k);
    case (i)
      0: return (k == 0) ? 1 : (k == 2) ? -1 : 0;
      1: return (k == 1 || k == 2) ? 1 : 0;
      2: return (k == 1) ? -1 : (k == 2) ? 1 : 0;
      default: return (k == 1) ? 1 : (k == 3) ? -1 : 0;
    endcase
  endfunction

  function automatic int g2(input int i, input int k);
    case (i)
      0: return (k == 0) ? 2 : 0;
      1: return 1;
      2: return (k == 1) ? -1 : 1;
      default: return (k == 2) ? 2 : 0;
    endcase
  endfunction

  function automatic int sgn(input int k);
    return (k == 3) ? -1 : 1;
  endfunction

  // 2G g 2G^T of one 3x3 filter, position p = 4 i + j
  function automatic void wino_weight(input int g[3][3], output int u[16]);
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        int acc = 0;
        for (int r = 0; r < 3; r++) begin
          for (int s = 0; s < 3; s++) acc += g2(i, r) * g[r][s] * g2(j, s);
        end
        u[4*i+j] = acc;
      end
    end
  endfunction

  // =========================================================================
  // Layer and command
  // =========================================================================
  int lay_pad;
  int lay_h;
  int lay_w;
  int lay_cb;
  int lay_shape;
  int lay_ty;
  int lay_tx;

  typedef struct {
    int act_half;
    int v_half;
    int cb0;
    int ncb;
    int ntiles;
    int reg_ty0;
    int reg_tx0;
    int ty[SK_SLOTS];
    int tx[SK_SLOTS];
  } vcmd_t;

  int edge_top;
  int edge_bottom;
  int edge_left;
  int edge_right;
  int shape_seen  [SHAPES];

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  task automatic gen_layer();
    int cb_max;
    int allowed[$];
    lay_pad = rand_range(0, 1);
    case (rand_range(
        0, 3
    ))
      0: lay_cb = rand_range(1, 4);
      1: lay_cb = rand_range(5, 16);
      2: lay_cb = rand_range(17, 40);
      default: lay_cb = rand_range(41, SK_CB_MAX);
    endcase
    for (int s = 0; s < SHAPES; s++) begin
      if (lay_cb <= SHAPE_CB[s]) allowed.push_back(s);
    end
    lay_shape = allowed[rand_range(0, allowed.size()-1)];
    cb_max = rand_range(0, 3);
    if (cb_max == 0) begin
      lay_h = rand_range((lay_pad != 0) ? 1 : 3, 300);
      lay_w = rand_range((lay_pad != 0) ? 1 : 3, 300);
    end else begin
      lay_h = rand_range((lay_pad != 0) ? 1 : 3, 24);
      lay_w = rand_range((lay_pad != 0) ? 1 : 3, 24);
    end
    lay_ty = (((lay_pad != 0) ? lay_h : lay_h - 2) + 1) / 2;
    lay_tx = (((lay_pad != 0) ? lay_w : lay_w - 2) + 1) / 2;
    shape_seen[lay_shape]++;

    @(negedge clk);
    cfg_pad = lay_pad[0];
    cfg_h = SK_DIM_W'(lay_h);
    cfg_w = SK_DIM_W'(lay_w);
    cfg_cb = SK_CB_W'(lay_cb);
    cfg_bank_cols = 3'(SHAPE_COLS[lay_shape]);
  endtask

  function automatic int pick_region(input int count);
    case (rand_range(
        0, 4
    ))
      0, 1: return 0;
      2, 3: return count - 1;
      default: return rand_range(0, count - 1);
    endcase
  endfunction

  task automatic gen_cmd(output vcmd_t c);
    int tw = SHAPE_TW[lay_shape];
    int th = SHAPE_TH[lay_shape];
    int ry = pick_region((lay_ty + th - 1) / th);
    int rx = pick_region((lay_tx + tw - 1) / tw);
    int list_y[$];
    int list_x[$];
    int chunks;
    c.reg_ty0 = ry * th;
    c.reg_tx0 = rx * tw;
    for (int y = c.reg_ty0; y < c.reg_ty0 + th && y < lay_ty; y++) begin
      for (int x = c.reg_tx0; x < c.reg_tx0 + tw && x < lay_tx; x++) begin
        list_y.push_back(y);
        list_x.push_back(x);
      end
    end

    // Random order, corner tiles first half of the time
    for (int n = list_y.size() - 1; n > 0; n--) begin
      int m = rand_range(0, n);
      int t = list_y[n];
      list_y[n] = list_y[m];
      list_y[m] = t;
      t = list_x[n];
      list_x[n] = list_x[m];
      list_x[m] = t;
    end
    if (rand_range(0, 1) == 1) begin
      for (int n = 0; n < list_y.size(); n++) begin
        bit corner = (list_y[n] == c.reg_ty0 || list_y[n] == lay_ty - 1) &&
            (list_x[n] == c.reg_tx0 || list_x[n] == lay_tx - 1);
        if (corner) begin
          int t = list_y[n];
          list_y[n] = list_y[0];
          list_y[0] = t;
          t = list_x[n];
          list_x[n] = list_x[0];
          list_x[0] = t;
        end
      end
    end

    c.ntiles = (list_y.size() < SK_SLOTS) ? list_y.size() : SK_SLOTS;
    if (rand_range(0, 3) == 0) c.ntiles = rand_range(1, c.ntiles);
    for (int s = 0; s < SK_SLOTS; s++) begin
      c.ty[s] = (s < c.ntiles) ? list_y[s] : rand_range(0, 4095);
      c.tx[s] = (s < c.ntiles) ? list_x[s] : rand_range(0, 4095);
    end

    chunks = (lay_cb + SK_CHUNK_CB - 1) / SK_CHUNK_CB;
    c.cb0  = SK_CHUNK_CB * rand_range(0, chunks - 1);
    c.ncb  = (lay_cb - c.cb0 < SK_CHUNK_CB) ? lay_cb - c.cb0 : SK_CHUNK_CB;
    case (rand_range(
        0, 9
    ))
      0, 1: c.ncb = rand_range(1, c.ncb);
      2: begin
        c.cb0 = rand_range(0, lay_cb - 1);
        c.ncb = (lay_cb - c.cb0 < SK_CHUNK_CB) ? lay_cb - c.cb0 : SK_CHUNK_CB;
        c.ncb = rand_range(1, c.ncb);
      end
      default: ;
    endcase
    c.act_half = rand_range(0, 1);
    c.v_half   = rand_range(0, 1);
  endtask

  // Pixel (y, x), channel 8 cb + j, from the banks by the activation mapping
  function automatic int ref_pixel(input vcmd_t c, input int y, input int x, input int cb,
                                   input int j);
    int ly;
    int lx;
    int bank;
    int addr;
    logic [SK_ACT_DW-1:0] word;
    if (y < 0 || y >= lay_h || x < 0 || x >= lay_w) return 0;
    ly   = y - (2 * c.reg_ty0 - lay_pad);
    lx   = x - (2 * c.reg_tx0 - lay_pad);
    bank = 4 * (ly % 4) + ((lx + cb) % 4);
    addr = ((ly / 4) * SHAPE_COLS[lay_shape] + lx / 4) * lay_cb + cb;
    if (addr >= BANK_WORDS || ly < 0 || lx < 0) begin
      $display("FAIL: testbench region out of range (%0d, %0d)", ly, lx);
      n_fail++;
      return 0;
    end
    word = bank_mem[c.act_half][bank][addr];
    return int'($signed(word[j*SK_D_W+:SK_D_W]));
  endfunction

  function automatic void ref_patch(input vcmd_t c, input int cbl, input int slot, input int j,
                                    output int d[4][4]);
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) begin
        d[a][b] = ref_pixel(c, 2 * c.ty[slot] - lay_pad + a, 2 * c.tx[slot] - lay_pad + b,
                            c.cb0 + cbl, j);
      end
    end
  endfunction

  // B^T d B for every channel, packed as the V buffer word
  function automatic logic [SK_NARR*SK_VB_DW-1:0] ref_vword(input vcmd_t c, input int cbl,
                                                            input int slot);
    logic [SK_NARR*SK_VB_DW-1:0] word;
    for (int j = 0; j < SK_NROW; j++) begin
      int d[4][4];
      ref_patch(c, cbl, slot, j, d);
      for (int i = 0; i < 4; i++) begin
        for (int k = 0; k < 4; k++) begin
          int v = 0;
          logic [SK_V_W-1:0] v_bits;
          for (int a = 0; a < 4; a++) begin
            for (int b = 0; b < 4; b++) v += bt(i, a) * d[a][b] * bt(k, b);
          end
          if (v > 512 || v < -512) $display("FAIL: reference V out of range");
          v_bits = SK_V_W'(v);
          word[(4*i+k)*SK_VB_DW+j*SK_VE_W+:SK_VE_W] = {^v_bits, v_bits};
        end
      end
    end
    return word;
  endfunction

  function automatic int ref_patch_sum(input vcmd_t c, input int cbl, input int slot, input int j);
    int d[4][4];
    int sum = 0;
    ref_patch(c, cbl, slot, j, d);
    for (int a = 0; a < 4; a++) begin
      for (int b = 0; b < 4; b++) sum += sgn(a) * sgn(b) * d[a][b];
    end
    return sum;
  endfunction

  function automatic int word_v_sum(input logic [SK_NARR*SK_VB_DW-1:0] word, input int j);
    int sum = 0;
    for (int p = 0; p < SK_NARR; p++) begin
      sum += int'($signed(word[p*SK_VB_DW+j*SK_VE_W+:SK_V_W]));
    end
    return sum;
  endfunction

  // Reads expected for a command, and edge coverage
  function automatic int ref_reads(input vcmd_t c);
    int count = 0;
    for (int s = 0; s < c.ntiles; s++) begin
      int y0 = 2 * c.ty[s] - lay_pad;
      int x0 = 2 * c.tx[s] - lay_pad;
      int inside_rows = 0;
      int inside_cols = 0;
      for (int a = 0; a < 4; a++) begin
        if (y0 + a >= 0 && y0 + a < lay_h) inside_rows++;
        if (x0 + a >= 0 && x0 + a < lay_w) inside_cols++;
      end
      count += inside_rows * inside_cols;
      if (y0 < 0) edge_top++;
      if (y0 + 3 >= lay_h) edge_bottom++;
      if (x0 < 0) edge_left++;
      if (x0 + 3 >= lay_w) edge_right++;
    end
    return count * c.ncb;
  endfunction

  // =========================================================================
  // V fill driver
  // =========================================================================
  task automatic drive_cmd(input vcmd_t c);
    vf_valid    = 1'b1;
    vf_act_half = c.act_half[0];
    vf_v_half   = c.v_half[0];
    vf_ntiles   = 4'(c.ntiles);
    vf_reg_ty0  = SK_TILE_W'(c.reg_ty0);
    vf_reg_tx0  = SK_TILE_W'(c.reg_tx0);
    vf_cb0      = SK_CB_W'(c.cb0);
    vf_ncb      = 4'(c.ncb);
    for (int s = 0; s < SK_SLOTS; s++) begin
      vf_tile_y[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'(c.ty[s]);
      vf_tile_x[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'(c.tx[s]);
    end
  endtask

  // Fields are scrambled after the handshake, so the unit must hold its own copy
  task automatic scramble_cmd();
    vf_valid    = 1'b0;
    vf_act_half = 1'($urandom);
    vf_v_half   = 1'($urandom);
    vf_ntiles   = 4'($urandom);
    vf_reg_ty0  = SK_TILE_W'($urandom);
    vf_reg_tx0  = SK_TILE_W'($urandom);
    vf_cb0      = SK_CB_W'($urandom);
    vf_ncb      = 4'($urandom);
    for (int s = 0; s < SK_SLOTS; s++) begin
      vf_tile_y[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'($urandom);
      vf_tile_x[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'($urandom);
    end
  endtask

  // Present a command at the next negedge and wait for its handshake
  task automatic issue_cmd(input vcmd_t c, output bit ok);
    int wait_cycles = 0;
    @(negedge clk);
    drive_cmd(c);
    do begin
      @(negedge clk);
      wait_cycles++;
    end while (!accepted_q && wait_cycles < CMD_TIMEOUT);
    scramble_cmd();
    ok = accepted_q;
  endtask

  task automatic wait_done(output bit ok);
    int wait_cycles = 0;
    while (done_count == 0 && wait_cycles < CMD_TIMEOUT) begin
      @(negedge clk);
      wait_cycles++;
    end
    ok = (done_count == 1);
  endtask

  // Every addressed word written once with the reference value, nothing else
  task automatic check_vbuf(input vcmd_t c, input string tag, output int bad_words);
    bad_words = 0;
    for (int n = 0; n < VB_WORDS; n++) begin
      int cbl = n / SK_SLOTS;
      int slot = n % SK_SLOTS;
      if (cbl < c.ncb && slot < c.ntiles) begin
        logic [SK_NARR*SK_VB_DW-1:0] expect_word = ref_vword(c, cbl, slot);
        bit ok = (vbuf_writes[c.v_half][n] == 1) && (vbuf[c.v_half][n] == expect_word);
        if (!ok) bad_words++;
        if (tag != "") begin
          check(ok, $sformatf(
                "%s V word cb %0d slot %0d tile (%0d, %0d) writes %0d",
                tag,
                c.cb0 + cbl,
                slot,
                c.ty[slot],
                c.tx[slot],
                vbuf_writes[c.v_half][n]
                ));
        end
      end else if (vbuf_writes[c.v_half][n] != 0) begin
        bad_words++;
        check(0, $sformatf("stray V write at %0d", n));
      end
    end
    for (int n = 0; n < VB_WORDS; n++) begin
      if (vbuf_writes[1-c.v_half][n] != 0) begin
        bad_words++;
        check(0, $sformatf("V write to the other half at %0d", n));
      end
    end
  endtask

  int fill_latency;

  task automatic run_clean_cmd(input vcmd_t c);
    bit ok;
    int expect_reads;
    clear_monitors();
    expect_reads = ref_reads(c);
    issue_cmd(c, ok);
    check(ok, "command accepted");
    wait_done(ok);
    check(ok, "one vf_done");
    repeat (3) @(negedge clk);
    begin
      int bad;
      check_vbuf(c, "clean", bad);
    end
    check(reads == longint'(expect_reads), $sformatf(
          "bank reads %0d, expected %0d", reads, expect_reads));
    check(err_slot.size() == 0, $sformatf("sum check fired %0d times on clean data", err_slot.size()
          ));

    // One window per cycle, and vf_done after the last write
    check(last_write_cycle - first_write_cycle == longint'(c.ncb * c.ntiles - 1), $sformatf(
          "%0d V writes spread over %0d cycles",
          c.ncb * c.ntiles,
          last_write_cycle - first_write_cycle + 1
          ));
    check(done_cycle > last_write_cycle, "vf_done after the last V write");
    check(last_write_cycle - near_cycle == longint'(SK_VF_NEAR), $sformatf(
          "vf_near %0d cycles before the last V write, expected %0d",
          last_write_cycle - near_cycle,
          SK_VF_NEAR
          ));
    fill_latency = int'(done_cycle - accept_cycle) - c.ncb * c.ntiles;
  endtask

  // =========================================================================
  // Weight rows
  // =========================================================================
  bit wx_enable = 1'b0;
  bit wx_force = 1'b0;
  int rows_checked = 0;

  function automatic logic [SK_WT_DW-1:0] rand_row();
    logic [SK_WT_DW-1:0] row;
    int style = rand_range(0, 3);
    for (int n = 0; n < SK_WT_DW / SK_D_W; n++) begin
      int pick = rand_range(0, 9);
      logic [SK_D_W-1:0] value = SK_D_W'($urandom);
      if (style == 1 || (style == 0 && pick == 0)) value = 8'h80;
      if (style == 2 || (style == 0 && pick == 1)) value = 8'h7f;
      row[n*SK_D_W+:SK_D_W] = value;
    end
    return row;
  endfunction

  always @(negedge clk) begin
    if (wx_enable || wx_force) begin
      wx_valid <= wx_force || (rand_range(0, 3) != 0);
      wx_row <= 3'($urandom);
      wt_rd_data <= rand_row();
    end else begin
      wx_valid   <= 1'b0;
      wt_rd_data <= rand_row();
    end
  end

  typedef struct {
    bit valid;
    logic [2:0] row;
    logic [SK_WT_DW-1:0] data;
  } wx_rec_t;

  wx_rec_t wx_hist[SK_WX_LAT];

  function automatic void check_wrow(input wx_rec_t rec);
    int g[SK_NCOL][3][3];
    int gsum[3][3];
    int u[16];
    bit ok = (wrow_idx == rec.row);
    string detail = ok ? "" : ": wrong index";
    for (int r = 0; r < 3; r++) begin
      for (int s = 0; s < 3; s++) begin
        gsum[r][s] = 0;
        for (int co = 0; co < SK_NCOL; co++) begin
          g[co][r][s] = int'($signed(rec.data[(co*9+r*3+s)*SK_D_W+:SK_D_W]));
          gsum[r][s] += g[co][r][s];
        end
      end
    end
    for (int co = 0; co < SK_NCOL; co++) begin
      wino_weight(g[co], u);
      for (int p = 0; p < 16; p++) begin
        int got = int'($signed(wrow_u[(p*SK_NCOL+co)*SK_U_W+:SK_U_W]));
        if (got != u[p] && ok) begin
          detail = $sformatf(": U position %0d column %0d is %0d, expected %0d", p, co, got, u[p]);
          ok = 0;
        end
      end
    end
    wino_weight(gsum, u);
    for (int p = 0; p < 16; p++) begin
      int got = int'($signed(wrow_uc[p*SK_UC_W+:SK_UC_W]));
      if (got != u[p] && ok) begin
        detail = $sformatf(": checksum weight %0d is %0d, expected %0d", p, got, u[p]);
        ok = 0;
      end
    end
    check(ok, $sformatf("weight row %0d%s", rec.row, detail));
    rows_checked++;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      if (wx_hist[SK_WX_LAT-1].valid) begin
        if (wrow_valid) check_wrow(wx_hist[SK_WX_LAT-1]);
        else check(0, "weight row missing");
      end else if (wrow_valid) begin
        check(0, "unexpected weight row");
      end
    end
    for (int n = SK_WX_LAT - 1; n > 0; n--) wx_hist[n] = wx_hist[n-1];
    wx_hist[0].valid = wx_valid & ~rst;
    wx_hist[0].row   = wx_row;
    wx_hist[0].data  = wt_rd_data;
    if (rst) begin
      for (int n = 0; n < SK_WX_LAT; n++) wx_hist[n].valid = 0;
    end
  end

  // =========================================================================
  // Fault injection
  // =========================================================================
  int fault_outcome[F_COUNT][3];  // reported, unchanged, changed silently

  // Flip one bit of the chosen register while it holds a valid window, and
  // return that window's position
  task automatic inject(input fault_t target, input int delay, output int slot, output int cbl,
                        output int channel);
    int stage;
    int bit_index;
    int j = rand_range(0, SK_NROW - 1);
    case (target)
      F_WINDOW, F_PATCH_QUAD: stage = 6;
      F_ROWS, F_PATCH_SUM: stage = 7;
      F_VALUE, F_PARITY: stage = 8;
      default: stage = 5;
    endcase
    repeat (delay) @(negedge clk);
    while (!dut.u_in.valid_pipe_reg[stage]) @(negedge clk);
    slot = int'(dut.u_in.slot_pipe_reg[stage*SK_SLOT_W-1-:SK_SLOT_W]);
    cbl = int'(dut.u_in.cb_local_pipe_reg[stage*3-1-:3]);
    channel = j;
    case (target)
      F_WINDOW: begin
        bit_index = rand_range(0, 15) * SK_ACT_DW + j * SK_D_W + rand_range(0, SK_D_W - 1);
        dut.u_in.win_reg[bit_index] = ~dut.u_in.win_reg[bit_index];
      end
      F_ROWS: begin
        bit_index = (rand_range(0, 15) * SK_NROW + j) * (SK_D_W + 1) + rand_range(0, SK_D_W);
        dut.u_in.row_reg[bit_index] = ~dut.u_in.row_reg[bit_index];
      end
      F_VALUE: begin
        bit_index = rand_range(0, 15) * SK_VB_DW + j * SK_VE_W + rand_range(0, SK_V_W - 1);
        dut.u_in.vb_wr_data_reg[bit_index] = ~dut.u_in.vb_wr_data_reg[bit_index];
      end
      F_PARITY: begin
        bit_index = rand_range(0, 15) * SK_VB_DW + j * SK_VE_W + SK_V_W;
        dut.u_in.vb_wr_data_reg[bit_index] = ~dut.u_in.vb_wr_data_reg[bit_index];
      end
      F_PATCH_QUAD: begin
        bit_index = (j * 4 + rand_range(0, 3)) * (SK_D_W + 2) + rand_range(0, SK_D_W + 1);
        dut.u_in.dquad_reg[bit_index] = ~dut.u_in.dquad_reg[bit_index];
      end
      F_PATCH_SUM: begin
        bit_index = j * 16 + rand_range(0, 15);
        dut.u_in.dsum_row_reg[bit_index] = ~dut.u_in.dsum_row_reg[bit_index];
      end
      F_SIGN: begin
        bit_index = rand_range(0, SK_ACT_BANKS - 1);
        dut.u_in.ret_sum_neg_reg[bit_index] = ~dut.u_in.ret_sum_neg_reg[bit_index];
      end
      default: begin
        bit_index = rand_range(0, SK_ACT_BANKS - 1);
        dut.u_in.ret_xf_en_reg[bit_index] = ~dut.u_in.ret_xf_en_reg[bit_index];
      end
    endcase
  endtask

  task automatic run_fault_cmd(input vcmd_t c, input fault_t target);
    bit ok;
    int slot;
    int cbl;
    int channel;
    int bad_words;
    int bad_parity = 0;
    logic [SK_NARR*SK_VB_DW-1:0] got;
    logic [SK_NARR*SK_VB_DW-1:0] expect_word;
    clear_monitors();
    void'(ref_reads(c));
    issue_cmd(c, ok);
    check(ok, "command accepted");
    inject(target, rand_range(0, c.ncb * c.ntiles), slot, cbl, channel);
    wait_done(ok);
    check(ok, "one vf_done");
    repeat (3) @(negedge clk);
    check_vbuf(c, "", bad_words);

    got = vbuf[c.v_half][cbl*SK_SLOTS+slot];
    expect_word = ref_vword(c, cbl, slot);
    for (int p = 0; p < SK_NARR; p++) begin
      for (int j = 0; j < SK_NROW; j++) begin
        if (^got[p*SK_VB_DW+j*SK_VE_W+:SK_VE_W] != 1'b0) bad_parity++;
      end
    end

    case (target)
      F_WINDOW, F_ROWS, F_VALUE: begin
        int expect_syndrome = word_v_sum(got, channel) - ref_patch_sum(c, cbl, slot, channel);
        check(bad_words == 1 && got != expect_word, $sformatf(
              "fault %s changed exactly one V word (%0d)", target.name(), bad_words));
        check(err_slot.size() == 1, $sformatf(
              "fault %s reported once (%0d)", target.name(), err_slot.size()));
        if (err_slot.size() == 1) begin
          check(err_slot[0] == slot && err_syndrome[0] == expect_syndrome, $sformatf(
                "fault %s slot %0d syndrome %0d, expected slot %0d syndrome %0d",
                target.name(),
                err_slot[0],
                err_syndrome[0],
                slot,
                expect_syndrome
                ));
        end
      end
      F_PARITY: begin
        check(err_slot.size() == 0, "parity flip not seen by the sum check");
        check(bad_words == 1 && bad_parity == 1, "parity flip leaves one bad parity bit");
      end
      F_PATCH_QUAD, F_PATCH_SUM, F_SIGN: begin
        check(bad_words == 0, $sformatf("fault %s leaves V intact", target.name()));
        check(err_slot.size() == 1 && err_slot[0] == slot && err_syndrome[0] != 0, $sformatf(
              "fault %s reported once for slot %0d", target.name(), slot));
      end
      default: begin
        bit detected = (err_slot.size() == 1) && (err_slot[0] == slot) && (bad_words == 1);
        bit unchanged = (err_slot.size() == 0) && (bad_words == 0);
        check(detected || unchanged, $sformatf(
              "fault %s detected or harmless (errors %0d, bad words %0d)",
              target.name(),
              err_slot.size(),
              bad_words
              ));
      end
    endcase

    check(late_errors == 0, "fault reported no later than vf_done");

    if (err_slot.size() != 0) fault_outcome[target][0]++;
    else if (bad_words == 0) fault_outcome[target][1]++;
    else fault_outcome[target][2]++;
  endtask

  // =========================================================================
  // Reset in mid-traffic
  // =========================================================================
  task automatic run_reset_test();
    vcmd_t c;
    bit ok;
    int hold = rand_range(1, 3);
    gen_cmd(c);
    clear_monitors();
    issue_cmd(c, ok);
    repeat (rand_range(0, c.ncb * c.ntiles + 12)) @(negedge clk);
    rst = 1'b1;
    @(negedge clk);
    for (int n = 0; n < hold; n++) begin
      check({vf_ready, vf_done, act_rd_en, vb_wr_en, wrow_valid, xf_err_valid} == '0,
            "outputs idle in reset");
      if (n != hold - 1) @(negedge clk);
    end

    // A command and a weight row in the first cycle after reset
    gen_cmd(c);
    rst = 1'b0;
    clear_monitors();
    drive_cmd(c);
    wx_force = 1'b1;
    @(negedge clk);
    wx_force = 1'b0;
    begin
      int wait_cycles = 0;
      while (!accepted_q && wait_cycles < CMD_TIMEOUT) begin
        @(negedge clk);
        wait_cycles++;
      end
      check(accepted_q, "command accepted after reset");
    end
    scramble_cmd();
    wait_done(ok);
    check(ok, "one vf_done after reset");
    repeat (3) @(negedge clk);
    begin
      int bad;
      check_vbuf(c, "after reset", bad);
    end
    check(err_slot.size() == 0, "sum check silent after reset");
  endtask

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    int seed;
    vcmd_t c;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    scramble_cmd();
    fill_banks();
    cfg_pad = 1'b0;
    cfg_h = 13'd8;
    cfg_w = 13'd8;
    cfg_cb = 9'd1;
    cfg_bank_cols = 3'd2;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    wx_enable = 1'b1;

    // Clean fills against the reference
    for (int l = 0; l < N_LAYERS; l++) begin
      gen_layer();
      for (int n = 0; n < CMDS_PER_LAYER; n++) begin
        gen_cmd(c);
        run_clean_cmd(c);
      end
    end

    // A command with no window still answers
    begin
      bit ok;
      gen_cmd(c);
      c.ntiles = 0;
      clear_monitors();
      issue_cmd(c, ok);
      wait_done(ok);
      check(ok && reads == 0, "empty command answered without reads");
      repeat (3) @(negedge clk);
      for (int n = 0; n < VB_WORDS; n++) begin
        if (vbuf_writes[c.v_half][n] != 0) check(0, "empty command wrote V");
      end
    end

    check(edge_top > 0 && edge_bottom > 0 && edge_left > 0 && edge_right > 0, $sformatf(
          "padding at every edge (top %0d, bottom %0d, left %0d, right %0d)",
          edge_top,
          edge_bottom,
          edge_left,
          edge_right
          ));
    for (int s = 0; s < SHAPES; s++) begin
      check(shape_seen[s] > 0, $sformatf("region shape %0d used", s));
    end

    // Resets in mid-traffic
    for (int n = 0; n < N_RESETS; n++) run_reset_test();

    // Bit flips in the input transform pipeline
    for (int n = 0; n < N_FAULTS; n++) begin
      if (n % 10 == 0) gen_layer();
      gen_cmd(c);
      run_fault_cmd(c, fault_t'(n % int'(F_COUNT)));
    end

    wx_enable = 1'b0;
    repeat (8) @(negedge clk);
    check(rows_checked > 1000, $sformatf("weight rows checked: %0d", rows_checked));

    $display("V fill: accept to vf_done takes %0d cycles plus one per window", fill_latency);
    $display("Fault outcomes (reported, V unchanged, V changed without report):");
    for (int t = 0; t < int'(F_COUNT); t++) begin
      automatic fault_t f = fault_t'(t);
      $display("  %-13s %4d %4d %4d", f.name(), fault_outcome[t][0], fault_outcome[t][1],
               fault_outcome[t][2]);
    end
    $display("Edges with padding: top %0d, bottom %0d, left %0d, right %0d", edge_top, edge_bottom,
             edge_left, edge_right);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_xform failed");
    $finish;
  end

endmodule
