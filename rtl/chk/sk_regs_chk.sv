// ---------------------------------------------------------------------------
// sk_regs_chk.sv : register file handshake assertions
// ---------------------------------------------------------------------------
module sk_regs_chk (
    clk,
    rst,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    desc_req_valid,
    desc_req_ready,
    desc_req_addr,
    desc_rsp_valid,
    job_valid,
    job_ready,
    job_desc,
    job_abort,
    done_valid
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each unit uses a subset
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst;
  input logic [SK_AXIL_AW-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [SK_AXIL_DW-1:0] s_axil_wdata;
  input logic [SK_AXIL_DW/8-1:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [SK_AXIL_AW-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [SK_AXIL_DW-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic irq;
  input logic desc_req_valid;
  input logic desc_req_ready;
  input logic [SK_ADDR_W-1:0] desc_req_addr;
  input logic desc_rsp_valid;
  input logic job_valid;
  input logic job_ready;
  input logic [SK_DESC_W-1:0] job_desc;
  input logic job_abort;
  input logic done_valid;

  // =========================================================================
  // Outstanding transfers
  // =========================================================================
  logic aw_open;
  logic w_open;
  logic ar_open;
  logic desc_open;
  logic job_open;
  logic abort_seen;

  wire  aw_hs = s_axil_awvalid & s_axil_awready;
  wire  w_hs = s_axil_wvalid & s_axil_wready;
  wire  b_hs = s_axil_bvalid & s_axil_bready;
  wire  ar_hs = s_axil_arvalid & s_axil_arready;
  wire  r_hs = s_axil_rvalid & s_axil_rready;

  always_ff @(posedge clk) begin
    if (rst) begin
      aw_open    <= 1'b0;
      w_open     <= 1'b0;
      ar_open    <= 1'b0;
      desc_open  <= 1'b0;
      job_open   <= 1'b0;
      abort_seen <= 1'b0;
    end else begin
      if (aw_hs) aw_open <= 1'b1;
      else if (b_hs) aw_open <= 1'b0;
      if (w_hs) w_open <= 1'b1;
      else if (b_hs) w_open <= 1'b0;
      if (ar_hs) ar_open <= 1'b1;
      else if (r_hs) ar_open <= 1'b0;
      if (desc_req_valid && desc_req_ready) desc_open <= 1'b1;
      else if (desc_rsp_valid) desc_open <= 1'b0;
      if (job_valid && job_ready) begin
        job_open   <= 1'b1;
        abort_seen <= 1'b0;
      end else if (done_valid) begin
        job_open <= 1'b0;
      end
      if (job_abort) abort_seen <= 1'b1;
    end
  end

  // =========================================================================
  // AXI4-Lite, manager side
  // =========================================================================
  a_aw_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_ar_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // =========================================================================
  // AXI4-Lite, subordinate side
  // =========================================================================
  a_b_held :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_held :
  assert property (@(posedge clk) disable iff (rst)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_b_after_write :
  assert property (@(posedge clk) disable iff (rst) s_axil_bvalid |-> aw_open && w_open);

  a_r_after_read :
  assert property (@(posedge clk) disable iff (rst) s_axil_rvalid |-> ar_open);

  a_one_write :
  assert property (@(posedge clk) disable iff (rst)
    (aw_open && !b_hs |-> !s_axil_awready) and (w_open && !b_hs |-> !s_axil_wready));

  a_one_read :
  assert property (@(posedge clk) disable iff (rst) ar_open && !r_hs |-> !s_axil_arready);

  a_okay :
  assert property (@(posedge clk) disable iff (rst)
    (s_axil_bvalid |-> s_axil_bresp == 2'b00) and (s_axil_rvalid |-> s_axil_rresp == 2'b00));

  // =========================================================================
  // Descriptor fetch and job hand-off
  // =========================================================================
  a_desc_held :
  assert property (@(posedge clk) disable iff (rst)
    desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_addr
  ));

  a_desc_one :
  assert property (@(posedge clk) disable iff (rst) desc_req_valid |-> !desc_open && !job_open);

  a_desc_rsp :
  assert property (@(posedge clk) disable iff (rst) desc_rsp_valid |-> desc_open);

  a_job_held :
  assert property (@(posedge clk) disable iff (rst)
    job_valid && !job_ready |=> job_valid && $stable(
      job_desc
  ));

  a_job_one :
  assert property (@(posedge clk) disable iff (rst) job_valid |-> !job_open && !desc_open);

  a_done_in_job :
  assert property (@(posedge clk) disable iff (rst) done_valid |-> job_open);

  a_abort_in_job :
  assert property (@(posedge clk) disable iff (rst) job_abort |-> job_open && !abort_seen);

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        irq,
        desc_req_valid,
        job_valid,
        job_abort
      }
  ));

endmodule

bind sk_regs sk_regs_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_addr (desc_req_addr),
    .desc_rsp_valid(desc_rsp_valid),
    .job_valid     (job_valid),
    .job_ready     (job_ready),
    .job_desc      (job_desc),
    .job_abort     (job_abort),
    .done_valid    (done_valid)
);
