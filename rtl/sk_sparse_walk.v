// ---------------------------------------------------------------------------
// sk_sparse_walk.v : block list walk and weight load of one array
// ---------------------------------------------------------------------------
module sk_sparse_walk (
    clk,
    rst,
    start,
    start_first,
    chunk,
    next_chunk,
    inval,
    len,
    ntiles,
    bl_rd_en,
    bl_rd_addr,
    bl_rd_data,
    wb_rd_en,
    wb_rd_addr,
    wb_rd_data,
    svb_rd_en,
    svb_rd_guest,
    svb_rd_addr,
    in_valid,
    in_swap,
    wrow_valid,
    wrow_idx,
    wrow_u,
    wrow_uc,
    wrow_ipar,
    wrowb_valid,
    wrowb_idx,
    wrowb_u,
    wrowb_uc,
    wrowb_ipar,
    item_first,
    item_addr,
    item_par,
    item_slot,
    finish,
    waddr_fail,
    vaddr_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_W = $clog2(SK_NROW);
  localparam integer KB_W = $clog2(SK_NKB_MAX);
  localparam integer Q_W = $clog2(SK_SP_SLOTS);
  localparam integer CBL_W = $clog2(SK_CHUNK_CB);
  localparam integer FLAGS = 2 * SK_NKB_MAX;

  // Stages after the bank read: codeword back (2), port A (3), V read (5),
  // port B and array input (7)
  localparam integer ROWA_STAGE = SK_SPAD_RD_LAT;
  localparam integer VRD_STAGE = 5;
  localparam integer IN_STAGE = VRD_STAGE + SK_SPAD_RD_LAT;
  localparam integer ROWB_STAGE = IN_STAGE - 1;
  localparam integer CWB_STAGES = ROWB_STAGE - ROWA_STAGE;

  // List prefetch depth
  localparam integer DEPTH = 4;
  localparam integer PTR_W = $clog2(DEPTH);

  input wire clk;
  input wire rst;
  input wire start;
  input wire start_first;
  input wire [SK_CHUNK_W-1:0] chunk;
  input wire [SK_CHUNK_W-1:0] next_chunk;
  input wire inval;
  input wire [SK_BLKCNT_W-1:0] len;
  input wire [2:0] ntiles;
  output wire bl_rd_en;
  output wire [SK_BL_AW-1:0] bl_rd_addr;
  input wire [SK_BL_DW-1:0] bl_rd_data;
  output wire wb_rd_en;
  output wire [SK_WB_AW-1:0] wb_rd_addr;
  input wire [SK_WB_CW-1:0] wb_rd_data;
  output wire svb_rd_en;
  output wire svb_rd_guest;
  output wire [SK_SVB_AW-1:0] svb_rd_addr;
  output wire in_valid;
  output wire in_swap;
  output wire wrow_valid;
  output wire [ROW_W-1:0] wrow_idx;
  output wire [SK_WB_ROW_DW-1:0] wrow_u;
  output wire [SK_UC_W-1:0] wrow_uc;
  output wire wrow_ipar;
  output wire wrowb_valid;
  output wire [ROW_W-1:0] wrowb_idx;
  output wire [SK_WB_ROW_DW-1:0] wrowb_u;
  output wire [SK_UC_W-1:0] wrowb_uc;
  output wire wrowb_ipar;
  output wire item_first;
  output wire [SK_ACCB_AW-1:0] item_addr;
  output wire item_par;
  output wire [SK_SLOT_W-1:0] item_slot;
  output wire finish;
  output wire waddr_fail;
  output wire vaddr_fail;

  // ===========================================================================
  // List prefetch
  // ===========================================================================
  // Entries are read ahead into a small queue so that the chunk test of the
  // next block costs no cycle. Once a pass has fetched its whole list, the
  // fetch wraps to entry 0 and reads the head of the next pass ahead, marked
  // with the other lap bit. That read-ahead is used only while the list and
  // its length are unchanged since it was read; otherwise a pass start drops
  // the queue and the reads in flight and reads again from entry 0.
  reg ahead_en_reg;
  reg [SK_BLKCNT_W-1:0] lap_len_reg;
  reg cons_lap_reg;
  reg fetch_lap_reg;
  reg fetch_on_reg;

  wire ahead_live = ahead_en_reg & ~inval & (len == lap_len_reg);
  wire fetch_ahead = (fetch_lap_reg != cons_lap_reg);
  wire ahead_ok = ahead_live & fetch_ahead;
  wire lap_flip = start & start_first & ahead_ok;
  wire flush = start & start_first & ~ahead_ok;
  wire pop;

  reg [SK_BL_DW-1:0] queue_reg[0:DEPTH-1];
  reg [DEPTH-1:0] queue_lap_reg;
  reg [PTR_W-1:0] queue_head_reg;
  reg [PTR_W-1:0] queue_tail_reg;
  reg [PTR_W:0] queue_count_reg;
  reg [SK_BLKCNT_W-1:0] fetch_ptr_reg;
  reg lrd_en_reg;
  reg lrd_lap_reg;
  reg [SK_BL_AW-1:0] lrd_addr_reg;
  reg [SK_SPAD_RD_LAT:1] lrd_back_reg;
  reg [SK_SPAD_RD_LAT:1] lrd_back_lap_reg;

  wire push = lrd_back_reg[SK_SPAD_RD_LAT];
  wire [PTR_W+1:0] queue_used = {1'b0, queue_count_reg} + {{(PTR_W + 1) {1'b0}}, lrd_en_reg}
      + {{(PTR_W + 1) {1'b0}}, lrd_back_reg[1]} + {{(PTR_W + 1) {1'b0}}, push};

  wire fetch_end = (fetch_ptr_reg == len);
  wire wrap = fetch_on_reg & fetch_end & ~fetch_ahead & ahead_live;
  wire fetch_more = fetch_on_reg && !fetch_end && (!fetch_ahead || ahead_live)
      && (queue_used < DEPTH[PTR_W+1:0]);

  // Read-ahead state
  always @(posedge clk) begin
    if (rst) begin
      ahead_en_reg  <= 1'b0;
      fetch_on_reg  <= 1'b0;
      cons_lap_reg  <= 1'b0;
      fetch_lap_reg <= 1'b0;
    end else if (flush) begin
      ahead_en_reg  <= ~inval;
      fetch_on_reg  <= 1'b1;
      fetch_lap_reg <= cons_lap_reg;
    end else begin
      ahead_en_reg <= ahead_live;
      if (lap_flip) begin
        cons_lap_reg <= ~cons_lap_reg;
        fetch_on_reg <= 1'b1;
      end else if ((fetch_ahead & ~ahead_live) | (fetch_end & ~wrap)) begin
        fetch_on_reg <= 1'b0;
      end
      if (wrap) begin
        fetch_lap_reg <= ~fetch_lap_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      lap_len_reg <= len;
    end
  end

  // Queue and list reads
  always @(posedge clk) begin
    if (rst) begin
      lrd_en_reg      <= 1'b0;
      lrd_back_reg    <= {SK_SPAD_RD_LAT{1'b0}};
      queue_count_reg <= {(PTR_W + 1) {1'b0}};
      queue_head_reg  <= {PTR_W{1'b0}};
      queue_tail_reg  <= {PTR_W{1'b0}};
      fetch_ptr_reg   <= {SK_BLKCNT_W{1'b0}};
    end else if (flush) begin
      lrd_en_reg      <= (len != {SK_BLKCNT_W{1'b0}});
      lrd_back_reg    <= {SK_SPAD_RD_LAT{1'b0}};
      queue_count_reg <= {(PTR_W + 1) {1'b0}};
      queue_head_reg  <= {PTR_W{1'b0}};
      queue_tail_reg  <= {PTR_W{1'b0}};
      fetch_ptr_reg   <= {{(SK_BLKCNT_W - 1) {1'b0}}, (len != {SK_BLKCNT_W{1'b0}})};
    end else begin
      lrd_en_reg      <= fetch_more;
      lrd_back_reg    <= {lrd_back_reg[SK_SPAD_RD_LAT-1:1], lrd_en_reg};
      queue_count_reg <= queue_count_reg + push - pop;
      if (push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
      if (pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (wrap) begin
        fetch_ptr_reg <= {SK_BLKCNT_W{1'b0}};
      end else if (fetch_more) begin
        fetch_ptr_reg <= fetch_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      lrd_addr_reg <= {SK_BL_AW{1'b0}};
      lrd_lap_reg  <= cons_lap_reg;
    end else begin
      lrd_addr_reg <= fetch_ptr_reg[SK_BL_AW-1:0];
      lrd_lap_reg  <= fetch_lap_reg;
    end
    lrd_back_lap_reg <= {lrd_back_lap_reg[SK_SPAD_RD_LAT-1:1], lrd_lap_reg};
    if (push) begin
      queue_reg[queue_tail_reg]     <= bl_rd_data;
      queue_lap_reg[queue_tail_reg] <= lrd_back_lap_reg[SK_SPAD_RD_LAT];
    end
  end

  assign bl_rd_en   = lrd_en_reg;
  assign bl_rd_addr = lrd_addr_reg;

  // Reads of the current lap still in flight
  reg cur_in_flight;

  always @* begin : in_flight
    integer stage;

    cur_in_flight = lrd_en_reg & (lrd_lap_reg == cons_lap_reg);
    for (stage = 1; stage <= SK_SPAD_RD_LAT; stage = stage + 1) begin
      cur_in_flight = cur_in_flight | (lrd_back_reg[stage] & (lrd_back_lap_reg[stage] == cons_lap_reg));
    end
  end

  // Head entry
  wire [SK_BL_DW-1:0] head = queue_reg[queue_head_reg];
  wire head_lap = queue_lap_reg[queue_head_reg];
  wire head_guest = head[SK_BL_DW-1];
  wire [KB_W-1:0] head_kb = head[8+:KB_W];
  wire [7:0] head_cb = head[7:0];
  wire head_ready = (queue_count_reg != {(PTR_W + 1) {1'b0}});
  wire list_end = (fetch_ahead | fetch_end) & ~cur_in_flight;

  wire head_match = head_ready && (head_lap == cons_lap_reg) && (head_cb[7:CBL_W] == chunk);
  wire take_lap = lap_flip ? ~cons_lap_reg : cons_lap_reg;
  wire head_take = head_ready && (head_lap == take_lap) && (head_cb[7:CBL_W] == next_chunk);

  // ===========================================================================
  // Block issue
  // ===========================================================================
  // A block reads its 4 bank words in 4 cycles, and the next block of the
  // chunk follows without a gap. A walker finishes its chunk in the cycle of
  // its last bank read, and the next command may pop in that same cycle.
  reg active_reg;
  reg rd_en_reg;
  reg [Q_W-1:0] rd_q_reg;
  reg [SK_BL_AW-1:0] blk_idx_reg;
  reg [SK_BL_AW-1:0] cons_ptr_reg;
  reg blk_guest_reg;
  reg [KB_W-1:0] blk_kb_reg;
  reg [CBL_W-1:0] blk_cb_reg;
  reg blk_first_reg;
  reg blk_par_reg;
  reg blk_vpar_reg;
  reg waddr_par_reg;
  reg [FLAGS-1:0] seen_reg;

  wire block_tail = rd_en_reg & (rd_q_reg != {Q_W{1'b1}});
  wire block_free = ~block_tail;
  wire fin = block_free & ~head_match & (head_ready | list_end);
  wire [KB_W:0] head_flag = {head_guest, head_kb};
  wire [FLAGS-1:0] seen_base = lap_flip ? {FLAGS{1'b0}} : seen_reg;
  wire head_first = ~seen_base[head_flag];
  wire [SK_BL_AW-1:0] cons_base = lap_flip ? {SK_BL_AW{1'b0}} : cons_ptr_reg;

  assign pop = block_free & (start ? (~flush & head_take) : (active_reg & head_match));

  wire [SK_BL_AW-1:0] idx_next = pop ? cons_base : blk_idx_reg;
  wire [     Q_W-1:0] q_next = pop ? {Q_W{1'b0}} : rd_q_reg + 1'b1;

  always @(posedge clk) begin
    if (rst) begin
      active_reg   <= 1'b0;
      rd_en_reg    <= 1'b0;
      rd_q_reg     <= {Q_W{1'b0}};
      cons_ptr_reg <= {SK_BL_AW{1'b0}};
      seen_reg     <= {FLAGS{1'b0}};
    end else begin
      if (start) begin
        active_reg <= 1'b1;
      end else if (fin) begin
        active_reg <= 1'b0;
      end

      rd_en_reg <= pop | block_tail;
      if (pop | block_tail) begin
        rd_q_reg <= q_next;
      end

      if (flush) begin
        cons_ptr_reg <= {SK_BL_AW{1'b0}};
      end else if (pop) begin
        cons_ptr_reg <= cons_base + 1'b1;
      end else if (lap_flip) begin
        cons_ptr_reg <= {SK_BL_AW{1'b0}};
      end

      if (flush) begin
        seen_reg <= {FLAGS{1'b0}};
      end else begin
        seen_reg <= seen_base;
        if (pop) begin
          seen_reg[head_flag] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      blk_idx_reg   <= cons_base;
      blk_guest_reg <= head_guest;
      blk_kb_reg    <= head_kb;
      blk_cb_reg    <= head_cb[CBL_W-1:0];
      blk_first_reg <= head_first;
      blk_par_reg   <= ^{head_first, head_guest, head_kb};
      blk_vpar_reg  <= ^{head_guest, head_cb[CBL_W-1:0]};
    end
    waddr_par_reg <= ^{idx_next, q_next};
  end

  assign wb_rd_en   = rd_en_reg;
  assign wb_rd_addr = {blk_idx_reg, rd_q_reg};
  assign finish     = ~active_reg | fin;

  // ===========================================================================
  // Stage pipeline
  // ===========================================================================
  reg [IN_STAGE:1] st_valid_reg;
  reg [IN_STAGE:1] st_guest_reg;
  reg [IN_STAGE:1] st_first_reg;
  reg [IN_STAGE:1] st_par_reg;
  reg [ROWB_STAGE:1] st_qpar_reg;
  reg [VRD_STAGE-1:1] st_vpar_reg;
  reg [Q_W-1:0] st_q_reg[1:IN_STAGE];
  reg [KB_W-1:0] st_kb_reg[1:IN_STAGE];
  reg [CBL_W-1:0] st_cb_reg[1:VRD_STAGE-1];

  always @(posedge clk) begin : st_valid_shift
    integer stage;

    if (rst) begin
      st_valid_reg <= {IN_STAGE{1'b0}};
    end else begin
      st_valid_reg[1] <= rd_en_reg;
      for (stage = 2; stage <= IN_STAGE; stage = stage + 1) begin
        st_valid_reg[stage] <= st_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : st_shift
    integer stage;

    st_guest_reg[1] <= blk_guest_reg;
    st_first_reg[1] <= blk_first_reg;
    st_par_reg[1]   <= blk_par_reg ^ (^rd_q_reg);
    st_qpar_reg[1]  <= ^rd_q_reg;
    st_vpar_reg[1]  <= blk_vpar_reg ^ (^rd_q_reg);
    st_q_reg[1]     <= rd_q_reg;
    st_kb_reg[1]    <= blk_kb_reg;
    st_cb_reg[1]    <= blk_cb_reg;
    for (stage = 2; stage <= IN_STAGE; stage = stage + 1) begin
      st_guest_reg[stage] <= st_guest_reg[stage-1];
      st_first_reg[stage] <= st_first_reg[stage-1];
      st_par_reg[stage]   <= st_par_reg[stage-1];
      st_q_reg[stage]     <= st_q_reg[stage-1];
      st_kb_reg[stage]    <= st_kb_reg[stage-1];
    end
    for (stage = 2; stage <= ROWB_STAGE; stage = stage + 1) begin
      st_qpar_reg[stage] <= st_qpar_reg[stage-1];
    end
    for (stage = 2; stage < VRD_STAGE; stage = stage + 1) begin
      st_vpar_reg[stage] <= st_vpar_reg[stage-1];
      st_cb_reg[stage]   <= st_cb_reg[stage-1];
    end
  end

  // ===========================================================================
  // V read and slot valid
  // ===========================================================================
  // Slots at or above ntiles take their cycle with no V read and no write.
  reg                        vrd_en_reg;
  reg                        vrd_guest_reg;
  reg [       SK_SVB_AW-1:0] vrd_addr_reg;
  reg                        vrd_par_reg;
  reg [IN_STAGE:VRD_STAGE+1] slot_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      vrd_en_reg     <= 1'b0;
      slot_valid_reg <= {(IN_STAGE - VRD_STAGE) {1'b0}};
    end else begin
      vrd_en_reg     <= st_valid_reg[VRD_STAGE-1] && ({1'b0, st_q_reg[VRD_STAGE-1]} < ntiles);
      slot_valid_reg <= {slot_valid_reg[IN_STAGE-1:VRD_STAGE+1], vrd_en_reg};
    end
  end

  always @(posedge clk) begin
    vrd_guest_reg <= st_guest_reg[VRD_STAGE-1];
    vrd_addr_reg  <= {st_cb_reg[VRD_STAGE-1], st_q_reg[VRD_STAGE-1]};
    vrd_par_reg   <= st_vpar_reg[VRD_STAGE-1];
  end

  assign svb_rd_en    = vrd_en_reg;
  assign svb_rd_guest = vrd_guest_reg;
  assign svb_rd_addr  = vrd_addr_reg;

  // ===========================================================================
  // Address checks
  // ===========================================================================
  // The bank address parity is formed with the address registers and the V
  // address parity at the block start, and both are checked where the
  // address is presented.
  reg waddr_fail_reg;
  reg vaddr_fail_reg;

  always @(posedge clk) begin
    if (rst) begin
      waddr_fail_reg <= 1'b0;
      vaddr_fail_reg <= 1'b0;
    end else begin
      waddr_fail_reg <= rd_en_reg & (^{waddr_par_reg, blk_idx_reg, rd_q_reg});
      vaddr_fail_reg <= vrd_en_reg & (^{vrd_par_reg, vrd_guest_reg, vrd_addr_reg});
    end
  end

  assign waddr_fail = waddr_fail_reg;
  assign vaddr_fail = vaddr_fail_reg;

  // ===========================================================================
  // Row decode and checksum weights
  // ===========================================================================
  // Each row is decoded where the data columns and the checksum column part,
  // and its checksum weight is summed from the decoder output before any
  // register. The upper row waits 4 cycles as a codeword, so that the delay
  // stays covered by its SECDED.
  wire [SK_WB_ROW_DW-1:0] rowa_data;
  wire [SK_WB_ROW_DW-1:0] rowb_data;
  reg  [SK_WB_ROW_CW-1:0] cwb_reg   [1:CWB_STAGES];

  always @(posedge clk) begin : cwb_shift
    integer stage;

    cwb_reg[1] <= wb_rd_data[SK_WB_ROW_CW+:SK_WB_ROW_CW];
    for (stage = 2; stage <= CWB_STAGES; stage = stage + 1) begin
      cwb_reg[stage] <= cwb_reg[stage-1];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // the scratchpad reports bank errors from its own decode
  sk_secded_word #(
      .LANES  (1),
      .LANE_DW(SK_WB_ROW_DW),
      .DW     (SK_WB_ROW_DW),
      .CW     (SK_WB_ROW_CW)
  ) u_rowa_dec (
      .code      (wb_rd_data[0+:SK_WB_ROW_CW]),
      .data      (rowa_data),
      .single_err(),
      .double_err()
  );

  sk_secded_word #(
      .LANES  (1),
      .LANE_DW(SK_WB_ROW_DW),
      .DW     (SK_WB_ROW_DW),
      .CW     (SK_WB_ROW_CW)
  ) u_rowb_dec (
      .code      (cwb_reg[CWB_STAGES]),
      .data      (rowb_data),
      .single_err(),
      .double_err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [SK_UC_W-1:0] rowa_sum;
  reg [SK_UC_W-1:0] rowb_sum;

  always @* begin : row_sums
    integer col;

    rowa_sum = {SK_UC_W{1'b0}};
    rowb_sum = {SK_UC_W{1'b0}};
    for (col = 0; col < SK_NCOL; col = col + 1) begin
      rowa_sum = rowa_sum + {{(SK_UC_W - SK_U_W) {rowa_data[col*SK_U_W+SK_U_W-1]}},
                             rowa_data[col*SK_U_W+:SK_U_W]};
      rowb_sum = rowb_sum + {{(SK_UC_W - SK_U_W) {rowb_data[col*SK_U_W+SK_U_W-1]}},
                             rowb_data[col*SK_U_W+:SK_U_W]};
    end
  end

  // The row index of each port carries a parity bit from the slot pipe to
  // the PE row that it loads, where the array checks it.
  reg                    rowa_valid_reg;
  reg [       ROW_W-1:0] rowa_idx_reg;
  reg                    rowa_ipar_reg;
  reg [SK_WB_ROW_DW-1:0] rowa_u_reg;
  reg [     SK_UC_W-1:0] rowa_uc_reg;
  reg                    rowb_valid_reg;
  reg [       ROW_W-1:0] rowb_idx_reg;
  reg                    rowb_ipar_reg;
  reg [SK_WB_ROW_DW-1:0] rowb_u_reg;
  reg [     SK_UC_W-1:0] rowb_uc_reg;

  always @(posedge clk) begin
    if (rst) begin
      rowa_valid_reg <= 1'b0;
      rowb_valid_reg <= 1'b0;
    end else begin
      rowa_valid_reg <= st_valid_reg[ROWA_STAGE];
      rowb_valid_reg <= st_valid_reg[ROWB_STAGE];
    end
  end

  always @(posedge clk) begin
    rowa_idx_reg <= {1'b0, st_q_reg[ROWA_STAGE]};
    rowa_ipar_reg <= st_qpar_reg[ROWA_STAGE];
    rowa_u_reg <= rowa_data;
    rowa_uc_reg <= rowa_sum;
    rowb_idx_reg <= {1'b1, st_q_reg[ROWB_STAGE]};
    rowb_ipar_reg <= ~st_qpar_reg[ROWB_STAGE];
    rowb_u_reg <= rowb_data;
    rowb_uc_reg <= rowb_sum;
  end

  assign wrow_valid  = rowa_valid_reg;
  assign wrow_idx    = rowa_idx_reg;
  assign wrow_u      = rowa_u_reg;
  assign wrow_uc     = rowa_uc_reg;
  assign wrow_ipar   = rowa_ipar_reg;
  assign wrowb_valid = rowb_valid_reg;
  assign wrowb_idx   = rowb_idx_reg;
  assign wrowb_u     = rowb_u_reg;
  assign wrowb_uc    = rowb_uc_reg;
  assign wrowb_ipar  = rowb_ipar_reg;

  // ===========================================================================
  // Array input and item tag
  // ===========================================================================
  // Accumulator address: guest slots sit 4 slots above the home slots.
  assign in_valid    = slot_valid_reg[IN_STAGE];
  assign in_swap     = (st_q_reg[IN_STAGE] == {Q_W{1'b0}});
  assign item_first  = st_first_reg[IN_STAGE];
  assign item_addr   = {st_guest_reg[IN_STAGE], st_q_reg[IN_STAGE], st_kb_reg[IN_STAGE]};
  assign item_par    = st_par_reg[IN_STAGE];
  assign item_slot   = {{(SK_SLOT_W - Q_W) {1'b0}}, st_q_reg[IN_STAGE]};

endmodule
