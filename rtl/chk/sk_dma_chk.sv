// ---------------------------------------------------------------------------
// sk_dma_chk.sv : DMA bus rules and handshake assertions
// ---------------------------------------------------------------------------
module sk_dma_chk (
    clk,
    rst,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    abandon_rd,
    abandon_wr,
    act_req_valid,
    act_req_ready,
    act_req_addr,
    act_req_len,
    wt_req_valid,
    wt_req_ready,
    wt_req_addr,
    wt_req_len,
    piece_valid,
    piece_ready,
    piece_addr,
    piece_data,
    piece_strb,
    piece_beats,
    piece_first,
    piece_split,
    piece_last,
    unit_clear,
    wo_ready,
    wo_read_done,
    wo_retired,
    wr_err_valid,
    bus_busy
);

  `include "sk_defs.vh"

  input logic clk;
  input logic rst;
  input logic [SK_ADDR_W-1:0] m_axi_awaddr;
  input logic [SK_AXI_LENW-1:0] m_axi_awlen;
  input logic [2:0] m_axi_awsize;
  input logic [1:0] m_axi_awburst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [SK_AXI_DW-1:0] m_axi_wdata;
  input logic [SK_AXI_SW-1:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [SK_ADDR_W-1:0] m_axi_araddr;
  input logic [SK_AXI_LENW-1:0] m_axi_arlen;
  input logic [2:0] m_axi_arsize;
  input logic [1:0] m_axi_arburst;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic abandon_rd;
  input logic abandon_wr;
  input logic act_req_valid;
  input logic act_req_ready;
  input logic [SK_ADDR_W-1:0] act_req_addr;
  input logic [3:0] act_req_len;
  input logic wt_req_valid;
  input logic wt_req_ready;
  input logic [SK_ADDR_W-1:0] wt_req_addr;
  input logic [3:0] wt_req_len;
  input logic piece_valid;
  input logic piece_ready;
  input logic [SK_ADDR_W-1:0] piece_addr;
  input logic [SK_NKB_MAX*SK_NCOL*SK_D_W-1:0] piece_data;
  input logic [3*SK_AXI_SW-1:0] piece_strb;
  input logic [1:0] piece_beats;
  input logic [1:0] piece_first;
  input logic piece_split;
  input logic piece_last;
  input logic unit_clear;
  input logic wo_ready;
  input logic wo_read_done;
  input logic wo_retired;
  input logic wr_err_valid;
  input logic bus_busy;

  // =========================================================================
  // Outstanding transactions, counted on the bus
  // =========================================================================
  logic ar_hs;
  logic r_end;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic [5:0] rd_out;
  logic [4:0] wr_out;

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign w_hs  = m_axi_wvalid && m_axi_wready;
  assign b_hs  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out <= '0;
      wr_out <= '0;
    end else begin
      rd_out <= rd_out + 6'(ar_hs) - 6'(r_end);
      wr_out <= wr_out + 5'(aw_hs) - 5'(b_hs);
    end
  end

  a_rd_limit :
  assert property (@(posedge clk) disable iff (rst) rd_out <= 6'(SK_MAX_RD_OUT));
  a_wr_limit :
  assert property (@(posedge clk) disable iff (rst) wr_out <= 5'(SK_MAX_WR_OUT));
  a_r_expected :
  assert property (@(posedge clk) disable iff (rst) r_end |-> rd_out != 6'd0);
  a_b_expected :
  assert property (@(posedge clk) disable iff (rst) b_hs |-> wr_out != 5'd0);

  // =========================================================================
  // Burst shape, aligned beats of 32 bytes, 1 to 16 per burst, inside 4 KB
  // =========================================================================
  logic [13:0] ar_end;
  logic [13:0] aw_end;

  assign ar_end = {2'd0, m_axi_araddr[11:0]} + {4'd0, m_axi_arlen[3:0] + 5'd1, 5'd0};
  assign aw_end = {2'd0, m_axi_awaddr[11:0]} + {4'd0, m_axi_awlen[3:0] + 5'd1, 5'd0};

  a_ar_shape :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |->
      m_axi_araddr[4:0] == 5'd0 && m_axi_arlen < 8'd16 && m_axi_arsize == 3'd5 &&
      m_axi_arburst == 2'd1);
  a_ar_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_arvalid |-> ar_end <= 14'd4096);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |->
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen < 8'd16 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == 2'd1);
  a_aw_page :
  assert property (@(posedge clk) disable iff (rst) m_axi_awvalid |-> aw_end <= 14'd4096);

  // =========================================================================
  // Valid and payload hold until the handshake
  // =========================================================================
  localparam integer AR_P = SK_ADDR_W + SK_AXI_LENW;
  localparam integer W_P = SK_AXI_DW + SK_AXI_SW + 1;
  localparam integer REQ_P = SK_ADDR_W + 4;
  localparam integer PIECE_P = SK_ADDR_W + SK_NKB_MAX * SK_NCOL * SK_D_W + 3 * SK_AXI_SW + 6;

  logic [AR_P-1:0] ar_payload;
  logic [AR_P-1:0] aw_payload;
  logic [W_P-1:0] w_payload;
  logic [REQ_P-1:0] act_payload;
  logic [REQ_P-1:0] wt_payload;
  logic [PIECE_P-1:0] piece_payload;

  assign ar_payload = {m_axi_araddr, m_axi_arlen};
  assign aw_payload = {m_axi_awaddr, m_axi_awlen};
  assign w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  assign act_payload = {act_req_addr, act_req_len};
  assign wt_payload = {wt_req_addr, wt_req_len};
  assign piece_payload = {
    piece_addr, piece_data, piece_strb, piece_beats, piece_first, piece_split, piece_last
  };

  // Offered last cycle and not taken
  logic ar_wait;
  logic aw_wait;
  logic w_wait;
  logic act_wait;
  logic wt_wait;
  logic piece_wait;
  logic [AR_P-1:0] ar_held;
  logic [AR_P-1:0] aw_held;
  logic [W_P-1:0] w_held;
  logic [REQ_P-1:0] act_held;
  logic [REQ_P-1:0] wt_held;
  logic [PIECE_P-1:0] piece_held;

  always_ff @(posedge clk) begin
    if (rst) begin
      ar_wait    <= 1'b0;
      aw_wait    <= 1'b0;
      w_wait     <= 1'b0;
      act_wait   <= 1'b0;
      wt_wait    <= 1'b0;
      piece_wait <= 1'b0;
    end else begin
      ar_wait    <= m_axi_arvalid && !m_axi_arready;
      aw_wait    <= m_axi_awvalid && !m_axi_awready;
      w_wait     <= m_axi_wvalid && !m_axi_wready;
      act_wait   <= act_req_valid && !act_req_ready && !abandon_rd;
      wt_wait    <= wt_req_valid && !wt_req_ready && !abandon_rd;
      piece_wait <= piece_valid && !piece_ready && !abandon_wr;
    end
    ar_held    <= ar_payload;
    aw_held    <= aw_payload;
    w_held     <= w_payload;
    act_held   <= act_payload;
    wt_held    <= wt_payload;
    piece_held <= piece_payload;
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
      !ar_wait || (m_axi_arvalid && ar_payload == ar_held));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
      !aw_wait || (m_axi_awvalid && aw_payload == aw_held));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
      !w_wait || (m_axi_wvalid && w_payload == w_held));

  // A client may withdraw its request only when it is abandoned
  a_act_req_hold :
  assert property (@(posedge clk) disable iff (rst)
      !act_wait || abandon_rd || (act_req_valid && act_payload == act_held));
  a_wt_req_hold :
  assert property (@(posedge clk) disable iff (rst)
      !wt_wait || abandon_rd || (wt_req_valid && wt_payload == wt_held));
  a_piece_hold :
  assert property (@(posedge clk) disable iff (rst)
      !piece_wait || abandon_wr || (piece_valid && piece_payload == piece_held));

  // =========================================================================
  // Write data beats per burst, after the burst address
  // =========================================================================
  logic [4:0] aw_len_q[$];
  logic [4:0] w_beat;
  logic burst_open;
  logic burst_end;

  assign burst_open = aw_len_q.size() != 0;
  assign burst_end  = burst_open && w_beat + 5'd1 == aw_len_q[0];

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (rst) w_hs |-> burst_open);
  a_w_last :
  assert property (@(posedge clk) disable iff (rst) w_hs |-> m_axi_wlast == burst_end);

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_len_q.delete();
      w_beat <= '0;
    end else begin
      if (w_hs && burst_open) begin
        if (m_axi_wlast || burst_end) begin
          aw_len_q.pop_front();
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 5'd1;
        end
      end
      if (aw_hs) aw_len_q.push_back({1'b0, m_axi_awlen[3:0]} + 5'd1);
    end
  end

  // =========================================================================
  // Units' clear
  // =========================================================================
  // The sequencer's proof takes this as given of the write client
  a_clear_write :
  assert property (@(posedge clk) disable iff (rst)
      unit_clear |=> !wo_ready && !wo_read_done);

  // =========================================================================
  // Ended job
  // =========================================================================
  // While BUS_BUSY is set no address is offered anew, and no write response
  // is reported. When it clears, nothing is outstanding on the bus.
  a_busy_no_ar :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_arvalid && !ar_wait |-> !$past(bus_busy));
  a_busy_no_aw :
  assert property (@(posedge clk) disable iff (rst)
      m_axi_awvalid && !aw_wait |-> !$past(bus_busy) && !$past(unit_clear));
  a_busy_no_report :
  assert property (@(posedge clk) disable iff (rst)
      $past(bus_busy) |-> !wo_retired && !wr_err_valid);
  a_busy_end :
  assert property (@(posedge clk) disable iff (rst)
      $past(bus_busy) && !bus_busy |->
        rd_out == 6'd0 && wr_out == 5'd0 && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

endmodule

bind sk_dma sk_dma_chk u_dma_chk (.*);
