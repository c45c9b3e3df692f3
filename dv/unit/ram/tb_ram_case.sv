// ---------------------------------------------------------------------------
// tb_ram_case.sv : random access check of one RAM wrapper
// ---------------------------------------------------------------------------
module tb_ram_case #(
    parameter int WIDTH    = 72,
    parameter int DEPTH    = 1024,
    parameter int AW       = 10,
    parameter int TWO_PORT = 0,
    parameter int CYCLES   = 4000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   done
);

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic             wen;
  logic [   AW-1:0] waddr;
  logic             ren;
  logic [   AW-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  wire  [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] mem          [DEPTH];
  logic [WIDTH-1:0] expect_rdata;
  bit               read_seen;

  // ===========================================================================
  // Wrapper under test
  // ===========================================================================
  if (TWO_PORT != 0) begin : g_two_port
    sk_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) dut (
        .clk  (clk),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_one_port
    sk_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) dut (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  // Reads are confined to a few words at times, so that they meet recent
  // writes, and spread over the whole depth otherwise
  function automatic logic [AW-1:0] random_addr(input bit narrow);
    if (narrow) return AW'($urandom_range(DEPTH - 1, DEPTH > 4 ? DEPTH - 4 : 0));
    return AW'($urandom_range(DEPTH - 1, 0));
  endfunction

  // ===========================================================================
  // Stimulus and reference
  // ===========================================================================
  initial begin
    en = 1'b0;
    we = 1'b0;
    wen = 1'b0;
    ren = 1'b0;
    addr = '0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    read_seen = 1'b0;
    passed = 0;
    failed = 0;
    done = 1'b0;

    // Fill
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wdata = random_word();
      if (TWO_PORT != 0) begin
        wen   = 1'b1;
        waddr = AW'(a);
      end else begin
        en   = 1'b1;
        we   = 1'b1;
        addr = AW'(a);
      end
      @(posedge clk);
      mem[a] = wdata;
    end

    // Random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit narrow;
      @(negedge clk);
      narrow = (cycle / 256) % 2 == 1;
      wdata  = random_word();
      if (TWO_PORT != 0) begin
        wen   = $urandom_range(1, 0);
        waddr = random_addr(narrow);
        ren   = $urandom_range(1, 0);
        raddr = random_addr(narrow);
      end else begin
        en   = $urandom_range(3, 0) != 0;
        we   = $urandom_range(1, 0);
        addr = random_addr(narrow);
      end
      @(posedge clk);
      if (TWO_PORT != 0) begin
        if (ren) begin
          expect_rdata = mem[raddr];
          read_seen = 1'b1;
        end
        if (wen) mem[waddr] = wdata;
      end else if (en) begin
        if (we) mem[addr] = wdata;
        else begin
          expect_rdata = mem[addr];
          read_seen = 1'b1;
        end
      end
    end

    @(negedge clk);
    en  = 1'b0;
    wen = 1'b0;
    ren = 1'b0;
    repeat (2) @(posedge clk);
    done = 1'b1;
  end

  // ===========================================================================
  // Check
  // ===========================================================================
  // Read data is compared in every cycle, because it must hold between reads
  always @(negedge clk) begin
    if (read_seen && !done) begin
      if (rdata === expect_rdata) passed <= passed + 1;
      else begin
        failed <= failed + 1;
        if (failed < 5)
          $display(
              "FAIL %0dx%0d two_port %0d: read %h, expected %h",
              WIDTH,
              DEPTH,
              TWO_PORT,
              rdata,
              expect_rdata
          );
      end
    end
  end

endmodule
