// ---------------------------------------------------------------------------
// sk_cluster_chk.sv : systolic cluster assertions
// ---------------------------------------------------------------------------
module sk_cluster_chk (
    clk,
    rst,
    cl_in_valid,
    cl_in_slot,
    cl_in_kb,
    cl_in_first,
    cl_in_last,
    cl_in_acc_half,
    acc_rd_en,
    acc_rd_half,
    acc_rd_addr,
    acc_wr_en,
    acc_wr_half,
    acc_wr_addr,
    cl_pass_done,
    cl_err_valid,
    cl_err_src,
    cl_err_kind,
    cl_err_slot,
    sw_valid,
    sw_ready,
    sw_tag,
    sw_done,
    sw_done_tag,
    sacc_rd_en,
    sacc_wr_en
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Cycles from an item at the input to its accumulator write
  parameter int WRITE_LAT = 19;

  // The shared issue and address rules below are those of the dense build
  parameter int SPARSE = 0;

  localparam int KB_W = $clog2(SK_NKB_MAX);
  localparam int WORDS = 1 << SK_ACCB_AW;
  localparam int RETURN_MIN = SK_SLOTS;

  input logic clk;
  input logic rst;
  input logic cl_in_valid;
  input logic [SK_SLOT_W-1:0] cl_in_slot;
  input logic [KB_W-1:0] cl_in_kb;
  input logic cl_in_first;
  input logic cl_in_last;
  input logic cl_in_acc_half;
  input logic acc_rd_en;
  input logic acc_rd_half;
  input logic [SK_ACCB_AW-1:0] acc_rd_addr;
  input logic acc_wr_en;
  input logic acc_wr_half;
  input logic [SK_ACCB_AW-1:0] acc_wr_addr;
  input logic cl_pass_done;
  input logic cl_err_valid;
  input logic [SK_SRC_W-1:0] cl_err_src;
  input logic [SK_KIND_W-1:0] cl_err_kind;
  input logic [SK_SLOT_W-1:0] cl_err_slot;
  input logic sw_valid;
  input logic sw_ready;
  input logic sw_tag;
  input logic sw_done;
  input logic sw_done_tag;
  input logic [SK_NARR-1:0] sacc_rd_en;
  input logic [SK_NARR-1:0] sacc_wr_en;

  // ===========================================================================
  // Issue rules
  // ===========================================================================
  // Cycles since each accumulator word was last named at the input,
  // saturating at RETURN_MIN
  logic        [SK_ACCB_AW-1:0] in_addr;
  int unsigned                  age     [2][WORDS];

  assign in_addr = {cl_in_slot, cl_in_kb};

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (rst) begin
          age[half][word] <= RETURN_MIN;
        end else if (cl_in_valid && half == int'(cl_in_acc_half) && word == int'(in_addr)) begin
          age[half][word] <= 1;
        end else if (age[half][word] < RETURN_MIN) begin
          age[half][word] <= age[half][word] + 1;
        end
      end
    end
  end

  a_return_spacing :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    cl_in_valid |-> age[cl_in_acc_half][in_addr] >= RETURN_MIN);

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  wire [3:0] control_out = {acc_rd_en, acc_wr_en, cl_pass_done, cl_err_valid};
  wire [SK_ACCB_AW:0] rd_request = {acc_rd_half, acc_rd_addr};
  wire [SK_ACCB_AW:0] wr_request = {acc_wr_half, acc_wr_addr};

  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(control_out));

  a_rd_known :
  assert property (@(posedge clk) disable iff (rst) acc_rd_en |-> !$isunknown(rd_request));

  a_wr_known :
  assert property (@(posedge clk) disable iff (rst) acc_wr_en |-> !$isunknown(wr_request));

  // ===========================================================================
  // One write per item, at its own address
  // ===========================================================================
  // Input tags delayed to the read request and to the write
  localparam int READ_LAT = WRITE_LAT - SK_SPAD_RD_LAT - 1;

  logic [WRITE_LAT:1] pipe_valid;
  logic [WRITE_LAT:1] pipe_first;
  logic [WRITE_LAT:1] pipe_last;
  logic [WRITE_LAT:1] pipe_half;
  logic [SK_ACCB_AW-1:0] pipe_addr[1:WRITE_LAT];

  always_ff @(posedge clk) begin
    if (rst) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[WRITE_LAT-1:1], cl_in_valid};
    end
    pipe_first <= {pipe_first[WRITE_LAT-1:1], cl_in_first};
    pipe_last <= {pipe_last[WRITE_LAT-1:1], cl_in_last};
    pipe_half <= {pipe_half[WRITE_LAT-1:1], cl_in_acc_half};
    pipe_addr[1] <= in_addr;
    for (int stage = 2; stage <= WRITE_LAT; stage++) pipe_addr[stage] <= pipe_addr[stage-1];
  end

  a_write_per_item :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0) acc_wr_en == pipe_valid[WRITE_LAT]);

  a_write_addr :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    acc_wr_en |-> acc_wr_addr == pipe_addr[WRITE_LAT] && acc_wr_half == pipe_half[WRITE_LAT]);

  a_pass_done :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    cl_pass_done == (pipe_valid[WRITE_LAT] && pipe_last[WRITE_LAT]));

  a_read_unless_first :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    acc_rd_en == (pipe_valid[READ_LAT] && !pipe_first[READ_LAT]));

  a_read_addr :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    acc_rd_en |-> acc_rd_addr == pipe_addr[READ_LAT] && acc_rd_half == pipe_half[READ_LAT]);

  // ===========================================================================
  // Read after write
  // ===========================================================================
  // A read must not name a word whose last write was presented less than
  // SK_SPAD_WR_LAT cycles before it, nor a word with a write still to come
  // from an earlier item. The write age of each word also gives the cover
  // point of the fastest return.
  localparam int AGE_MAX = 15;

  logic                         wr_prev_en;
  logic                         wr_prev_half;
  logic        [SK_ACCB_AW-1:0] wr_prev_addr;
  logic        [           2:1] rd_prev_en;
  logic        [           2:1] rd_prev_half;
  logic        [SK_ACCB_AW-1:0] rd_prev_addr [1:2];
  int unsigned                  wr_age       [  2] [WORDS];

  always_ff @(posedge clk) begin
    if (rst) begin
      wr_prev_en <= 1'b0;
      rd_prev_en <= '0;
    end else begin
      wr_prev_en <= acc_wr_en;
      rd_prev_en <= {rd_prev_en[1], acc_rd_en};
    end
    wr_prev_half <= acc_wr_half;
    wr_prev_addr <= acc_wr_addr;
    rd_prev_half <= {rd_prev_half[1], acc_rd_half};
    rd_prev_addr[1] <= acc_rd_addr;
    rd_prev_addr[2] <= rd_prev_addr[1];
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (rst) begin
          wr_age[half][word] <= AGE_MAX;
        end else if (acc_wr_en && half == int'(acc_wr_half) && word == int'(acc_wr_addr)) begin
          wr_age[half][word] <= 1;
        end else if (wr_age[half][word] < AGE_MAX) begin
          wr_age[half][word] <= wr_age[half][word] + 1;
        end
      end
    end
  end

  a_raw_past :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    !(acc_rd_en && wr_prev_en && wr_prev_half == acc_rd_half && wr_prev_addr == acc_rd_addr));

  a_raw_same :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    !(acc_rd_en && acc_wr_en && acc_wr_half == acc_rd_half && acc_wr_addr == acc_rd_addr));

  a_raw_pending_1 :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    !(acc_wr_en && rd_prev_en[1] && rd_prev_half[1] == acc_wr_half
        && rd_prev_addr[1] == acc_wr_addr));

  a_raw_pending_2 :
  assert property (@(posedge clk) disable iff (rst || SPARSE != 0)
    !(acc_wr_en && rd_prev_en[2] && rd_prev_half[2] == acc_wr_half
        && rd_prev_addr[2] == acc_wr_addr));

  c_fast_return :
  cover property (@(posedge clk) disable iff (rst || SPARSE != 0)
    acc_rd_en && wr_age[acc_rd_half][acc_rd_addr] == SK_SLOTS - SK_SPAD_RD_LAT - 1);

  // ===========================================================================
  // Chunk commands (sparse build)
  // ===========================================================================
  // At most two commands are open, one running and one waiting, and each
  // sw_done ends the older and returns its tag.
  logic [1:0] chunk_open;
  logic [1:0] chunk_tag;

  always_ff @(posedge clk) begin
    if (rst) begin
      chunk_open <= 2'd0;
    end else begin
      chunk_open <= chunk_open + 2'(sw_valid && sw_ready) - 2'(sw_done);
    end
  end

  always_ff @(posedge clk) begin
    if (sw_done) chunk_tag[0] <= chunk_tag[1];
    if (sw_valid && sw_ready) begin
      if (chunk_open == 2'd0 || (chunk_open == 2'd1 && sw_done)) chunk_tag[0] <= sw_tag;
      else chunk_tag[1] <= sw_tag;
    end
  end

  a_sw_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {sw_ready, sw_done, sacc_rd_en, sacc_wr_en}
  ));

  a_sw_done_in_chunk :
  assert property (@(posedge clk) disable iff (rst) sw_done |-> chunk_open != 2'd0);

  a_sw_done_tag :
  assert property (@(posedge clk) disable iff (rst) sw_done |-> sw_done_tag == chunk_tag[0]);

  // The waiting command starts in the cycle after the last bank read and
  // frees its place one cycle before the done of the command that ended
  a_sw_two_open :
  assert property (@(posedge clk) disable iff (rst) chunk_open == 2'd2 && sw_ready && !sw_done |=> sw_done);

  c_sw_waiting :
  cover property (@(posedge clk) disable iff (rst || SPARSE == 0) chunk_open == 2'd2);

  a_sparse_idle_dense :
  assert property (@(posedge clk) disable iff (rst)
    SPARSE == 0 |-> !sw_ready && !sw_done && sacc_rd_en == '0 && sacc_wr_en == '0);

  // ===========================================================================
  // Fault reports
  // ===========================================================================
  a_err_source :
  assert property (@(posedge clk) disable iff (rst)
    cl_err_valid |-> int'(cl_err_src) < SK_NARR || cl_err_src == SK_SRC_ACC_TAG);

  a_err_kind :
  assert property (@(posedge clk) disable iff (rst)
    cl_err_valid |-> (cl_err_src == SK_SRC_ACC_TAG) == (cl_err_kind == SK_KIND_ADDR)
        && (cl_err_kind == SK_KIND_LANE || cl_err_kind == SK_KIND_VPAR
        || cl_err_kind == SK_KIND_ADDR));

  a_err_slot_known :
  assert property (@(posedge clk) disable iff (rst) cl_err_valid |-> !$isunknown(cl_err_slot));

  c_err_lane :
  cover property (@(posedge clk) disable iff (rst) cl_err_valid && cl_err_kind == SK_KIND_LANE);

  c_err_vpar :
  cover property (@(posedge clk) disable iff (rst) cl_err_valid && cl_err_kind == SK_KIND_VPAR);

  c_err_tag :
  cover property (@(posedge clk) disable iff (rst) cl_err_valid && cl_err_kind == SK_KIND_ADDR);

endmodule

bind sk_cluster sk_cluster_chk #(
    .WRITE_LAT(LANES_LAT + 1),
    .SPARSE   (SPARSE)
) u_cluster_chk (
    .clk           (clk),
    .rst           (rst),
    .cl_in_valid   (cl_in_valid),
    .cl_in_slot    (cl_in_slot),
    .cl_in_kb      (cl_in_kb),
    .cl_in_first   (cl_in_first),
    .cl_in_last    (cl_in_last),
    .cl_in_acc_half(cl_in_acc_half),
    .acc_rd_en     (acc_rd_en),
    .acc_rd_half   (acc_rd_half),
    .acc_rd_addr   (acc_rd_addr),
    .acc_wr_en     (acc_wr_en),
    .acc_wr_half   (acc_wr_half),
    .acc_wr_addr   (acc_wr_addr),
    .cl_pass_done  (cl_pass_done),
    .cl_err_valid  (cl_err_valid),
    .cl_err_src    (cl_err_src),
    .cl_err_kind   (cl_err_kind),
    .cl_err_slot   (cl_err_slot),
    .sw_valid      (sw_valid),
    .sw_ready      (sw_ready),
    .sw_tag        (sw_tag),
    .sw_done       (sw_done),
    .sw_done_tag   (sw_done_tag),
    .sacc_rd_en    (sacc_rd_en),
    .sacc_wr_en    (sacc_wr_en)
);
