// ---------------------------------------------------------------------------
// sk_dma_wr_bus.v : write bursts, write data and write responses
// ---------------------------------------------------------------------------
module sk_dma_wr_bus (
    clk,
    rst,
    abandon,
    piece_valid,
    piece_ready,
    piece_addr,
    piece_data,
    piece_strb,
    piece_beats,
    piece_first,
    piece_split,
    piece_last,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    wo_retired,
    wr_err_valid,
    wr_err_resp,
    wr_err_addr,
    idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PIECE_W = SK_NKB_MAX * SK_NCOL * SK_D_W;
  localparam integer PSTRB_W = 3 * SK_AXI_SW;
  localparam integer BEAT_ADDR_W = SK_ADDR_W - 5;
  localparam integer BQ_W = BEAT_ADDR_W + 1;

  input wire clk;
  input wire rst;
  input wire abandon;
  input wire piece_valid;
  output wire piece_ready;
  input wire [SK_ADDR_W-1:0] piece_addr;
  input wire [PIECE_W-1:0] piece_data;
  input wire [PSTRB_W-1:0] piece_strb;
  input wire [1:0] piece_beats;
  input wire [1:0] piece_first;
  input wire piece_split;
  input wire piece_last;
  output wire [SK_ADDR_W-1:0] m_axi_awaddr;
  output wire [SK_AXI_LENW-1:0] m_axi_awlen;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [SK_AXI_DW-1:0] m_axi_wdata;
  output wire [SK_AXI_SW-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire wo_retired;
  output wire wr_err_valid;
  output wire [1:0] wr_err_resp;
  output wire [SK_ADDR_W-1:0] wr_err_addr;
  output wire idle;

  // =========================================================================
  // Piece register
  // =========================================================================
  reg valid_reg;
  reg [PIECE_W-1:0] data_reg;
  reg [PSTRB_W-1:0] strb_reg;
  reg [SK_ADDR_W-1:0] addr_reg;
  reg [1:0] beats_reg;
  reg [1:0] first_reg;
  reg split_reg;
  reg last_reg;
  reg [1:0] aw_sent_reg;
  reg [1:0] aw_done_reg;
  reg [1:0] w_sent_reg;

  reg awvalid_reg;
  reg [SK_ADDR_W-1:0] awaddr_reg;
  reg [3:0] awlen_reg;
  reg wvalid_reg;
  reg [SK_AXI_DW-1:0] wdata_reg;
  reg [SK_AXI_SW-1:0] wstrb_reg;
  reg wlast_reg;
  reg bready_reg;

  wire bq_full;
  wire bq_empty;
  wire [3:0] bq_count;
  wire [BQ_W-1:0] bq_head;

  // =========================================================================
  // Write address, two bursts where a piece crosses 4 KB
  // =========================================================================
  wire [1:0] bursts = split_reg ? 2'd2 : 2'd1;
  wire second = aw_sent_reg != 2'd0;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire aw_load = valid_reg && aw_sent_reg != bursts && aw_free && !bq_full && !abandon;
  wire [1:0] aw_beats = second ? beats_reg - first_reg : first_reg;
  wire [SK_ADDR_W-1:0] beat_addr = {addr_reg[SK_ADDR_W-1:5], 5'd0};
  wire [SK_ADDR_W-1:0] aw_addr = second ?
      beat_addr + {{(SK_ADDR_W - 7) {1'b0}}, first_reg, 5'd0} : beat_addr;
  wire aw_last = last_reg && aw_sent_reg == bursts - 2'd1;
  wire aw_hs = awvalid_reg && m_axi_awready;

  // =========================================================================
  // Write data
  // =========================================================================
  // A beat is loaded at the earliest in the cycle its burst address is accepted.
  wire [1:0] addr_done = aw_done_reg + {1'b0, aw_hs};
  wire beat_second = w_sent_reg >= first_reg;
  wire [1:0] w_owed = (aw_sent_reg == 2'd0) ? 2'd0 : (aw_sent_reg != bursts) ? first_reg : beats_reg;
  wire [1:0] w_limit = abandon ? w_owed : beats_reg;
  wire w_free = !wvalid_reg || m_axi_wready;
  wire w_load = valid_reg && w_sent_reg != w_limit && w_free && addr_done > {1'b0, beat_second};
  wire w_end = w_sent_reg == first_reg - 2'd1 || w_sent_reg == beats_reg - 2'd1;

  // Beat b holds piece bytes 32 b - offset onwards, taken from the piece with
  // a beat of zeros on either side
  wire [4*SK_AXI_DW-1:0] padded = {{SK_AXI_DW{1'b0}}, data_reg, {SK_AXI_DW{1'b0}}};
  wire [6:0] beat_shift = {w_sent_reg + 2'd1, 5'd0} - {2'd0, addr_reg[4:0]};

  // Under abandon a piece is dropped once the beats of every burst address
  // it has offered are loaded, and its other burst is never offered
  wire cut = valid_reg && abandon && w_sent_reg == w_limit;
  wire finish = (w_load && w_sent_reg == w_limit - 2'd1) || cut;

  assign piece_ready = (!valid_reg || finish) && !abandon;
  wire piece_take = piece_valid && piece_ready;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg   <= 1'b0;
      aw_sent_reg <= 2'd0;
      aw_done_reg <= 2'd0;
      w_sent_reg  <= 2'd0;
    end else if (piece_take) begin
      valid_reg   <= 1'b1;
      aw_sent_reg <= 2'd0;
      aw_done_reg <= 2'd0;
      w_sent_reg  <= 2'd0;
    end else if (finish) begin
      valid_reg <= 1'b0;
    end else begin
      if (aw_load) aw_sent_reg <= aw_sent_reg + 2'd1;
      if (aw_hs) aw_done_reg <= aw_done_reg + 2'd1;
      if (w_load) w_sent_reg <= w_sent_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (piece_take) begin
      data_reg  <= piece_data;
      strb_reg  <= piece_strb;
      addr_reg  <= piece_addr;
      beats_reg <= piece_beats;
      first_reg <= piece_first;
      split_reg <= piece_split;
      last_reg  <= piece_last;
    end
  end

  // =========================================================================
  // Channel registers
  // =========================================================================
  always @(posedge clk) begin
    if (rst) begin
      awvalid_reg <= 1'b0;
      wvalid_reg  <= 1'b0;
      bready_reg  <= 1'b0;
    end else begin
      if (aw_load) awvalid_reg <= 1'b1;
      else if (m_axi_awready) awvalid_reg <= 1'b0;
      if (w_load) wvalid_reg <= 1'b1;
      else if (m_axi_wready) wvalid_reg <= 1'b0;
      bready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      awaddr_reg <= aw_addr;
      awlen_reg  <= {2'd0, aw_beats} - 4'd1;
    end
    if (w_load) begin
      wdata_reg <= padded[beat_shift*8+:SK_AXI_DW];
      wstrb_reg <= strb_reg[w_sent_reg*SK_AXI_SW+:SK_AXI_SW];
      wlast_reg <= w_end;
    end
  end

  // =========================================================================
  // Responses, in issue order
  // =========================================================================
  wire b_hs = m_axi_bvalid && bready_reg;

  sk_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(SK_MAX_WR_OUT),
      .AW   (3),
      .PEEK (1),
      .PW   (1)
  ) u_bq (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (aw_load),
      .push_data({aw_last, aw_addr[SK_ADDR_W-1:5]}),
      .pop      (b_hs && !bq_empty),
      .peek_data(bq_head),
      .count    (bq_count)
  );

  assign bq_full  = bq_count == 4'd8;
  assign bq_empty = bq_count == 4'd0;


  reg                  retired_reg;
  reg                  err_valid_reg;
  reg  [          1:0] err_resp_reg;
  reg  [SK_ADDR_W-1:0] err_addr_reg;

  wire                 b_report = b_hs && !bq_empty && !abandon;

  always @(posedge clk) begin
    if (rst) begin
      retired_reg   <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      retired_reg   <= b_report && bq_head[BQ_W-1];
      err_valid_reg <= b_report && m_axi_bresp[1];
    end
  end

  always @(posedge clk) begin
    if (b_report && m_axi_bresp[1]) begin
      err_resp_reg <= m_axi_bresp;
      err_addr_reg <= {bq_head[BEAT_ADDR_W-1:0], 5'd0};
    end
  end

  assign m_axi_awaddr  = awaddr_reg;
  assign m_axi_awlen   = {4'd0, awlen_reg};
  assign m_axi_awvalid = awvalid_reg;
  assign m_axi_wdata   = wdata_reg;
  assign m_axi_wstrb   = wstrb_reg;
  assign m_axi_wlast   = wlast_reg;
  assign m_axi_wvalid  = wvalid_reg;
  assign m_axi_bready  = bready_reg;
  assign wo_retired    = retired_reg;
  assign wr_err_valid  = err_valid_reg;
  assign wr_err_resp   = err_resp_reg;
  assign wr_err_addr   = err_addr_reg;
  assign idle          = !valid_reg && bq_empty && !awvalid_reg && !wvalid_reg && !retired_reg;

endmodule
