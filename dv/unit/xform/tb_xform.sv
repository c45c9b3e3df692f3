// ---------------------------------------------------------------------------
// tb_xform.sv : transform unit testbench
// ---------------------------------------------------------------------------
module tb_xform;

  `include "sk_defs.vh"

  localparam int BANK_WORDS = 1 << SK_ACT_AW;
  localparam int VB_WORDS = 1 << SK_VB_AW;
  localparam int CMD_TIMEOUT = 400;
  localparam int N_LAYERS = 60;
  localparam int N_CONV1_LAYERS = 60;
  localparam int N_MIXED_LAYERS = 20;
  localparam int CMDS_PER_LAYER = 6;
  localparam int N_RESETS = 8;
  localparam int N_FAULTS = 240;
  localparam int N_WT_FAULTS = 80;
  localparam int N_TAG_FAULTS = 96;

  // Region shapes: tiles wide, tiles high, bank columns, largest CB
  localparam int SHAPES = 5;
  localparam int SHAPE_TW[SHAPES] = '{8, 8, 4, 4, 2};
  localparam int SHAPE_TH[SHAPES] = '{8, 4, 4, 2, 2};
  localparam int SHAPE_COLS[SHAPES] = '{5, 5, 3, 3, 2};
  localparam int SHAPE_CB[SHAPES] = '{40, 68, 113, 170, 256};
  localparam int SHAPE1_COLS[SHAPES] = '{8, 8, 4, 4, 2};
  localparam int SHAPE1_CB[SHAPES] = '{16, 32, 64, 128, 256};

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
    F_SUM_MASK,
    F_TILE,
    F_GRID,
    F_ROT,
    F_COUNT
  } fault_t;

  // Weight transform registers, U side then checksum side
  typedef enum int {
    W_TOP,
    W_COL,
    W_LEFT,
    W_U,
    W_PAIR,
    W_TAP_SUM,
    W_CS_COL,
    W_UC,
    W_COUNT
  } wt_fault_t;

  // =========================================================================
  // Clock, reset and DUT
  // =========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  logic cfg_pad;
  logic cfg_conv1;
  logic [SK_DIM_W-1:0] cfg_h;
  logic [SK_DIM_W-1:0] cfg_w;
  logic [SK_CB_W-1:0] cfg_cb;
  logic [3:0] cfg_bank_cols;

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
      .clear          (1'b0),
      .cfg_pad        (cfg_pad),
      .cfg_conv1      (cfg_conv1),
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
  int err_kind[$];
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

  int conv1_windows;
  int conv1_split_windows;

  always @(posedge clk) begin
    cycle++;
    accepted_q <= vf_valid & vf_ready & ~rst;
    if (!rst) begin
      if (vf_valid && vf_ready) accept_cycle = cycle;
      reads += longint'($countones(act_rd_en));

      // A 1x1 window reads every bank at one address
      if (cfg_conv1 && (|act_rd_en)) begin
        int first = -1;
        bit split = 1'b0;
        for (int k = 0; k < SK_ACT_BANKS; k++) begin
          if (act_rd_en[k]) begin
            int addr = int'(act_rd_addr[k*SK_ACT_AW+:SK_ACT_AW]);
            if (first < 0) first = addr;
            else if (addr != first) split = 1'b1;
          end
        end
        conv1_windows++;
        if (split) begin
          conv1_split_windows++;
          check(0, "1x1 window read at more than one bank address");
        end
      end
      read_hist[cycle%8] = |act_rd_en;
      slot_hist[cycle%8] = int'(act_rd_slot);
      tag_hist[cycle%8]  = act_rd_tag;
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
        err_kind.push_back(int'(xf_err_kind));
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
    err_kind.delete();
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
  bit wx_hold = 1'b0;
  int lay_pad;
  int lay_conv1;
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
  int shape_seen[SHAPES];
  int conv1_edge_bottom;
  int conv1_edge_right;
  int conv1_rot_seen[4];
  int conv1_shape_seen[SHAPES];

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int shape_cols(input int shape);
    return (lay_conv1 != 0) ? SHAPE1_COLS[shape] : SHAPE_COLS[shape];
  endfunction

  function automatic int shape_cb(input int shape);
    return (lay_conv1 != 0) ? SHAPE1_CB[shape] : SHAPE_CB[shape];
  endfunction

  // Patch origin of a tile: (2 t - pad) for 3x3, 4 t for 1x1
  function automatic int patch_origin(input int tile);
    return (lay_conv1 != 0) ? 4 * tile : 2 * tile - lay_pad;
  endfunction

  // A layer of the given kind: 0 for 3x3, 1 for 1x1, 2 for either
  task automatic gen_layer(input int kind);
    int cb_max;
    int min_dim;
    int allowed [$];
    lay_conv1 = (kind == 2) ? rand_range(0, 1) : kind;
    lay_pad   = (lay_conv1 != 0) ? 0 : rand_range(0, 1);
    case (rand_range(
        0, 3
    ))
      0: lay_cb = rand_range(1, 4);
      1: lay_cb = rand_range(5, 16);
      2: lay_cb = rand_range(17, 40);
      default: lay_cb = rand_range(41, SK_CB_MAX);
    endcase
    for (int s = 0; s < SHAPES; s++) begin
      if (lay_cb <= shape_cb(s)) allowed.push_back(s);
    end
    lay_shape = allowed[rand_range(0, allowed.size()-1)];
    min_dim = (lay_pad != 0 || lay_conv1 != 0) ? 1 : 3;
    cb_max = rand_range(0, 3);
    if (cb_max == 0) begin
      lay_h = rand_range(min_dim, 300);
      lay_w = rand_range(min_dim, 300);
    end else begin
      lay_h = rand_range(min_dim, 24);
      lay_w = rand_range(min_dim, 24);
    end
    if (lay_conv1 != 0) begin
      lay_ty = (lay_h + 3) / 4;
      lay_tx = (lay_w + 3) / 4;
      conv1_shape_seen[lay_shape]++;
    end else begin
      lay_ty = (((lay_pad != 0) ? lay_h : lay_h - 2) + 1) / 2;
      lay_tx = (((lay_pad != 0) ? lay_w : lay_w - 2) + 1) / 2;
      shape_seen[lay_shape]++;
    end

    // The layer kind is held for a job, so no weight row may straddle the change
    wx_hold = 1'b1;
    repeat (SK_WX_LAT + 1) @(negedge clk);
    cfg_pad = lay_pad[0];
    cfg_conv1 = lay_conv1[0];
    cfg_h = SK_DIM_W'(lay_h);
    cfg_w = SK_DIM_W'(lay_w);
    cfg_cb = SK_CB_W'(lay_cb);
    cfg_bank_cols = 4'(shape_cols(lay_shape));
    wx_hold = 1'b0;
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
    ly   = y - patch_origin(c.reg_ty0);
    lx   = x - patch_origin(c.reg_tx0);
    bank = 4 * (ly % 4) + ((lx + cb) % 4);
    addr = ((ly / 4) * shape_cols(lay_shape) + lx / 4) * lay_cb + cb;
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
        d[a][b] = ref_pixel(c, patch_origin(c.ty[slot]) + a, patch_origin(c.tx[slot]) + b,
                            c.cb0 + cbl, j);
      end
    end
  endfunction

  // B^T d B for every channel, or the pixels themselves for 1x1, packed as
  // the V buffer word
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
          if (lay_conv1 != 0) begin
            v = d[i][k];
          end else begin
            for (int a = 0; a < 4; a++) begin
              for (int b = 0; b < 4; b++) v += bt(i, a) * d[a][b] * bt(k, b);
            end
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
      for (int b = 0; b < 4; b++) begin
        sum += (lay_conv1 != 0) ? d[a][b] : sgn(a) * sgn(b) * d[a][b];
      end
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
      int y0 = patch_origin(c.ty[s]);
      int x0 = patch_origin(c.tx[s]);
      int inside_rows = 0;
      int inside_cols = 0;
      for (int a = 0; a < 4; a++) begin
        if (y0 + a >= 0 && y0 + a < lay_h) inside_rows++;
        if (x0 + a >= 0 && x0 + a < lay_w) inside_cols++;
      end
      count += inside_rows * inside_cols;
      if (lay_conv1 != 0) begin
        if (y0 + 3 >= lay_h) conv1_edge_bottom++;
        if (x0 + 3 >= lay_w) conv1_edge_right++;
      end else begin
        if (y0 < 0) edge_top++;
        if (y0 + 3 >= lay_h) edge_bottom++;
        if (x0 < 0) edge_left++;
        if (x0 + 3 >= lay_w) edge_right++;
      end
    end

    // The bank rotation of a 1x1 window is its cb modulo 4
    if (lay_conv1 != 0 && c.ntiles != 0) begin
      for (int n = 0; n < c.ncb; n++) conv1_rot_seen[(c.cb0+n)%4]++;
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
  int conv1_rows_checked = 0;

  // A 1x1 row holds its weights in codeword 0. The other codewords are zero
  // in a layer, and carry noise here a quarter of the time to show that they
  // are ignored.
  function automatic logic [SK_WT_DW-1:0] rand_row(input bit conv1);
    logic [SK_WT_DW-1:0] row;
    int style = rand_range(0, 3);
    for (int n = 0; n < SK_WT_DW / SK_D_W; n++) begin
      int pick = rand_range(0, 9);
      logic [SK_D_W-1:0] value = SK_D_W'($urandom);
      if (style == 1 || (style == 0 && pick == 0)) value = 8'h80;
      if (style == 2 || (style == 0 && pick == 1)) value = 8'h7f;
      row[n*SK_D_W+:SK_D_W] = value;
    end
    if (conv1 && rand_range(0, 3) != 0) row[SK_WT_DW-1:SK_WT_LANE_DW] = '0;
    return row;
  endfunction

  always @(negedge clk) begin
    if (wx_force || (wx_enable && !wx_hold)) begin
      wx_valid <= wx_force || (rand_range(0, 3) != 0);
      wx_row <= 3'($urandom);
      wt_rd_data <= rand_row(cfg_conv1);
    end else begin
      wx_valid   <= 1'b0;
      wt_rd_data <= rand_row(cfg_conv1);
    end
  end

  typedef struct {
    bit valid;
    bit conv1;
    int fault;  // wt_fault_t of a flip in this row, or -1
    logic [2:0] row;
    logic [SK_WT_DW-1:0] data;
  } wx_rec_t;

  wx_rec_t wx_hist[SK_WX_LAT];
  int wt_fault_outcome[W_COUNT][2];  // faulted side changed, unchanged

  // Reference U and checksum weights of one row
  function automatic void ref_wrow(input wx_rec_t rec, output int u[16][SK_NCOL],
                                   output int uc[16]);
    int g[SK_NCOL][3][3];
    int gsum[3][3];
    int w[16];
    if (rec.conv1) begin
      int total = 0;
      for (int co = 0; co < SK_NCOL; co++) begin
        int weight = int'($signed(rec.data[co*SK_D_W+:SK_D_W]));
        total += weight;
        for (int p = 0; p < 16; p++) u[p][co] = weight;
      end
      for (int p = 0; p < 16; p++) uc[p] = total;
      return;
    end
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
      wino_weight(g[co], w);
      for (int p = 0; p < 16; p++) u[p][co] = w[p];
    end
    wino_weight(gsum, uc);
  endfunction

  function automatic void check_wrow(input wx_rec_t rec);
    int u[16][SK_NCOL];
    int uc[16];
    bit u_ok = 1'b1;
    bit uc_ok = 1'b1;
    bit idx_ok = (wrow_idx == rec.row);
    string kind = rec.conv1 ? "1x1 weight row" : "weight row";
    string detail = "";
    ref_wrow(rec, u, uc);
    for (int p = 0; p < 16; p++) begin
      for (int co = 0; co < SK_NCOL; co++) begin
        int got = int'($signed(wrow_u[(p*SK_NCOL+co)*SK_U_W+:SK_U_W]));
        if (got != u[p][co] && u_ok) begin
          detail =
              $sformatf(": U position %0d column %0d is %0d, expected %0d", p, co, got, u[p][co]);
          u_ok = 0;
        end
      end
    end
    for (int p = 0; p < 16; p++) begin
      int got = int'($signed(wrow_uc[p*SK_UC_W+:SK_UC_W]));
      if (got != uc[p] && uc_ok) begin
        if (u_ok) begin
          detail = $sformatf(": checksum weight %0d is %0d, expected %0d", p, got, uc[p]);
        end
        uc_ok = 0;
      end
    end

    // A flip on one side must leave the other side intact
    if (rec.fault < 0) begin
      check(idx_ok && u_ok && uc_ok, $sformatf(
            "%s %0d%s%s", kind, rec.row, detail, idx_ok ? "" : ": wrong index"));
    end else begin
      wt_fault_t target = wt_fault_t'(rec.fault);
      bit u_side = (rec.fault < int'(W_PAIR));
      bit hit_ok = u_side ? u_ok : uc_ok;
      bit other_ok = u_side ? uc_ok : u_ok;
      check(idx_ok && other_ok, $sformatf("%s: flip %s changed the other side", kind, target.name()
            ));
      if (rec.conv1) check(!hit_ok, $sformatf("1x1 flip %s changed its own side", target.name()));
      wt_fault_outcome[rec.fault][hit_ok?1 : 0]++;
    end
    rows_checked++;
    if (rec.conv1) conv1_rows_checked++;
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
    wx_hist[0].conv1 = cfg_conv1;
    wx_hist[0].fault = -1;
    wx_hist[0].row   = wx_row;
    wx_hist[0].data  = wt_rd_data;
    if (rst) begin
      for (int n = 0; n < SK_WX_LAT; n++) wx_hist[n].valid = 0;
    end
  end

  // Flip one bit of a weight transform register while it holds a valid row.
  // In a 1x1 layer only the registers that carry the 1x1 weights are hit.
  task automatic inject_wt(input wt_fault_t target);
    localparam int TAPS = 3;
    localparam int WIN = 4;
    localparam int COL_W = SK_D_W + 2;
    localparam int PAIR_W = SK_D_W + 1;
    localparam int TSUM_W = SK_D_W + 3;
    localparam int CS_COL_W = TSUM_W + 2;
    int stage;
    int co = rand_range(0, SK_NCOL - 1);
    bit used = (cfg_conv1 != 0);
    case (target)
      W_TOP, W_PAIR: stage = 1;
      W_COL, W_TAP_SUM: stage = 2;
      W_LEFT, W_CS_COL: stage = 3;
      default: stage = 4;
    endcase
    @(negedge clk);
    while (!wx_hist[stage-1].valid) @(negedge clk);
    case (target)
      W_TOP: begin
        int n = (co * TAPS + (used ? 0 : rand_range(
            0, TAPS - 1
        ))) * SK_D_W + rand_range(
            0, SK_D_W - 1
        );
        dut.u_wt.top_reg[n] = ~dut.u_wt.top_reg[n];
      end
      W_COL: begin
        int entry = used ? 0 : rand_range(0, WIN * TAPS - 1);
        int n = (co * WIN * TAPS + entry) * COL_W + rand_range(0, COL_W - 1);
        dut.u_wt.col_reg[n] = ~dut.u_wt.col_reg[n];
      end
      W_LEFT: begin
        int n = (co * WIN + (used ? 0 : rand_range(0, WIN - 1))) * COL_W + rand_range(0, COL_W - 1);
        dut.u_wt.left_reg[n] = ~dut.u_wt.left_reg[n];
      end
      W_U: begin
        int n = rand_range(0, SK_NARR * SK_NCOL * SK_U_W - 1);
        dut.u_wt.u_reg[n] = ~dut.u_wt.u_reg[n];
      end
      W_PAIR: begin
        int n = ((used ? 0 : rand_range(0, 8)) * 4 + co / 2) * PAIR_W + rand_range(0, PAIR_W - 1);
        dut.u_wt.pair_reg[n] = ~dut.u_wt.pair_reg[n];
      end
      W_TAP_SUM: begin
        int n = (used ? 0 : rand_range(0, 8)) * TSUM_W + rand_range(0, TSUM_W - 1);
        dut.u_wt.tap_sum_reg[n] = ~dut.u_wt.tap_sum_reg[n];
      end
      W_CS_COL: begin
        int n = (used ? 0 : rand_range(0, WIN * TAPS - 1)) * CS_COL_W + rand_range(0, CS_COL_W - 1);
        dut.u_wt.cs_col_reg[n] = ~dut.u_wt.cs_col_reg[n];
      end
      default: begin
        int n = rand_range(0, SK_NARR * SK_UC_W - 1);
        dut.u_wt.uc_reg[n] = ~dut.u_wt.uc_reg[n];
      end
    endcase
    wx_hist[stage-1].fault = int'(target);
    repeat (SK_WX_LAT + 1) @(negedge clk);
  endtask

  // Flip one bit of the row tag pipe (valid, index or check bit) at a
  // random stage, whether or not that stage holds a row. The monitor above
  // then sees the row as if no flip had happened.
  localparam int TAG_W = 4;
  localparam int TAG_CHK_W = 3;
  int tag_flips[3];  // valid, index, check bit
  int tag_flips_on_row = 0;

  task automatic inject_tag();
    int stage = rand_range(0, SK_WX_LAT - 1);
    int field = rand_range(0, TAG_W + TAG_CHK_W - 1);
    repeat (rand_range(1, 6)) @(negedge clk);
    if (wx_hist[stage].valid) tag_flips_on_row++;
    if (field < TAG_W) begin
      int n = stage * TAG_W + field;
      dut.u_wt.tag_pipe_reg[n] = ~dut.u_wt.tag_pipe_reg[n];
      if (field == 0) tag_flips[0]++;
      else tag_flips[1]++;
    end else begin
      int n = stage * TAG_CHK_W + field - TAG_W;
      dut.u_wt.tag_chk_pipe_reg[n] = ~dut.u_wt.tag_chk_pipe_reg[n];
      tag_flips[2]++;
    end
    repeat (SK_WX_LAT + 1) @(negedge clk);
  endtask

  // =========================================================================
  // Fault injection
  // =========================================================================
  int fault_outcome[2][F_COUNT][3];  // by layer kind: reported, unchanged, changed silently

  // Flip one bit of the chosen register while it holds a valid window, and
  // return that window's position. rot_flip tells whether a window rotation
  // register was hit.
  task automatic inject(input fault_t target, input int delay, output int slot, output int cbl,
                        output int channel, output bit rot_flip);
    int stage;
    int bit_index;
    int j = rand_range(0, SK_NROW - 1);
    rot_flip = 1'b0;
    case (target)
      F_TILE: stage = 1;
      F_GRID: stage = 2;
      F_ROT: stage = rand_range(2, 5);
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
      F_SUM_MASK: begin
        bit_index = rand_range(0, SK_ACT_BANKS - 1);
        dut.u_in.ret_sum_en_reg[bit_index] = ~dut.u_in.ret_sum_en_reg[bit_index];
      end
      F_TILE: begin
        bit_index = rand_range(0, SK_CB_W + 6 + 2 * SK_COORD_W - 1);
        if (bit_index < SK_CB_W) begin
          dut.u_in.tile_cb_reg[bit_index] = ~dut.u_in.tile_cb_reg[bit_index];
        end else if (bit_index < SK_CB_W + 3) begin
          bit_index -= SK_CB_W;
          dut.u_in.tile_dy_reg[bit_index] = ~dut.u_in.tile_dy_reg[bit_index];
        end else if (bit_index < SK_CB_W + 6) begin
          bit_index -= SK_CB_W + 3;
          dut.u_in.tile_dx_reg[bit_index] = ~dut.u_in.tile_dx_reg[bit_index];
        end else if (bit_index < SK_CB_W + 6 + SK_COORD_W) begin
          bit_index -= SK_CB_W + 6;
          dut.u_in.patch_y_reg[bit_index] = ~dut.u_in.patch_y_reg[bit_index];
        end else begin
          bit_index -= SK_CB_W + 6 + SK_COORD_W;
          dut.u_in.patch_x_reg[bit_index] = ~dut.u_in.patch_x_reg[bit_index];
        end
      end
      F_GRID: begin
        bit_index = rand_range(0, 8 + 8 * SK_ACT_AW - 1);
        if (bit_index < 4) begin
          dut.u_in.grid_row_ok_reg[bit_index] = ~dut.u_in.grid_row_ok_reg[bit_index];
        end else if (bit_index < 8) begin
          bit_index -= 4;
          dut.u_in.grid_col_ok_reg[bit_index] = ~dut.u_in.grid_col_ok_reg[bit_index];
        end else if (bit_index < 8 + 4 * SK_ACT_AW) begin
          bit_index -= 8;
          dut.u_in.grid_row_off_reg[bit_index] = ~dut.u_in.grid_row_off_reg[bit_index];
        end else begin
          bit_index -= 8 + 4 * SK_ACT_AW;
          dut.u_in.grid_col_off_reg[bit_index] = ~dut.u_in.grid_col_off_reg[bit_index];
        end
      end
      F_ROT: begin
        bit_index = rand_range(0, 3);
        rot_flip  = 1'b1;
        case (stage)
          2: begin
            if (bit_index < 2)
              dut.u_in.grid_rot_y_reg[bit_index] = ~dut.u_in.grid_rot_y_reg[bit_index];
            else dut.u_in.grid_rot_x_reg[bit_index-2] = ~dut.u_in.grid_rot_x_reg[bit_index-2];
          end
          3: begin
            if (bit_index < 2)
              dut.u_in.req_rot_y_reg[bit_index] = ~dut.u_in.req_rot_y_reg[bit_index];
            else dut.u_in.req_rot_x_reg[bit_index-2] = ~dut.u_in.req_rot_x_reg[bit_index-2];
          end
          4: begin
            if (bit_index < 2)
              dut.u_in.wait_rot_y_reg[bit_index] = ~dut.u_in.wait_rot_y_reg[bit_index];
            else dut.u_in.wait_rot_x_reg[bit_index-2] = ~dut.u_in.wait_rot_x_reg[bit_index-2];
          end
          default: begin
            if (bit_index < 2)
              dut.u_in.ret_rot_y_reg[bit_index] = ~dut.u_in.ret_rot_y_reg[bit_index];
            else dut.u_in.ret_rot_x_reg[bit_index-2] = ~dut.u_in.ret_rot_x_reg[bit_index-2];
          end
        endcase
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
    bit rot_flip;
    logic [SK_NARR*SK_VB_DW-1:0] got;
    logic [SK_NARR*SK_VB_DW-1:0] expect_word;
    clear_monitors();
    void'(ref_reads(c));
    issue_cmd(c, ok);
    check(ok, "command accepted");
    inject(target, rand_range(0, c.ncb * c.ntiles), slot, cbl, channel, rot_flip);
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
      F_TILE, F_GRID, F_ROT: begin
        // The window may move, so its V is not checked. The address check
        // must report first, and a 3x3 sum check may follow it.
        int flag = rot_flip ? 21 : 20;
        bit ok = (err_slot.size() >= 1) && (err_slot.size() <= 2);
        if (ok) begin
          ok = (err_kind[0] == int'(SK_KIND_ADDR)) && (err_slot[0] == slot) &&
              (err_syndrome[0] == (1 << flag));
        end
        check(ok, $sformatf(
              "fault %s reported as a window stage failure for slot %0d (reports %0d)",
              target.name(),
              slot,
              err_slot.size()
              ));
      end
      F_SUM_MASK: begin
        bit detected = (err_slot.size() == 1) && (err_slot[0] == slot);
        check(bad_words == 0, $sformatf("fault %s leaves V intact", target.name()));
        check(detected || err_slot.size() == 0, $sformatf(
              "fault %s reported at most once, for slot %0d (%0d)",
              target.name(),
              slot,
              err_slot.size()
              ));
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

    if (err_slot.size() != 0) fault_outcome[lay_conv1][target][0]++;
    else if (bad_words == 0) fault_outcome[lay_conv1][target][1]++;
    else fault_outcome[lay_conv1][target][2]++;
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
    cfg_conv1 = 1'b0;
    cfg_h = 13'd8;
    cfg_w = 13'd8;
    cfg_cb = 9'd1;
    cfg_bank_cols = 4'd2;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    wx_enable = 1'b1;

    // Clean fills against the reference: 3x3, 1x1, then both in turn
    for (int l = 0; l < N_LAYERS + N_CONV1_LAYERS + N_MIXED_LAYERS; l++) begin
      gen_layer((l < N_LAYERS) ? 0 : (l < N_LAYERS + N_CONV1_LAYERS) ? 1 : 2);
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
      check(conv1_shape_seen[s] > 0, $sformatf("1x1 region shape %0d used", s));
    end
    check(conv1_edge_bottom > 0 && conv1_edge_right > 0, $sformatf(
          "1x1 windows past the bottom (%0d) and right (%0d) edges",
          conv1_edge_bottom,
          conv1_edge_right
          ));
    for (int r = 0; r < 4; r++) begin
      check(conv1_rot_seen[r] > 0, $sformatf("1x1 bank rotation %0d used", r));
    end
    check(conv1_windows > 0 && conv1_split_windows == 0, $sformatf(
          "1x1 windows read at one address: %0d of %0d",
          conv1_windows - conv1_split_windows,
          conv1_windows
          ));

    // Resets in mid-traffic
    for (int n = 0; n < N_RESETS; n++) run_reset_test();

    // Bit flips in the input transform pipeline, 3x3 and 1x1 layers in turn
    for (int n = 0; n < N_FAULTS; n++) begin
      if (n % 10 == 0) gen_layer((n / 10) % 2);
      gen_cmd(c);
      run_fault_cmd(c, fault_t'(n % int'(F_COUNT)));
    end

    // Bit flips in the weight transform
    for (int n = 0; n < N_WT_FAULTS; n++) begin
      if (n % int'(W_COUNT) == 0) gen_layer((n / int'(W_COUNT)) % 2);
      inject_wt(wt_fault_t'(n % int'(W_COUNT)));
    end

    // Bit flips in the row tag
    for (int n = 0; n < N_TAG_FAULTS; n++) begin
      if (n % 16 == 0) gen_layer((n / 16) % 2);
      inject_tag();
    end
    check(tag_flips[0] > 0 && tag_flips[1] > 0 && tag_flips[2] > 0 && tag_flips_on_row > 0,
          $sformatf(
          "row tag flips: valid %0d, index %0d, check %0d, %0d on a row",
          tag_flips[0],
          tag_flips[1],
          tag_flips[2],
          tag_flips_on_row
          ));

    wx_enable = 1'b0;
    repeat (8) @(negedge clk);
    check(rows_checked > 1000, $sformatf("weight rows checked: %0d", rows_checked));
    check(conv1_rows_checked > 500, $sformatf("1x1 weight rows checked: %0d", conv1_rows_checked));

    $display("V fill: accept to vf_done takes %0d cycles plus one per window", fill_latency);
    $display("Fault outcomes, 3x3 then 1x1 (reported, V unchanged, V changed without report):");
    for (int t = 0; t < int'(F_COUNT); t++) begin
      automatic fault_t f = fault_t'(t);
      $display("  %-13s %4d %4d %4d   %4d %4d %4d", f.name(), fault_outcome[0][t][0],
               fault_outcome[0][t][1], fault_outcome[0][t][2], fault_outcome[1][t][0],
               fault_outcome[1][t][1], fault_outcome[1][t][2]);
    end
    $display("Weight transform flips (flipped side changed, unchanged; other side always intact):");
    for (int t = 0; t < int'(W_COUNT); t++) begin
      automatic wt_fault_t f = wt_fault_t'(t);
      $display("  %-13s %4d %4d", f.name(), wt_fault_outcome[t][0], wt_fault_outcome[t][1]);
    end
    $display("1x1 windows past the bottom edge %0d, past the right edge %0d", conv1_edge_bottom,
             conv1_edge_right);
    $display("Edges with padding: top %0d, bottom %0d, left %0d, right %0d", edge_top, edge_bottom,
             edge_left, edge_right);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_xform failed");
    $finish;
  end

endmodule
