// ---------------------------------------------------------------------------
// tb_sparse_dec.sv : sparse weight decoder testbench
// ---------------------------------------------------------------------------
module tb_sparse_dec #(
    parameter bit VIA_DMA = 1'b0
);

  `include "sk_defs.vh"

  import "DPI-C" function int sk_model_sparse_mark_dpi(
    input int c,
    input int k,
    input shortint unsigned occ[],
    output shortint unsigned guest[]
  );
  import "DPI-C" function int sk_model_sparse_pack_dpi(
    input int c,
    input int k,
    input shortint u[],
    input shortint unsigned occ[],
    input shortint unsigned guest[],
    output byte unsigned wt[],
    output int wt_bytes
  );

  localparam int MAX_C = 600;
  localparam int MAX_K = 80;
  localparam int MAX_U = MAX_C * MAX_K * 16;
  localparam int MAX_MAPS = 8192;
  localparam int MAX_BYTES = 1 << 20;
  localparam int LOAD_TIMEOUT = 200000;
  localparam int N_RANDOM = 40;
  localparam int N_CONV1 = 16;
  localparam longint ADDR_TOP = 64'd1 << 40;
  localparam longint PAR_BASE = 64'd1 << 38;
  localparam int PAR_BYTES = 1 << 16;

  // =========================================================================
  // Clock, reset and DUT
  // =========================================================================
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic flush = 1'b0;

  always #1 clk = ~clk;

  logic cfg_conv1 = 1'b0;
  logic [SK_CH_W-1:0] cfg_c;
  logic [SK_K_W-1:0] cfg_k;
  logic [SK_CB_W-1:0] cfg_cb;
  logic [SK_ADDR_W-1:0] cfg_wt_addr;
  logic sd_valid = 1'b0;
  wire sd_ready;
  logic sd_first = 1'b0;
  logic sd_again = 1'b0;
  logic [SK_KB_W-1:0] sd_kb0;
  logic [SK_NKB_W-1:0] sd_nkb;
  wire sd_done;
  wire sd_err;
  wire sd_rd_valid;
  logic sd_rd_ready;
  wire [SK_ADDR_W-1:0] sd_rd_addr;
  wire [15:0] sd_rd_beats;
  logic sd_beat_valid;
  wire sd_beat_ready;
  logic [SK_AXI_DW-1:0] sd_beat_data;
  wire [SK_NARR-1:0] wb_wr_en;
  wire [SK_NARR-1:0] wb_wr_lane;
  wire [2*SK_WB_AW-1:0] wb_wr_addr;
  wire [2*SK_WB_DW-1:0] wb_wr_data;
  wire [SK_NARR-1:0] bl_wr_en;
  wire [SK_NARR-1:0] bl_wr_lane;
  wire [2*SK_BL_AW-1:0] bl_wr_addr;
  wire [2*SK_BL_DW-1:0] bl_wr_data;
  logic [SK_NARR-1:0] wb_array_dbe = '0;
  logic [SK_NARR*SK_WB_AW-1:0] wb_array_addr = '0;
  logic [SK_NARR-1:0] bl_array_dbe = '0;
  wire [SK_NARR*SK_BLKCNT_W-1:0] sd_len;
  logic cnt_rd_en = 1'b0;
  logic [2:0] cnt_rd_kb;
  logic cnt_rd_guest;
  wire [SK_NARR*SK_BLKCNT_W-1:0] cnt_rd_data;

  sk_sparse_dec dut (
      .clk          (clk),
      .rst          (rst),
      .flush        (flush),
      .cfg_conv1    (cfg_conv1),
      .cfg_c        (cfg_c),
      .cfg_k        (cfg_k),
      .cfg_cb       (cfg_cb),
      .cfg_wt_addr  (cfg_wt_addr),
      .sd_valid     (sd_valid),
      .sd_ready     (sd_ready),
      .sd_first     (sd_first),
      .sd_again     (sd_again),
      .sd_kb0       (sd_kb0),
      .sd_nkb       (sd_nkb),
      .sd_done      (sd_done),
      .sd_err       (sd_err),
      .sd_rd_valid  (sd_rd_valid),
      .sd_rd_ready  (sd_rd_ready),
      .sd_rd_addr   (sd_rd_addr),
      .sd_rd_beats  (sd_rd_beats),
      .sd_beat_valid(sd_beat_valid),
      .sd_beat_ready(sd_beat_ready),
      .sd_beat_data (sd_beat_data),
      .wb_wr_en     (wb_wr_en),
      .wb_wr_lane   (wb_wr_lane),
      .wb_wr_addr   (wb_wr_addr),
      .wb_wr_data   (wb_wr_data),
      .bl_wr_en     (bl_wr_en),
      .bl_wr_lane   (bl_wr_lane),
      .bl_wr_addr   (bl_wr_addr),
      .bl_wr_data   (bl_wr_data),
      .wb_array_dbe (wb_array_dbe),
      .wb_array_addr(wb_array_addr),
      .bl_array_dbe (bl_array_dbe),
      .sd_len       (sd_len),
      .cnt_rd_en    (cnt_rd_en),
      .cnt_rd_kb    (cnt_rd_kb),
      .cnt_rd_guest (cnt_rd_guest),
      .cnt_rd_data  (cnt_rd_data)
  );

  int n_pass = 0;
  int n_fail = 0;

  function automatic void fail(string what);
    n_fail++;
    $display("FAIL %s", what);
  endfunction

  function automatic int pick(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // =========================================================================
  // Memory model: runs in order, random start latency and beat gaps
  // =========================================================================
  byte unsigned mem[longint];
  byte unsigned pmem[longint];
  longint run_addr[$];
  int run_beats[$];
  int run_wait[$];
  int beat_no = 0;
  int ready_pct = 80;
  int gap_pct = 20;
  int max_latency = 30;
  longint beats_asked = 0;
  longint run_log[$];
  int runs_done = 0;

  function automatic logic [SK_AXI_DW-1:0] mem_beat(longint addr);
    logic [SK_AXI_DW-1:0] data;
    for (int i = 0; i < 32; i++) begin
      longint a = (addr + i) % ADDR_TOP;
      if (a >= PAR_BASE && a < PAR_BASE + PAR_BYTES) data[i*8+:8] = pmem[a];
      else data[i*8+:8] = mem.exists(a) ? mem[a] : 8'h00;
    end
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst && sd_rd_valid && sd_rd_ready) beats_asked += sd_rd_beats;
  end

  generate
    if (!VIA_DMA) begin : g_direct
      always @(posedge clk) begin
        if (rst || flush) begin
          run_addr.delete();
          run_beats.delete();
          run_wait.delete();
          beat_no = 0;
        end else begin
          if (sd_rd_valid && sd_rd_ready) begin
            if (sd_rd_addr[4:0] != 5'd0)
              fail($sformatf("run address %h not beat-aligned", sd_rd_addr));
            if (sd_rd_beats == 16'd0) fail("run of zero beats");
            run_addr.push_back(longint'(sd_rd_addr));
            run_log.push_back(longint'(sd_rd_addr));
            run_beats.push_back(int'(sd_rd_beats));
            run_wait.push_back(pick(0, max_latency));
          end
          if (sd_beat_valid) begin
            beat_no++;
            if (beat_no == run_beats[0]) begin
              runs_done++;
              void'(run_addr.pop_front());
              void'(run_beats.pop_front());
              void'(run_wait.pop_front());
              beat_no = 0;
            end
          end
        end
      end

      always @(negedge clk) begin
        sd_rd_ready   <= !rst && pick(1, 100) <= ready_pct;
        sd_beat_valid <= 1'b0;
        if (!rst && !flush && run_addr.size() != 0) begin
          if (beat_no == 0 && run_wait[0] > 0) begin
            run_wait[0]--;
          end else if (sd_beat_ready && pick(1, 100) > gap_pct) begin
            sd_beat_valid <= 1'b1;
            sd_beat_data  <= mem_beat(run_addr[0] + 32 * beat_no);
          end
        end
      end
    end
  endgenerate

  // =========================================================================
  // DMA path: the decoder's runs through sk_dma to an AXI4 memory, beside
  // parameter fills of the weight client
  // =========================================================================
  logic dma_traffic = 1'b0;
  int   wf_checked = 0;

  generate
    if (VIA_DMA) begin : g_dma
      wire [SK_ADDR_W-1:0] m_axi_awaddr;
      wire [SK_AXI_LENW-1:0] m_axi_awlen;
      wire [2:0] m_axi_awsize;
      wire [1:0] m_axi_awburst;
      wire [3:0] m_axi_awcache;
      wire [2:0] m_axi_awprot;
      wire m_axi_awvalid;
      wire [SK_AXI_DW-1:0] m_axi_wdata;
      wire [SK_AXI_SW-1:0] m_axi_wstrb;
      wire m_axi_wlast;
      wire m_axi_wvalid;
      wire m_axi_bready;
      wire [SK_ADDR_W-1:0] m_axi_araddr;
      wire [SK_AXI_LENW-1:0] m_axi_arlen;
      wire [2:0] m_axi_arsize;
      wire [1:0] m_axi_arburst;
      wire [3:0] m_axi_arcache;
      wire [2:0] m_axi_arprot;
      wire m_axi_arvalid;
      logic m_axi_arready;
      logic [SK_AXI_DW-1:0] m_axi_rdata;
      logic m_axi_rlast;
      logic m_axi_rvalid = 1'b0;
      wire m_axi_rready;
      wire bus_busy;
      wire desc_req_ready;
      wire desc_rsp_valid;
      wire [SK_DESC_W-1:0] desc_rsp_data;
      wire desc_rsp_err;
      wire af_ready;
      wire af_done;
      logic wf_valid = 1'b0;
      wire wf_ready;
      logic [SK_KB_W-1:0] wf_kb0;
      logic [SK_NKB_W-1:0] wf_nkb;
      wire wf_done;
      wire wo_ready;
      wire wo_read_done;
      wire wo_retired;
      wire dma_idle;
      wire bus_wait;
      wire bus_err_valid;
      wire [1:0] bus_err_resp;
      wire [SK_ADDR_W-1:0] bus_err_addr;
      wire bus_timeout;
      wire [SK_ACT_BANKS-1:0] act_wr_en;
      wire act_wr_half;
      wire [SK_ACT_BANKS*SK_ACT_AW-1:0] act_wr_addr;
      wire [SK_ACT_BANKS*SK_ACT_DW-1:0] act_wr_data;
      wire wt_wr_en;
      wire wt_wr_half;
      wire [SK_WT_AW-1:0] wt_wr_row;
      wire [SK_WT_DW-1:0] wt_wr_data;
      wire par_wr_en;
      wire par_wr_half;
      wire [SK_PAR_AW-1:0] par_wr_addr;
      wire [SK_PAR_DW-1:0] par_wr_data;
      wire stg_rd_en;
      wire stg_rd_half;
      wire [SK_STG_AW-1:0] stg_rd_addr;

      sk_dma u_dma (
          .clk           (clk),
          .rst           (rst),
          .m_axi_awaddr  (m_axi_awaddr),
          .m_axi_awlen   (m_axi_awlen),
          .m_axi_awsize  (m_axi_awsize),
          .m_axi_awburst (m_axi_awburst),
          .m_axi_awcache (m_axi_awcache),
          .m_axi_awprot  (m_axi_awprot),
          .m_axi_awvalid (m_axi_awvalid),
          .m_axi_awready (1'b0),
          .m_axi_wdata   (m_axi_wdata),
          .m_axi_wstrb   (m_axi_wstrb),
          .m_axi_wlast   (m_axi_wlast),
          .m_axi_wvalid  (m_axi_wvalid),
          .m_axi_wready  (1'b0),
          .m_axi_bresp   (2'd0),
          .m_axi_bvalid  (1'b0),
          .m_axi_bready  (m_axi_bready),
          .m_axi_araddr  (m_axi_araddr),
          .m_axi_arlen   (m_axi_arlen),
          .m_axi_arsize  (m_axi_arsize),
          .m_axi_arburst (m_axi_arburst),
          .m_axi_arcache (m_axi_arcache),
          .m_axi_arprot  (m_axi_arprot),
          .m_axi_arvalid (m_axi_arvalid),
          .m_axi_arready (m_axi_arready),
          .m_axi_rdata   (m_axi_rdata),
          .m_axi_rresp   (2'd0),
          .m_axi_rlast   (m_axi_rlast),
          .m_axi_rvalid  (m_axi_rvalid),
          .m_axi_rready  (m_axi_rready),
          .timeout_cycles(32'd100000),
          .bus_busy      (bus_busy),
          .desc_req_valid(1'b0),
          .desc_req_ready(desc_req_ready),
          .desc_req_addr ('0),
          .desc_rsp_valid(desc_rsp_valid),
          .desc_rsp_data (desc_rsp_data),
          .desc_rsp_err  (desc_rsp_err),
          .cfg_conv1     (cfg_conv1),
          .cfg_c         (cfg_c),
          .cfg_k         (cfg_k),
          .cfg_cb        (cfg_cb),
          .cfg_h         (SK_DIM_W'(8)),
          .cfg_w         (SK_DIM_W'(8)),
          .cfg_ho        (SK_DIM_W'(8)),
          .cfg_wo        (SK_DIM_W'(8)),
          .cfg_bank_cols (SK_BCOL_W'(2)),
          .cfg_in_addr   ('0),
          .cfg_out_addr  ('0),
          .cfg_wt_addr   (cfg_wt_addr),
          .cfg_par_addr  (SK_ADDR_W'(PAR_BASE)),
          .cfg_in_ps     ('0),
          .cfg_in_rs     ('0),
          .cfg_out_ps    ('0),
          .cfg_out_rs    ('0),
          .af_valid      (1'b0),
          .af_ready      (af_ready),
          .af_half       (1'b0),
          .af_iy0        ('0),
          .af_ix0        ('0),
          .af_rows       ('0),
          .af_cols       ('0),
          .af_ly0        ('0),
          .af_lx0        ('0),
          .af_done       (af_done),
          .wf_valid      (wf_valid),
          .wf_ready      (wf_ready),
          .wf_half       (1'b0),
          .wf_kb0        (wf_kb0),
          .wf_nkb        (wf_nkb),
          .wf_cb0        ('0),
          .wf_ncb        ('0),
          .wf_rows       (1'b0),
          .wf_par        (1'b1),
          .wf_row0       ('0),
          .wf_done       (wf_done),
          .sd_rd_valid   (sd_rd_valid),
          .sd_rd_ready   (sd_rd_ready),
          .sd_rd_addr    (sd_rd_addr),
          .sd_rd_beats   (sd_rd_beats),
          .sd_beat_valid (sd_beat_valid),
          .sd_beat_ready (sd_beat_ready),
          .sd_beat_data  (sd_beat_data),
          .wo_valid      (1'b0),
          .wo_ready      (wo_ready),
          .wo_stg_half   (1'b0),
          .wo_ntiles     ('0),
          .wo_tile_y     ('0),
          .wo_tile_x     ('0),
          .wo_kb0        ('0),
          .wo_nkb        ('0),
          .wo_read_done  (wo_read_done),
          .wo_retired    (wo_retired),
          .dma_stop      (flush),
          .unit_clear    (1'b0),
          .dma_idle      (dma_idle),
          .bus_wait      (bus_wait),
          .bus_err_valid (bus_err_valid),
          .bus_err_resp  (bus_err_resp),
          .bus_err_addr  (bus_err_addr),
          .bus_timeout   (bus_timeout),
          .act_wr_en     (act_wr_en),
          .act_wr_half   (act_wr_half),
          .act_wr_addr   (act_wr_addr),
          .act_wr_data   (act_wr_data),
          .wt_wr_en      (wt_wr_en),
          .wt_wr_half    (wt_wr_half),
          .wt_wr_row     (wt_wr_row),
          .wt_wr_data    (wt_wr_data),
          .par_wr_en     (par_wr_en),
          .par_wr_half   (par_wr_half),
          .par_wr_addr   (par_wr_addr),
          .par_wr_data   (par_wr_data),
          .stg_rd_en     (stg_rd_en),
          .stg_rd_half   (stg_rd_half),
          .stg_rd_addr   (stg_rd_addr),
          .stg_rd_data   ('0)
      );

      // AXI4 memory: bursts in order, random latency, gaps and AR stalls
      longint burst_addr[$];
      int burst_len[$];
      int burst_wait[$];
      int rbeat = 0;
      bit pending = 1'b0;

      // A beat is offered at the negedge and stays until the posedge that
      // takes it
      always @(posedge clk) begin
        if (rst) begin
          burst_addr.delete();
          burst_len.delete();
          burst_wait.delete();
          rbeat   = 0;
          pending = 1'b0;
        end else begin
          if (m_axi_arvalid && m_axi_arready) begin
            burst_addr.push_back(longint'(m_axi_araddr));
            burst_len.push_back(int'(m_axi_arlen) + 1);
            burst_wait.push_back(pick(0, max_latency));
          end
          if (m_axi_rvalid && m_axi_rready) begin
            pending = 1'b0;
            rbeat++;
            if (rbeat == burst_len[0]) begin
              void'(burst_addr.pop_front());
              void'(burst_len.pop_front());
              void'(burst_wait.pop_front());
              rbeat = 0;
            end
          end
        end
      end

      always @(negedge clk) begin
        m_axi_arready <= !rst && pick(1, 100) <= ready_pct;
        if (rst) begin
          m_axi_rvalid <= 1'b0;
        end else if (!pending) begin
          m_axi_rvalid <= 1'b0;
          if (burst_addr.size() != 0) begin
            if (rbeat == 0 && burst_wait[0] > 0) begin
              burst_wait[0]--;
            end else if (pick(1, 100) > gap_pct) begin
              m_axi_rvalid <= 1'b1;
              m_axi_rdata  <= mem_beat(burst_addr[0] + 32 * rbeat);
              m_axi_rlast  <= rbeat == burst_len[0] - 1;
              pending = 1'b1;
            end
          end
        end
      end

      // Parameter fills of random kbs while the decoder loads. A fill cut
      // by a stop has no done and is not checked.
      logic [SK_PAR_DW-1:0] par_seen[8];

      always @(posedge clk) begin
        if (par_wr_en) par_seen[par_wr_addr] = par_wr_data;
      end

      initial begin
        for (int i = 0; i < PAR_BYTES; i++) pmem[PAR_BASE+i] = byte'($urandom);
        forever begin
          int kb0;
          int nkb;
          int waited;
          @(negedge clk);
          waited = 0;
          if (!dma_traffic || rst) continue;
          kb0 = pick(0, 100);
          nkb = pick(1, 8);
          wf_kb0   <= SK_KB_W'(kb0);
          wf_nkb   <= SK_NKB_W'(nkb);
          wf_valid <= 1'b1;
          @(negedge clk);
          while (!wf_ready && !flush && !rst) @(negedge clk);
          @(negedge clk);
          wf_valid <= 1'b0;
          while (!wf_done && !flush && !rst && waited < LOAD_TIMEOUT) begin
            @(negedge clk);
            waited++;
          end
          if (flush || rst) continue;
          if (!wf_done) begin
            fail("parameter fill beside the decoder did not end");
            continue;
          end
          @(negedge clk);
          for (int kl = 0; kl < nkb; kl++) begin
            for (int j = 0; j < 8; j++) begin
              longint a;
              logic [SK_PARAM_W-1:0] want;
              a = PAR_BASE + 16 * (8 * (kb0 + kl) + j);
              want = {
                pmem[a+8][5:0],
                pmem[a+7],
                pmem[a+6],
                pmem[a+5],
                pmem[a+4],
                pmem[a+3],
                pmem[a+2],
                pmem[a+1],
                pmem[a]
              };
              if (par_seen[kl][j*SK_PARAM_W+:SK_PARAM_W] !== want)
                fail($sformatf("parameter fill kb %0d channel %0d differs", kb0 + kl, j));
            end
          end
          wf_checked++;
          repeat (pick(0, 50)) @(negedge clk);
        end
      end
    end
  endgenerate

  // =========================================================================
  // Shadow banks and lists, with a write count per word
  // =========================================================================
  logic [SK_WB_DW-1:0] bank[SK_NARR][256];
  int bank_writes[SK_NARR][256];
  logic [SK_BL_DW-1:0] list[SK_NARR][64];
  int list_writes[SK_NARR][64];

  task automatic clear_shadow();
    for (int r = 0; r < SK_NARR; r++) begin
      for (int a = 0; a < 256; a++) bank_writes[r][a] = 0;
      for (int a = 0; a < 64; a++) list_writes[r][a] = 0;
    end
  endtask

  // Each array takes its write from the port its lane bit names
  always @(posedge clk) begin
    for (int r = 0; r < SK_NARR; r++) begin
      if (wb_wr_en[r]) begin
        logic [SK_WB_AW-1:0] a;
        a = wb_wr_addr[wb_wr_lane[r]*SK_WB_AW+:SK_WB_AW];
        bank[r][a] = wb_wr_data[wb_wr_lane[r]*SK_WB_DW+:SK_WB_DW];
        bank_writes[r][a]++;
      end
      if (bl_wr_en[r]) begin
        logic [SK_BL_AW-1:0] a;
        a = bl_wr_addr[bl_wr_lane[r]*SK_BL_AW+:SK_BL_AW];
        list[r][a] = bl_wr_data[bl_wr_lane[r]*SK_BL_DW+:SK_BL_DW];
        list_writes[r][a]++;
      end
    end
  end

  // =========================================================================
  // Layer and expected lists
  // =========================================================================
  shortint u[MAX_U];
  shortint unsigned occ[MAX_MAPS];
  shortint unsigned guest[MAX_MAPS];
  byte unsigned stream[MAX_BYTES];
  int stream_bytes;

  int lay_c;
  int lay_k;
  int lay_cb;
  int lay_kb;
  int lay_nkb;
  longint lay_addr;
  byte signed conv1_wt[];

  // Expected entries of one k-group, in list order
  logic [SK_BL_DW-1:0] exp_entry[SK_NARR][$];
  logic [SK_WB_DW-1:0] exp_word[SK_NARR][$];
  int exp_count[SK_NARR][8][2];

  function automatic int group_kbs(int kb0);
    return (lay_kb - kb0 < lay_nkb) ? lay_kb - kb0 : lay_nkb;
  endfunction

  function automatic logic [SK_U_W-1:0] weight3(int kb, int cb, int p, int ci, int co);
    int k = 8 * kb + co;
    int c = 8 * cb + ci;
    if (k >= lay_k || c >= lay_c) return '0;
    return SK_U_W'(u[(k*lay_c+c)*16+p]);
  endfunction

  function automatic logic [SK_U_W-1:0] weight1(int kb, int cb, int ci, int co);
    byte signed w = conv1_wt[(kb*lay_cb+cb)*64+ci*8+co];
    return SK_U_W'(int'(w));
  endfunction

  // One block's four words, row q in the low half and row q + 4 in the high
  task automatic push_block(int r, logic [SK_BL_DW-1:0] entry,
                            logic [SK_NROW*SK_WB_ROW_DW-1:0] rows);
    exp_entry[r].push_back(entry);
    for (int q = 0; q < 4; q++) begin
      exp_word[r].push_back(
          {rows[(q+4)*SK_WB_ROW_DW+:SK_WB_ROW_DW], rows[q*SK_WB_ROW_DW+:SK_WB_ROW_DW]});
    end
  endtask

  task automatic expect_group(int kb0, bit conv1);
    int nkb = group_kbs(kb0);
    int chunks = (lay_cb + 7) / 8;
    for (int r = 0; r < SK_NARR; r++) begin
      exp_entry[r].delete();
      exp_word[r].delete();
      for (int kb = 0; kb < 8; kb++) exp_count[r][kb] = '{0, 0};
    end
    for (int j = 0; j < chunks; j++) begin
      for (int kl = 0; kl < nkb; kl++) begin
        for (int cb = 8 * j; cb < 8 * j + 8 && cb < lay_cb; cb++) begin
          logic [SK_NROW*SK_WB_ROW_DW-1:0] rows;
          if (conv1) begin
            for (int i = 0; i < 64; i++)
            rows[i*SK_U_W+:SK_U_W] = weight1(kb0 + kl, cb, i / 8, i % 8);
            for (int r = 0; r < SK_NARR; r++) begin
              push_block(r, {1'b0, 3'(kl), 8'(cb)}, rows);
              exp_count[r][kl][0]++;
            end
          end else begin
            int map = (kb0 + kl) * lay_cb + cb;
            for (int p = 0; p < 16; p++) begin
              bit g;
              int r;
              if (!occ[map][p]) continue;
              g = guest[map][p];
              r = g ? (p + 1) % 16 : p;
              for (int i = 0; i < 64; i++)
              rows[i*SK_U_W+:SK_U_W] = weight3(kb0 + kl, cb, p, i / 8, i % 8);
              push_block(r, {g, 3'(kl), 8'(cb)}, rows);
              exp_count[r][kl][g]++;
            end
          end
        end
      end
    end
  endtask

  // =========================================================================
  // Load and check
  // =========================================================================
  int load_cycles;

  task automatic run_load(bit first, bit again, int kb0, int nkb, output bit err,
                          output bit timed_out);
    int cycles = 0;
    clear_shadow();
    beats_asked = 0;
    @(negedge clk);
    while (!sd_ready) @(negedge clk);
    sd_valid <= 1'b1;
    sd_first <= first;
    sd_again <= again;
    sd_kb0   <= SK_KB_W'(kb0);
    sd_nkb   <= SK_NKB_W'(nkb);
    @(negedge clk);
    sd_valid <= 1'b0;
    timed_out = 1'b0;
    while (!sd_done) begin
      @(negedge clk);
      cycles++;
      if (cycles > LOAD_TIMEOUT) begin
        timed_out = 1'b1;
        break;
      end
    end
    err = sd_err;
    load_cycles = cycles;
  endtask

  // One block list entry: written exactly as often as wanted, and with the
  // expected value when written
  task automatic check_entry(string name, int r, int i, int want, inout int bad);
    if (list_writes[r][i] != want) begin
      if (bad++ < 4)
        fail($sformatf(
             "%s array %0d list entry %0d written %0d times", name, r, i, list_writes[r][i]));
    end else if (want == 1 && list[r][i] !== exp_entry[r][i]) begin
      if (bad++ < 4)
        fail($sformatf("%s array %0d list entry %0d is %h, expected %h", name, r, i, list[r][i],
                       exp_entry[r][i]));
    end
  endtask

  task automatic check_group(string name, int nkb);
    int bad = 0;
    for (int r = 0; r < SK_NARR; r++) begin
      int n = exp_entry[r].size();
      if (int'(sd_len[r*SK_BLKCNT_W+:SK_BLKCNT_W]) != n) begin
        if (bad++ < 4)
          fail($sformatf(
               "%s array %0d sd_len %0d, expected %0d",
               name,
               r,
               sd_len[r*SK_BLKCNT_W+:SK_BLKCNT_W],
               n
               ));
      end
      for (int i = 0; i < 64; i++) begin
        int want = i < n ? 1 : 0;
        check_entry(name, r, i, want, bad);
      end
      for (int a = 0; a < 256; a++) begin
        int want = a < 4 * n ? 1 : 0;
        if (bank_writes[r][a] != want) begin
          if (bad++ < 4)
            fail($sformatf(
                 "%s array %0d bank word %0d written %0d times", name, r, a, bank_writes[r][a]));
        end else if (want == 1 && bank[r][a] !== exp_word[r][a]) begin
          if (bad++ < 4) fail($sformatf("%s array %0d bank word %0d differs", name, r, a));
        end
      end
    end

    // Expected counts per (kb_local, guest), one cycle after the request
    for (int kl = 0; kl < 8; kl++) begin
      for (int g = 0; g < 2; g++) begin
        @(negedge clk);
        cnt_rd_en    <= 1'b1;
        cnt_rd_kb    <= 3'(kl);
        cnt_rd_guest <= 1'(g);
        @(negedge clk);
        cnt_rd_en <= 1'b0;
        for (int r = 0; r < SK_NARR; r++) begin
          int want = exp_count[r][kl][g];
          if (int'(cnt_rd_data[r*SK_BLKCNT_W+:SK_BLKCNT_W]) != want) begin
            if (bad++ < 4)
              fail($sformatf(
                   "%s count (array %0d, kb %0d, guest %0d) is %0d, expected %0d",
                   name,
                   r,
                   kl,
                   g,
                   cnt_rd_data[r*SK_BLKCNT_W+:SK_BLKCNT_W],
                   want
                   ));
          end
        end
      end
    end
    if (bad == 0) n_pass++;
    else if (bad > 4) fail($sformatf("%s: %0d mismatches in all", name, bad));
  endtask

  // =========================================================================
  // Stimulus
  // =========================================================================
  function automatic int rule_nkb(int cb);
    int n = 64 / cb;
    return n < 1 ? 1 : (n > 8 ? 8 : n);
  endfunction

  function automatic void set_layer(int c, int k, longint addr, bit conv1);
    lay_c       = c;
    lay_k       = k;
    lay_cb      = (c + 7) / 8;
    lay_kb      = (k + 7) / 8;
    lay_nkb     = rule_nkb(lay_cb);
    lay_addr    = addr;
    cfg_conv1   = conv1;
    cfg_c       = SK_CH_W'(c);
    cfg_k       = VIA_DMA ? SK_K_W'(4096) : SK_K_W'(k);
    cfg_cb      = SK_CB_W'(lay_cb);
    cfg_wt_addr = SK_ADDR_W'(addr);
  endfunction

  // Largest per-array block count of any k-group
  function automatic int busiest();
    int most = 0;
    for (int kb0 = 0; kb0 < lay_kb; kb0 += lay_nkb) begin
      int count[SK_NARR] = '{default: 0};
      for (int kb = kb0; kb < kb0 + group_kbs(kb0); kb++)
      for (int cb = 0; cb < lay_cb; cb++)
      for (int p = 0; p < 16; p++)
      if (occ[kb*lay_cb+cb][p]) count[guest[kb*lay_cb+cb][p]?(p+1)%16 : p]++;
      foreach (count[r]) if (count[r] > most) most = count[r];
    end
    return most;
  endfunction

  function automatic void fill_u();
    for (int i = 0; i < lay_c * lay_k * 16; i++) u[i] = shortint'(pick(0, 4095) - 2048);
  endfunction

  // Occupancy at a percentage, with balanced or random guest marks
  function automatic void make_maps(int pct, bit balanced);
    int maps = lay_kb * lay_cb;
    for (int i = 0; i < maps; i++) begin
      occ[i]   = '0;
      guest[i] = '0;
      for (int p = 0; p < 16; p++) if (pick(1, 100) <= pct) occ[i][p] = 1'b1;
    end
    if (balanced) begin
      if (sk_model_sparse_mark_dpi(lay_c, lay_k, occ, guest) != 0)
        for (int i = 0; i < maps; i++) guest[i] = '0;
    end else begin
      for (int i = 0; i < maps; i++) guest[i] = occ[i] & 16'($urandom);
    end
  endfunction

  function automatic void place_stream();
    int rc = sk_model_sparse_pack_dpi(lay_c, lay_k, u, occ, guest, stream, stream_bytes);
    if (rc != 0) begin
      fail($sformatf("model pack returned %0d", rc));
      stream_bytes = 0;
    end
    mem.delete();
    for (int i = 0; i < stream_bytes; i++) mem[(lay_addr+i)%ADDR_TOP] = stream[i];
  endfunction

  function automatic void place_conv1();
    conv1_wt = new[lay_kb * lay_cb * 64];
    mem.delete();
    foreach (conv1_wt[i]) begin
      conv1_wt[i] = byte'($urandom);
      mem[lay_addr+i] = byte'(conv1_wt[i]);
    end
  endfunction

  // Every k-group in turn, some reloaded with sd_again
  task automatic run_layer(string name, bit conv1);
    bit err;
    bit timed_out;
    for (int kb0 = 0; kb0 < lay_kb; kb0 += lay_nkb) begin
      int nkb = group_kbs(kb0);
      int reps = pick(1, 4) == 1 ? 2 : 1;
      expect_group(kb0, conv1);
      for (int rep = 0; rep < reps; rep++) begin
        string tag = $sformatf("%s kb0 %0d%s", name, kb0, rep ? " again" : "");
        run_load(kb0 == 0, rep != 0, kb0, nkb, err, timed_out);
        if (timed_out) begin
          fail($sformatf("%s: load did not end", tag));
          return;
        end
        if (err) begin
          fail($sformatf("%s: unexpected sd_err", tag));
          return;
        end
        check_group(tag, nkb);
      end
    end
  endtask

  task automatic random_conv3(int index);
    int pct;
    bit balanced;
    int tries = 0;
    set_layer(pick(1, 300), pick(1, 80), longint'(pick(0, 1 << 20)) * 32 + (longint'(pick(0, 3
              )) << 36), 1'b0);
    fill_u();
    pct = pick(10, 90);
    balanced = pick(0, 1);
    make_maps(pct, balanced);
    while (busiest() > SK_BLK_MAX && tries < 20) begin
      pct = pct / 2 + 1;
      make_maps(pct, balanced);
      tries++;
    end
    place_stream();
    run_layer($sformatf(
              "conv3 %0d (C %0d K %0d occ %0d%% %s)",
              index,
              lay_c,
              lay_k,
              pct,
              balanced ? "balanced" : "random marks"
              ), 1'b0);
  endtask

  task automatic random_conv1(int index);
    set_layer(pick(1, 300), pick(1, 80), longint'(pick(0, 1 << 20)) * 32, 1'b1);
    place_conv1();
    run_layer($sformatf("conv1 %0d (C %0d K %0d)", index, lay_c, lay_k), 1'b1);
  endtask

  // One load that must end with sd_err
  task automatic expect_error(string name);
    bit err;
    bit timed_out;
    run_load(1'b1, 1'b0, 0, group_kbs(0), err, timed_out);
    if (timed_out) fail($sformatf("%s: load did not end", name));
    else if (!err) fail($sformatf("%s: no sd_err", name));
    else if (!VIA_DMA && run_addr.size() != 0)
      fail($sformatf("%s: done with runs outstanding", name));
    else n_pass++;
  endtask

  task automatic format_errors();
    bit err;
    bit timed_out;

    // Error 1: a GUEST bit where OCC is clear, in the second kb of the group
    set_layer(70, 24, 64'h1000, 1'b0);
    fill_u();
    make_maps(40, 1'b1);
    place_stream();
    begin
      longint start1;
      int blocks = 0;
      for (int cb = 0; cb < lay_cb; cb++) blocks += $countones(occ[cb]);
      start1 = lay_addr + 32 * ((4 * lay_cb + 96 * blocks + 31) / 32);
      for (int cb = 0; cb < lay_cb; cb++) begin
        if (occ[lay_cb+cb] != 16'hffff) begin
          for (int p = 0; p < 16; p++) begin
            if (!occ[lay_cb+cb][p]) begin
              mem[start1+4*cb+2+p/8] = mem[start1+4*cb+2+p/8] | byte'(1 << (p % 8));
              break;
            end
          end
          break;
        end
      end
    end
    expect_error("guest without occupancy");

    // Error 2: position 15 as guest and position 0 at home give array 0 76
    // blocks
    set_layer(300, 8, 64'h20000, 1'b0);
    fill_u();
    for (int cb = 0; cb < lay_cb; cb++) begin
      occ[cb]   = 16'h8001;
      guest[cb] = 16'h8000;
    end
    place_stream();
    expect_error("array count past 64");

    // Error 3: a stream that ends past 2^40
    set_layer(16, 8, ADDR_TOP - 64, 1'b0);
    fill_u();
    occ[0]   = 16'h00ff;
    guest[0] = 16'h0000;
    occ[1]   = 16'h0f00;
    guest[1] = 16'h0100;
    place_stream();
    expect_error("stream past the top of the address space");

    // The same stream ending exactly at 2^40 loads
    set_layer(16, 8, ADDR_TOP - stream_bytes, 1'b0);
    place_stream();
    run_layer("stream ending at the top of the address space", 1'b0);

    // A 1x1 k-group whose lists would pass 64 entries
    set_layer(530, 8, 64'h40000, 1'b1);
    place_conv1();
    expect_error("1x1 k-group past 64 blocks");
  endtask

  // Flush at a random point of a load, then a clean load of the same layer
  task automatic flush_mid_load(int index);
    int wait_cycles;
    set_layer(pick(60, 300), pick(8, 40), 64'h8000 * index, 1'b0);
    fill_u();
    make_maps(30, 1'b1);
    place_stream();
    @(negedge clk);
    while (!sd_ready) @(negedge clk);
    sd_valid <= 1'b1;
    sd_first <= 1'b1;
    sd_again <= 1'b0;
    sd_kb0   <= '0;
    sd_nkb   <= SK_NKB_W'(group_kbs(0));
    @(negedge clk);
    sd_valid <= 1'b0;
    wait_cycles = pick(1, 400);
    repeat (wait_cycles) begin
      @(negedge clk);
      if (sd_done) break;
    end
    flush <= 1'b1;
    @(negedge clk);
    flush <= 1'b0;
    repeat (2) @(negedge clk);
    if (!sd_ready) fail($sformatf("flush %0d: not idle two cycles after the flush", index));
    if (wb_wr_en != '0 || sd_rd_valid)
      fail($sformatf("flush %0d: still active after the flush", index));
    run_layer($sformatf("after flush %0d (at cycle %0d)", index, wait_cycles), 1'b0);
  endtask

  // Reset at a random point of a load, and the next command raised in the
  // first cycle after the reset ends
  task automatic reset_mid_load(int index);
    int wait_cycles;
    int cycles = 0;
    set_layer(pick(60, 300), pick(8, 40), 64'h10000 * index, 1'b0);
    fill_u();
    make_maps(30, 1'b1);
    place_stream();
    @(negedge clk);
    while (!sd_ready) @(negedge clk);
    sd_valid <= 1'b1;
    sd_first <= 1'b1;
    sd_again <= 1'b0;
    sd_kb0   <= '0;
    sd_nkb   <= SK_NKB_W'(group_kbs(0));
    @(negedge clk);
    sd_valid <= 1'b0;
    wait_cycles = pick(1, 400);
    repeat (wait_cycles) @(negedge clk);
    rst <= 1'b1;
    repeat (pick(
        1, 4
    )) begin
      @(negedge clk);
      if (sd_ready || sd_rd_valid || sd_beat_ready || wb_wr_en != '0)
        fail($sformatf("reset %0d: a port is active in reset", index));
    end
    rst <= 1'b0;
    expect_group(0, 1'b0);
    clear_shadow();
    sd_valid <= 1'b1;
    @(negedge clk);
    while (!sd_ready) @(negedge clk);
    @(negedge clk);
    sd_valid <= 1'b0;
    while (!sd_done && cycles < LOAD_TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (!sd_done) fail($sformatf("reset %0d: load after the reset did not end", index));
    else if (sd_err) fail($sformatf("reset %0d: unexpected sd_err", index));
    else check_group($sformatf("after reset %0d (at cycle %0d)", index, wait_cycles), group_kbs(0));
  endtask

  // Load rate with a memory that never stalls
  task automatic rate_check();
    bit err;
    bit timed_out;
    int blocks = 0;
    set_layer(64, 64, 64'h100000, 1'b0);
    fill_u();
    make_maps(40, 1'b1);
    place_stream();
    ready_pct = 100;
    gap_pct = 0;
    max_latency = 0;
    expect_group(0, 1'b0);
    for (int r = 0; r < SK_NARR; r++) blocks += exp_entry[r].size();
    run_load(1'b1, 1'b0, 0, group_kbs(0), err, timed_out);
    check_group("rate layer", group_kbs(0));
    $display(
        "INFO 64x64 k-group at 40%% occupancy: %0d blocks, %0d beats asked, %0d cycles (%0.2f cycles per block)",
        blocks, beats_asked, load_cycles, real'(load_cycles) / real'(blocks));
    ready_pct = 80;
    gap_pct = 20;
    max_latency = 30;
  endtask

  // Table bytes rewritten in memory once every table of the k-group has
  // been read: the load must keep the layout of that first read
  task automatic table_change(int index);
    bit err;
    bit timed_out;
    int nkb;
    set_layer(pick(60, 300), pick(16, 64), 64'h200000 + 64'h40000 * index, 1'b0);
    fill_u();
    make_maps(pick(20, 45), 1'(pick(0, 1)));
    while (busiest() > SK_BLK_MAX) make_maps(20, 1'b1);
    place_stream();
    nkb = group_kbs(0);
    expect_group(0, 1'b0);
    run_log.delete();
    runs_done = 0;
    fork
      run_load(1'b1, 1'b0, 0, nkb, err, timed_out);
      begin
        int changed = 0;
        @(negedge clk);
        while (runs_done < nkb && !sd_done) @(negedge clk);
        for (int kl = 0; kl < nkb && kl < run_log.size(); kl++) begin
          for (int i = 0; i < 4 * lay_cb; i++) begin
            mem[(run_log[kl]+i)%ADDR_TOP] = byte'($urandom);
            changed++;
          end
        end
        if (changed == 0) fail($sformatf("table change %0d: no table read seen", index));
      end
    join
    if (timed_out) fail($sformatf("table change %0d: load did not end", index));
    else if (err) fail($sformatf("table change %0d: sd_err, the tables read first were valid", index));
    else check_group($sformatf("table change %0d (C %0d K %0d)", index, lay_c, lay_k), nkb);
  endtask

  // Expected list of one array after a repair: its entries rewritten once,
  // no other list or bank word written
  task automatic check_repair(string name, logic [SK_NARR-1:0] arrays);
    int bad = 0;
    if (beats_asked != 0) begin
      bad++;
      fail($sformatf("%s: %0d beats read from memory", name, beats_asked));
    end
    for (int r = 0; r < SK_NARR; r++) begin
      int n = arrays[r] ? exp_entry[r].size() : 0;
      for (int i = 0; i < 64; i++) begin
        int want = i < n ? 1 : 0;
        check_entry(name, r, i, want, bad);
      end
      for (int a = 0; a < 256; a++) begin
        if (bank_writes[r][a] != 0 && bad++ < 4)
          fail($sformatf("%s array %0d bank word %0d written", name, r, a));
      end
      if (int'(sd_len[r*SK_BLKCNT_W+:SK_BLKCNT_W]) != exp_entry[r].size() && bad++ < 4)
        fail($sformatf("%s array %0d sd_len changed", name, r));
    end
    if (bad == 0) n_pass++;
  endtask

  task automatic pulse_errors(logic [SK_NARR-1:0] lists, logic [SK_NARR-1:0] banks);
    @(negedge clk);
    bl_array_dbe <= lists;
    wb_array_dbe <= banks;
    @(negedge clk);
    bl_array_dbe <= '0;
    wb_array_dbe <= '0;
    repeat (pick(1, 5)) @(negedge clk);
  endtask

  // List double errors after a whole 3x3 load: the lists of the failing
  // arrays are rebuilt from the kept rows without a memory read; with a bank
  // error too, a 1x1 k-group, or a kept row that fails its own check, the
  // k-group is loaded again
  int repair_cycles_max = 0;

  task automatic list_repair(int index);
    bit err;
    bit timed_out;
    logic [SK_NARR-1:0] arrays;
    int nkb;
    int kb0;
    string name;
    set_layer(pick(8, 300), pick(8, 64), 64'h400000 + 64'h40000 * index, 1'b0);
    fill_u();
    make_maps(pick(20, 60), 1'b1);
    while (busiest() > SK_BLK_MAX) make_maps(20, 1'b1);
    place_stream();
    kb0 = 0;
    nkb = group_kbs(kb0);
    name = $sformatf("list repair %0d (C %0d K %0d kb0 %0d)", index, lay_c, lay_k, kb0);
    expect_group(kb0, 1'b0);
    run_load(1'b1, 1'b0, kb0, nkb, err, timed_out);
    if (timed_out || err) begin
      fail($sformatf("%s: first load failed", name));
      return;
    end
    check_group(name, nkb);

    // Lists only, one to three arrays, corrupted in the shadow
    arrays = '0;
    repeat (pick(1, 3)) arrays[pick(0, SK_NARR - 1)] = 1'b1;
    pulse_errors(arrays, '0);
    for (int r = 0; r < SK_NARR; r++)
    if (arrays[r]) for (int i = 0; i < 64; i++) list[r][i] = SK_BL_DW'($urandom);
    run_load(1'b0, 1'b1, kb0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: repair did not end cleanly", name));
    else check_repair(name, arrays);
    if (load_cycles > repair_cycles_max) repair_cycles_max = load_cycles;
    $display("INFO %s: arrays %h rebuilt in %0d cycles", name, arrays, load_cycles);

    // A bank error as well: whole reload
    pulse_errors(arrays, SK_NARR'(1) << pick(0, SK_NARR - 1));
    run_load(1'b0, 1'b1, kb0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: reload after a bank error failed", name));
    else begin
      if (beats_asked == 0) fail($sformatf("%s: no reload after a bank error", name));
      check_group({name, " bank error"}, nkb);
    end

    // A kept row with a double error: the repair gives up and reloads
    dut.u_row.u_ram.mem[0][5]  = ~dut.u_row.u_ram.mem[0][5];
    dut.u_row.u_ram.mem[0][40] = ~dut.u_row.u_ram.mem[0][40];
    pulse_errors(arrays, '0);
    run_load(1'b0, 1'b1, kb0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: reload after a bad kept row failed", name));
    else begin
      if (beats_asked == 0) fail($sformatf("%s: no reload after a bad kept row", name));
      check_group({name, " bad kept row"}, nkb);
    end

    // A single-bit error in a kept row is corrected
    dut.u_row.u_ram.mem[0][7] = ~dut.u_row.u_ram.mem[0][7];
    pulse_errors(arrays, '0);
    run_load(1'b0, 1'b1, kb0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: repair over a corrected row failed", name));
    else check_repair({name, " corrected row"}, arrays);
  endtask

  // Bank double errors reported by the walkers, one word per entry of
  // arrays and words, each in its own cycle
  task automatic pulse_banks(int arrays[$], int words[$]);
    foreach (arrays[i]) begin
      @(negedge clk);
      wb_array_dbe <= SK_NARR'(1) << arrays[i];
      wb_array_addr <= '0;
      wb_array_addr[arrays[i]*SK_WB_AW+:SK_WB_AW] <= SK_WB_AW'(words[i]);
      @(negedge clk);
      wb_array_dbe <= '0;
    end
    repeat (pick(1, 5)) @(negedge clk);
  endtask

  // Expected state after a block refetch: the block's four bank words and
  // its list entry written once with the loaded values, nothing else
  // written, and one block run read from memory
  task automatic check_refetch(string name, int array, int block);
    int bad = 0;
    int run = 3 + ((lay_cb % 8) != 0 ? 1 : 0);
    if (beats_asked != run) begin
      bad++;
      fail($sformatf("%s: %0d beats read from memory, expected %0d", name, beats_asked, run));
    end
    for (int r = 0; r < SK_NARR; r++) begin
      for (int i = 0; i < 64; i++) begin
        int want = (r == array && i == block) ? 1 : 0;
        check_entry(name, r, i, want, bad);
      end
      for (int a = 0; a < 256; a++) begin
        int want = (r == array && a / 4 == block) ? 1 : 0;
        if (bank_writes[r][a] != want) begin
          if (bad++ < 4)
            fail($sformatf(
                 "%s array %0d bank word %0d written %0d times", name, r, a, bank_writes[r][a]));
        end else if (bank[r][a] !== exp_word[r][a] && a < 4 * exp_entry[r].size()) begin
          if (bad++ < 4) fail($sformatf("%s array %0d bank word %0d differs", name, r, a));
        end
      end
      if (int'(sd_len[r*SK_BLKCNT_W+:SK_BLKCNT_W]) != exp_entry[r].size() && bad++ < 4)
        fail($sformatf("%s array %0d sd_len changed", name, r));
    end
    if (bad == 0) n_pass++;
  endtask

  // Bank double errors after a whole 3x3 load: one bad block, reported once
  // or several times, is read again alone, at the stream address that the
  // kept rows give; bad words in two blocks load the k-group again
  int refetch_cycles_max = 0;

  task automatic bank_refetch(int index);
    bit err;
    bit timed_out;
    int nkb;
    int array;
    int block;
    int other;
    int arrays[$];
    int words[$];
    string name;
    set_layer(pick(8, 300), pick(8, 64), 64'h600000 + 64'h40000 * index, 1'b0);
    fill_u();
    make_maps(pick(20, 60), 1'b1);
    while (busiest() > SK_BLK_MAX) make_maps(20, 1'b1);
    place_stream();
    nkb = group_kbs(0);
    name = $sformatf("bank refetch %0d (C %0d K %0d)", index, lay_c, lay_k);
    expect_group(0, 1'b0);
    run_load(1'b1, 1'b0, 0, nkb, err, timed_out);
    if (timed_out || err) begin
      fail($sformatf("%s: first load failed", name));
      return;
    end
    check_group(name, nkb);

    array = pick(0, SK_NARR - 1);
    while (exp_entry[array].size() == 0) array = (array + 1) % SK_NARR;
    block = pick(0, exp_entry[array].size() - 1);
    arrays = '{array};
    words = '{4 * block + pick(0, 3)};
    if (index % 2 == 1) begin
      arrays.push_back(array);
      words.push_back(4 * block + pick(0, 3));
    end
    pulse_banks(arrays, words);
    for (int q = 0; q < 4; q++) bank[array][4*block+q] = SK_WB_DW'({$urandom, $urandom});
    run_load(1'b0, 1'b1, 0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: refetch did not end cleanly", name));
    else check_refetch(name, array, block);
    if (load_cycles > refetch_cycles_max) refetch_cycles_max = load_cycles;
    $display("INFO %s: array %0d block %0d of %0d refetched in %0d cycles", name, array, block,
             exp_entry[array].size(), load_cycles);

    // Two bad blocks: whole reload
    other = pick(0, SK_NARR - 1);
    while (exp_entry[other].size() == 0 || (other == array && exp_entry[other].size() < 2))
      other = (other + 1) % SK_NARR;
    arrays = '{array, other};
    words = '{4 * block, (other == array) ? 4 * ((block + 1) % exp_entry[other].size()) :
              4 * pick(0, exp_entry[other].size() - 1)};
    pulse_banks(arrays, words);
    run_load(1'b0, 1'b1, 0, nkb, err, timed_out);
    if (timed_out || err) fail($sformatf("%s: reload after two bad blocks failed", name));
    else begin
      if (beats_asked <= 4) fail($sformatf("%s: no reload after two bad blocks", name));
      check_group({name, " two bad blocks"}, nkb);
    end
  endtask

  // A 1x1 k-group is loaded again on a list error
  task automatic conv1_list_error();
    bit err;
    bit timed_out;
    set_layer(pick(8, 200), pick(8, 40), 64'h800000, 1'b1);
    place_conv1();
    expect_group(0, 1'b1);
    run_load(1'b1, 1'b0, 0, group_kbs(0), err, timed_out);
    check_group("1x1 list error, first load", group_kbs(0));
    pulse_errors(16'h0010, '0);
    run_load(1'b0, 1'b1, 0, group_kbs(0), err, timed_out);
    if (timed_out || err) fail("1x1 list error: reload failed");
    else begin
      if (beats_asked == 0) fail("1x1 list error: no reload");
      check_group("1x1 list error, reload", group_kbs(0));
    end
  endtask

  // =========================================================================
  // Sequence
  // =========================================================================
  initial begin
    repeat (4) @(negedge clk);
    rst <= 1'b0;
    repeat (4) @(negedge clk);

    rate_check();
    dma_traffic = VIA_DMA;
    for (int i = 0; i < N_RANDOM; i++) random_conv3(i);
    for (int i = 0; i < N_CONV1; i++) random_conv1(i);
    format_errors();
    if (!VIA_DMA) for (int i = 0; i < 8; i++) table_change(i);
    for (int i = 0; i < 8; i++) list_repair(i);
    conv1_list_error();
    $display("INFO list repair: at most %0d cycles from command to done", repair_cycles_max);
    for (int i = 0; i < 8; i++) bank_refetch(i);
    $display("INFO block refetch: at most %0d cycles from command to done", refetch_cycles_max);
    for (int i = 0; i < 6; i++) flush_mid_load(i + 1);
    for (int i = 0; i < 4; i++) reset_mid_load(i + 1);

    dma_traffic = 1'b0;
    if (VIA_DMA) begin
      if (wf_checked == 0) fail("no parameter fill ran beside the decoder");
      else n_pass++;
      $display("INFO %0d parameter fills checked beside the decoder loads", wf_checked);
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_sparse_dec failed");
    $finish;
  end

endmodule
