// ---------------------------------------------------------------------------
// tb_spad_bank_case.sv : read-after-write order of one RAM bank
// ---------------------------------------------------------------------------
module tb_spad_bank_case #(
    parameter int LANES    = 4,
    parameter int LANE_DW  = 64,
    parameter int TAIL_DW  = 0,
    parameter int AW       = 4,
    parameter int TWO_PORT = 0,
    parameter int CYCLES   = 20000
) (
    input  logic clk,
    input  logic rst,
    output int   passed,
    output int   failed,
    output bit   done
);

  function automatic int check_bits(input int width);
    if (width <= 4) return 4;
    if (width <= 11) return 5;
    if (width <= 26) return 6;
    if (width <= 57) return 7;
    if (width <= 120) return 8;
    return 9;
  endfunction

  localparam int DEPTH = 1 << AW;
  localparam int LANE_CW = LANE_DW + check_bits(LANE_DW);
  localparam int TAIL_CW = (TAIL_DW > 0) ? TAIL_DW + check_bits(TAIL_DW) : 0;
  localparam int DW = LANES * LANE_DW + TAIL_DW;
  localparam int CW = LANES * LANE_CW + TAIL_CW;

  // Reads see writes presented this many cycles earlier or more
  localparam int SEEN_AFTER = (TWO_PORT != 0) ? 2 : 1;

  logic            wr_en;
  logic            wr_half;
  logic [  AW-1:0] wr_addr;
  logic [  DW-1:0] wr_data;
  logic [     1:0] rd_en;
  logic [2*AW-1:0] rd_addr;
  wire  [2*CW-1:0] rd_code;

  sk_spad_bank #(
      .LANES   (LANES),
      .LANE_DW (LANE_DW),
      .TAIL_DW (TAIL_DW),
      .DW      (DW),
      .CW      (CW),
      .AW      (AW),
      .DEPTH   (DEPTH),
      .TWO_PORT(TWO_PORT)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (wr_en),
      .wr_half(wr_half),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_code(rd_code)
  );

  // ===========================================================================
  // Reference code
  // ===========================================================================
  // Hamming positions 1 to DW + R, overall parity on top
  function automatic logic [9:0] reference_check(input logic [127:0] data, input int width);
    logic [9:0] check;
    int cb;
    int r;
    int index;
    cb = check_bits(width);
    r = cb - 1;
    check = '0;
    index = 0;
    for (int position = 1; index < width; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          for (int j = 0; j < r; j++) if (position[j]) check[j] ^= 1'b1;
        end
        index++;
      end
    end
    for (int i = 0; i < width; i++) check[r] ^= data[i];
    for (int j = 0; j < r; j++) check[r] ^= check[j];
    return check;
  endfunction

  function automatic logic [CW-1:0] reference_code(input logic [DW-1:0] data);
    logic [CW-1:0] code;
    logic [127:0] lane;
    logic [9:0] check;
    code = '0;
    for (int l = 0; l < LANES; l++) begin
      lane = '0;
      for (int i = 0; i < LANE_DW; i++) lane[i] = data[l*LANE_DW+i];
      check = reference_check(lane, LANE_DW);
      for (int i = 0; i < LANE_DW; i++) code[l*LANE_CW+i] = lane[i];
      for (int i = 0; i < LANE_CW - LANE_DW; i++) code[l*LANE_CW+LANE_DW+i] = check[i];
    end
    if (TAIL_DW > 0) begin
      lane = '0;
      for (int i = 0; i < TAIL_DW; i++) lane[i] = data[LANES*LANE_DW+i];
      check = reference_check(lane, TAIL_DW);
      for (int i = 0; i < TAIL_DW; i++) code[LANES*LANE_CW+i] = lane[i];
      for (int i = 0; i < TAIL_CW - TAIL_DW; i++) code[LANES*LANE_CW+TAIL_DW+i] = check[i];
    end
    return code;
  endfunction

  function automatic logic [DW-1:0] random_word();
    logic [DW-1:0] word;
    word = '0;
    for (int i = 0; i < DW; i += 32) word = (word << 32) | DW'($urandom());
    return word;
  endfunction

  // ===========================================================================
  // Traffic and check
  // ===========================================================================
  // Each half is written in bursts and read in bursts, with a read never in
  // the same cycle as a write to its own half. Writes whose visibility is
  // still pending wait in a short queue per half.
  logic [DW-1:0] mem[2][DEPTH];
  bit known[2][DEPTH];
  int pending_cycle[2][$];
  int pending_addr[2][$];
  logic [DW-1:0] pending_data[2][$];

  bit expect_valid[2];
  bit expect_known[2];
  logic [DW-1:0] expect_data[2];
  int expect_addr[2];

  int mode[2];
  int last_wr_cycle[2];
  int last_wr_addr[2];
  int near_same[2];
  int near_other[2];

  task automatic judge(input int half);
    logic [CW-1:0] seen;
    seen = rd_code[half*CW+:CW];
    if (!expect_known[half]) return;
    if (seen == reference_code(expect_data[half])) passed++;
    else begin
      failed++;
      if (failed <= 10)
        $display(
            "FAIL half %0d addr %0d: read 0x%0h, expected data 0x%0h",
            half,
            expect_addr[half],
            seen,
            expect_data[half]
        );
    end
  endtask

  initial begin
    int cycle;
    passed = 0;
    failed = 0;
    done = 0;
    wr_en = 0;
    wr_half = 0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = '0;
    rd_addr = '0;
    mode = '{0, 0};
    last_wr_cycle = '{-10, -10};
    last_wr_addr = '{0, 0};
    near_same = '{0, 0};
    near_other = '{0, 0};
    expect_valid = '{0, 0};
    wait (!rst);

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // reads presented last cycle
      for (int h = 0; h < 2; h++) if (expect_valid[h]) judge(h);

      // writes old enough to be seen
      for (int h = 0; h < 2; h++) begin
        while (pending_cycle[h].size() > 0 && cycle - pending_cycle[h][0] >= SEEN_AFTER) begin
          mem[h][pending_addr[h][0]]   = pending_data[h][0];
          known[h][pending_addr[h][0]] = 1;
          void'(pending_cycle[h].pop_front());
          void'(pending_addr[h].pop_front());
          void'(pending_data[h].pop_front());
        end
      end

      // mode per half: 0 idle, 1 writes, 2 reads
      for (int h = 0; h < 2; h++) if ($urandom_range(7) == 0) mode[h] = $urandom_range(2);

      wr_en = 0;
      rd_en = '0;
      expect_valid = '{0, 0};
      begin
        int wh;
        wh = $urandom_range(1);
        if (mode[wh] != 1) wh = 1 - wh;
        if (mode[wh] == 1 && $urandom_range(3) != 0) begin
          wr_en   = 1;
          wr_half = wh[0];
          wr_addr = AW'($urandom_range(DEPTH - 1));
          wr_data = random_word();
          pending_cycle[wh].push_back(cycle);
          pending_addr[wh].push_back(int'(wr_addr));
          pending_data[wh].push_back(wr_data);
          last_wr_cycle[wh] = cycle;
          last_wr_addr[wh]  = int'(wr_addr);
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (mode[h] == 2 && $urandom_range(3) != 0) begin
          int addr;
          addr = $urandom_range(DEPTH - 1);
          // favour the address written last, and its neighbour
          if (cycle - last_wr_cycle[h] <= 2 && $urandom_range(1) == 0) begin
            addr = last_wr_addr[h];
            if ($urandom_range(1) == 0) addr = (addr + 1) % DEPTH;
          end
          if (cycle - last_wr_cycle[h] == 1 && known[h][addr]) begin
            if (addr == last_wr_addr[h]) near_same[h]++;
            else near_other[h]++;
          end
          rd_en[h] = 1;
          rd_addr[h*AW+:AW] = AW'(addr);
          expect_valid[h] = 1;
          expect_addr[h] = addr;
          expect_known[h] = known[h][addr];
          expect_data[h] = mem[h][addr];
        end
      end
    end

    @(negedge clk);
    for (int h = 0; h < 2; h++) if (expect_valid[h]) judge(h);
    for (int h = 0; h < 2; h++) begin
      $display("half %0d: %0d reads of the address written the cycle before, %0d of another", h,
               near_same[h], near_other[h]);
      if (near_same[h] == 0 || near_other[h] == 0) begin
        failed++;
        $display(
            "FAIL half %0d: no read in the cycle after a write, on its address and on another", h);
      end
    end
    done = 1;
  end

endmodule
