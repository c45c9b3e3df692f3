// ---------------------------------------------------------------------------
// sk_dma_cov.sv : DMA cover points of the test plan
// ---------------------------------------------------------------------------
module sk_dma_cov (
    clk,
    rst,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rresp,
    abandon_rd,
    abandon_all,
    piece_valid,
    piece_ready,
    piece_split
);
  input logic clk;
  input logic rst;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [1:0] m_axi_bresp;
  input logic m_axi_arvalid;
  input logic m_axi_arready;
  input logic m_axi_rlast;
  input logic m_axi_rvalid;
  input logic m_axi_rready;
  input logic [1:0] m_axi_rresp;
  input logic abandon_rd;
  input logic abandon_all;
  input logic piece_valid;
  input logic piece_ready;
  input logic piece_split;

  // ===========================================================================
  // Bursts in flight
  // ===========================================================================
  wire        ar_hs = m_axi_arvalid && m_axi_arready;
  wire        r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire        aw_hs = m_axi_awvalid && m_axi_awready;
  wire        b_hs = m_axi_bvalid && m_axi_bready;
  logic [5:0] reads;
  logic [5:0] writes;

  always_ff @(posedge clk) begin
    if (rst) begin
      reads  <= '0;
      writes <= '0;
    end else begin
      reads  <= reads + {5'd0, ar_hs} - {5'd0, r_end};
      writes <= writes + {5'd0, aw_hs} - {5'd0, b_hs};
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_reads_16 :
  cover property (@(posedge clk) disable iff (rst) reads == 6'd16);

  c_writes_8 :
  cover property (@(posedge clk) disable iff (rst) writes == 6'd8);

  c_abort_reads :
  cover property (@(posedge clk) disable iff (rst) abandon_rd && reads != 6'd0);

  c_abort_writes :
  cover property (@(posedge clk) disable iff (rst) abandon_rd && writes != 6'd0);

  c_timeout :
  cover property (@(posedge clk) disable iff (rst) abandon_all);

  c_read_slverr :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b10);

  c_read_decerr :
  cover property (@(posedge clk) disable iff (rst) m_axi_rvalid && m_axi_rready && m_axi_rresp == 2'b11);

  c_write_error :
  cover property (@(posedge clk) disable iff (rst) b_hs && m_axi_bresp[1]);

  c_split_4k :
  cover property (@(posedge clk) disable iff (rst) piece_valid && piece_ready && piece_split);

endmodule

bind sk_dma sk_dma_cov u_dma_cov (.*);
