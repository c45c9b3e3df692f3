// ---------------------------------------------------------------------------
// tb_dma_wr.sv : write-out piece testbench, 3x3 and 1x1 passes
// ---------------------------------------------------------------------------
module tb_dma_wr;

  `include "sk_defs.vh"

  localparam int STG_WORDS = 1 << SK_STG_AW;
  localparam int PIX_W = SK_NKB_MAX * SK_NCOL * SK_D_W;
  localparam int PSTRB_W = 3 * SK_AXI_SW;
  localparam int N_PASSES = 200;
  localparam int PASS_TIMEOUT = 5000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  logic cfg_conv1 = 1'b0;
  logic [SK_K_W-1:0] cfg_k;
  logic [SK_DIM_W-1:0] cfg_ho;
  logic [SK_DIM_W-1:0] cfg_wo;
  logic [SK_ADDR_W-1:0] cfg_out_addr;
  logic [SK_STRIDE_W-1:0] cfg_out_ps;
  logic [SK_STRIDE_W-1:0] cfg_out_rs;
  logic wo_valid = 1'b0;
  wire wo_ready;
  logic wo_stg_half;
  logic [3:0] wo_ntiles;
  logic [SK_SLOTS*SK_TILE_W-1:0] wo_tile_y;
  logic [SK_SLOTS*SK_TILE_W-1:0] wo_tile_x;
  logic [SK_KB_W-1:0] wo_kb0;
  logic [SK_NKB_W-1:0] wo_nkb;
  wire wo_read_done;
  wire stg_rd_en;
  wire stg_rd_half;
  wire [SK_STG_AW-1:0] stg_rd_addr;
  logic [SK_STG_DW-1:0] stg_rd_data;
  wire piece_valid;
  logic piece_ready = 1'b0;
  wire [SK_ADDR_W-1:0] piece_addr;
  wire [PIX_W-1:0] piece_data;
  wire [PSTRB_W-1:0] piece_strb;
  wire [1:0] piece_beats;
  wire [1:0] piece_first;
  wire piece_split;
  wire piece_last;
  wire idle;

  sk_dma_wr dut (
      .clk         (clk),
      .rst         (rst),
      .abandon     (1'b0),
      .cfg_conv1   (cfg_conv1),
      .cfg_k       (cfg_k),
      .cfg_ho      (cfg_ho),
      .cfg_wo      (cfg_wo),
      .cfg_out_addr(cfg_out_addr),
      .cfg_out_ps  (cfg_out_ps),
      .cfg_out_rs  (cfg_out_rs),
      .wo_valid    (wo_valid),
      .wo_ready    (wo_ready),
      .wo_stg_half (wo_stg_half),
      .wo_ntiles   (wo_ntiles),
      .wo_tile_y   (wo_tile_y),
      .wo_tile_x   (wo_tile_x),
      .wo_kb0      (wo_kb0),
      .wo_nkb      (wo_nkb),
      .wo_read_done(wo_read_done),
      .stg_rd_en   (stg_rd_en),
      .stg_rd_half (stg_rd_half),
      .stg_rd_addr (stg_rd_addr),
      .stg_rd_data (stg_rd_data),
      .piece_valid (piece_valid),
      .piece_ready (piece_ready),
      .piece_addr  (piece_addr),
      .piece_data  (piece_data),
      .piece_strb  (piece_strb),
      .piece_beats (piece_beats),
      .piece_first (piece_first),
      .piece_split (piece_split),
      .piece_last  (piece_last),
      .idle        (idle)
  );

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
  // Staging RAM, two cycles to data
  // =========================================================================
  logic [SK_STG_DW-1:0] stg_mem[2][STG_WORDS];
  logic rd_valid = 1'b0;
  logic rd_half;
  logic [SK_STG_AW-1:0] rd_addr;

  always @(posedge clk) begin
    rd_valid <= stg_rd_en;
    rd_half  <= stg_rd_half;
    rd_addr  <= stg_rd_addr;
    if (rd_valid) stg_rd_data <= stg_mem[rd_half][rd_addr];
  end

  // =========================================================================
  // Written bytes
  // =========================================================================
  byte written[longint];
  int write_count[longint];
  int pieces = 0;
  int last_pieces = 0;
  int read_dones = 0;
  bit bad_beats = 0;

  // Ready is chosen at the falling edge, and a piece offered with it is taken
  // at the next rising edge
  always @(negedge clk) begin : p_pieces
    int offset;
    int span;
    longint a;
    if (rst) begin
      piece_ready = 1'b0;
    end else begin
      piece_ready = ($urandom_range(0, 3) != 0);
      if (piece_valid && piece_ready) begin
        offset = int'(piece_addr[4:0]);
        span   = 0;
        pieces++;
        if (piece_last) last_pieces++;
        for (int i = 0; i < 64; i++) begin
          if (piece_strb[offset+i]) begin
            a = longint'(piece_addr) + i;
            written[a] = piece_data[i*8+:8];
            write_count[a] = write_count.exists(a) ? write_count[a] + 1 : 1;
            span = i + 1;
          end
        end
        if (int'(piece_beats) != (offset + span + 31) / 32) bad_beats = 1;
      end
      if (wo_read_done) read_dones++;
    end
  end

  // =========================================================================
  // One pass
  // =========================================================================
  task automatic run_pass(input bit conv1);
    int tile = conv1 ? 4 : 2;
    int k = $urandom_range(1, 100);
    int kb_count = (k + 7) / 8;
    int kb0 = $urandom_range(0, kb_count - 1);
    int nkb = $urandom_range(1, (kb_count - kb0 < 8) ? kb_count - kb0 : 8);
    int ho = $urandom_range(1, 30);
    int wo = $urandom_range(1, 30);
    int ps = k + $urandom_range(0, 1) * $urandom_range(0, 40);
    int rs = wo * ps + $urandom_range(0, 1) * $urandom_range(0, 100);
    int ntiles = $urandom_range(1, 8);
    int ty[8];
    int tx[8];
    int expected = 0;
    int wrong = 0;
    int missing = 0;
    int waited = 0;
    longint base = {$urandom_range(0, 255), $urandom} & 40'hff_ffff_ffff;
    bit half = $urandom_range(0, 1);

    for (int n = 0; n < STG_WORDS; n++) begin
      stg_mem[half][n] = {8{$urandom}};
    end
    // Distinct tiles of the layer
    begin
      int tiles_y = (ho + tile - 1) / tile;
      int tiles_x = (wo + tile - 1) / tile;
      int order[$];
      for (int n = 0; n < tiles_y * tiles_x; n++) order.push_back(n);
      order.shuffle();
      if (ntiles > order.size()) ntiles = order.size();
      for (int s = 0; s < ntiles; s++) begin
        ty[s] = order[s] / tiles_x;
        tx[s] = order[s] % tiles_x;
      end
    end
    written.delete();
    write_count.delete();
    pieces = 0;
    last_pieces = 0;
    read_dones = 0;
    bad_beats = 0;

    @(negedge clk);
    cfg_conv1 = conv1;
    cfg_k = SK_K_W'(k);
    cfg_ho = SK_DIM_W'(ho);
    cfg_wo = SK_DIM_W'(wo);
    cfg_out_addr = SK_ADDR_W'(base);
    cfg_out_ps = SK_STRIDE_W'(ps);
    cfg_out_rs = SK_STRIDE_W'(rs);
    wo_stg_half = half;
    wo_ntiles = 4'(ntiles);
    for (int s = 0; s < 8; s++) begin
      wo_tile_y[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'(ty[s%ntiles]);
      wo_tile_x[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'(tx[s%ntiles]);
    end
    wo_kb0   = SK_KB_W'(kb0);
    wo_nkb   = SK_NKB_W'(nkb);
    wo_valid = 1'b1;
    while (!wo_ready) @(negedge clk);
    @(negedge clk);
    wo_valid = 1'b0;
    while ((last_pieces == 0 || !idle) && waited < PASS_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);

    // Every byte of the pass's pixels inside the layer, once, and no other
    for (int s = 0; s < ntiles; s++) begin
      for (int dy = 0; dy < tile; dy++) begin
        for (int dx = 0; dx < tile; dx++) begin
          int y = tile * ty[s] + dy;
          int x = tile * tx[s] + dx;
          if (y >= ho || x >= wo) continue;
          for (int kbl = 0; kbl < nkb; kbl++) begin
            for (int j = 0; j < 8; j++) begin
              int ch = 8 * (kb0 + kbl) + j;
              int word = conv1 ? (s * 8 + kbl) * 4 + dy : s * 8 + kbl;
              int pos = conv1 ? 8 * dx + j : 8 * (2 * dy + dx) + j;
              longint a = (base + longint'(y) * rs + longint'(x) * ps + ch) & 40'hff_ffff_ffff;
              if (ch >= k) continue;
              expected++;
              if (!write_count.exists(a) || write_count[a] != 1) missing++;
              else if (written[a] != stg_mem[half][word][pos*8+:8]) wrong++;
            end
          end
        end
      end
    end
    check(waited < PASS_TIMEOUT, $sformatf("%s pass ends", conv1 ? "1x1" : "3x3"));
    check(missing == 0 && wrong == 0 && write_count.num() == expected, $sformatf(
          "%s pass K %0d kb0 %0d nkb %0d %0dx%0d: %0d bytes expected, %0d written, %0d missing, %0d wrong",
          conv1 ? "1x1" : "3x3",
          k,
          kb0,
          nkb,
          ho,
          wo,
          expected,
          write_count.num(),
          missing,
          wrong
          ));
    check(last_pieces == 1 && read_dones == 1 && !bad_beats, $sformatf(
          "%s pass: %0d last pieces, %0d read dones, beat counts %s",
          conv1 ? "1x1" : "3x3",
          last_pieces,
          read_dones,
          bad_beats ? "wrong" : "right"
          ));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);
    for (int n = 0; n < N_PASSES; n++) run_pass(n % 2);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_dma_wr failed");
    $finish;
  end

endmodule
