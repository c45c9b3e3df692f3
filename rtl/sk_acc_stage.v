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
    tag_fail_pass
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  assign acc_rd_en   = rd_en_reg;
  assign acc_rd_half = tag_half_reg[1];
  assign acc_rd_addr = tag_addr_reg[1];
  assign acc_rd_pass = tag_pass_reg[TAG_STAGES];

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

  assign acc_wr_en   = wr_en_reg;
  assign acc_wr_half = wr_half_reg;
  assign acc_wr_addr = wr_addr_reg;
  assign pass_done   = pass_done_reg;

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

  assign tag_fail      = tag_fail_reg;
  assign tag_fail_slot = tag_fail_slot_reg;
  assign tag_fail_pass = tag_fail_pass_reg;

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

  assign lane_slot = check_slot_reg[CHECK_STAGES];
  assign lane_pass = check_pass_reg[CHECK_STAGES];

  // ===========================================================================
  // Per-array add and check
  // ===========================================================================
  generate
    for (p = 0; p < SK_NARR; p = p + 1) begin : g_array
      wire [SK_ACCB_DW-1:0] rd_word;
      wire [   LANES_W-1:0] res_lanes;
      wire [  SK_CNT_W-1:0] rd_count;
      wire [   LANES_W-1:0] sum_lanes;
      reg  [  SK_CNT_W-1:0] count_reg;

      assign rd_word   = acc_rd_data[p*SK_ACCB_DW+:SK_ACCB_DW];
      assign res_lanes = lanes[p*LANES_W+:LANES_W];
      assign rd_count  = rd_word[CNT_LSB+:SK_CNT_W];

      // Add
      for (l = 0; l < SK_NLANE; l = l + 1) begin : g_lane
        wire [SK_ACC_W-1:0] base;
        reg  [SK_ACC_W-1:0] sum_reg;

        assign base = add_first ? {SK_ACC_W{1'b0}} : rd_word[l*SK_ACC_W+:SK_ACC_W];

        always @(posedge clk) begin
          sum_reg <= base + res_lanes[l*SK_ACC_W+:SK_ACC_W];
        end

        assign sum_lanes[l*SK_ACC_W+:SK_ACC_W] = sum_reg;
      end

      always @(posedge clk) begin
        if (add_first) begin
          count_reg <= {{(SK_CNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          count_reg <= rd_count + 1'b1;
        end
      end

      assign acc_wr_data[p*SK_ACCB_DW+:SK_ACCB_DW] = {count_reg, sum_lanes};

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
          fail_reg <= check_valid_reg[CHECK_STAGES-1] & (diff_reg != rest_reg);
        end
      end

      assign lane_fail[p] = fail_reg;
      assign lane_syndrome[p*SK_ACC_W+:SK_ACC_W] = syndrome_reg;
    end
  endgenerate

endmodule
