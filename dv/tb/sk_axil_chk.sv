// ---------------------------------------------------------------------------
// sk_axil_chk.sv : AXI4-Lite subordinate protocol assertions
// ---------------------------------------------------------------------------
module sk_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);
  int unsigned failures = 0;

  // ---------------------------------------------------------------------------
  // Accepted, unanswered requests
  // ---------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_pending;
  logic w_pending;
  logic ar_pending;
  logic in_reset;
  logic port_active;
  logic rst_n_past;
  logic rst_n_past2;

  // The internal reset lasts two edges past the rise of rst_n
  always @(posedge clk) begin
    rst_n_past  <= rst_n;
    rst_n_past2 <= rst_n_past;
  end

  assign in_reset = !rst_n || !rst_n_past || !rst_n_past2;
  assign port_active = s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid
                     || s_axil_rvalid;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
      ar_pending <= 1'b0;
    end else begin
      if (aw_fire) aw_pending <= 1'b1;
      else if (b_fire) aw_pending <= 1'b0;
      if (w_fire) w_pending <= 1'b1;
      else if (b_fire) w_pending <= 1'b0;
      if (ar_fire) ar_pending <= 1'b1;
      else if (r_fire) ar_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !port_active)
  else begin
    failures++;
    $error("AXI4-Lite ready or valid high in reset");
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready
      |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("BVALID or BRESP changed before BREADY");
  end

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready
      |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else begin
    failures++;
    $error("RVALID or read data changed before RREADY");
  end

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == 2'b00)
  else begin
    failures++;
    $error("BRESP %0d, expected OKAY", s_axil_bresp);
  end

  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == 2'b00)
  else begin
    failures++;
    $error("RRESP %0d, expected OKAY", s_axil_rresp);
  end

  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_pending && w_pending)
  else begin
    failures++;
    $error("BVALID before both the write address and data were accepted");
  end

  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_pending)
  else begin
    failures++;
    $error("RVALID with no read accepted");
  end

  // ---------------------------------------------------------------------------
  // One write and one read at a time
  // ---------------------------------------------------------------------------
  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_pending || b_fire)
  else begin
    failures++;
    $error("second write address accepted before the first write was answered");
  end

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> !w_pending || b_fire)
  else begin
    failures++;
    $error("second write data accepted before the first write was answered");
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_pending || r_fire)
  else begin
    failures++;
    $error("second read accepted before the first was answered");
  end

  // ---------------------------------------------------------------------------
  // Manager side, as driven by the testbench
  // ---------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready
      |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else begin
    failures++;
    $error("AWVALID or AWADDR changed before AWREADY");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready
      |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ))
  else begin
    failures++;
    $error("WVALID or write data changed before WREADY");
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready
      |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else begin
    failures++;
    $error("ARVALID or ARADDR changed before ARREADY");
  end
endmodule
