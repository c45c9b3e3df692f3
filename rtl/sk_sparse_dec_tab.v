// ---------------------------------------------------------------------------
// sk_sparse_dec_tab.v : sparse table counts and block-list totals
// ---------------------------------------------------------------------------
module sk_sparse_dec_tab (
    clk,
    rst,
    flush,
    clear,
    conv1,
    len_load,
    len_value,
    cfg_cb,
    nkb,
    beat_valid,
    beat_data,
    beat_index,
    beat_last,
    beat_kb,
    tab_done,
    tab_beats,
    err_guest,
    err_over,
    idle,
    rf_idx,
    rf_blocks,
    cnt_rd_en,
    cnt_rd_kb,
    cnt_rd_guest,
    cnt_rd_data,
    sd_len
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;  // table entries per beat
  localparam integer PCNT_W = 4;  // blocks of one array in one beat, 0 to 8
  localparam integer BBLK_W = 8;  // blocks in one beat, 0 to 128
  localparam integer KBLK_W = 13;  // blocks of one kb, 0 to 4,096
  localparam integer LEN_W = 10;  // blocks of one array in a k-group, 0 to 512
  localparam integer RF_DEPTH = 32;  // (kb_local, chunk) pairs of a k-group
  localparam integer RF_AW = 5;
  localparam integer SPAN_W = 16;  // stream length of one kb in beats
  localparam integer GROUP_DW = SK_NARR * SK_BLKCNT_W;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire clear;
  input wire conv1;
  input wire len_load;
  input wire [SK_BLKCNT_W-1:0] len_value;
  input wire [SK_CB_W-1:0] cfg_cb;
  input wire [SK_NKB_W-1:0] nkb;
  input wire beat_valid;
  input wire [SK_AXI_DW-1:0] beat_data;
  input wire [SK_CHUNK_W-1:0] beat_index;
  input wire beat_last;
  input wire [2:0] beat_kb;
  output wire tab_done;
  output wire [SPAN_W-1:0] tab_beats;
  output wire err_guest;
  output wire err_over;
  output wire idle;
  input wire [RF_AW-1:0] rf_idx;
  output wire [BBLK_W-1:0] rf_blocks;
  input wire cnt_rd_en;
  input wire [2:0] cnt_rd_kb;
  input wire cnt_rd_guest;
  output wire [GROUP_DW-1:0] cnt_rd_data;
  output wire [GROUP_DW-1:0] sd_len;

  function automatic [PCNT_W-1:0] popcount8(input [ENTRIES-1:0] bits);
    integer i;
    begin
      popcount8 = {PCNT_W{1'b0}};
      for (i = 0; i < ENTRIES; i = i + 1) popcount8 = popcount8 + {{(PCNT_W - 1) {1'b0}}, bits[i]};
    end
  endfunction

  // =========================================================================
  // Stage A: entry masks and per-array counts of one beat
  // =========================================================================
  reg                        a_valid_reg;
  reg                        a_last_reg;
  reg  [                2:0] a_kb_reg;
  reg  [ SK_NARR*PCNT_W-1:0] a_home_reg;
  reg  [ SK_NARR*PCNT_W-1:0] a_guest_reg;
  reg                        a_err_reg;

  wire [        ENTRIES-1:0] entry_valid;
  wire [ENTRIES*SK_NARR-1:0] occ;
  wire [ENTRIES*SK_NARR-1:0] guest;
  wire [ SK_NARR*PCNT_W-1:0] home_count;
  wire [ SK_NARR*PCNT_W-1:0] guest_count;
  wire [        ENTRIES-1:0] entry_err;

  // Entries past CB in the last table beat are block data
  genvar e;
  genvar r;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [SK_CB_W-1:0] entry_cb = {1'b0, beat_index, e[2:0]};
      assign entry_valid[e] = entry_cb < cfg_cb;
      assign occ[e*SK_NARR+:SK_NARR] = beat_data[32*e+:SK_NARR] & {SK_NARR{entry_valid[e]}};
      assign guest[e*SK_NARR+:SK_NARR] = beat_data[32*e+16+:SK_NARR] & {SK_NARR{entry_valid[e]}};
      assign entry_err[e] = |(guest[e*SK_NARR+:SK_NARR] & ~occ[e*SK_NARR+:SK_NARR]);
    end

    // Array r takes home blocks of position r and guest blocks of r - 1
    for (r = 0; r < SK_NARR; r = r + 1) begin : g_array
      localparam integer PREV = (r + SK_NARR - 1) % SK_NARR;
      wire [ENTRIES-1:0] home_bits;
      wire [ENTRIES-1:0] guest_bits;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_bit
        assign home_bits[e]  = occ[e*SK_NARR+r] && !guest[e*SK_NARR+r];
        assign guest_bits[e] = occ[e*SK_NARR+PREV] && guest[e*SK_NARR+PREV];
      end
      assign home_count[r*PCNT_W+:PCNT_W]  = popcount8(home_bits);
      assign guest_count[r*PCNT_W+:PCNT_W] = popcount8(guest_bits);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || flush) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= beat_valid;
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      a_last_reg  <= beat_last;
      a_kb_reg    <= beat_kb;
      a_home_reg  <= home_count;
      a_guest_reg <= guest_count;
      a_err_reg   <= |entry_err;
    end
  end

  // =========================================================================
  // Stage B: per (array, kb, guest) counts, array totals, beat total
  // =========================================================================
  reg                                 b_valid_reg;
  reg                                 b_last_reg;
  reg     [               BBLK_W-1:0] b_blocks_reg;
  reg                                 err_guest_reg;
  reg     [        SK_NARR*LEN_W-1:0] len_reg;
  reg     [2*SK_NKB_MAX*GROUP_DW-1:0] cnt_reg;

  reg     [               BBLK_W-1:0] beat_blocks;
  integer                             i;

  always @(*) begin
    beat_blocks = {BBLK_W{1'b0}};
    for (i = 0; i < SK_NARR; i = i + 1) begin
      beat_blocks = beat_blocks + {{(BBLK_W - PCNT_W) {1'b0}}, a_home_reg[i*PCNT_W+:PCNT_W]} +
          {{(BBLK_W - PCNT_W) {1'b0}}, a_guest_reg[i*PCNT_W+:PCNT_W]};
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_last_reg   <= a_last_reg;
      b_blocks_reg <= beat_blocks;
    end
  end

  always @(posedge clk) begin
    if (rst || clear) err_guest_reg <= 1'b0;
    else if (a_valid_reg && a_err_reg) err_guest_reg <= 1'b1;
  end

  // A 1x1 k-group puts the same blocks in every array's list
  generate
    for (r = 0; r < SK_NARR; r = r + 1) begin : g_len
      wire [PCNT_W:0] add = {1'b0, a_home_reg[r*PCNT_W+:PCNT_W]} +
          {1'b0, a_guest_reg[r*PCNT_W+:PCNT_W]};
      always @(posedge clk) begin
        if (rst || clear) begin
          len_reg[r*LEN_W+:LEN_W] <= {LEN_W{1'b0}};
        end else if (len_load) begin
          len_reg[r*LEN_W+:LEN_W] <= {{(LEN_W - SK_BLKCNT_W) {1'b0}}, len_value};
        end else if (a_valid_reg) begin
          len_reg[r*LEN_W+:LEN_W] <= len_reg[r*LEN_W+:LEN_W] + {{(LEN_W - PCNT_W - 1) {1'b0}}, add};
        end
      end
    end

    // Counter (kb_local, guest, array) at ((2 kb_local + guest) x 16 + array) x 7
    for (e = 0; e < 2 * SK_NKB_MAX; e = e + 1) begin : g_cnt_kb
      for (r = 0; r < SK_NARR; r = r + 1) begin : g_cnt_array
        localparam integer BASE = (e * SK_NARR + r) * SK_BLKCNT_W;
        wire [PCNT_W-1:0] add = e[0] ? a_guest_reg[r*PCNT_W+:PCNT_W] : a_home_reg[r*PCNT_W+:PCNT_W];
        always @(posedge clk) begin
          if (clear) begin
            cnt_reg[BASE+:SK_BLKCNT_W] <= {SK_BLKCNT_W{1'b0}};
          end else if (a_valid_reg && a_kb_reg == e[3:1]) begin
            cnt_reg[BASE+:SK_BLKCNT_W] <= cnt_reg[BASE+:SK_BLKCNT_W] +
                {{(SK_BLKCNT_W - PCNT_W) {1'b0}}, add};
          end
        end
      end
    end
  endgenerate

  // =========================================================================
  // Stage C: kb totals, chunk counts and stream length
  // =========================================================================
  reg [KBLK_W-1:0] kb_blocks_reg;
  reg [RF_AW-1:0] rf_wr_reg;
  reg [RF_DEPTH*BBLK_W-1:0] rf_reg;
  reg done_reg;
  reg [SPAN_W-1:0] beats_reg;
  reg over_reg;
  reg [SK_NARR-1:0] over_array;

  wire [KBLK_W-1:0] kb_total = kb_blocks_reg + {{(KBLK_W - BBLK_W) {1'b0}}, b_blocks_reg};
  wire [SPAN_W-1:0] kb_total_w = {{(SPAN_W - KBLK_W) {1'b0}}, kb_total};

  // Stream beats: table (CB div 8), 3 per block, one more for a partial tail
  wire [SPAN_W-1:0] table_full = {{(SPAN_W - SK_CB_W + 3) {1'b0}}, cfg_cb[SK_CB_W-1:3]};
  wire [          SPAN_W-1:0] stream_beats = table_full + {kb_total_w[SPAN_W-2:0], 1'b0} +
      kb_total_w + {{(SPAN_W - 1) {1'b0}}, cfg_cb[2:0] != 3'd0};

  integer n;
  always @(*) begin
    for (n = 0; n < SK_NARR; n = n + 1) begin
      over_array[n] = len_reg[n*LEN_W+:LEN_W] > SK_BLK_MAX[LEN_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst || flush || clear) begin
      kb_blocks_reg <= {KBLK_W{1'b0}};
      rf_wr_reg     <= {RF_AW{1'b0}};
      done_reg      <= 1'b0;
    end else begin
      done_reg <= b_valid_reg && b_last_reg;
      if (b_valid_reg) begin
        kb_blocks_reg <= b_last_reg ? {KBLK_W{1'b0}} : kb_total;
        rf_wr_reg     <= rf_wr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg && b_last_reg) begin
      beats_reg <= stream_beats;
      over_reg  <= |over_array;
    end
  end

  generate
    for (e = 0; e < RF_DEPTH; e = e + 1) begin : g_rf
      always @(posedge clk) begin
        if (b_valid_reg && rf_wr_reg == e[RF_AW-1:0]) rf_reg[e*BBLK_W+:BBLK_W] <= b_blocks_reg;
      end
    end
  endgenerate

  // =========================================================================
  // Expected-count read
  // =========================================================================
  reg [GROUP_DW-1:0] cnt_rd_reg;

  wire [SK_NKB_W-1:0] rd_kb_w = {1'b0, cnt_rd_kb};
  wire conv1_hit = !cnt_rd_guest && rd_kb_w < nkb;
  wire [GROUP_DW-1:0] conv1_counts = conv1_hit ? {SK_NARR{cfg_cb[SK_BLKCNT_W-1:0]}} :
      {GROUP_DW{1'b0}};

  always @(posedge clk) begin
    if (cnt_rd_en) begin
      cnt_rd_reg <= conv1 ? conv1_counts : cnt_reg[{cnt_rd_kb, cnt_rd_guest}*GROUP_DW+:GROUP_DW];
    end
  end

  generate
    for (r = 0; r < SK_NARR; r = r + 1) begin : g_len_out
      assign sd_len[r*SK_BLKCNT_W+:SK_BLKCNT_W] = len_reg[r*LEN_W+:SK_BLKCNT_W];
    end
  endgenerate

  assign tab_done    = done_reg;
  assign tab_beats   = beats_reg;
  assign err_guest   = err_guest_reg;
  assign err_over    = over_reg;
  assign idle        = !a_valid_reg && !b_valid_reg && !done_reg;
  assign rf_blocks   = rf_reg[rf_idx*BBLK_W+:BBLK_W];
  assign cnt_rd_data = cnt_rd_reg;

endmodule
