// ---------------------------------------------------------------------------
// sk_array.v : 8x8 array with checksum column, skew and deskew
// ---------------------------------------------------------------------------
module sk_array (
    clk,
    rst,
    in_valid,
    in_swap,
    in_v,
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
    lanes,
    vpar_fail,
    ridx_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, each module uses a part
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Sparse build: rows 0 to 3 load from port A and rows 4 to 7 from port B
  parameter integer SPARSE = 0;

  localparam integer ROW_W = $clog2(SK_NROW);
  localparam integer HALF_ROWS = SK_NROW / 2;

  input wire clk;
  input wire rst;
  input wire in_valid;
  input wire in_swap;
  input wire [SK_VB_DW-1:0] in_v;
  input wire wrow_valid;
  input wire [ROW_W-1:0] wrow_idx;
  input wire [SK_NCOL*SK_U_W-1:0] wrow_u;
  input wire [SK_UC_W-1:0] wrow_uc;
  input wire wrow_ipar;
  input wire wrowb_valid;
  input wire [ROW_W-1:0] wrowb_idx;
  input wire [SK_NCOL*SK_U_W-1:0] wrowb_u;
  input wire [SK_UC_W-1:0] wrowb_uc;
  input wire wrowb_ipar;
  output wire [SK_NLANE*SK_ACC_W-1:0] lanes;
  output wire [SK_NROW-1:0] vpar_fail;
  output wire ridx_fail;

  genvar i;
  genvar j;

  // ===========================================================================
  // Weight load delay
  // ===========================================================================
  // Column j loads its shadow row j cycles after the row arrives, matching
  // the V skew along the row. A row may then be loaded in the same cycle as
  // the swap of the block before it, never earlier.
  reg  [SK_NLANE-1:1] load_valid_reg;
  reg  [   ROW_W-1:0] load_idx_reg   [1:SK_NLANE-1];
  reg  [SK_NLANE-1:1] load_ipar_reg;
  wire [SK_NLANE-1:0] stage_valid;
  wire [   ROW_W-1:0] stage_idx      [0:SK_NLANE-1];
  wire [SK_NLANE-1:0] stage_ipar;

  always @(posedge clk) begin
    if (rst) begin
      load_valid_reg <= {(SK_NLANE - 1) {1'b0}};
    end else begin
      load_valid_reg <= stage_valid[SK_NLANE-2:0];
    end
  end

  always @(posedge clk) begin : load_idx_shift
    integer stage;

    for (stage = 1; stage < SK_NLANE; stage = stage + 1) begin
      load_idx_reg[stage] <= stage_idx[stage-1];
    end
    load_ipar_reg <= stage_ipar[SK_NLANE-2:0];
  end

  assign stage_valid  = {load_valid_reg, wrow_valid};
  assign stage_idx[0] = wrow_idx;
  assign stage_ipar   = {load_ipar_reg, wrow_ipar};

  generate
    for (j = 1; j < SK_NLANE; j = j + 1) begin : g_stage
      assign stage_idx[j] = load_idx_reg[j];
    end
  endgenerate

  // ===========================================================================
  // V skew
  // ===========================================================================
  wire [SK_VE_W-1:0] row_v     [0:SK_NROW-1];
  wire [SK_NROW-1:0] row_valid;
  wire [SK_NROW-1:0] row_swap;

  generate
    for (i = 0; i < SK_NROW; i = i + 1) begin : g_skew
      if (i == 0) begin : g_direct
        assign row_v[i]     = in_v[i*SK_VE_W+:SK_VE_W];
        assign row_valid[i] = in_valid;
        assign row_swap[i]  = in_valid & in_swap;
      end else begin : g_delay
        reg [SK_VE_W-1:0] v_skew_reg     [0:i-1];
        reg [      i-1:0] valid_skew_reg;
        reg [      i-1:0] swap_skew_reg;

        always @(posedge clk) begin : v_skew_shift
          integer step;

          v_skew_reg[0] <= in_v[i*SK_VE_W+:SK_VE_W];
          for (step = 1; step < i; step = step + 1) begin
            v_skew_reg[step] <= v_skew_reg[step-1];
          end
        end

        always @(posedge clk) begin : tag_skew_shift
          integer step;

          if (rst) begin
            valid_skew_reg <= {i{1'b0}};
            swap_skew_reg  <= {i{1'b0}};
          end else begin
            valid_skew_reg[0] <= in_valid;
            swap_skew_reg[0]  <= in_valid & in_swap;
            for (step = 1; step < i; step = step + 1) begin
              valid_skew_reg[step] <= valid_skew_reg[step-1];
              swap_skew_reg[step]  <= swap_skew_reg[step-1];
            end
          end
        end

        assign row_v[i]     = v_skew_reg[i-1];
        assign row_valid[i] = valid_skew_reg[i-1];
        assign row_swap[i]  = swap_skew_reg[i-1];
      end
    end
  endgenerate

  // ===========================================================================
  // Checksum column swap
  // ===========================================================================
  // The checksum PE of row i takes its swap from this chain, tapped at i + 8,
  // and not from the row's skew and data PEs. One flip then moves the swap of
  // the data columns or of the checksum column, never both, so a row that
  // keeps or takes the wrong weights breaks the lane relation.
  localparam integer SUM_SWAP_LAT = SK_NROW + SK_NCOL - 1;  // 15

  reg [SUM_SWAP_LAT:1] sum_swap_reg;

  always @(posedge clk) begin
    if (rst) begin
      sum_swap_reg <= {SUM_SWAP_LAT{1'b0}};
    end else begin
      sum_swap_reg <= {sum_swap_reg[SUM_SWAP_LAT-1:1], in_valid & in_swap};
    end
  end

  // ===========================================================================
  // Column weight delay lines
  // ===========================================================================
  wire [SK_NCOL*SK_U_W-1:0] col_u_load;
  wire [       SK_UC_W-1:0] col_uc_load;

  generate
    for (j = 0; j < SK_NLANE; j = j + 1) begin : g_wcol
      localparam integer WEIGHT_W = (j < SK_NCOL) ? SK_U_W : SK_UC_W;

      wire [WEIGHT_W-1:0] col_in;
      wire [WEIGHT_W-1:0] col_delayed;

      if (j == 0) begin : g_direct
        assign col_delayed = col_in;
      end else begin : g_delay
        reg [WEIGHT_W-1:0] w_delay_reg[0:j-1];

        always @(posedge clk) begin : w_delay_shift
          integer step;

          w_delay_reg[0] <= col_in;
          for (step = 1; step < j; step = step + 1) begin
            w_delay_reg[step] <= w_delay_reg[step-1];
          end
        end

        assign col_delayed = w_delay_reg[j-1];
      end

      if (j < SK_NCOL) begin : g_data
        assign col_in = wrow_u[j*SK_U_W+:SK_U_W];
        assign col_u_load[j*SK_U_W+:SK_U_W] = col_delayed;
      end else begin : g_sum
        assign col_in = wrow_uc;
        assign col_uc_load = col_delayed;
      end
    end
  endgenerate

  // ===========================================================================
  // Port B load delay and column delay lines
  // ===========================================================================
  // Port B mirrors port A's load delay and column delay lines. The
  // sequencing of the two ports lives in the walker, which presents row
  // q + 4 on port B four cycles after row q on port A.
  /* verilator lint_off UNUSEDSIGNAL */  // read by rows 4 to 7 in the sparse build only
  wire [      SK_NLANE-1:0] stage_valid_b;
  wire [         ROW_W-1:0] stage_idx_b   [0:SK_NLANE-1];
  wire [      SK_NLANE-1:0] stage_ipar_b;
  wire [SK_NCOL*SK_U_W-1:0] col_u_load_b;
  wire [       SK_UC_W-1:0] col_uc_load_b;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (SPARSE != 0) begin : g_port_b
      reg [SK_NLANE-1:1] load_valid_b_reg;
      reg [   ROW_W-1:0] load_idx_b_reg   [1:SK_NLANE-1];
      reg [SK_NLANE-1:1] load_ipar_b_reg;

      always @(posedge clk) begin
        if (rst) begin
          load_valid_b_reg <= {(SK_NLANE - 1) {1'b0}};
        end else begin
          load_valid_b_reg <= stage_valid_b[SK_NLANE-2:0];
        end
      end

      always @(posedge clk) begin : load_idx_b_shift
        integer stage;

        for (stage = 1; stage < SK_NLANE; stage = stage + 1) begin
          load_idx_b_reg[stage] <= stage_idx_b[stage-1];
        end
        load_ipar_b_reg <= stage_ipar_b[SK_NLANE-2:0];
      end

      assign stage_valid_b  = {load_valid_b_reg, wrowb_valid};
      assign stage_idx_b[0] = wrowb_idx;
      assign stage_ipar_b   = {load_ipar_b_reg, wrowb_ipar};

      for (j = 1; j < SK_NLANE; j = j + 1) begin : g_stage_b
        assign stage_idx_b[j] = load_idx_b_reg[j];
      end

      for (j = 0; j < SK_NLANE; j = j + 1) begin : g_wcol_b
        localparam integer WEIGHT_W = (j < SK_NCOL) ? SK_U_W : SK_UC_W;

        wire [WEIGHT_W-1:0] col_in;
        wire [WEIGHT_W-1:0] col_delayed;

        if (j == 0) begin : g_direct
          assign col_delayed = col_in;
        end else begin : g_delay
          reg [WEIGHT_W-1:0] w_delay_reg[0:j-1];

          always @(posedge clk) begin : w_delay_shift
            integer step;

            w_delay_reg[0] <= col_in;
            for (step = 1; step < j; step = step + 1) begin
              w_delay_reg[step] <= w_delay_reg[step-1];
            end
          end

          assign col_delayed = w_delay_reg[j-1];
        end

        if (j < SK_NCOL) begin : g_data
          assign col_in = wrowb_u[j*SK_U_W+:SK_U_W];
          assign col_u_load_b[j*SK_U_W+:SK_U_W] = col_delayed;
        end else begin : g_sum
          assign col_in = wrowb_uc;
          assign col_uc_load_b = col_delayed;
        end
      end
    end else begin : g_no_port_b
      /* verilator lint_off UNUSEDSIGNAL */  // port B exists for the sparse build only
      wire unused_b = ^{wrowb_valid, wrowb_idx, wrowb_u, wrowb_uc, wrowb_ipar};
      /* verilator lint_on UNUSEDSIGNAL */

      assign stage_valid_b = {SK_NLANE{1'b0}};
      assign stage_ipar_b  = {SK_NLANE{1'b0}};
      assign col_u_load_b  = {(SK_NCOL * SK_U_W) {1'b0}};
      assign col_uc_load_b = {SK_UC_W{1'b0}};

      for (j = 0; j < SK_NLANE; j = j + 1) begin : g_stage_b
        assign stage_idx_b[j] = {ROW_W{1'b0}};
      end
    end
  endgenerate

  // ===========================================================================
  // Row index parity
  // ===========================================================================
  // Checked at every column where a row index selects the PE row to load
  reg ridx_fail_reg;
  reg ridx_bad;

  always @* begin : ridx_check
    integer col;

    ridx_bad = 1'b0;
    for (col = 0; col < SK_NLANE; col = col + 1) begin
      ridx_bad = ridx_bad | (stage_valid[col] & (^{stage_idx[col], stage_ipar[col]}))
          | (stage_valid_b[col] & (^{stage_idx_b[col], stage_ipar_b[col]}));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ridx_fail_reg <= 1'b0;
    end else begin
      ridx_fail_reg <= ridx_bad;
    end
  end

  assign ridx_fail = ridx_fail_reg;

  // ===========================================================================
  // PE grid
  // ===========================================================================
  // psum_link[i][j] enters PE (i, j) from above; row SK_NROW holds the
  // column outputs.
  wire [        SK_ACC_W-1:0] psum_link [  0:SK_NROW] [0:SK_NCOL];
  wire [         SK_VE_W-1:0] v_end     [0:SK_NROW-1];
  wire [         SK_NROW-1:0] valid_end;

  // Shadow load and swap of every PE, row-major, for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SK_NROW*SK_NLANE-1:0] pe_load;
  wire [SK_NROW*SK_NLANE-1:0] pe_swap;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j < SK_NLANE; j = j + 1) begin : g_top
      assign psum_link[0][j] = {SK_ACC_W{1'b0}};
    end

    for (i = 0; i < SK_NROW; i = i + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_IDX = i;

      wire [SK_VE_W-1:0] v_link     [0:SK_NLANE];
      wire [ SK_NLANE:0] valid_link;
      /* verilator lint_off UNUSEDSIGNAL */  // the checksum column has its own swap chain
      wire [ SK_NLANE:0] swap_link;
      /* verilator lint_on UNUSEDSIGNAL */

      assign v_link[0]     = row_v[i];
      assign valid_link[0] = row_valid[i];
      assign swap_link[0]  = row_swap[i];

      for (j = 0; j < SK_NLANE; j = j + 1) begin : g_col
        localparam integer WEIGHT_W = (j < SK_NCOL) ? SK_U_W : SK_UC_W;

        wire                w_load;
        wire [WEIGHT_W-1:0] col_load;
        wire                swap_in;

        if (SPARSE != 0 && i >= HALF_ROWS) begin : g_load_b
          assign w_load = stage_valid_b[j] && (stage_idx_b[j] == ROW_IDX);
        end else begin : g_load_a
          assign w_load = stage_valid[j] && (stage_idx[j] == ROW_IDX);
        end

        if (j < SK_NCOL) begin : g_data
          if (SPARSE != 0 && i >= HALF_ROWS) begin : g_b
            assign col_load = col_u_load_b[j*SK_U_W+:SK_U_W];
          end else begin : g_a
            assign col_load = col_u_load[j*SK_U_W+:SK_U_W];
          end
          assign swap_in = swap_link[j];
        end else begin : g_sum
          if (SPARSE != 0 && i >= HALF_ROWS) begin : g_b
            assign col_load = col_uc_load_b;
          end else begin : g_a
            assign col_load = col_uc_load;
          end
          assign swap_in = sum_swap_reg[i+SK_NCOL];
        end

        assign pe_load[i*SK_NLANE+j] = w_load;
        assign pe_swap[i*SK_NLANE+j] = swap_in;

        sk_pe #(
            .WEIGHT_W(WEIGHT_W)
        ) u_pe (
            .clk        (clk),
            .rst        (rst),
            .v_in       (v_link[j]),
            .v_valid_in (valid_link[j]),
            .v_swap_in  (swap_in),
            .w_load     (w_load),
            .w_data     (col_load),
            .psum_in    (psum_link[i][j]),
            .v_out      (v_link[j+1]),
            .v_valid_out(valid_link[j+1]),
            .v_swap_out (swap_link[j+1]),
            .psum_out   (psum_link[i+1][j])
        );
      end

      assign v_end[i]     = v_link[SK_NLANE];
      assign valid_end[i] = valid_link[SK_NLANE];
    end
  endgenerate

  // ===========================================================================
  // Deskew
  // ===========================================================================
  generate
    for (j = 0; j < SK_NLANE; j = j + 1) begin : g_deskew
      if (j == SK_NCOL) begin : g_direct
        assign lanes[j*SK_ACC_W+:SK_ACC_W] = psum_link[SK_NROW][j];
      end else begin : g_delay
        reg [SK_ACC_W-1:0] lane_reg[0:SK_NCOL-j-1];

        always @(posedge clk) begin : lane_shift
          integer step;

          lane_reg[0] <= psum_link[SK_NROW][j];
          for (step = 1; step < SK_NCOL - j; step = step + 1) begin
            lane_reg[step] <= lane_reg[step-1];
          end
        end

        assign lanes[j*SK_ACC_W+:SK_ACC_W] = lane_reg[SK_NCOL-j-1];
      end
    end
  endgenerate

  // ===========================================================================
  // V parity at the far end of each row
  // ===========================================================================
  // Row i is checked i cycles after row 0 and its flag is delayed by the
  // remaining rows, so that all eight flags of one slot leave together.
  generate
    for (i = 0; i < SK_NROW; i = i + 1) begin : g_parity
      reg [SK_NROW-1-i:0] fail_reg;

      always @(posedge clk) begin : fail_shift
        integer step;

        if (rst) begin
          fail_reg <= {(SK_NROW - i) {1'b0}};
        end else begin
          fail_reg[0] <= valid_end[i] & (^v_end[i]);
          for (step = 1; step < SK_NROW - i; step = step + 1) begin
            fail_reg[step] <= fail_reg[step-1];
          end
        end
      end

      assign vpar_fail[i] = fail_reg[SK_NROW-1-i];
    end
  endgenerate

endmodule
