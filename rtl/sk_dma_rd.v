// ---------------------------------------------------------------------------
// sk_dma_rd.v : read address arbiter, burst queue and data router
// ---------------------------------------------------------------------------
module sk_dma_rd (
    clk,
    rst,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    abandon,
    abandon_desc,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    desc_rsp_valid,
    desc_rsp_data,
    desc_rsp_err,
    act_req_valid,
    act_req_ready,
    act_req_addr,
    act_req_len,
    act_beat_valid,
    act_beat_ready,
    act_beat_data,
    act_drop,
    wt_req_valid,
    wt_req_ready,
    wt_req_addr,
    wt_req_len,
    wt_beat_valid,
    wt_beat_ready,
    wt_beat_data,
    wt_drop,
    sd_req_valid,
    sd_req_ready,
    sd_req_addr,
    sd_req_len,
    sd_beat_valid,
    sd_beat_ready,
    sd_beat_data,
    sd_drop,
    rd_err_valid,
    rd_err_resp,
    rd_err_addr,
    rd_job_busy,
    rd_idle
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] CL_DESC = 2'd0;
  localparam [1:0] CL_ACT = 2'd1;
  localparam [1:0] CL_WT = 2'd2;
  localparam [1:0] CL_SD = 2'd3;

  localparam integer BEAT_ADDR_W = SK_ADDR_W - 5;
  localparam integer QUEUE_W = 2 + BEAT_ADDR_W;
  localparam integer RBEAT_W = SK_AXI_DW + 3;

  input wire clk;
  input wire rst;
  output wire [SK_ADDR_W-1:0] m_axi_araddr;
  output wire [SK_AXI_LENW-1:0] m_axi_arlen;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [SK_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire abandon;
  input wire abandon_desc;
  input wire desc_req_valid;
  output wire desc_req_ready;
  input wire [SK_ADDR_W-1:0] desc_req_addr;
  output wire desc_rsp_valid;
  output wire [SK_DESC_W-1:0] desc_rsp_data;
  output wire desc_rsp_err;
  input wire act_req_valid;
  output wire act_req_ready;
  input wire [SK_ADDR_W-1:0] act_req_addr;
  input wire [3:0] act_req_len;
  output wire act_beat_valid;
  input wire act_beat_ready;
  output wire [SK_AXI_DW-1:0] act_beat_data;
  output wire act_drop;
  input wire wt_req_valid;
  output wire wt_req_ready;
  input wire [SK_ADDR_W-1:0] wt_req_addr;
  input wire [3:0] wt_req_len;
  output wire wt_beat_valid;
  input wire wt_beat_ready;
  output wire [SK_AXI_DW-1:0] wt_beat_data;
  output wire wt_drop;
  input wire sd_req_valid;
  output wire sd_req_ready;
  input wire [SK_ADDR_W-1:0] sd_req_addr;
  input wire [3:0] sd_req_len;
  output wire sd_beat_valid;
  input wire sd_beat_ready;
  output wire [SK_AXI_DW-1:0] sd_beat_data;
  output wire sd_drop;
  output wire rd_err_valid;
  output wire [1:0] rd_err_resp;
  output wire [SK_ADDR_W-1:0] rd_err_addr;
  output wire rd_job_busy;
  output wire rd_idle;

  // =========================================================================
  // Descriptor fetch
  // =========================================================================
  reg desc_ready_reg;
  reg desc_ar_reg;
  reg desc_wait_reg;
  reg [SK_ADDR_W-1:0] desc_addr_reg;
  reg desc_beat_reg;
  reg desc_err_reg;
  reg [SK_DESC_W-1:0] desc_data_reg;
  reg desc_rsp_valid_reg;
  reg desc_rsp_err_reg;

  // Bursts per client, for dropping the data of abandoned work
  reg [4:0] desc_cnt_reg;
  reg [4:0] act_cnt_reg;
  reg [4:0] wt_cnt_reg;
  reg [4:0] sd_cnt_reg;
  reg desc_drop_reg;
  reg act_drop_reg;
  reg wt_drop_reg;
  reg sd_drop_reg;

  // =========================================================================
  // Address arbitration
  // =========================================================================
  reg arvalid_reg;
  reg [SK_ADDR_W-1:0] araddr_reg;
  reg [3:0] arlen_reg;
  reg rr_wt_reg;
  reg rr_sd_reg;

  wire q_full;
  wire q_empty;
  wire [4:0] q_count;
  wire [QUEUE_W-1:0] q_head;

  wire ar_free = !arvalid_reg || m_axi_arready;
  wire can_issue = ar_free && !q_full;
  wire desc_cand = desc_ar_reg && !abandon_desc;
  wire act_cand = act_req_valid && !abandon && !act_drop_reg;
  wire wt_cand = wt_req_valid && !abandon && !wt_drop_reg;
  wire sd_cand = sd_req_valid && !abandon && !sd_drop_reg;
  wire slot_cand = wt_cand || sd_cand;

  // The descriptor goes first, then activation and weight-slot bursts
  // alternate. The weight fill and the sparse decoder share the weight slot
  // and alternate within it.
  wire grant_desc = can_issue && desc_cand;
  wire grant_act = can_issue && !desc_cand && act_cand && (!slot_cand || !rr_wt_reg);
  wire grant_slot = can_issue && !desc_cand && slot_cand && (!act_cand || rr_wt_reg);
  wire grant_wt = grant_slot && wt_cand && (!sd_cand || !rr_sd_reg);
  wire grant_sd = grant_slot && sd_cand && (!wt_cand || rr_sd_reg);
  wire grant = grant_desc || grant_act || grant_slot;

  reg [1:0] grant_client;
  reg [SK_ADDR_W-1:0] grant_addr;
  reg [3:0] grant_len;

  always @(*) begin
    grant_client = CL_DESC;
    grant_addr   = desc_addr_reg;
    grant_len    = 4'd1;
    if (grant_act) begin
      grant_client = CL_ACT;
      grant_addr   = act_req_addr;
      grant_len    = act_req_len;
    end else if (grant_wt) begin
      grant_client = CL_WT;
      grant_addr   = wt_req_addr;
      grant_len    = wt_req_len;
    end else if (grant_sd) begin
      grant_client = CL_SD;
      grant_addr   = sd_req_addr;
      grant_len    = sd_req_len;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      arvalid_reg <= 1'b0;
      rr_wt_reg   <= 1'b0;
      rr_sd_reg   <= 1'b0;
    end else begin
      if (grant) arvalid_reg <= 1'b1;
      else if (m_axi_arready) arvalid_reg <= 1'b0;
      if (grant_act) rr_wt_reg <= 1'b1;
      else if (grant_slot) rr_wt_reg <= 1'b0;
      if (grant_wt) rr_sd_reg <= 1'b1;
      else if (grant_sd) rr_sd_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      araddr_reg <= grant_addr;
      arlen_reg  <= grant_len;
    end
  end

  // =========================================================================
  // Outstanding bursts, in issue order
  // =========================================================================
  wire q_pop;

  sk_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(SK_MAX_RD_OUT),
      .AW   (4),
      .PEEK (1),
      .PW   (1)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (grant),
      .push_data({grant_client, grant_addr[SK_ADDR_W-1:5]}),
      .pop      (q_pop),
      .peek_data(q_head),
      .count    (q_count)
  );

  assign q_full  = q_count == 5'd16;
  assign q_empty = q_count == 5'd0;


  wire [1:0] head_client = q_head[QUEUE_W-1-:2];
  wire [SK_ADDR_W-1:0] head_addr = {q_head[BEAT_ADDR_W-1:0], 5'd0};

  wire head_desc = head_client == CL_DESC;
  wire head_act = head_client == CL_ACT;
  wire head_wt = head_client == CL_WT;
  wire head_sd = head_client == CL_SD;

  wire [4:0] desc_cnt_next = desc_cnt_reg + {4'd0, grant_desc} - {4'd0, q_pop && head_desc};
  wire [4:0] act_cnt_next = act_cnt_reg + {4'd0, grant_act} - {4'd0, q_pop && head_act};
  wire [4:0] wt_cnt_next = wt_cnt_reg + {4'd0, grant_wt} - {4'd0, q_pop && head_wt};
  wire [4:0] sd_cnt_next = sd_cnt_reg + {4'd0, grant_sd} - {4'd0, q_pop && head_sd};

  always @(posedge clk) begin
    if (rst) begin
      desc_cnt_reg  <= 5'd0;
      act_cnt_reg   <= 5'd0;
      wt_cnt_reg    <= 5'd0;
      sd_cnt_reg    <= 5'd0;
      desc_drop_reg <= 1'b0;
      act_drop_reg  <= 1'b0;
      wt_drop_reg   <= 1'b0;
      sd_drop_reg   <= 1'b0;
    end else begin
      desc_cnt_reg  <= desc_cnt_next;
      act_cnt_reg   <= act_cnt_next;
      wt_cnt_reg    <= wt_cnt_next;
      desc_drop_reg <= (desc_drop_reg || abandon_desc) && desc_cnt_next != 5'd0;
      act_drop_reg  <= (act_drop_reg || abandon) && act_cnt_next != 5'd0;
      wt_drop_reg   <= (wt_drop_reg || abandon) && wt_cnt_next != 5'd0;
      sd_cnt_reg    <= sd_cnt_next;
      sd_drop_reg   <= (sd_drop_reg || abandon) && sd_cnt_next != 5'd0;
    end
  end

  // =========================================================================
  // Read data buffer
  // =========================================================================
  // Two entries let a registered RREADY take one beat per cycle.
  reg                rready_reg;
  wire               r_push = m_axi_rvalid && rready_reg;
  wire               r_pop;
  wire [RBEAT_W-1:0] r_head;
  wire [        1:0] r_count;
  wire               r_empty;

  sk_fifo #(
      .WIDTH(RBEAT_W),
      .DEPTH(2),
      .AW   (1),
      .PEEK (1),
      .PW   (1)
  ) u_rbuf (
      .clk      (clk),
      .rst      (rst),
      .flush    (1'b0),
      .push     (r_push),
      .push_data({m_axi_rlast, m_axi_rresp, m_axi_rdata}),
      .pop      (r_pop),
      .peek_data(r_head),
      .count    (r_count)
  );

  assign r_empty = r_count == 2'd0;


  wire [1:0] r_count_next = r_count + {1'b0, r_push} - {1'b0, r_pop};

  always @(posedge clk) begin
    if (rst) rready_reg <= 1'b0;
    else rready_reg <= r_count_next != 2'd2;
  end

  // =========================================================================
  // Router
  // =========================================================================
  wire [SK_AXI_DW-1:0] beat_data = r_head[SK_AXI_DW-1:0];
  wire [1:0] beat_resp = r_head[SK_AXI_DW+:2];
  wire beat_last = r_head[RBEAT_W-1];
  wire beat_err = beat_resp[1];

  wire head_drop = (head_desc && desc_drop_reg) || (head_act && act_drop_reg) ||
      (head_wt && wt_drop_reg) || (head_sd && sd_drop_reg);
  wire dest_ready = head_drop || head_desc || (head_act && act_beat_ready) ||
      (head_wt && wt_beat_ready) || (head_sd && sd_beat_ready);

  assign r_pop = !r_empty && !q_empty && dest_ready;
  assign q_pop = r_pop && beat_last;

  wire take_desc = r_pop && head_desc && !head_drop;
  assign act_beat_valid = r_pop && head_act && !head_drop;
  assign wt_beat_valid  = r_pop && head_wt && !head_drop;
  assign sd_beat_valid  = r_pop && head_sd && !head_drop;
  assign act_beat_data  = beat_data;
  assign wt_beat_data   = beat_data;
  assign sd_beat_data   = beat_data;

  // One report per failing data burst
  reg                  burst_err_reg;
  reg                  rd_err_valid_reg;
  reg  [          1:0] rd_err_resp_reg;
  reg  [SK_ADDR_W-1:0] rd_err_addr_reg;

  wire                 data_err = r_pop && beat_err && !burst_err_reg && !head_desc && !head_drop;

  always @(posedge clk) begin
    if (rst) begin
      burst_err_reg    <= 1'b0;
      rd_err_valid_reg <= 1'b0;
    end else begin
      if (r_pop) burst_err_reg <= !beat_last && (burst_err_reg || beat_err);
      rd_err_valid_reg <= data_err;
    end
  end

  always @(posedge clk) begin
    if (data_err) begin
      rd_err_resp_reg <= beat_resp;
      rd_err_addr_reg <= head_addr;
    end
  end

  // =========================================================================
  // Descriptor request and response
  // =========================================================================
  wire desc_accept = desc_req_valid && desc_ready_reg;
  wire desc_end = take_desc && beat_last;
  wire desc_cut = abandon_desc && desc_wait_reg;
  wire desc_wait_next = (desc_wait_reg || desc_accept) && !desc_end && !desc_cut;

  always @(posedge clk) begin
    if (rst) begin
      desc_ready_reg     <= 1'b0;
      desc_ar_reg        <= 1'b0;
      desc_wait_reg      <= 1'b0;
      desc_beat_reg      <= 1'b0;
      desc_err_reg       <= 1'b0;
      desc_rsp_valid_reg <= 1'b0;
      desc_rsp_err_reg   <= 1'b0;
    end else begin
      desc_ready_reg <= !desc_wait_next && desc_cnt_next == 5'd0 && !abandon_desc;
      desc_wait_reg  <= desc_wait_next;
      if (desc_accept) desc_ar_reg <= 1'b1;
      else if (grant_desc || desc_cut) desc_ar_reg <= 1'b0;
      if (desc_accept) begin
        desc_beat_reg <= 1'b0;
        desc_err_reg  <= 1'b0;
      end else if (take_desc) begin
        desc_beat_reg <= !desc_beat_reg;
        desc_err_reg  <= desc_err_reg || beat_err;
      end

      // A timeout answers a pending fetch at once, as failed
      desc_rsp_valid_reg <= desc_end || desc_cut;
      if (desc_end || desc_cut) desc_rsp_err_reg <= desc_cut || desc_err_reg || beat_err;
    end
  end

  always @(posedge clk) begin
    if (desc_accept) desc_addr_reg <= desc_req_addr;
    if (take_desc) desc_data_reg[desc_beat_reg*SK_AXI_DW+:SK_AXI_DW] <= beat_data;
  end

  // =========================================================================
  // Outputs
  // =========================================================================
  assign m_axi_araddr   = araddr_reg;
  assign m_axi_arlen    = {4'd0, arlen_reg};
  assign m_axi_arvalid  = arvalid_reg;
  assign m_axi_rready   = rready_reg;
  assign desc_req_ready = desc_ready_reg;
  assign desc_rsp_valid = desc_rsp_valid_reg;
  assign desc_rsp_data  = desc_data_reg;
  assign desc_rsp_err   = desc_rsp_err_reg;
  assign act_req_ready  = grant_act;
  assign wt_req_ready   = grant_wt;
  assign sd_req_ready   = grant_sd;
  assign act_drop       = act_drop_reg;
  assign wt_drop        = wt_drop_reg;
  assign sd_drop        = sd_drop_reg;
  assign rd_err_valid   = rd_err_valid_reg;
  assign rd_err_resp    = rd_err_resp_reg;
  assign rd_err_addr    = rd_err_addr_reg;
  assign rd_job_busy    = act_cnt_reg != 5'd0 || wt_cnt_reg != 5'd0 || sd_cnt_reg != 5'd0;
  assign rd_idle        = q_empty && r_empty && !arvalid_reg && !desc_ar_reg && !desc_wait_reg;

endmodule
