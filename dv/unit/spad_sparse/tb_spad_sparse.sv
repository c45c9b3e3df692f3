// ---------------------------------------------------------------------------
// tb_spad_sparse.sv : sparse-build scratchpad ports and reports
// ---------------------------------------------------------------------------
module tb_spad_sparse;

  `include "sk_defs.vh"

  localparam int CYCLES = 6000;
  localparam int VB_WORDS = 1 << SK_SVB_AW;
  localparam int WB_WORDS = 1 << SK_WB_AW;
  localparam int BL_WORDS = 1 << SK_BL_AW;
  localparam int ACC_WORDS = 1 << SK_ACCB_AW;
  localparam int VB_CW = SK_VB_DW + 8;
  localparam int ACC_CODES = SK_NLANE + 1;

  // Flip targets
  localparam int KIND_V_HOME = 0;
  localparam int KIND_V_GUEST = 1;
  localparam int KIND_WB = 2;
  localparam int KIND_BL = 3;
  localparam int KIND_ACC = 4;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ===========================================================================
  // Device
  // ===========================================================================
  logic                              vb_wr_en;
  logic                              vb_wr_half;
  logic [              SK_VB_AW-1:0] vb_wr_addr;
  logic [      SK_NARR*SK_VB_DW-1:0] vb_wr_data;
  logic                              vb_rd_half;
  wire  [      SK_NARR*SK_VB_DW-1:0] vb_rd_data;
  logic [               SK_NARR-1:0] svb_rd_en;
  logic [               SK_NARR-1:0] svb_rd_guest;
  logic [     SK_NARR*SK_SVB_AW-1:0] svb_rd_addr;
  logic [               SK_NARR-1:0] wb_wr_en;
  logic [               SK_NARR-1:0] wb_wr_lane;
  logic [            2*SK_WB_AW-1:0] wb_wr_addr;
  logic [            2*SK_WB_DW-1:0] wb_wr_data;
  logic [               SK_NARR-1:0] wb_rd_en;
  logic [      SK_NARR*SK_WB_AW-1:0] wb_rd_addr;
  wire  [      SK_NARR*SK_WB_CW-1:0] wb_rd_data;
  logic [               SK_NARR-1:0] bl_wr_en;
  logic [               SK_NARR-1:0] bl_wr_lane;
  logic [            2*SK_BL_AW-1:0] bl_wr_addr;
  logic [            2*SK_BL_DW-1:0] bl_wr_data;
  wire  [               SK_NARR-1:0] wb_array_dbe;
  wire  [      SK_NARR*SK_WB_AW-1:0] wb_array_addr;
  wire  [               SK_NARR-1:0] bl_array_dbe;
  logic [               SK_NARR-1:0] bl_rd_en;
  logic [      SK_NARR*SK_BL_AW-1:0] bl_rd_addr;
  wire  [      SK_NARR*SK_BL_DW-1:0] bl_rd_data;
  logic                              acc_rd_half;
  wire  [    SK_NARR*SK_ACCB_DW-1:0] acc_rd_data;
  logic                              acc_wr_half;
  logic [    SK_NARR*SK_ACCB_DW-1:0] acc_wr_data;
  logic [               SK_NARR-1:0] sacc_rd_en;
  logic [    SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  logic [               SK_NARR-1:0] sacc_wr_en;
  logic [    SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  logic                              dacc_rd_en;
  logic                              dacc_rd_half;
  logic [            SK_ACCB_AW-1:0] dacc_rd_addr;
  wire  [    SK_NARR*SK_ACCB_CW-1:0] dacc_rd_data;
  wire  [                       4:0] corr_inc;
  wire                               sp_err_valid;
  wire  [              SK_SRC_W-1:0] sp_err_src;
  wire                               sp_err_half;
  wire  [                      31:0] sp_err_addr;

  // Ports of the dense build, idle here
  wire  [SK_ACT_BANKS*SK_ACT_CW-1:0] act_rd_data_unused;
  wire  [              SK_WT_CW-1:0] wt_rd_data;
  wire  [             SK_PAR_DW-1:0] par_rd_data_unused;
  wire                               stg_ck_rd_dbe_unused;
  wire  [             SK_STG_DW-1:0] stg_rd_data_unused;

  sk_spad #(
      .SPARSE(1)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .act_wr_en     ('0),
      .act_wr_half   (1'b0),
      .act_wr_addr   ('0),
      .act_wr_data   ('0),
      .act_rd_en     ('0),
      .act_rd_half   (1'b0),
      .act_rd_addr   ('0),
      .act_rd_data   (act_rd_data_unused),
      .vb_wr_en      (vb_wr_en),
      .vb_wr_half    (vb_wr_half),
      .vb_wr_addr    (vb_wr_addr),
      .vb_wr_data    (vb_wr_data),
      .vb_rd_en      (1'b0),
      .vb_rd_half    (vb_rd_half),
      .vb_rd_addr    ('0),
      .vb_rd_data    (vb_rd_data),
      .svb_rd_en     (svb_rd_en),
      .svb_rd_guest  (svb_rd_guest),
      .svb_rd_addr   (svb_rd_addr),
      .wt_wr_en      (1'b0),
      .wt_wr_half    (1'b0),
      .wt_wr_row     ('0),
      .wt_wr_data    ('0),
      .wt_rd_en      (1'b0),
      .wt_rd_half    (1'b0),
      .wt_rd_row     ('0),
      .wt_rd_data    (wt_rd_data),
      .wb_wr_en      (wb_wr_en),
      .wb_wr_lane    (wb_wr_lane),
      .wb_wr_addr    (wb_wr_addr),
      .wb_wr_data    (wb_wr_data),
      .wb_rd_en      (wb_rd_en),
      .wb_rd_addr    (wb_rd_addr),
      .wb_rd_data    (wb_rd_data),
      .bl_wr_en      (bl_wr_en),
      .bl_wr_lane    (bl_wr_lane),
      .bl_wr_addr    (bl_wr_addr),
      .bl_wr_data    (bl_wr_data),
      .bl_rd_en      (bl_rd_en),
      .bl_rd_addr    (bl_rd_addr),
      .bl_rd_data    (bl_rd_data),
      .wb_array_dbe  (wb_array_dbe),
      .wb_array_addr (wb_array_addr),
      .bl_array_dbe  (bl_array_dbe),
      .par_wr_en     (1'b0),
      .par_wr_half   (1'b0),
      .par_wr_addr   ('0),
      .par_wr_data   ('0),
      .par_rd_en     (1'b0),
      .par_rd_half   (1'b0),
      .par_rd_addr   ('0),
      .par_rd_data   (par_rd_data_unused),
      .acc_rd_en     (1'b0),
      .acc_rd_half   (acc_rd_half),
      .acc_rd_addr   ('0),
      .acc_rd_data   (acc_rd_data),
      .acc_wr_en     (1'b0),
      .acc_wr_half   (acc_wr_half),
      .acc_wr_addr   ('0),
      .acc_wr_data   (acc_wr_data),
      .sacc_rd_en    (sacc_rd_en),
      .sacc_rd_addr  (sacc_rd_addr),
      .sacc_wr_en    (sacc_wr_en),
      .sacc_wr_addr  (sacc_wr_addr),
      .dacc_rd_en    (dacc_rd_en),
      .dacc_rd_half  (dacc_rd_half),
      .dacc_rd_addr  (dacc_rd_addr),
      .dacc_rd_data  (dacc_rd_data),
      .dacc_rd_skip  ({SK_NARR{1'b0}}),
      .stg_wr_en     (1'b0),
      .stg_wr_half   (1'b0),
      .stg_wr_addr   ('0),
      .stg_wr_data   ('0),
      .stg_ck_rd_en  (1'b0),
      .stg_ck_rd_half(1'b0),
      .stg_ck_rd_addr('0),
      .stg_ck_rd_dbe (stg_ck_rd_dbe_unused),
      .stg_rd_en     (1'b0),
      .stg_rd_half   (1'b0),
      .stg_rd_addr   ('0),
      .stg_rd_data   (stg_rd_data_unused),
      .corr_inc      (corr_inc),
      .sp_err_valid  (sp_err_valid),
      .sp_err_src    (sp_err_src),
      .sp_err_half   (sp_err_half),
      .sp_err_addr   (sp_err_addr)
  );

  // ===========================================================================
  // Reference code
  // ===========================================================================
  function automatic int check_bits(input int width);
    if (width <= 4) return 4;
    if (width <= 11) return 5;
    if (width <= 26) return 6;
    if (width <= 57) return 7;
    if (width <= 120) return 8;
    return 9;
  endfunction

  // Hamming positions 1 to width + r, overall parity on top
  function automatic logic [9:0] reference_check(input logic [127:0] data, input int width);
    logic [9:0] check;
    int r;
    int index;
    r = check_bits(width) - 1;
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

  // Lanes of lane_dw bits, then a tail, each stored as {check, data}
  function automatic logic [511:0] reference_code(input logic [511:0] data, input int lanes,
                                                  input int lane_dw, input int tail_dw);
    logic [511:0] code;
    logic [127:0] lane;
    logic [9:0] check;
    int in_pos;
    int out_pos;
    int width;
    code = '0;
    in_pos = 0;
    out_pos = 0;
    for (int l = 0; l <= lanes; l++) begin
      width = (l < lanes) ? lane_dw : tail_dw;
      if (width > 0) begin
        lane = '0;
        for (int i = 0; i < width; i++) lane[i] = data[in_pos+i];
        check = reference_check(lane, width);
        for (int i = 0; i < width; i++) code[out_pos+i] = lane[i];
        for (int i = 0; i < check_bits(width); i++) code[out_pos+width+i] = check[i];
        in_pos += width;
        out_pos += width + check_bits(width);
      end
    end
    return code;
  endfunction

  function automatic logic [511:0] random_bits(input int width);
    logic [511:0] word;
    word = '0;
    for (int i = 0; i < width; i += 32) word = (word << 32) | 512'($urandom());
    for (int i = width; i < 512; i++) word[i] = 1'b0;
    return word;
  endfunction

  // ===========================================================================
  // Memory model
  // ===========================================================================
  logic [SK_VB_DW-1:0] v_home[SK_NARR][2][VB_WORDS];
  logic [SK_VB_DW-1:0] v_guest[SK_NARR][2][VB_WORDS];
  logic [SK_WB_DW-1:0] wb_mem[SK_NARR][WB_WORDS];
  bit wb_known[SK_NARR][WB_WORDS];
  logic [SK_BL_DW-1:0] bl_mem[SK_NARR][BL_WORDS];
  bit bl_known[SK_NARR][BL_WORDS];
  logic [SK_ACCB_DW-1:0] acc_mem[SK_NARR][2][ACC_WORDS];
  bit acc_known[SK_NARR][2][ACC_WORDS];

  // Accumulator writes are seen by reads two cycles on
  typedef struct {
    int cycle;
    int array;
    int half;
    int addr;
    logic [SK_ACCB_DW-1:0] data;
  } acc_write_t;

  acc_write_t acc_pending[$];

  function automatic logic [SK_WB_CW-1:0] wb_code(input logic [SK_WB_DW-1:0] data);
    return SK_WB_CW'(reference_code(512'(data), 2, SK_WB_ROW_DW, 0));
  endfunction

  function automatic logic [SK_ACCB_CW-1:0] acc_code(input logic [SK_ACCB_DW-1:0] data);
    return SK_ACCB_CW'(reference_code(512'(data), SK_NLANE, SK_ACC_W, SK_CNT_W));
  endfunction

  // ===========================================================================
  // Bit flips in the RAM arrays
  // ===========================================================================
  int flip_count;
  int flip_kind;
  int flip_array;
  int flip_half;
  int flip_addr;
  int flip_bit;

  for (genvar a = 0; a < SK_NARR; a++) begin : g_flip
    always @(flip_count) begin
      if (flip_count > 0 && flip_array == a) begin
        case (flip_kind)
          KIND_V_HOME:
          if (flip_half == 0)
            dut.g_vb[a].u_bank.g_one_port.g_half[0].u_ram.mem[flip_addr][flip_bit] ^= 1'b1;
          else dut.g_vb[a].u_bank.g_one_port.g_half[1].u_ram.mem[flip_addr][flip_bit] ^= 1'b1;
          // guest V is codeword 1 of the same word
          KIND_V_GUEST:
          if (flip_half == 0)
            dut.g_vb[a].u_bank.g_one_port.g_half[0].u_ram.mem[flip_addr][VB_CW+flip_bit] ^= 1'b1;
          else
            dut.g_vb[a].u_bank.g_one_port.g_half[1].u_ram.mem[flip_addr][VB_CW+flip_bit] ^= 1'b1;
          KIND_WB:
          dut.g_sparse.u_sparse.g_array[a].u_wb.g_one_port.g_half[0].u_ram.mem[flip_addr][flip_bit] ^=
              1'b1;
          KIND_BL:
          dut.g_sparse.u_sparse.g_array[a].u_bl.g_one_port.g_half[0].u_ram.mem[flip_addr][flip_bit] ^=
              1'b1;
          default:
          if (flip_half == 0)
            dut.g_acc[a].u_bank.g_two_port.g_half[0].u_ram.mem[flip_addr][flip_bit] ^= 1'b1;
          else dut.g_acc[a].u_bank.g_two_port.g_half[1].u_ram.mem[flip_addr][flip_bit] ^= 1'b1;
        endcase
      end
    end
  end

  task automatic flip(input int kind, input int array, input int half, input int addr,
                      input int bit_index);
    flip_kind  = kind;
    flip_array = array;
    flip_half  = half;
    flip_addr  = addr;
    flip_bit   = bit_index;
    flip_count++;
    #0;
  endtask

  // ===========================================================================
  // Tally
  // ===========================================================================
  int passed;
  int failed;

  task automatic expect_equal(input string what, input logic [511:0] seen,
                              input logic [511:0] expected);
    if (seen === expected) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL %s: read 0x%0h, expected 0x%0h", what, seen, expected);
    end
  endtask

  task automatic idle();
    vb_wr_en   = 1'b0;
    svb_rd_en  = '0;
    wb_wr_en   = '0;
    wb_rd_en   = '0;
    bl_wr_en   = '0;
    bl_rd_en   = '0;
    sacc_wr_en = '0;
    sacc_rd_en = '0;
    dacc_rd_en = 1'b0;
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  // Checks due in a cycle, kept for the 4 cycles up to the count check
  typedef struct {
    bit v_valid[SK_NARR];
    logic [SK_VB_DW-1:0] v_data[SK_NARR];
    bit wb_valid[SK_NARR];
    logic [SK_WB_CW-1:0] wb_data[SK_NARR];
    bit bl_valid[SK_NARR];
    logic [SK_BL_DW-1:0] bl_data[SK_NARR];
    bit acc_valid[SK_NARR];
    logic [SK_ACCB_DW-1:0] acc_data[SK_NARR];
    bit dacc_valid;
    logic [SK_ACCB_CW-1:0] dacc_data[SK_NARR];
  } due_t;

  due_t due[4];

  // V fill state per half: 0 filling, 1 read
  int v_phase[2];
  int v_fill_next[2];
  int v_fill_order[2][VB_WORDS];
  int v_fills[2];
  int guest_reads;
  int wb_near_reads;
  int bl_near_reads;
  int acc_near_reads;
  int drain_reads;
  int reset_reads;

  function automatic void start_fill(input int half);
    v_phase[half] = 0;
    v_fill_next[half] = 0;
    for (int i = 0; i < VB_WORDS; i++) v_fill_order[half][i] = i;
    for (int i = VB_WORDS - 1; i > 0; i--) begin
      int j;
      int t;
      j = $urandom_range(i);
      t = v_fill_order[half][i];
      v_fill_order[half][i] = v_fill_order[half][j];
      v_fill_order[half][j] = t;
    end
  endfunction

  function automatic void clear_due(input int slot);
    for (int a = 0; a < SK_NARR; a++) begin
      due[slot].v_valid[a]   = 0;
      due[slot].wb_valid[a]  = 0;
      due[slot].bl_valid[a]  = 0;
      due[slot].acc_valid[a] = 0;
    end
    due[slot].dacc_valid = 0;
  endfunction

  task automatic check_due(input int slot);
    for (int a = 0; a < SK_NARR; a++) begin
      if (due[slot].v_valid[a])
        expect_equal($sformatf("V array %0d", a), 512'(vb_rd_data[a*SK_VB_DW+:SK_VB_DW]),
                     512'(due[slot].v_data[a]));
      if (due[slot].wb_valid[a])
        expect_equal($sformatf("weight bank %0d", a), 512'(wb_rd_data[a*SK_WB_CW+:SK_WB_CW]),
                     512'(due[slot].wb_data[a]));
      if (due[slot].bl_valid[a])
        expect_equal($sformatf("block list %0d", a), 512'(bl_rd_data[a*SK_BL_DW+:SK_BL_DW]),
                     512'(due[slot].bl_data[a]));
      if (due[slot].acc_valid[a])
        expect_equal($sformatf("accumulator %0d", a), 512'(acc_rd_data[a*SK_ACCB_DW+:SK_ACCB_DW]),
                     512'(due[slot].acc_data[a]));
      if (due[slot].dacc_valid)
        expect_equal($sformatf("drain %0d", a), 512'(dacc_rd_data[a*SK_ACCB_CW+:SK_ACCB_CW]),
                     512'(due[slot].dacc_data[a]));
    end
    clear_due(slot);
  endtask

  // Every word unknown, every V half to be filled again
  function automatic void forget();
    for (int s = 0; s < 4; s++) clear_due(s);
    acc_pending.delete();
    for (int a = 0; a < SK_NARR; a++) begin
      for (int i = 0; i < WB_WORDS; i++) wb_known[a][i] = 0;
      for (int i = 0; i < BL_WORDS; i++) bl_known[a][i] = 0;
      for (int h = 0; h < 2; h++) for (int i = 0; i < ACC_WORDS; i++) acc_known[a][h][i] = 0;
    end
    start_fill(0);
    start_fill(1);
  endfunction

  task automatic random_traffic();
    int cycle;
    int resumed;
    int last_wb_cycle [SK_NARR];
    int last_wb_addr  [SK_NARR];
    int last_bl_cycle [SK_NARR];
    int last_bl_addr  [SK_NARR];
    int last_acc_cycle[SK_NARR];
    int last_acc_addr [SK_NARR];
    for (int a = 0; a < SK_NARR; a++) begin
      last_wb_cycle[a]  = -10;
      last_bl_cycle[a]  = -10;
      last_acc_cycle[a] = -10;
    end
    resumed = -10;
    start_fill(0);
    start_fill(1);
    for (int s = 0; s < 4; s++) clear_due(s);

    for (cycle = 0; cycle < CYCLES + 4; cycle++) begin
      int slot;
      int v_read_half;
      slot = cycle % 4;
      @(negedge clk);

      // reads presented two cycles ago
      check_due(slot);
      if (sp_err_valid) begin
        failed++;
        $display("FAIL double error report 0x%0h with no fault placed", sp_err_addr);
      end
      if (corr_inc != 0) begin
        failed++;
        $display("FAIL correction count %0d with no fault placed", corr_inc);
      end

      // Reset in mid-traffic, with reads and held writes in flight. RAM
      // words are not cleared, but a held write is dropped, so the model
      // forgets every word and the traffic starts again in the first cycle
      // after the reset.
      if (cycle == CYCLES / 2) begin
        idle();
        rst = 1'b1;
        repeat (3) begin
          @(negedge clk);
          if (sp_err_valid || corr_inc != 0) begin
            failed++;
            $display("FAIL report or count during reset");
          end
        end
        rst = 1'b0;
        forget();
        for (int a = 0; a < SK_NARR; a++) begin
          last_wb_cycle[a]  = -10;
          last_bl_cycle[a]  = -10;
          last_acc_cycle[a] = -10;
        end
        resumed = cycle;
      end

      // accumulator writes old enough to be seen
      while (acc_pending.size() > 0 && cycle - acc_pending[0].cycle >= 2) begin
        acc_mem[acc_pending[0].array][acc_pending[0].half][acc_pending[0].addr] =
            acc_pending[0].data;
        acc_known[acc_pending[0].array][acc_pending[0].half][acc_pending[0].addr] = 1;
        void'(acc_pending.pop_front());
      end

      idle();
      if (cycle >= CYCLES) continue;

      // V fill of a half, all arrays at once
      vb_wr_half = $urandom_range(1);
      if (v_phase[vb_wr_half] != 0) vb_wr_half = ~vb_wr_half;
      if (v_phase[vb_wr_half] == 0 && $urandom_range(3) != 0) begin
        int word;
        int h;
        h = vb_wr_half;
        word = v_fill_order[h][v_fill_next[h]];
        vb_wr_en = 1'b1;
        vb_wr_addr = SK_VB_AW'({word[SK_SVB_AW-1:2], 1'b0, word[1:0]});
        for (int a = 0; a < SK_NARR; a++)
        vb_wr_data[a*SK_VB_DW+:SK_VB_DW] = SK_VB_DW'(random_bits(SK_VB_DW));
        for (int a = 0; a < SK_NARR; a++) begin
          v_home[a][h][word]  = vb_wr_data[a*SK_VB_DW+:SK_VB_DW];
          v_guest[a][h][word] = vb_wr_data[((a+SK_NARR-1)%SK_NARR)*SK_VB_DW+:SK_VB_DW];
        end
        v_fill_next[h]++;
        if (v_fill_next[h] == VB_WORDS) begin
          v_phase[h] = 1;
          v_fills[h]++;
        end
      end

      // V reads from a half that is filled
      v_read_half = $urandom_range(1);
      if (v_phase[v_read_half] == 0) v_read_half = 1 - v_read_half;
      vb_rd_half = v_read_half[0];
      if (v_phase[v_read_half] == 1 && !(vb_wr_en && vb_wr_half == vb_rd_half)) begin
        for (int a = 0; a < SK_NARR; a++) begin
          if ($urandom_range(2) != 0) begin
            int word;
            bit guest;
            word = $urandom_range(VB_WORDS - 1);
            guest = $urandom_range(1);
            svb_rd_en[a] = 1'b1;
            svb_rd_guest[a] = guest;
            svb_rd_addr[a*SK_SVB_AW+:SK_SVB_AW] = SK_SVB_AW'(word);
            due[(cycle+2)%4].v_valid[a] = 1;
            due[(cycle+2)%4].v_data[a] = guest ? v_guest[a][v_read_half][word] :
                v_home[a][v_read_half][word];
            if (guest) guest_reads++;
          end
        end
        // refill after a while
        if ($urandom_range(40) == 0) start_fill(v_read_half);
      end

      // Weight banks and lists: a load to some arrays, walker reads on others.
      // The first cycle after the reset writes every array, and the next
      // reads the words back.
      if (cycle == resumed || (cycle != resumed + 1 && $urandom_range(2) == 0)) begin
        wb_wr_addr = {SK_WB_AW'($urandom_range(WB_WORDS - 1)), SK_WB_AW'($urandom_range(WB_WORDS - 1))};
        wb_wr_data = (2*SK_WB_DW)'(random_bits(2 * SK_WB_DW));
        wb_wr_lane = SK_NARR'($urandom());
        wb_wr_en   = SK_NARR'($urandom()) | SK_NARR'(1 << $urandom_range(SK_NARR - 1));
        if (cycle == resumed) wb_wr_en = '1;
      end
      if (cycle == resumed || (cycle != resumed + 1 && $urandom_range(2) == 0)) begin
        bl_wr_addr = {SK_BL_AW'($urandom_range(BL_WORDS - 1)), SK_BL_AW'($urandom_range(BL_WORDS - 1))};
        bl_wr_data = {SK_BL_DW'($urandom()), SK_BL_DW'($urandom())};
        bl_wr_lane = SK_NARR'($urandom());
        bl_wr_en   = SK_NARR'($urandom());
        if (cycle == resumed) bl_wr_en = '1;
      end
      for (int a = 0; a < SK_NARR; a++) begin
        int addr;
        if (cycle == resumed + 1) begin
          addr = last_wb_addr[a];
          wb_rd_en[a] = 1'b1;
          wb_rd_addr[a*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr);
          due[(cycle+2)%4].wb_valid[a] = 1;
          due[(cycle+2)%4].wb_data[a] = wb_code(wb_mem[a][addr]);
          addr = last_bl_addr[a];
          bl_rd_en[a] = 1'b1;
          bl_rd_addr[a*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr);
          due[(cycle+2)%4].bl_valid[a] = 1;
          due[(cycle+2)%4].bl_data[a] = bl_mem[a][addr];
          reset_reads++;
          continue;
        end
        if (!wb_wr_en[a] && $urandom_range(1) == 0) begin
          addr = $urandom_range(WB_WORDS - 1);
          if (cycle - last_wb_cycle[a] == 1 && $urandom_range(1) == 0) addr = last_wb_addr[a];
          if (wb_known[a][addr]) begin
            if (cycle - last_wb_cycle[a] == 1 && addr == last_wb_addr[a]) wb_near_reads++;
            wb_rd_en[a] = 1'b1;
            wb_rd_addr[a*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr);
            due[(cycle+2)%4].wb_valid[a] = 1;
            due[(cycle+2)%4].wb_data[a] = wb_code(wb_mem[a][addr]);
          end
        end
        if (!bl_wr_en[a] && $urandom_range(1) == 0) begin
          addr = $urandom_range(BL_WORDS - 1);
          if (cycle - last_bl_cycle[a] == 1 && $urandom_range(1) == 0) addr = last_bl_addr[a];
          if (bl_known[a][addr]) begin
            if (cycle - last_bl_cycle[a] == 1 && addr == last_bl_addr[a]) bl_near_reads++;
            bl_rd_en[a] = 1'b1;
            bl_rd_addr[a*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr);
            due[(cycle+2)%4].bl_valid[a] = 1;
            due[(cycle+2)%4].bl_data[a] = bl_mem[a][addr];
          end
        end
      end
      for (int a = 0; a < SK_NARR; a++) begin
        // Each array writes from the port its lane bit names
        if (wb_wr_en[a]) begin
          int w = wb_wr_addr[wb_wr_lane[a]*SK_WB_AW+:SK_WB_AW];
          wb_mem[a][w] = wb_wr_data[wb_wr_lane[a]*SK_WB_DW+:SK_WB_DW];
          wb_known[a][w] = 1;
          last_wb_cycle[a] = cycle;
          last_wb_addr[a] = w;
        end
        if (bl_wr_en[a]) begin
          int w = bl_wr_addr[bl_wr_lane[a]*SK_BL_AW+:SK_BL_AW];
          bl_mem[a][w] = bl_wr_data[bl_wr_lane[a]*SK_BL_DW+:SK_BL_DW];
          bl_known[a][w] = 1;
          last_bl_cycle[a] = cycle;
          last_bl_addr[a] = w;
        end
      end

      // Accumulator: own addresses per array, shared halves, drain on the
      // other half
      acc_wr_half  = $urandom_range(1);
      acc_rd_half  = $urandom_range(1);
      dacc_rd_half = ~acc_rd_half;
      for (int a = 0; a < SK_NARR; a++) begin
        int addr;
        if ($urandom_range(1) == 0) begin
          addr = $urandom_range(ACC_WORDS - 1);
          if (last_acc_cycle[a] >= cycle - 2 && $urandom_range(1) == 0) addr = last_acc_addr[a];
          if (acc_known[a][acc_rd_half][addr]) begin
            if (cycle - last_acc_cycle[a] <= 2 && addr == last_acc_addr[a]) acc_near_reads++;
            sacc_rd_en[a] = 1'b1;
            sacc_rd_addr[a*SK_ACCB_AW+:SK_ACCB_AW] = SK_ACCB_AW'(addr);
            due[(cycle+2)%4].acc_valid[a] = 1;
            due[(cycle+2)%4].acc_data[a] = acc_mem[a][acc_rd_half][addr];
          end
        end
        if ($urandom_range(1) == 0) begin
          acc_write_t write;
          addr = $urandom_range(ACC_WORDS - 1);
          sacc_wr_en[a] = 1'b1;
          sacc_wr_addr[a*SK_ACCB_AW+:SK_ACCB_AW] = SK_ACCB_AW'(addr);
          acc_wr_data[a*SK_ACCB_DW+:SK_ACCB_DW] = SK_ACCB_DW'(random_bits(SK_ACCB_DW));
          write.cycle = cycle;
          write.array = a;
          write.half = acc_wr_half;
          write.addr = addr;
          write.data = acc_wr_data[a*SK_ACCB_DW+:SK_ACCB_DW];
          acc_pending.push_back(write);
          if (acc_wr_half == acc_rd_half) begin
            last_acc_cycle[a] = cycle;
            last_acc_addr[a]  = addr;
          end
        end
      end
      if ($urandom_range(2) == 0) begin
        int addr;
        bit all_known;
        addr = $urandom_range(ACC_WORDS - 1);
        all_known = 1;
        for (int a = 0; a < SK_NARR; a++) all_known &= acc_known[a][dacc_rd_half][addr];
        if (all_known) begin
          dacc_rd_en = 1'b1;
          dacc_rd_addr = SK_ACCB_AW'(addr);
          due[(cycle+2)%4].dacc_valid = 1;
          for (int a = 0; a < SK_NARR; a++)
          due[(cycle+2)%4].dacc_data[a] = acc_code(acc_mem[a][dacc_rd_half][addr]);
          drain_reads++;
        end
      end
    end
  endtask

  // A fill left open by the traffic is completed, so that every V word
  // has been written since its half was last read
  task automatic finish_fills();
    for (int h = 0; h < 2; h++) begin
      while (v_phase[h] == 0) begin
        int word;
        @(negedge clk);
        idle();
        word = v_fill_order[h][v_fill_next[h]];
        vb_wr_en = 1'b1;
        vb_wr_half = h[0];
        vb_wr_addr = SK_VB_AW'({word[SK_SVB_AW-1:2], 1'b0, word[1:0]});
        for (int a = 0; a < SK_NARR; a++)
        vb_wr_data[a*SK_VB_DW+:SK_VB_DW] = SK_VB_DW'(random_bits(SK_VB_DW));
        for (int a = 0; a < SK_NARR; a++) begin
          v_home[a][h][word]  = vb_wr_data[a*SK_VB_DW+:SK_VB_DW];
          v_guest[a][h][word] = vb_wr_data[((a+SK_NARR-1)%SK_NARR)*SK_VB_DW+:SK_VB_DW];
        end
        v_fill_next[h]++;
        if (v_fill_next[h] == VB_WORDS) v_phase[h] = 1;
      end
    end
    @(negedge clk);
    idle();
    repeat (3) @(negedge clk);
  endtask

  // ===========================================================================
  // Directed faults
  // ===========================================================================
  // One read per target, presented alone; data and report two cycles on,
  // corrections two cycles after the data
  task automatic read_target(input int kind, input int array, input int half, input int addr);
    idle();
    case (kind)
      KIND_V_HOME, KIND_V_GUEST: begin
        vb_rd_half = half[0];
        svb_rd_en[array] = 1'b1;
        svb_rd_guest[array] = (kind == KIND_V_GUEST);
        svb_rd_addr[array*SK_SVB_AW+:SK_SVB_AW] = SK_SVB_AW'(addr);
      end
      KIND_WB: begin
        wb_rd_en[array] = 1'b1;
        wb_rd_addr[array*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr);
      end
      KIND_BL: begin
        bl_rd_en[array] = 1'b1;
        bl_rd_addr[array*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr);
      end
      default: begin
        acc_rd_half = half[0];
        sacc_rd_en[array] = 1'b1;
        sacc_rd_addr[array*SK_ACCB_AW+:SK_ACCB_AW] = SK_ACCB_AW'(addr);
      end
    endcase
  endtask

  function automatic int code_width(input int kind);
    case (kind)
      KIND_V_HOME, KIND_V_GUEST: return VB_CW;
      KIND_WB: return SK_WB_ROW_CW;
      KIND_BL: return SK_BL_CW;
      default: return SK_ACC_LANE_CW;
    endcase
  endfunction

  function automatic logic [4:0] source_of(input int kind);
    case (kind)
      KIND_V_HOME, KIND_V_GUEST: return SK_SRC_V_RAM;
      KIND_WB: return SK_SRC_WT_RAM;
      KIND_BL: return SK_SRC_LIST_RAM;
      default: return SK_SRC_ACC_RAM;
    endcase
  endfunction

  function automatic logic [15:0] word_of(input int kind, input int addr);
    if (kind == KIND_V_HOME) return 16'(addr);
    if (kind == KIND_V_GUEST) return 16'(addr + VB_WORDS);
    return 16'(addr);
  endfunction

  function automatic bit has_half(input int kind);
    return kind == KIND_V_HOME || kind == KIND_V_GUEST || kind == KIND_ACC;
  endfunction

  // Per-array double error flags, counted
  int wb_dbe_count[SK_NARR];
  int wb_dbe_addr[SK_NARR];
  int bl_dbe_count[SK_NARR];

  initial begin
    foreach (wb_dbe_count[a]) begin
      wb_dbe_count[a] = 0;
      bl_dbe_count[a] = 0;
    end
  end

  always @(posedge clk) begin
    for (int a = 0; a < SK_NARR; a++) begin
      if (wb_array_dbe[a]) begin
        wb_dbe_count[a]++;
        wb_dbe_addr[a] = int'(wb_array_addr[a*SK_WB_AW+:SK_WB_AW]);
      end
      if (bl_array_dbe[a]) bl_dbe_count[a]++;
    end
  end

  function automatic logic [SK_NARR-1:0] flags_since(int counts[SK_NARR], int prior[SK_NARR]);
    for (int a = 0; a < SK_NARR; a++) flags_since[a] = counts[a] != prior[a];
  endfunction

  // Single flip corrected and counted, then a double flip reported. The bits
  // stay in codeword lane (0 or 1 for the weight bank, 0 to 9 for the
  // accumulator) and are flipped back afterwards.
  task automatic fault_case(input int kind, input int array, input int half, input int addr,
                            input int lane);
    int width;
    int base;
    int first_bit;
    int second_bit;
    logic [511:0] expected;
    int cb_width;
    int wb_before[SK_NARR];
    int bl_before[SK_NARR];
    width = code_width(kind);
    cb_width = (kind == KIND_ACC && lane == SK_NLANE) ? SK_CNT_CW : width;
    base = lane * width;
    first_bit = base + $urandom_range(cb_width - 1);
    second_bit = base + $urandom_range(cb_width - 1);
    while (second_bit == first_bit) second_bit = base + $urandom_range(cb_width - 1);

    // expected read data of the unharmed word
    case (kind)
      KIND_V_HOME: expected = 512'(v_home[array][half][addr]);
      KIND_V_GUEST: expected = 512'(v_guest[array][half][addr]);
      KIND_WB: expected = 512'(wb_code(wb_mem[array][addr]));
      KIND_BL: expected = 512'(bl_mem[array][addr]);
      default: expected = 512'(acc_mem[array][half][addr]);
    endcase

    // single error
    @(negedge clk);
    idle();
    wb_before = wb_dbe_count;
    bl_before = bl_dbe_count;
    flip(kind, array, half, addr, first_bit);
    @(negedge clk);
    read_target(kind, array, half, addr);
    @(negedge clk);
    idle();
    @(negedge clk);
    case (kind)
      KIND_V_HOME, KIND_V_GUEST:
      expect_equal("corrected V", 512'(vb_rd_data[array*SK_VB_DW+:SK_VB_DW]), expected);
      KIND_WB: begin
        expected[first_bit] ^= 1'b1;
        expect_equal("weight codeword as stored", 512'(wb_rd_data[array*SK_WB_CW+:SK_WB_CW]),
                     expected);
      end
      KIND_BL:
      expect_equal("corrected list entry", 512'(bl_rd_data[array*SK_BL_DW+:SK_BL_DW]), expected);
      default:
      expect_equal("corrected accumulator", 512'(acc_rd_data[array*SK_ACCB_DW+:SK_ACCB_DW]),
                   expected);
    endcase
    expect_equal("no double error on a single flip", 512'(sp_err_valid), 512'(0));
    expect_equal("no array double error on a single flip", 512'({flags_since(wb_dbe_count, wb_before), flags_since(bl_dbe_count, bl_before)}),
                 512'(0));
    @(negedge clk);
    @(negedge clk);
    expect_equal($sformatf("correction count, kind %0d", kind), 512'(corr_inc), 512'(1));
    @(negedge clk);
    expect_equal("correction count after", 512'(corr_inc), 512'(0));

    // double error
    wb_before = wb_dbe_count;
    bl_before = bl_dbe_count;
    flip(kind, array, half, addr, second_bit);
    @(negedge clk);
    read_target(kind, array, half, addr);
    @(negedge clk);
    idle();
    @(negedge clk);
    expect_equal("double error valid", 512'(sp_err_valid), 512'(1));
    expect_equal("double error source", 512'(sp_err_src), 512'(source_of(kind)));
    expect_equal("double error half", 512'(sp_err_half), 512'(has_half(kind) ? half : 0));
    expect_equal("double error address", 512'(sp_err_addr), 512'({
                 8'(array), 8'(lane), word_of(kind, addr)}));
    expect_equal("bank double error of the array", 512'(flags_since(wb_dbe_count, wb_before)),
                 512'(kind == KIND_WB ? (1 << array) : 0));
    expect_equal("list double error of the array", 512'(flags_since(bl_dbe_count, bl_before)),
                 512'(kind == KIND_BL ? (1 << array) : 0));
    if (kind == KIND_WB)
      expect_equal("bank double error word", 512'(wb_dbe_addr[array]), 512'(addr));
    @(negedge clk);
    expect_equal("double error one cycle", 512'(sp_err_valid), 512'(0));
    @(negedge clk);
    expect_equal("no correction on a double error", 512'(corr_inc), 512'(0));

    flip(kind, array, half, addr, first_bit);
    flip(kind, array, half, addr, second_bit);
  endtask

  task automatic directed_faults();
    for (int round = 0; round < 12; round++) begin
      int array;
      int half;
      array = $urandom_range(SK_NARR - 1);
      half  = $urandom_range(1);
      fault_case(KIND_V_HOME, array, half, $urandom_range(VB_WORDS - 1), 0);
      fault_case(KIND_V_GUEST, array, half, $urandom_range(VB_WORDS - 1), 0);
      begin
        int addr;
        do addr = $urandom_range(WB_WORDS - 1); while (!wb_known[array][addr]);
        fault_case(KIND_WB, array, 0, addr, $urandom_range(1));
        do addr = $urandom_range(BL_WORDS - 1); while (!bl_known[array][addr]);
        fault_case(KIND_BL, array, 0, addr, 0);
        do addr = $urandom_range(ACC_WORDS - 1); while (!acc_known[array][half][addr]);
        fault_case(KIND_ACC, array, half, addr, $urandom_range(SK_NLANE));
      end
    end
  endtask

  // Double errors of five ports met in one cycle: every port is reported,
  // one per cycle, in the order V, weight, list, accumulate, drain, and the
  // lowest array and codeword of a port stand for it
  task automatic priority_case();
    int addr_wb;
    int addr_bl;
    int addr_acc;
    int addr_drain = -1;
    int drain_half = 0;
    logic [SK_SRC_W-1:0] sources[5];
    logic [31:0] addresses[5];
    bit halves[5];
    do
      addr_wb = $urandom_range(WB_WORDS - 1);
    while (!wb_known[3][addr_wb] || !wb_known[9][addr_wb]);
    do
      addr_bl = $urandom_range(BL_WORDS - 1);
    while (!bl_known[2][addr_bl] || !bl_known[6][addr_bl]);

    // a drain word held by every array, and an accumulate word in the other half
    for (int half = 0; half < 2 && addr_drain < 0; half++) begin
      for (int addr = 0; addr < ACC_WORDS && addr_drain < 0; addr++) begin
        bit all_known = 1;
        for (int a = 0; a < SK_NARR; a++) all_known &= acc_known[a][half][addr];
        if (all_known) begin
          addr_drain = addr;
          drain_half = half;
        end
      end
    end
    if (addr_drain < 0) begin
      failed++;
      $display("FAIL no accumulator word known in every array for the drain port");
      return;
    end
    do
      addr_acc = $urandom_range(ACC_WORDS - 1);
    while (!acc_known[1][1-drain_half][addr_acc]);

    @(negedge clk);
    idle();
    flip(KIND_V_GUEST, 7, 1, 5, 3);
    flip(KIND_V_GUEST, 7, 1, 5, 40);
    flip(KIND_WB, 9, 0, addr_wb, 2);
    flip(KIND_WB, 9, 0, addr_wb, 7);
    flip(KIND_WB, 3, 0, addr_wb, SK_WB_ROW_CW + 1);
    flip(KIND_WB, 3, 0, addr_wb, SK_WB_ROW_CW + 50);
    flip(KIND_BL, 6, 0, addr_bl, 0);
    flip(KIND_BL, 6, 0, addr_bl, 4);
    flip(KIND_BL, 2, 0, addr_bl, 1);
    flip(KIND_BL, 2, 0, addr_bl, 9);
    flip(KIND_ACC, 1, 1 - drain_half, addr_acc, SK_ACC_LANE_CW * 4 + 3);
    flip(KIND_ACC, 1, 1 - drain_half, addr_acc, SK_ACC_LANE_CW * 4 + 30);
    flip(KIND_ACC, 5, drain_half, addr_drain, SK_ACC_LANE_CW * 2 + 6);
    flip(KIND_ACC, 5, drain_half, addr_drain, SK_ACC_LANE_CW * 2 + 21);

    sources = '{SK_SRC_V_RAM, SK_SRC_WT_RAM, SK_SRC_LIST_RAM, SK_SRC_ACC_RAM, SK_SRC_ACC_RAM};
    addresses = '{
        {8'd7, 8'd0, 16'(5 + 32)},
        {8'd3, 8'd1, 16'(addr_wb)},
        {8'd2, 8'd0, 16'(addr_bl)},
        {8'd1, 8'd4, 16'(addr_acc)},
        {8'd5, 8'd2, 16'(addr_drain)}
    };
    halves = '{1'b1, 1'b0, 1'b0, 1'(1 - drain_half), 1'(drain_half)};

    @(negedge clk);
    idle();
    vb_rd_half = 1'b1;
    svb_rd_en[7] = 1'b1;
    svb_rd_guest[7] = 1'b1;
    svb_rd_addr[7*SK_SVB_AW+:SK_SVB_AW] = SK_SVB_AW'(5);
    wb_rd_en[3] = 1'b1;
    wb_rd_en[9] = 1'b1;
    wb_rd_addr[3*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr_wb);
    wb_rd_addr[9*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr_wb);
    bl_rd_en[2] = 1'b1;
    bl_rd_en[6] = 1'b1;
    bl_rd_addr[2*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr_bl);
    bl_rd_addr[6*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr_bl);
    acc_rd_half = 1'(1 - drain_half);
    sacc_rd_en[1] = 1'b1;
    sacc_rd_addr[1*SK_ACCB_AW+:SK_ACCB_AW] = SK_ACCB_AW'(addr_acc);
    dacc_rd_en = 1'b1;
    dacc_rd_half = 1'(drain_half);
    dacc_rd_addr = SK_ACCB_AW'(addr_drain);
    @(negedge clk);
    idle();

    for (int step = 0; step < 5; step++) begin
      @(negedge clk);
      expect_equal($sformatf("report %0d valid", step), 512'(sp_err_valid), 512'(1));
      expect_equal($sformatf("report %0d source", step), 512'(sp_err_src), 512'(sources[step]));
      expect_equal($sformatf("report %0d half", step), 512'(sp_err_half), 512'(halves[step]));
      expect_equal($sformatf("report %0d address", step), 512'(sp_err_addr),
                   512'(addresses[step]));
    end
    @(negedge clk);
    expect_equal("no report after the five", 512'(sp_err_valid), 512'(0));

    flip(KIND_V_GUEST, 7, 1, 5, 3);
    flip(KIND_V_GUEST, 7, 1, 5, 40);
    flip(KIND_WB, 9, 0, addr_wb, 2);
    flip(KIND_WB, 9, 0, addr_wb, 7);
    flip(KIND_WB, 3, 0, addr_wb, SK_WB_ROW_CW + 1);
    flip(KIND_WB, 3, 0, addr_wb, SK_WB_ROW_CW + 50);
    flip(KIND_BL, 6, 0, addr_bl, 0);
    flip(KIND_BL, 6, 0, addr_bl, 4);
    flip(KIND_BL, 2, 0, addr_bl, 1);
    flip(KIND_BL, 2, 0, addr_bl, 9);
    flip(KIND_ACC, 1, 1 - drain_half, addr_acc, SK_ACC_LANE_CW * 4 + 3);
    flip(KIND_ACC, 1, 1 - drain_half, addr_acc, SK_ACC_LANE_CW * 4 + 30);
    flip(KIND_ACC, 5, drain_half, addr_drain, SK_ACC_LANE_CW * 2 + 6);
    flip(KIND_ACC, 5, drain_half, addr_drain, SK_ACC_LANE_CW * 2 + 21);
  endtask

  // Corrections on several new ports in one cycle add up
  task automatic count_case();
    int addr_wb;
    int addr_bl;
    do addr_wb = $urandom_range(WB_WORDS - 1); while (!wb_known[4][addr_wb]);
    do addr_bl = $urandom_range(BL_WORDS - 1); while (!bl_known[11][addr_bl]);
    @(negedge clk);
    idle();
    flip(KIND_WB, 4, 0, addr_wb, 10);
    flip(KIND_WB, 4, 0, addr_wb, SK_WB_ROW_CW + 10);
    flip(KIND_BL, 11, 0, addr_bl, 2);
    flip(KIND_V_HOME, 0, 0, 9, 17);
    flip(KIND_V_GUEST, 15, 0, 9, 60);
    @(negedge clk);
    vb_rd_half = 1'b0;
    svb_rd_en[0] = 1'b1;
    svb_rd_guest[0] = 1'b0;
    svb_rd_addr[0+:SK_SVB_AW] = SK_SVB_AW'(9);
    svb_rd_en[15] = 1'b1;
    svb_rd_guest[15] = 1'b1;
    svb_rd_addr[15*SK_SVB_AW+:SK_SVB_AW] = SK_SVB_AW'(9);
    wb_rd_en[4] = 1'b1;
    wb_rd_addr[4*SK_WB_AW+:SK_WB_AW] = SK_WB_AW'(addr_wb);
    bl_rd_en[11] = 1'b1;
    bl_rd_addr[11*SK_BL_AW+:SK_BL_AW] = SK_BL_AW'(addr_bl);
    @(negedge clk);
    idle();
    @(negedge clk);
    expect_equal("V home of array 0", 512'(vb_rd_data[0+:SK_VB_DW]), 512'(v_home[0][0][9]));
    expect_equal("V guest of array 15 is array 14's", 512'(vb_rd_data[15*SK_VB_DW+:SK_VB_DW]),
                 512'(v_guest[15][0][9]));
    @(negedge clk);
    @(negedge clk);
    expect_equal("corrections of one cycle", 512'(corr_inc), 512'(5));
    flip(KIND_WB, 4, 0, addr_wb, 10);
    flip(KIND_WB, 4, 0, addr_wb, SK_WB_ROW_CW + 10);
    flip(KIND_BL, 11, 0, addr_bl, 2);
    flip(KIND_V_HOME, 0, 0, 9, 17);
    flip(KIND_V_GUEST, 15, 0, 9, 60);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    passed = 0;
    failed = 0;
    flip_count = 0;
    guest_reads = 0;
    wb_near_reads = 0;
    bl_near_reads = 0;
    acc_near_reads = 0;
    drain_reads = 0;
    reset_reads = 0;
    v_fills = '{0, 0};
    idle();
    vb_wr_half = 1'b0;
    vb_wr_addr = '0;
    vb_wr_data = '0;
    vb_rd_half = 1'b0;
    svb_rd_guest = '0;
    svb_rd_addr = '0;
    wb_wr_lane = '0;
    wb_wr_addr = '0;
    wb_wr_data = '0;
    wb_rd_addr = '0;
    bl_wr_lane = '0;
    bl_wr_addr = '0;
    bl_wr_data = '0;
    bl_rd_addr = '0;
    acc_rd_half = 1'b0;
    acc_wr_half = 1'b0;
    acc_wr_data = '0;
    sacc_rd_addr = '0;
    sacc_wr_addr = '0;
    dacc_rd_half = 1'b1;
    dacc_rd_addr = '0;
    rst = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;

    random_traffic();
    $display("random traffic: %0d guest V reads, %0d bank and %0d list reads right after a write",
             guest_reads, wb_near_reads, bl_near_reads);
    $display("random traffic: %0d accumulator reads near a write, %0d drain reads", acc_near_reads,
             drain_reads);
    $display("random traffic: %0d arrays read back in the second cycle after the reset",
             reset_reads);
    if (guest_reads == 0 || wb_near_reads == 0 || bl_near_reads == 0 || acc_near_reads == 0 ||
        drain_reads == 0 || reset_reads != SK_NARR) begin
      failed++;
      $display("FAIL random traffic missed a case it must reach");
    end

    $display("random traffic: %0d and %0d fills of the V halves", v_fills[0], v_fills[1]);
    if (v_fills[0] < 2 || v_fills[1] < 2) begin
      failed++;
      $display("FAIL V halves filled too rarely");
    end
    finish_fills();

    directed_faults();
    priority_case();
    count_case();
    expect_equal("dense weight port reads zero", 512'(wt_rd_data), 512'(0));

    repeat (4) @(negedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "sparse scratchpad test failed");
    $finish;
  end

endmodule
