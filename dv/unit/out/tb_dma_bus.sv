// ---------------------------------------------------------------------------
// tb_dma_bus.sv : DMA bus timeout and end-of-job testbench
// ---------------------------------------------------------------------------
module tb_dma_bus;

  `include "sk_defs.vh"

  localparam int STG_WORDS = 1 << SK_STG_AW;
  localparam int K = 59;
  localparam int WO = 16;
  localparam int LONG_WAIT = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #1 clk = ~clk;

  // =========================================================================
  // DUT
  // =========================================================================
  wire [SK_ADDR_W-1:0] m_axi_awaddr;
  wire [SK_AXI_LENW-1:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  logic m_axi_awready = 1'b0;
  wire [SK_AXI_DW-1:0] m_axi_wdata;
  wire [SK_AXI_SW-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  logic m_axi_wready = 1'b0;
  logic [1:0] m_axi_bresp = 2'd0;
  logic m_axi_bvalid = 1'b0;
  wire m_axi_bready;
  wire [SK_ADDR_W-1:0] m_axi_araddr;
  wire [SK_AXI_LENW-1:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  logic m_axi_arready = 1'b0;
  logic [SK_AXI_DW-1:0] m_axi_rdata = '0;
  logic [1:0] m_axi_rresp = 2'd0;
  logic m_axi_rlast = 1'b0;
  logic m_axi_rvalid = 1'b0;
  wire m_axi_rready;
  logic [31:0] timeout_cycles = 32'd1000;
  wire bus_busy;
  wire desc_req_ready;
  wire desc_rsp_valid;
  wire [SK_DESC_W-1:0] desc_rsp_data;
  wire desc_rsp_err;
  logic [SK_ADDR_W-1:0] cfg_out_addr = '0;
  wire af_ready;
  wire af_done;
  wire wf_ready;
  wire wf_done;
  logic sd_rd_valid = 1'b0;
  wire sd_rd_ready;
  logic [SK_ADDR_W-1:0] sd_rd_addr = '0;
  logic [15:0] sd_rd_beats = 16'd0;
  wire sd_beat_valid;
  wire [SK_AXI_DW-1:0] sd_beat_data;
  logic wo_valid = 1'b0;
  wire wo_ready;
  logic [SK_SLOTS*SK_TILE_W-1:0] wo_tile_x;
  wire wo_read_done;
  wire wo_retired;
  logic dma_stop = 1'b0;
  logic unit_clear = 1'b1;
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
  logic [SK_STG_DW-1:0] stg_rd_data;

  sk_dma dut (
      .clk           (clk),
      .rst           (rst),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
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
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .timeout_cycles(timeout_cycles),
      .bus_busy      (bus_busy),
      .desc_req_valid(1'b0),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr ('0),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data (desc_rsp_data),
      .desc_rsp_err  (desc_rsp_err),
      .cfg_conv1     (1'b0),
      .cfg_c         (SK_CH_W'(8)),
      .cfg_k         (SK_K_W'(K)),
      .cfg_cb        (SK_CB_W'(1)),
      .cfg_h         (SK_DIM_W'(1)),
      .cfg_w         (SK_DIM_W'(WO)),
      .cfg_ho        (SK_DIM_W'(1)),
      .cfg_wo        (SK_DIM_W'(WO)),
      .cfg_bank_cols (SK_BCOL_W'(2)),
      .cfg_in_addr   ('0),
      .cfg_out_addr  (cfg_out_addr),
      .cfg_wt_addr   ('0),
      .cfg_par_addr  ('0),
      .cfg_in_ps     ('0),
      .cfg_in_rs     ('0),
      .cfg_out_ps    (SK_STRIDE_W'(K)),
      .cfg_out_rs    (SK_STRIDE_W'(K * WO)),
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
      .wf_valid      (1'b0),
      .wf_ready      (wf_ready),
      .wf_half       (1'b0),
      .wf_kb0        ('0),
      .wf_nkb        ('0),
      .wf_cb0        ('0),
      .wf_ncb        ('0),
      .wf_rows       (1'b0),
      .wf_par        (1'b0),
      .wf_row0       ('0),
      .wf_done       (wf_done),
      .sd_rd_valid   (sd_rd_valid),
      .sd_rd_ready   (sd_rd_ready),
      .sd_rd_addr    (sd_rd_addr),
      .sd_rd_beats   (sd_rd_beats),
      .sd_beat_valid (sd_beat_valid),
      .sd_beat_ready (1'b1),
      .sd_beat_data  (sd_beat_data),
      .wo_valid      (wo_valid),
      .wo_ready      (wo_ready),
      .wo_stg_half   (1'b0),
      .wo_ntiles     (4'd8),
      .wo_tile_y     ('0),
      .wo_tile_x     (wo_tile_x),
      .wo_kb0        ('0),
      .wo_nkb        (SK_NKB_W'(8)),
      .wo_read_done  (wo_read_done),
      .wo_retired    (wo_retired),
      .dma_stop      (dma_stop),
      .unit_clear    (unit_clear),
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
      .stg_rd_data   (stg_rd_data)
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
  logic [SK_STG_DW-1:0] stg_mem[STG_WORDS];
  logic stg_valid = 1'b0;
  logic [SK_STG_AW-1:0] stg_addr;

  always @(posedge clk) begin
    stg_valid <= stg_rd_en;
    stg_addr  <= stg_rd_addr;
    if (stg_valid) stg_rd_data <= stg_mem[stg_addr];
  end

  // =========================================================================
  // AXI4 memory
  // =========================================================================
  // Test controls: ready probabilities in percent, the number of write
  // responses and read beats still given (negative for no limit), and holds
  int aw_pct = 100;
  int w_pct = 100;
  int ar_pct = 100;
  int b_left = -1;
  int r_left = -1;
  bit aw_hold = 1'b0;

  longint aw_q[$];
  int awlen_q[$];
  int w_beat = 0;
  int b_owed = 0;
  bit b_taken = 1'b0;
  longint ar_q[$];
  int arlen_q[$];
  int r_beat = 0;
  bit r_taken = 1'b0;
  byte written[longint];
  int write_count[longint];
  longint cycle = 0;

  // Channels are driven at the falling edge from what the rising edge took
  always @(negedge clk) begin
    if (rst) begin
      m_axi_awready = 1'b0;
      m_axi_wready  = 1'b0;
      m_axi_arready = 1'b0;
      m_axi_bvalid  = 1'b0;
      m_axi_rvalid  = 1'b0;
    end else begin
      m_axi_awready = !aw_hold && $urandom_range(0, 99) < aw_pct;
      m_axi_wready  = $urandom_range(0, 99) < w_pct;
      m_axi_arready = $urandom_range(0, 99) < ar_pct;
      if (b_taken) m_axi_bvalid = 1'b0;
      if (r_taken) m_axi_rvalid = 1'b0;
      b_taken = 1'b0;
      r_taken = 1'b0;
      if (!m_axi_bvalid) m_axi_bvalid = b_owed != 0 && b_left != 0 && $urandom_range(0, 3) != 0;
      if (!m_axi_rvalid && ar_q.size() != 0 && r_left != 0 && $urandom_range(0, 3) != 0) begin
        m_axi_rvalid = 1'b1;
        m_axi_rdata  = {8{32'(ar_q[0] + 32 * r_beat)}};
        m_axi_rlast  = r_beat == arlen_q[0];
      end
    end
  end

  always @(posedge clk) begin : p_memory
    longint a;
    if (!rst) begin
      cycle <= cycle + 1;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_q.push_back(longint'(m_axi_awaddr));
        awlen_q.push_back(int'(m_axi_awlen));
      end
      if (m_axi_wvalid && m_axi_wready) begin
        for (int i = 0; i < 32; i++) begin
          if (m_axi_wstrb[i]) begin
            a = aw_q[0] + 32 * w_beat + i;
            written[a] = m_axi_wdata[i*8+:8];
            write_count[a] = write_count.exists(a) ? write_count[a] + 1 : 1;
          end
        end
        if (w_beat == awlen_q[0]) begin
          void'(aw_q.pop_front());
          void'(awlen_q.pop_front());
          w_beat = 0;
          b_owed++;
        end else begin
          w_beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_taken = 1'b1;
        b_owed--;
        if (b_left > 0) b_left--;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_q.push_back(longint'(m_axi_araddr));
        arlen_q.push_back(int'(m_axi_arlen));
      end
      if (m_axi_rvalid && m_axi_rready) begin
        r_taken = 1'b1;
        if (r_left > 0) r_left--;
        if (r_beat == arlen_q[0]) begin
          void'(ar_q.pop_front());
          void'(arlen_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
    end
  end

  // =========================================================================
  // Timeout and end-of-job reference
  // =========================================================================
  // Timeout, by the interface specification: a cycle with a transaction
  // outstanding or a VALID offered and no handshake, read beat or write
  // response counts, and the TIMEOUT-th such cycle in a row (TIMEOUT of that
  // cycle, 0 acting as 1) times out, with the pulse one cycle later. Once
  // timed out, the block waits for a quiet bus before it counts again.
  //
  // End of job: from the cycle after the end (the timeout pulse, or the rise
  // of the units' clear) no address is offered anew and no data,
  // retirement or error is reported. BUS_BUSY is high while the bus owes an
  // answer, clears within a few cycles after the last, and is never high
  // while the job runs.
  int rd_out = 0;
  int wr_out = 0;
  longint stall = 0;
  bit timed_out = 1'b0;
  bit expire_seen = 1'b0;
  int timeouts = 0;
  bit ended = 1'b0;
  bit ended_late = 1'b0;
  bit clear_seen = 1'b1;
  bit ar_wait = 1'b0;
  bit aw_wait = 1'b0;
  int quiet = 0;
  int late_addr = 0;
  int late_report = 0;
  int busy_missing = 0;
  int busy_stuck = 0;
  int busy_early = 0;

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin : p_monitor
    bit active;
    bit progress;
    bit expire;
    longint limit;
    if (rst) begin
      rd_out = 0;
      wr_out = 0;
      stall = 0;
      timed_out = 1'b0;
      expire_seen = 1'b0;
      ended_late = 1'b0;
      ar_wait = 1'b0;
      aw_wait = 1'b0;
    end else begin
      active = rd_out != 0 || wr_out != 0 || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
      progress = ar_hs || aw_hs || w_hs || r_hs || b_hs;

      // Timeout
      check(bus_timeout == expire_seen, $sformatf(
            "timeout pulse %0d, expected %0d (cycle %0d)", bus_timeout, expire_seen, cycle));
      if (bus_timeout) timeouts++;
      limit = (timeout_cycles == 0) ? 1 : longint'(timeout_cycles);
      stall = (active && !progress) ? stall + 1 : 0;
      expire = active && !progress && !timed_out && stall >= limit;
      timed_out = expire || (timed_out && active);
      expire_seen = expire;

      // End of job
      if (bus_timeout || (unit_clear && !clear_seen)) ended = 1'b1;
      if (ended_late) begin
        if ((m_axi_arvalid && !ar_wait) || (m_axi_awvalid && !aw_wait)) late_addr++;
        if (wo_retired || wo_read_done || bus_err_valid || sd_beat_valid) late_report++;
        if (active && !bus_busy) busy_missing++;
      end
      if (!ended && bus_busy) busy_early++;
      quiet = active ? 0 : quiet + 1;
      if (quiet > 4 && bus_busy) busy_stuck++;

      ended_late = ended;
      clear_seen = unit_clear;
      ar_wait = m_axi_arvalid && !m_axi_arready;
      aw_wait = m_axi_awvalid && !m_axi_awready;
      rd_out += int'(ar_hs) - int'(r_hs && m_axi_rlast);
      wr_out += int'(aw_hs) - int'(b_hs);
    end
  end

  // =========================================================================
  // Jobs
  // =========================================================================
  int retired = 0;
  int beats_in = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (wo_retired) retired++;
      if (sd_beat_valid) beats_in++;
    end
  end

  task automatic start_job();
    @(negedge clk);
    unit_clear = 1'b0;
    dma_stop = 1'b0;
    ended = 1'b0;
    retired = 0;
    beats_in = 0;
    late_addr = 0;
    late_report = 0;
    busy_missing = 0;
    busy_stuck = 0;
    busy_early = 0;
    written.delete();
    write_count.delete();
  endtask

  // The sequencer's end: a stop while the bus engines are busy, then idle
  // with the units' clear high
  task automatic end_job(input int stop_cycles);
    @(negedge clk);
    wo_valid   = 1'b0;
    sd_rd_valid = 1'b0;
    dma_stop   = 1'b1;
    repeat (stop_cycles) @(negedge clk);
    dma_stop   = 1'b0;
    unit_clear = 1'b1;
  endtask

  task automatic write_out(input longint base);
    cfg_out_addr = SK_ADDR_W'(base);
    for (int s = 0; s < SK_SLOTS; s++) wo_tile_x[s*SK_TILE_W+:SK_TILE_W] = SK_TILE_W'(s);
    for (int n = 0; n < STG_WORDS; n++) stg_mem[n] = {8{$urandom}};
    wo_valid = 1'b1;
    while (!wo_ready) @(negedge clk);
    @(negedge clk);
    wo_valid = 1'b0;
  endtask

  task automatic read_run(input longint addr, input int beats);
    sd_rd_addr  = SK_ADDR_W'(addr);
    sd_rd_beats = 16'(beats);
    sd_rd_valid = 1'b1;
    while (!sd_rd_ready) @(negedge clk);
    @(negedge clk);
    sd_rd_valid = 1'b0;
  endtask

  task automatic wait_quiet(input int limit);
    int waited = 0;
    while ((rd_out != 0 || wr_out != 0 || !dma_idle || bus_busy) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic check_end(input string what);
    check(late_addr == 0, $sformatf("%s: %0d addresses offered after the job ended", what, late_addr));
    check(late_report == 0, $sformatf("%s: %0d reports after the job ended", what, late_report));
    check(busy_missing == 0, $sformatf("%s: BUS_BUSY low in %0d cycles with an answer owed", what,
                                       busy_missing));
    check(busy_stuck == 0, $sformatf("%s: BUS_BUSY high in %0d cycles of a quiet bus", what,
                                     busy_stuck));
    check(busy_early == 0, $sformatf("%s: BUS_BUSY high in %0d cycles of a running job", what,
                                     busy_early));
  endtask

  // A whole write-out with every answer given; every pixel byte once
  task automatic clean_pass(input string what);
    longint base = 64'h10_0000_0000 + 64'($urandom_range(0, 1 << 16));
    int wrong = 0;
    start_job();
    b_left = -1;
    write_out(base);
    for (int n = 0; n < LONG_WAIT && retired == 0; n++) @(negedge clk);
    wait_quiet(LONG_WAIT);
    for (int x = 0; x < WO; x++) begin
      for (int ch = 0; ch < K; ch++) begin
        longint a = base + x * K + ch;
        int word = (x / 2) * 8 + ch / 8;
        int pos = 8 * (x % 2) + ch % 8;
        if (!write_count.exists(a) || write_count[a] != 1 || written[a] != stg_mem[word][pos*8+:8])
          wrong++;
      end
    end
    check(wrong == 0 && write_count.num() == WO * K, $sformatf(
          "%s: %0d of %0d bytes wrong, %0d written", what, wrong, WO * K, write_count.num()));
    check(retired == 1, $sformatf("%s: %0d retirements", what, retired));
    check_end(what);
    end_job(1);
  endtask

  // =========================================================================
  // Cases
  // =========================================================================
  // Stalled read run, TIMEOUT left alone or written during the stall
  task automatic timeout_case(input int first, input int stall_before, input int second);
    string what = $sformatf("timeout %0d then %0d", first, second);
    longint t0;
    int seen = timeouts;
    start_job();
    timeout_cycles = first;
    r_left = 0;
    read_run(64'h20_0000_0000, 4);
    t0 = cycle;
    while (timeouts == seen && cycle - t0 < stall_before) @(negedge clk);
    timeout_cycles = second;
    while (timeouts == seen && cycle - t0 < 3 * LONG_WAIT) @(negedge clk);
    check(timeouts == seen + 1, $sformatf("%s: no timeout", what));
    end_job(10);
    r_left = -1;
    wait_quiet(LONG_WAIT);
    check(beats_in == 0, $sformatf("%s: %0d beats after the timeout", what, beats_in));
    check_end(what);
    timeout_cycles = 1000;
  endtask

  // Write-out whose answers stop after a few bursts, with the pixel at x
  // split at 4 KB; the job ends by a timeout or by a stop that the
  // sequencer gives up on. Returns whether a split piece was left halfway.
  int halfway = 0;

  task automatic stalled_write_case(input int x, input int answered, input bit by_timeout,
                                    input bit hold_aw);
    string what = $sformatf("%s, pixel %0d split, %0d answered%s",
                            by_timeout ? "timeout" : "clear", x, answered,
                            hold_aw ? ", AW held" : "");
    longint base = 64'h30_0000_0000 + 64'h1000 * $urandom_range(1, 1000) - K * x -
        $urandom_range(1, K - 1);
    int seen = timeouts;
    start_job();
    timeout_cycles = by_timeout ? 40 : 32'hffff_ffff;
    b_left = answered;
    write_out(base);
    if (hold_aw) begin
      while (!(m_axi_awvalid && wr_out >= answered)) @(negedge clk);
      aw_hold = 1'b1;
    end
    if (by_timeout) begin
      while (timeouts == seen) @(negedge clk);
    end else begin
      repeat (300) @(negedge clk);
    end
    if (dut.u_wr_bus.valid_reg && dut.u_wr_bus.split_reg && dut.u_wr_bus.aw_sent_reg == 2'd1)
      halfway++;
    end_job(by_timeout ? 20 : 200);
    repeat (by_timeout ? 20 : 2000) @(negedge clk);
    aw_hold = 1'b0;
    b_left  = -1;
    wait_quiet(LONG_WAIT);
    check_end(what);
    timeout_cycles = 1000;
  endtask

  // Read runs whose beats stop, ended by the units' clear
  task automatic stalled_read_case(input int beats, input int given);
    string what = $sformatf("clear with %0d of %0d beats read", given, beats);
    start_job();
    timeout_cycles = 32'hffff_ffff;
    r_left = given;
    read_run(64'h40_0000_0000 + 32 * $urandom_range(0, 200), beats);
    repeat (200) @(negedge clk);
    end_job(50);
    repeat (1000) @(negedge clk);
    r_left = -1;
    wait_quiet(LONG_WAIT);
    check_end(what);
    timeout_cycles = 1000;
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;
    repeat (4) @(negedge clk);

    // Timeout boundary for an unchanged TIMEOUT, and TIMEOUT written during
    // a stall, lowered below the stall so far and raised above it
    timeout_case(0, LONG_WAIT, 0);
    timeout_case(1, LONG_WAIT, 1);
    timeout_case(2, LONG_WAIT, 2);
    timeout_case(37, LONG_WAIT, 37);
    timeout_case(100000, 60, 10);
    timeout_case(300, 60, 5000);
    timeout_case(3000, 2990, 2995);
    clean_pass("after the timeouts");

    // Split pixels at every position of the write order, under a timeout
    // and under the units' clear, with random address and data readiness
    aw_pct = 70;
    w_pct  = 70;
    for (int x = 0; x < WO; x++) begin
      stalled_write_case(x, $urandom_range(0, 4), 1'b1, 1'b0);
      stalled_write_case(x, 3, 1'b1, 1'b0);
      stalled_write_case(x, $urandom_range(0, 4), 1'b0, 1'b0);
      stalled_write_case(x, 3, 1'b0, 1'b0);
    end
    check(halfway != 0, "no split piece was left after its first burst");
    clean_pass("after the stalled write-outs");

    // Address offered and not accepted when the job ends
    for (int n = 0; n < 8; n++) begin
      stalled_write_case($urandom_range(0, WO - 1), $urandom_range(0, 3), n % 2, 1'b1);
    end
    clean_pass("after the held addresses");

    // Reads owed at the units' clear
    ar_pct = 60;
    stalled_read_case(40, 0);
    stalled_read_case(40, 5);
    stalled_read_case(200, 17);
    clean_pass("after the stalled reads");

    $display("halfway split pieces: %0d, timeouts: %0d", halfway, timeouts);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_dma_bus failed");
    $finish;
  end

endmodule
