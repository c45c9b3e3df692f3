// ---------------------------------------------------------------------------
// sk_axil_drv.svh : AXI4-Lite register driver
// ---------------------------------------------------------------------------
class sk_axil_drv;
  virtual sk_axil_if   vif;
  int unsigned         max_wait           = 2000;
  int unsigned         max_ready_delay    = 0;

  // Clock edges from the call to the address handshake of the last access,
  // and the times at which the last write and read were accepted
  int unsigned         last_aw_wait;
  int unsigned         last_ar_wait;
  time                 last_write_accept;
  time                 last_ar_accept;

  local std::semaphore write_lock;
  local std::semaphore read_lock;

  function new(virtual sk_axil_if bus);
    vif        = bus;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
  endfunction

  task write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hf);
    bit          aw_done = 0;
    bit          w_done = 0;
    int unsigned waited = 0;

    write_lock.get();
    vif.awaddr  <= 12'(addr);
    vif.awprot  <= 3'($urandom);
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strb;
    vif.wvalid  <= 1'b1;
    vif.bready  <= max_ready_delay == 0;

    while (!(aw_done && w_done) && waited < max_wait) begin
      @(posedge vif.clk);
      waited++;
      if (vif.awvalid && vif.awready) begin
        aw_done      = 1;
        last_aw_wait = waited;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        w_done = 1;
        vif.wvalid <= 1'b0;
      end
    end
    last_write_accept = $time;

    waited = 0;
    while (aw_done && w_done && waited < max_wait) begin
      @(posedge vif.clk);
      waited++;
      if (vif.bvalid && vif.bready) begin
        if (vif.bresp != 2'b00)
          sk_report::fail($sformatf("AXI4-Lite write 0x%03h: BRESP %0d", addr, vif.bresp));
        break;
      end
      vif.bready <= $urandom_range(0, max_ready_delay) == 0;
    end
    if (waited >= max_wait || !(aw_done && w_done))
      sk_report::fail($sformatf(
                      "AXI4-Lite write 0x%03h: no handshake within %0d cycles", addr, max_wait));
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    write_lock.put();
  endtask

  task read(int unsigned addr, output int unsigned data);
    bit          ar_done = 0;
    int unsigned waited = 0;

    read_lock.get();
    data = 32'hdead_beef;
    vif.araddr  <= 12'(addr);
    vif.arprot  <= 3'($urandom);
    vif.arvalid <= 1'b1;
    vif.rready  <= max_ready_delay == 0;

    while (!ar_done && waited < max_wait) begin
      @(posedge vif.clk);
      waited++;
      if (vif.arvalid && vif.arready) begin
        ar_done        = 1;
        last_ar_wait   = waited;
        last_ar_accept = $time;
        vif.arvalid <= 1'b0;
      end
    end

    waited = 0;
    while (ar_done && waited < max_wait) begin
      @(posedge vif.clk);
      waited++;
      if (vif.rvalid && vif.rready) begin
        data = vif.rdata;
        if (vif.rresp != 2'b00)
          sk_report::fail($sformatf("AXI4-Lite read 0x%03h: RRESP %0d", addr, vif.rresp));
        break;
      end
      vif.rready <= $urandom_range(0, max_ready_delay) == 0;
    end
    if (waited >= max_wait || !ar_done)
      sk_report::fail($sformatf(
                      "AXI4-Lite read 0x%03h: no handshake within %0d cycles", addr, max_wait));
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    read_lock.put();
  endtask
endclass
