// ---------------------------------------------------------------------------
// sk_axi_chk.sv : AXI4 manager protocol assertions
// ---------------------------------------------------------------------------
module sk_axi_chk #(
    parameter int unsigned MaxReads  = 16,
    parameter int unsigned MaxWrites = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         irq,
    input logic         m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic         m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);
  int unsigned             failures = 0;

  // ---------------------------------------------------------------------------
  // Handshakes and counts
  // ---------------------------------------------------------------------------
  logic                    ar_fire;
  logic                    r_last_fire;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    b_fire;
  logic            [  7:0] ar_last_slot;
  logic            [  7:0] aw_last_slot;
  int unsigned             reads_outstanding;
  int unsigned             writes_outstanding;
  longint unsigned         aw_beats;
  longint unsigned         w_beats;

  logic                    in_reset;
  logic                    port_active;
  logic                    rst_n_past;
  logic                    rst_n_past2;
  logic            [ 60:0] ar_payload;
  logic            [ 60:0] aw_payload;
  logic            [288:0] w_payload;

  // The internal reset lasts two edges past the rise of rst_n
  always @(posedge clk) begin
    rst_n_past  <= rst_n;
    rst_n_past2 <= rst_n_past;
  end

  assign in_reset = !rst_n || !rst_n_past || !rst_n_past2;
  assign port_active = m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready
                     || m_axi_bready || irq;
  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  assign aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // 32-byte slot of the last beat within its 4 KB page, 128 or more on a crossing
  assign ar_last_slot = {1'b0, m_axi_araddr[11:5]} + {4'd0, m_axi_arlen[3:0]};
  assign aw_last_slot = {1'b0, m_axi_awaddr[11:5]} + {4'd0, m_axi_awlen[3:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding  <= 0;
      writes_outstanding <= 0;
      aw_beats           <= 0;
      w_beats            <= 0;
    end else begin
      reads_outstanding  <= reads_outstanding + 32'(ar_fire) - 32'(r_last_fire);
      writes_outstanding <= writes_outstanding + 32'(aw_fire) - 32'(b_fire);
      aw_beats           <= aw_beats + (aw_fire ? 64'(m_axi_awlen) + 1 : 0);
      w_beats            <= w_beats + 64'(w_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Burst lengths in issue order, for WLAST
  // ---------------------------------------------------------------------------
  logic [3:0] burst_len       [16];
  logic [3:0] burst_read;
  logic [3:0] burst_write;
  logic [4:0] burst_count;
  logic [3:0] w_beat;
  logic [3:0] w_burst_len;
  logic       w_burst_known;
  logic       w_last_expected;

  // a burst whose address is accepted in the same cycle as its first beat
  // is taken straight from the AW channel
  assign w_burst_known   = burst_count != 0 || aw_fire;
  assign w_burst_len     = (burst_count != 0) ? burst_len[burst_read] : m_axi_awlen[3:0];
  assign w_last_expected = w_beat == w_burst_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_read  <= 0;
      burst_write <= 0;
      burst_count <= 0;
      w_beat      <= 0;
    end else begin
      if (aw_fire) begin
        burst_len[burst_write] <= m_axi_awlen[3:0];
        burst_write            <= burst_write + 1;
      end
      if (w_fire) w_beat <= w_last_expected ? 4'd0 : w_beat + 4'd1;
      if (w_fire && w_last_expected) burst_read <= burst_read + 1;
      burst_count <= burst_count + 5'(aw_fire) - 5'(w_fire && w_last_expected);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !port_active)
  else begin
    failures++;
    $error("AXI4 valid, ready or irq high in reset");
  end

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready
      |=> m_axi_arvalid)
  else begin
    failures++;
    $error("ARVALID dropped before ARREADY");
  end

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      ar_payload
  ))
  else begin
    failures++;
    $error("AR payload changed while waiting for ARREADY");
  end

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid
      |-> m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd5 && m_axi_arburst == 2'd1
          && m_axi_araddr[4:0] == 5'd0 && !m_axi_arid && m_axi_arcache == 4'b0011
          && m_axi_arprot == 3'b000)
  else begin
    failures++;
    $error("AR burst 0x%010h len %0d size %0d burst %0d breaks the burst rules", m_axi_araddr,
           m_axi_arlen, m_axi_arsize, m_axi_arburst);
  end

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_last_slot < 8'd128)
  else begin
    failures++;
    $error("AR burst 0x%010h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);
  end

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= MaxReads)
  else begin
    failures++;
    $error("%0d reads outstanding", reads_outstanding);
  end

  // ---------------------------------------------------------------------------
  // Write address and data channels
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready
      |=> m_axi_awvalid)
  else begin
    failures++;
    $error("AWVALID dropped before AWREADY");
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      aw_payload
  ))
  else begin
    failures++;
    $error("AW payload changed while waiting for AWREADY");
  end

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid
      |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd5 && m_axi_awburst == 2'd1
          && m_axi_awaddr[4:0] == 5'd0 && !m_axi_awid && m_axi_awcache == 4'b0011
          && m_axi_awprot == 3'b000)
  else begin
    failures++;
    $error("AW burst 0x%010h len %0d size %0d burst %0d breaks the burst rules", m_axi_awaddr,
           m_axi_awlen, m_axi_awsize, m_axi_awburst);
  end

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_last_slot < 8'd128)
  else begin
    failures++;
    $error("AW burst 0x%010h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);
  end

  a_writes_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= MaxWrites)
  else begin
    failures++;
    $error("%0d writes outstanding", writes_outstanding);
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready
      |=> m_axi_wvalid)
  else begin
    failures++;
    $error("WVALID dropped before WREADY");
  end

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      w_payload
  ))
  else begin
    failures++;
    $error("W payload changed while waiting for WREADY");
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire
      |-> w_beats + 1 <= aw_beats + (aw_fire ? 64'(m_axi_awlen) + 1 : 0))
  else begin
    failures++;
    $error("W beat %0d sent before its write address", w_beats + 1);
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_burst_known
      |-> m_axi_wlast == w_last_expected)
  else begin
    failures++;
    $error("WLAST %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat, w_burst_len + 1);
  end

  a_burst_queue :
  assert property (@(posedge clk) disable iff (!rst_n) burst_count <= 5'd16)
  else begin
    failures++;
    $error("more than 16 write bursts wait for data");
  end
endmodule
