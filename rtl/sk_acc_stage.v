// ---------------------------------------------------------------------------
// sk_acc_stage.v : accumulator read-modify-write and lane relation check
// ---------------------------------------------------------------------------
module sk_acc_stage (
    clk,
    rst,
    issue_valid,
    issue_slot,
    issue_kb,
    issue_first,
    issue_last,
    issue_half,
    issue_pass,
    issue_par,
    lanes,
    acc_rd_en,
    acc_rd_half,
    acc_rd_addr,
    acc_rd_data,
    acc_rd_pass,
    acc_wr_en,
    acc_wr_half,
    acc_wr_addr,
    acc_wr_data,
    pass_done,
    lane_fail,
    lane_syndrome,
    lane_slot,
    lane_pass,
    tag_fail,
    tag_fail_slot,
    tag_fail_pass,
    sissue_valid,
    sissue_addr,
    sissue_first,
    sissue_par,
    sacc_rd_en,
    sacc_rd_addr,
    sacc_wr_en,
    sacc_wr_addr,
    slane_slot
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sparse build: per-array addresses, with the shared issue_half,
  // issue_pass and issue_last giving the context of every array's item
  parameter integer SPARSE = 0;

  localparam integer KB_W = $clog2(SK_NKB_MAX);
  localparam integer LANES_W = SK_NLANE * SK_ACC_W;
  localparam integer CNT_LSB = SK_NLANE * SK_ACC_W;

  // Tag stages from the read request to the add: the read is presented in
  // stage 1 and its data returns in the last stage, with the lanes.
  localparam integer TAG_STAGES = SK_SPAD_RD_LAT + 1;

  // Lane relation check stages after the write register
  localparam integer CHECK_STAGES = 4;

  input wire clk;
  input wire rst;
  input wire issue_valid;
  input wire [SK_SLOT_W-1:0] issue_slot;
  input wire [KB_W-1:0] issue_kb;
  input wire issue_first;
  input wire issue_last;
  input wire issue_half;
  input wire [SK_PASS_W-1:0] issue_pass;
  input wire issue_par;
  input wire [SK_NARR*LANES_W-1:0] lanes;
  output wire acc_rd_en;
  output wire acc_rd_half;
  output wire [SK_ACCB_AW-1:0] acc_rd_addr;
  input wire [SK_NARR*SK_ACCB_DW-1:0] acc_rd_data;
  output wire [SK_PASS_W-1:0] acc_rd_pass;
  output wire acc_wr_en;
  output wire acc_wr_half;
  output wire [SK_ACCB_AW-1:0] acc_wr_addr;
  output wire [SK_NARR*SK_ACCB_DW-1:0] acc_wr_data;
  output wire pass_done;
  output wire [SK_NARR-1:0] lane_fail;
  output wire [SK_NARR*SK_ACC_W-1:0] lane_syndrome;
  output wire [SK_SLOT_W-1:0] lane_slot;
  output wire [SK_PASS_W-1:0] lane_pass;
  output wire [2:0] tag_fail;
  output wire [SK_SLOT_W-1:0] tag_fail_slot;
  output wire [SK_PASS_W-1:0] tag_fail_pass;
  input wire [SK_NARR-1:0] sissue_valid;
  input wire [SK_NARR*SK_ACCB_AW-1:0] sissue_addr;
  input wire [SK_NARR-1:0] sissue_first;
  input wire [SK_NARR-1:0] sissue_par;
  output wire [SK_NARR-1:0] sacc_rd_en;
  output wire [SK_NARR*SK_ACCB_AW-1:0] sacc_rd_addr;
  output wire [SK_NARR-1:0] sacc_wr_en;
  output wire [SK_NARR*SK_ACCB_AW-1:0] sacc_wr_addr;
  output wire [SK_NARR*SK_SLOT_W-1:0] slane_slot;

  genvar p;
  genvar l;

  // ===========================================================================
  // Tag pipeline and read request
  // ===========================================================================
  reg                  rd_en_reg;
  reg [  TAG_STAGES:1] tag_valid_reg;
  reg [  TAG_STAGES:1] tag_first_reg;
  reg [  TAG_STAGES:1] tag_last_reg;
  reg [  TAG_STAGES:1] tag_half_reg;
  reg [  TAG_STAGES:1] tag_par_reg;
  reg [SK_ACCB_AW-1:0] tag_addr_reg  [1:TAG_STAGES];
  reg [ SK_PASS_W-1:0] tag_pass_reg  [1:TAG_STAGES];

  always @(posedge clk) begin : tag_valid_shift
    integer stage;

    if (rst) begin
      rd_en_reg     <= 1'b0;
      tag_valid_reg <= {TAG_STAGES{1'b0}};
    end else begin
      rd_en_reg        <= issue_valid & ~issue_first;
      tag_valid_reg[1] <= issue_valid;
      for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
        tag_valid_reg[stage] <= tag_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : tag_shift
    integer stage;

    tag_first_reg[1] <= issue_first;
    tag_last_reg[1]  <= issue_last;
    tag_half_reg[1]  <= issue_half;
    tag_par_reg[1]   <= issue_par;
    tag_addr_reg[1]  <= {issue_slot, issue_kb};
    tag_pass_reg[1]  <= issue_pass;
    for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
      tag_first_reg[stage] <= tag_first_reg[stage-1];
      tag_last_reg[stage]  <= tag_last_reg[stage-1];
      tag_half_reg[stage]  <= tag_half_reg[stage-1];
      tag_par_reg[stage]   <= tag_par_reg[stage-1];
      tag_addr_reg[stage]  <= tag_addr_reg[stage-1];
      tag_pass_reg[stage]  <= tag_pass_reg[stage-1];
    end
  end


  // ===========================================================================
  // Write request and pass end
  // ===========================================================================
  wire                  add_valid;
  wire                  add_first;
  reg                   wr_en_reg;
  reg                   wr_half_reg;
  reg  [SK_ACCB_AW-1:0] wr_addr_reg;
  reg  [ SK_PASS_W-1:0] wr_pass_reg;
  reg                   wr_par_reg;
  reg                   pass_done_reg;

  assign add_valid = tag_valid_reg[TAG_STAGES];
  assign add_first = tag_first_reg[TAG_STAGES];

  always @(posedge clk) begin
    if (rst) begin
      wr_en_reg     <= 1'b0;
      pass_done_reg <= 1'b0;
    end else begin
      wr_en_reg     <= add_valid;
      pass_done_reg <= add_valid & tag_last_reg[TAG_STAGES];
    end
  end

  always @(posedge clk) begin
    wr_half_reg <= tag_half_reg[TAG_STAGES];
    wr_addr_reg <= tag_addr_reg[TAG_STAGES];
    wr_pass_reg <= tag_pass_reg[TAG_STAGES];
    wr_par_reg  <= ^{tag_half_reg[TAG_STAGES], tag_addr_reg[TAG_STAGES], tag_pass_reg[TAG_STAGES]};
  end


  // ===========================================================================
  // Tag parity checks
  // ===========================================================================
  // The tag is checked where the read request uses it, where the add uses
  // its first flag, and on the write register, whose own parity is formed
  // from the add stage's checked tag. A failure names the oldest failing
  // item's slot and pass, read from the tag itself.
  wire read_tag_fail = tag_valid_reg[1] & (^{
    tag_par_reg[1], tag_first_reg[1], tag_last_reg[1], tag_half_reg[1], tag_addr_reg[1],
    tag_pass_reg[1]
  });
  wire add_tag_fail = add_valid & (^{
    tag_par_reg[TAG_STAGES],
    tag_first_reg[TAG_STAGES],
    tag_last_reg[TAG_STAGES],
    tag_half_reg[TAG_STAGES],
    tag_addr_reg[TAG_STAGES],
    tag_pass_reg[TAG_STAGES]
  });
  wire write_tag_fail = wr_en_reg & (^{wr_par_reg, wr_half_reg, wr_addr_reg, wr_pass_reg});

  reg [2:0] tag_fail_reg;
  reg [SK_SLOT_W-1:0] tag_fail_slot_reg;
  reg [SK_PASS_W-1:0] tag_fail_pass_reg;

  always @(posedge clk) begin
    if (rst) begin
      tag_fail_reg <= 3'b000;
    end else begin
      tag_fail_reg <= {write_tag_fail, add_tag_fail, read_tag_fail};
    end
  end

  always @(posedge clk) begin
    if (write_tag_fail) begin
      tag_fail_slot_reg <= wr_addr_reg[SK_ACCB_AW-1:KB_W];
      tag_fail_pass_reg <= wr_pass_reg;
    end else if (add_tag_fail) begin
      tag_fail_slot_reg <= tag_addr_reg[TAG_STAGES][SK_ACCB_AW-1:KB_W];
      tag_fail_pass_reg <= tag_pass_reg[TAG_STAGES];
    end else begin
      tag_fail_slot_reg <= tag_addr_reg[1][SK_ACCB_AW-1:KB_W];
      tag_fail_pass_reg <= tag_pass_reg[1];
    end
  end


  // ===========================================================================
  // Check tags
  // ===========================================================================
  reg  [CHECK_STAGES:1] check_valid_reg;
  reg  [ SK_SLOT_W-1:0] check_slot_reg  [1:CHECK_STAGES];
  reg  [ SK_PASS_W-1:0] check_pass_reg  [1:CHECK_STAGES];
  wire [ SK_SLOT_W-1:0] wr_slot;

  assign wr_slot = wr_addr_reg[SK_ACCB_AW-1:KB_W];

  always @(posedge clk) begin : check_valid_shift
    integer stage;

    if (rst) begin
      check_valid_reg <= {CHECK_STAGES{1'b0}};
    end else begin
      check_valid_reg[1] <= wr_en_reg;
      for (stage = 2; stage <= CHECK_STAGES; stage = stage + 1) begin
        check_valid_reg[stage] <= check_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin : check_slot_shift
    integer stage;

    check_slot_reg[1] <= wr_slot;
    check_pass_reg[1] <= wr_pass_reg;
    for (stage = 2; stage <= CHECK_STAGES; stage = stage + 1) begin
      check_slot_reg[stage] <= check_slot_reg[stage-1];
      check_pass_reg[stage] <= check_pass_reg[stage-1];
    end
  end


  // ===========================================================================
  // Per-array add and check
  // ===========================================================================
  // Per-array controls of the add and the check. Both builds use them, and
  // the dense build drives every array from the shared tag.
  wire [   SK_NARR-1:0] array_first;
  wire [   SK_NARR-1:0] array_check;
  wire [   SK_NARR-1:0] array_fwd;
  wire [SK_NARR*SK_ACCB_DW-1:0] fwd_data;
  wire [SK_NARR*SK_ACCB_DW-1:0] wr_words;

  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_array
      wire [SK_ACCB_DW-1:0] rd_word;
      wire [   LANES_W-1:0] res_lanes;
      wire [  SK_CNT_W-1:0] rd_count;
      wire [   LANES_W-1:0] sum_lanes;
      reg  [  SK_CNT_W-1:0] count_reg;

      assign rd_word   = array_fwd[p] ? fwd_data[p*SK_ACCB_DW+:SK_ACCB_DW]
                                      : acc_rd_data[p*SK_ACCB_DW+:SK_ACCB_DW];
      assign res_lanes = lanes[p*LANES_W+:LANES_W];
      assign rd_count = rd_word[CNT_LSB+:SK_CNT_W];

      // Add
      for (l = 0; l < SK_NLANE; l = l + 1) begin : g_lane
        wire [SK_ACC_W-1:0] base;
        reg  [SK_ACC_W-1:0] sum_reg;

        assign base = array_first[p] ? {SK_ACC_W{1'b0}} : rd_word[l*SK_ACC_W+:SK_ACC_W];

        always @(posedge clk) begin
          sum_reg <= base + res_lanes[l*SK_ACC_W+:SK_ACC_W];
        end

        assign sum_lanes[l*SK_ACC_W+:SK_ACC_W] = sum_reg;
      end

      always @(posedge clk) begin
        if (array_first[p]) begin
          count_reg <= {{(SK_CNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          count_reg <= rd_count + 1'b1;
        end
      end

      assign wr_words[p*SK_ACCB_DW+:SK_ACCB_DW] = {count_reg, sum_lanes};

      // Lane relation, from the register that feeds the write
      reg [SK_ACC_W-1:0] pair_reg      [0:3];
      reg [SK_ACC_W-1:0] quad_reg      [0:1];
      reg [SK_ACC_W-1:0] checksum1_reg;
      reg [SK_ACC_W-1:0] checksum2_reg;
      reg [SK_ACC_W-1:0] diff_reg;
      reg [SK_ACC_W-1:0] rest_reg;
      reg [SK_ACC_W-1:0] syndrome_reg;
      reg                fail_reg;

      always @(posedge clk) begin
        pair_reg[0]   <= sum_lanes[0*SK_ACC_W+:SK_ACC_W] + sum_lanes[1*SK_ACC_W+:SK_ACC_W];
        pair_reg[1]   <= sum_lanes[2*SK_ACC_W+:SK_ACC_W] + sum_lanes[3*SK_ACC_W+:SK_ACC_W];
        pair_reg[2]   <= sum_lanes[4*SK_ACC_W+:SK_ACC_W] + sum_lanes[5*SK_ACC_W+:SK_ACC_W];
        pair_reg[3]   <= sum_lanes[6*SK_ACC_W+:SK_ACC_W] + sum_lanes[7*SK_ACC_W+:SK_ACC_W];
        checksum1_reg <= sum_lanes[SK_NCOL*SK_ACC_W+:SK_ACC_W];

        quad_reg[0]   <= pair_reg[0] + pair_reg[1];
        quad_reg[1]   <= pair_reg[2] + pair_reg[3];
        checksum2_reg <= checksum1_reg;

        diff_reg      <= checksum2_reg - quad_reg[0];
        rest_reg      <= quad_reg[1];

        syndrome_reg  <= diff_reg - rest_reg;
      end

      always @(posedge clk) begin
        if (rst) begin
          fail_reg <= 1'b0;
        end else begin
          fail_reg <= array_check[p] & (diff_reg != rest_reg);
        end
      end

      assign lane_fail[p] = fail_reg;
      assign lane_syndrome[p*SK_ACC_W+:SK_ACC_W] = syndrome_reg;
    end
  endgenerate

  assign acc_wr_data = wr_words;
  assign acc_wr_half = wr_half_reg;

  // ===========================================================================
  // Outputs by build
  // ===========================================================================
  generate
    if (SPARSE == 0) begin : g_dense_out
      assign acc_rd_en     = rd_en_reg;
      assign acc_rd_half   = tag_half_reg[1];
      assign acc_rd_addr   = tag_addr_reg[1];
      assign acc_rd_pass   = tag_pass_reg[TAG_STAGES];
      assign acc_wr_en     = wr_en_reg;
      assign acc_wr_addr   = wr_addr_reg;
      assign pass_done     = pass_done_reg;
      assign tag_fail      = tag_fail_reg;
      assign tag_fail_slot = tag_fail_slot_reg;
      assign tag_fail_pass = tag_fail_pass_reg;
      assign lane_slot     = check_slot_reg[CHECK_STAGES];
      assign lane_pass     = check_pass_reg[CHECK_STAGES];

      assign array_first   = {SK_NARR{add_first}};
      assign array_check   = {SK_NARR{check_valid_reg[CHECK_STAGES-1]}};
      assign array_fwd     = {SK_NARR{1'b0}};
      assign fwd_data      = {(SK_NARR * SK_ACCB_DW) {1'b0}};
      assign sacc_rd_en    = {SK_NARR{1'b0}};
      assign sacc_rd_addr  = {(SK_NARR * SK_ACCB_AW) {1'b0}};
      assign sacc_wr_en    = {SK_NARR{1'b0}};
      assign sacc_wr_addr  = {(SK_NARR * SK_ACCB_AW) {1'b0}};
      assign slane_slot    = {SK_NARR{lane_slot}};

      /* verilator lint_off UNUSEDSIGNAL */  // per-array issue exists for the sparse build only
      wire unused_sparse = ^{sissue_valid, sissue_addr, sissue_first, sissue_par};
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_sparse
      // Shared context: half, pass and the pass-end marker
      reg [ TAG_STAGES:1] ctx_half_reg;
      reg [ TAG_STAGES:1] ctx_last_reg;
      reg [ TAG_STAGES:1] ctx_par_reg;
      reg [SK_PASS_W-1:0] ctx_pass_reg [1:TAG_STAGES];

      always @(posedge clk) begin : ctx_last_shift
        integer stage;

        if (rst) begin
          ctx_last_reg <= {TAG_STAGES{1'b0}};
        end else begin
          ctx_last_reg[1] <= issue_last;
          for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
            ctx_last_reg[stage] <= ctx_last_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : ctx_shift
        integer stage;

        ctx_half_reg[1] <= issue_half;
        ctx_par_reg[1]  <= issue_par;
        ctx_pass_reg[1] <= issue_pass;
        for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
          ctx_half_reg[stage] <= ctx_half_reg[stage-1];
          ctx_par_reg[stage]  <= ctx_par_reg[stage-1];
          ctx_pass_reg[stage] <= ctx_pass_reg[stage-1];
        end
      end

      // Per-array tags and read request
      reg [           SK_NARR-1:0] item_rd_en_reg;
      reg                          item_rd_any_reg;
      reg [           SK_NARR-1:0] item_valid_reg  [1:TAG_STAGES];
      reg [           SK_NARR-1:0] item_first_reg  [1:TAG_STAGES];
      reg [           SK_NARR-1:0] item_par_reg    [1:TAG_STAGES];
      reg [SK_NARR*SK_ACCB_AW-1:0] item_addr_reg   [1:TAG_STAGES];

      // A word written in the cycle before its read is taken from the
      // forward. Its RAM read is not made, because it would return the old
      // word, and an old word that was never written can fail its ECC.
      wire [SK_NARR-1:0] read_forwarded;

      always @(posedge clk) begin : item_valid_shift
        integer stage;

        if (rst) begin
          item_rd_en_reg  <= {SK_NARR{1'b0}};
          item_rd_any_reg <= 1'b0;
          for (stage = 1; stage <= TAG_STAGES; stage = stage + 1) begin
            item_valid_reg[stage] <= {SK_NARR{1'b0}};
          end
        end else begin
          item_rd_en_reg    <= sissue_valid & ~sissue_first & ~read_forwarded;
          item_rd_any_reg   <= |(sissue_valid & ~sissue_first & ~read_forwarded);
          item_valid_reg[1] <= sissue_valid;
          for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
            item_valid_reg[stage] <= item_valid_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : item_shift
        integer stage;

        item_first_reg[1] <= sissue_first;
        item_par_reg[1]   <= sissue_par;
        item_addr_reg[1]  <= sissue_addr;
        for (stage = 2; stage <= TAG_STAGES; stage = stage + 1) begin
          item_first_reg[stage] <= item_first_reg[stage-1];
          item_par_reg[stage]   <= item_par_reg[stage-1];
          item_addr_reg[stage]  <= item_addr_reg[stage-1];
        end
      end

      // Write request and pass end
      reg [           SK_NARR-1:0] item_wr_en_reg;
      reg                          item_wr_any_reg;
      reg [SK_NARR*SK_ACCB_AW-1:0] item_wr_addr_reg;
      reg [           SK_NARR-1:0] item_wr_par_reg;
      reg [         SK_PASS_W-1:0] ctx_wr_pass_reg;
      reg                          ctx_done_reg;

      for (p = 0; p < SK_NARR; p = p + 1) begin : g_read_forwarded
        assign read_forwarded[p] = item_wr_en_reg[p] && (wr_half_reg == issue_half)
            && (item_wr_addr_reg[p*SK_ACCB_AW+:SK_ACCB_AW]
                == sissue_addr[p*SK_ACCB_AW+:SK_ACCB_AW]);
      end

      always @(posedge clk) begin
        if (rst) begin
          item_wr_en_reg  <= {SK_NARR{1'b0}};
          item_wr_any_reg <= 1'b0;
          ctx_done_reg    <= 1'b0;
        end else begin
          item_wr_en_reg  <= item_valid_reg[TAG_STAGES];
          item_wr_any_reg <= |item_valid_reg[TAG_STAGES];
          ctx_done_reg    <= ctx_last_reg[TAG_STAGES];
        end
      end

      always @(posedge clk) begin : item_wr_shift
        integer array;

        item_wr_addr_reg <= item_addr_reg[TAG_STAGES];
        ctx_wr_pass_reg  <= ctx_pass_reg[TAG_STAGES];
        for (array = 0; array < SK_NARR; array = array + 1) begin
          item_wr_par_reg[array] <= ^{
            ctx_half_reg[TAG_STAGES],
            item_addr_reg[TAG_STAGES][array*SK_ACCB_AW+:SK_ACCB_AW],
            ctx_pass_reg[TAG_STAGES]
          };
        end
      end

      // Tag parity checks, per array
      reg [SK_NARR-1:0] item_rd_fail;
      reg [SK_NARR-1:0] item_add_fail;
      reg [SK_NARR-1:0] item_wr_fail;

      always @* begin : item_tag_check
        integer array;

        for (array = 0; array < SK_NARR; array = array + 1) begin
          item_rd_fail[array] = item_valid_reg[1][array] & (^{
            item_par_reg[1][array],
            item_first_reg[1][array],
            item_addr_reg[1][array*SK_ACCB_AW+:SK_ACCB_AW],
            ctx_par_reg[1],
            ctx_last_reg[1],
            ctx_half_reg[1],
            ctx_pass_reg[1]
          });
          item_add_fail[array] = item_valid_reg[TAG_STAGES][array] & (^{
            item_par_reg[TAG_STAGES][array],
            item_first_reg[TAG_STAGES][array],
            item_addr_reg[TAG_STAGES][array*SK_ACCB_AW+:SK_ACCB_AW],
            ctx_par_reg[TAG_STAGES],
            ctx_last_reg[TAG_STAGES],
            ctx_half_reg[TAG_STAGES],
            ctx_pass_reg[TAG_STAGES]
          });
          item_wr_fail[array] = item_wr_en_reg[array] & (^{
            item_wr_par_reg[array],
            wr_half_reg,
            item_wr_addr_reg[array*SK_ACCB_AW+:SK_ACCB_AW],
            ctx_wr_pass_reg
          });
        end
      end

      // The reported slot is the tile slot of the lowest failing array, with
      // the guest bit dropped
      reg [          2:0] item_fail_reg;
      reg [SK_SLOT_W-1:0] item_fail_slot_reg;
      reg [SK_PASS_W-1:0] item_fail_pass_reg;
      reg [SK_SLOT_W-2:0] fail_slot;

      always @* begin : item_fail_pick
        integer array;

        fail_slot = {(SK_SLOT_W - 1) {1'b0}};
        for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
          if (item_rd_fail[array]) begin
            fail_slot = item_addr_reg[1][array*SK_ACCB_AW+KB_W+:SK_SLOT_W-1];
          end
        end
        for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
          if (item_add_fail[array]) begin
            fail_slot = item_addr_reg[TAG_STAGES][array*SK_ACCB_AW+KB_W+:SK_SLOT_W-1];
          end
        end
        for (array = SK_NARR - 1; array >= 0; array = array - 1) begin
          if (item_wr_fail[array]) begin
            fail_slot = item_wr_addr_reg[array*SK_ACCB_AW+KB_W+:SK_SLOT_W-1];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          item_fail_reg <= 3'b000;
        end else begin
          item_fail_reg <= {|item_wr_fail, |item_add_fail, |item_rd_fail};
        end
      end

      always @(posedge clk) begin
        item_fail_slot_reg <= {1'b0, fail_slot};
        if (|item_wr_fail) begin
          item_fail_pass_reg <= ctx_wr_pass_reg;
        end else if (|item_add_fail) begin
          item_fail_pass_reg <= ctx_pass_reg[TAG_STAGES];
        end else begin
          item_fail_pass_reg <= ctx_pass_reg[1];
        end
      end

      // Forward for a word written 4 cycles earlier. Its write is not yet
      // visible to the read, so the write data is held for 3 cycles and
      // replaces the read data when the half and address match.
      localparam integer FWD_STAGES = 3;

      reg [           SK_NARR-1:0] fwd_valid_reg[1:FWD_STAGES];
      reg [          FWD_STAGES:1] fwd_half_reg;
      reg [SK_NARR*SK_ACCB_AW-1:0] fwd_addr_reg [1:FWD_STAGES];
      reg [SK_NARR*SK_ACCB_DW-1:0] fwd_word_reg [1:FWD_STAGES];

      always @(posedge clk) begin : fwd_valid_shift
        integer stage;

        if (rst) begin
          for (stage = 1; stage <= FWD_STAGES; stage = stage + 1) begin
            fwd_valid_reg[stage] <= {SK_NARR{1'b0}};
          end
        end else begin
          fwd_valid_reg[1] <= item_wr_en_reg;
          for (stage = 2; stage <= FWD_STAGES; stage = stage + 1) begin
            fwd_valid_reg[stage] <= fwd_valid_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : fwd_shift
        integer stage;

        fwd_half_reg[1] <= wr_half_reg;
        fwd_addr_reg[1] <= item_wr_addr_reg;
        fwd_word_reg[1] <= wr_words;
        for (stage = 2; stage <= FWD_STAGES; stage = stage + 1) begin
          fwd_half_reg[stage] <= fwd_half_reg[stage-1];
          fwd_addr_reg[stage] <= fwd_addr_reg[stage-1];
          fwd_word_reg[stage] <= fwd_word_reg[stage-1];
        end
      end

      for (p = 0; p < SK_NARR; p = p + 1) begin : g_fwd
        assign array_fwd[p] = fwd_valid_reg[FWD_STAGES][p]
            && fwd_half_reg[FWD_STAGES] == ctx_half_reg[TAG_STAGES]
            && fwd_addr_reg[FWD_STAGES][p*SK_ACCB_AW+:SK_ACCB_AW]
               == item_addr_reg[TAG_STAGES][p*SK_ACCB_AW+:SK_ACCB_AW];
      end

      assign fwd_data = fwd_word_reg[FWD_STAGES];

      // Check tags, per array
      reg [          SK_NARR-1:0] item_check_reg     [1:CHECK_STAGES];
      reg [SK_NARR*SK_SLOT_W-1:0] item_check_slot_reg[1:CHECK_STAGES];
      reg [        SK_PASS_W-1:0] ctx_check_pass_reg [1:CHECK_STAGES];

      always @(posedge clk) begin : item_check_shift
        integer stage;

        if (rst) begin
          for (stage = 1; stage <= CHECK_STAGES; stage = stage + 1) begin
            item_check_reg[stage] <= {SK_NARR{1'b0}};
          end
        end else begin
          item_check_reg[1] <= item_wr_en_reg;
          for (stage = 2; stage <= CHECK_STAGES; stage = stage + 1) begin
            item_check_reg[stage] <= item_check_reg[stage-1];
          end
        end
      end

      always @(posedge clk) begin : item_check_slot_shift
        integer stage;
        integer array;

        for (array = 0; array < SK_NARR; array = array + 1) begin
          item_check_slot_reg[1][array*SK_SLOT_W+:SK_SLOT_W] <= {
            1'b0, item_wr_addr_reg[array*SK_ACCB_AW+KB_W+:SK_SLOT_W-1]
          };
        end
        ctx_check_pass_reg[1] <= ctx_wr_pass_reg;
        for (stage = 2; stage <= CHECK_STAGES; stage = stage + 1) begin
          item_check_slot_reg[stage] <= item_check_slot_reg[stage-1];
          ctx_check_pass_reg[stage]  <= ctx_check_pass_reg[stage-1];
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */  // the shared tag carries no item in the sparse build
      wire unused_dense = ^{rd_en_reg, add_first, pass_done_reg, tag_fail_reg, tag_fail_slot_reg,
                            tag_fail_pass_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      // Outputs
      assign acc_rd_en     = item_rd_any_reg;
      assign acc_rd_half   = ctx_half_reg[1];
      assign acc_rd_addr   = {SK_ACCB_AW{1'b0}};
      assign acc_rd_pass   = ctx_pass_reg[TAG_STAGES];
      assign acc_wr_en     = item_wr_any_reg;
      assign acc_wr_addr   = {SK_ACCB_AW{1'b0}};
      assign pass_done     = ctx_done_reg;
      assign tag_fail      = item_fail_reg;
      assign tag_fail_slot = item_fail_slot_reg;
      assign tag_fail_pass = item_fail_pass_reg;
      assign slane_slot    = item_check_slot_reg[CHECK_STAGES];
      assign lane_slot     = item_check_slot_reg[CHECK_STAGES][SK_SLOT_W-1:0];
      assign lane_pass     = ctx_check_pass_reg[CHECK_STAGES];

      assign array_first   = item_first_reg[TAG_STAGES];
      assign array_check   = item_check_reg[CHECK_STAGES-1];
      assign sacc_rd_en    = item_rd_en_reg;
      assign sacc_rd_addr  = item_addr_reg[1];
      assign sacc_wr_en    = item_wr_en_reg;
      assign sacc_wr_addr  = item_wr_addr_reg;
    end
  endgenerate

endmodule
