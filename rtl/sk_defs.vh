// ---------------------------------------------------------------------------
// sk_defs.vh : shared widths, fields, codes and latencies
// ---------------------------------------------------------------------------
// Included inside module bodies; holds localparams only.

// ===========================================================================
// Bus widths
// ===========================================================================
localparam integer SK_ADDR_W = 40;
localparam integer SK_AXI_DW = 256;
localparam integer SK_AXI_SW = SK_AXI_DW / 8;
localparam integer SK_AXI_LENW = 8;
localparam integer SK_AXIL_AW = 12;
localparam integer SK_AXIL_DW = 32;
localparam integer SK_BEAT_BYTES = 32;
localparam integer SK_MAX_BURST = 16;
localparam integer SK_MAX_RD_OUT = 16;
localparam integer SK_MAX_WR_OUT = 8;

// ===========================================================================
// Layer limits and field widths
// ===========================================================================
localparam integer SK_DIM_W = 13;  // H, W, Ho, Wo: 0 to 4,096
localparam integer SK_CH_W = 12;  // C: 0 to 2,048
localparam integer SK_K_W = 13;  // K: 0 to 4,096
localparam integer SK_CB_W = 9;  // CB: 0 to 256
localparam integer SK_KB_W = 10;  // KB: 0 to 512
localparam integer SK_TILE_W = 12;  // tile index: 0 to 2,048
localparam integer SK_STRIDE_W = 32;
localparam integer SK_COORD_W = 14;  // signed pixel coordinate, -1 to 4,097
localparam integer SK_PATCH_W = 6;  // activation patch size and local pixel, 0 to 32
localparam integer SK_BCOL_W = 4;  // bank columns of a region, 2 to 8

localparam integer SK_CB_MAX = 256;  // cbs of a layer, C up to 2,048
localparam integer SK_CB_HALF = 64;  // cbs of one kb that fit a weight half
localparam integer SK_NCB_W = 7;  // cbs in a weight fill, 1 to 64
localparam integer SK_NKB_MAX = 8;  // kbs per k-group
localparam integer SK_NKB_W = 4;  // 1 to 8
localparam integer SK_CHUNK_CB = 8;  // cbs per chunk

// ===========================================================================
// Arithmetic
// ===========================================================================
localparam integer SK_D_W = 8;  // int8 input, weight, output
localparam integer SK_V_W = 11;  // transformed input
localparam integer SK_U_W = 12;  // transformed weight
localparam integer SK_UC_W = 16;  // checksum weight
localparam integer SK_ACC_W = 32;  // accumulator lane
localparam integer SK_Y_W = 36;  // output transform
localparam integer SK_YQ_W = 34;  // (Y + 2) >>> 2
localparam integer SK_BIAS_W = 32;
localparam integer SK_MULT_W = 32;
localparam integer SK_SHIFT_W = 6;
localparam integer SK_PARAM_W = SK_BIAS_W + SK_MULT_W + SK_SHIFT_W;  // 70

// ===========================================================================
// Compute core
// ===========================================================================
localparam integer SK_NARR = 16;  // arrays, one per Winograd position
localparam integer SK_NROW = 8;  // PE rows: input channels of one cb
localparam integer SK_NCOL = 8;  // data columns: output channels of one kb
localparam integer SK_NLANE = SK_NCOL + 1;  // data lanes and checksum lane
localparam integer SK_SLOTS = 8;  // tiles per dense sub-block
localparam integer SK_SLOT_W = 3;
localparam integer SK_PASS_W = 4;  // pass record index in the sequencer's ring

// ===========================================================================
// Scratchpads
// ===========================================================================
localparam integer SK_SPAD_RD_LAT = 2;  // request to decoded data
localparam integer SK_SPAD_WR_LAT = 2;  // request to visible for a read request

// Activation: 16 banks x 2 halves, 8 channels of one pixel per word
localparam integer SK_ACT_BANKS = 16;
localparam integer SK_ACT_AW = 10;
localparam integer SK_ACT_DW = 64;
localparam integer SK_ACT_CW = SK_ACT_DW + 8;  // one SECDED codeword

// V buffer: 16 arrays x 2 halves, 8 x (V + parity) per word
localparam integer SK_VE_W = SK_V_W + 1;  // V with its parity bit
localparam integer SK_VB_AW = 6;  // cb_local x 8 + slot
localparam integer SK_VB_DW = SK_NROW * SK_VE_W;  // 96

// Dense weight store: 2 halves x 512 rows, 8 filters x 9 taps per row
localparam integer SK_WT_AW = 9;
localparam integer SK_WT_DW = SK_NCOL * 9 * SK_D_W;  // 576
localparam integer SK_WT_LANE_DW = 64;  // data bits of one codeword
localparam integer SK_WT_LANE_CW = SK_WT_LANE_DW + 8;
localparam integer SK_WT_CW = (SK_WT_DW / SK_WT_LANE_DW) * SK_WT_LANE_CW;  // 648

// Parameters: 2 halves x 8 words, 8 channels of {shift, mult, bias} per word
localparam integer SK_PAR_AW = 3;
localparam integer SK_PAR_DW = SK_NCOL * SK_PARAM_W;  // 560

// Accumulator: 16 arrays x 2 halves x 64 words, 9 lanes and an update count
localparam integer SK_ACCB_AW = 6;  // slot x 8 + kb_local
localparam integer SK_CNT_W = 9;  // update count, 0 to 256
localparam integer SK_ACCB_DW = SK_NLANE * SK_ACC_W + SK_CNT_W;  // 297
localparam integer SK_ACC_LANE_CW = SK_ACC_W + 7;
localparam integer SK_CNT_CW = SK_CNT_W + 5;
localparam integer SK_ACCB_CW = SK_NLANE * SK_ACC_LANE_CW + SK_CNT_CW;  // 365

// Staging: 2 halves x 256 words; a 3x3 word is 4 pixels x 8 channels
localparam integer SK_STG_AW = 8;
localparam integer SK_STG_DW = 256;

// Sparse build: 4-tile sub-blocks, per-array weight banks and block lists.
// Bank word 4 n + q holds rows q and q + 4 of block n of the array's list.
localparam integer SK_SP_SLOTS = 4;  // tiles per sparse sub-block
localparam integer SK_SVB_AW = 5;  // sparse V RAM word: cb_local x 4 + slot
localparam integer SK_WB_AW = 8;  // weight bank words per array
localparam integer SK_WB_ROW_DW = SK_NCOL * SK_U_W;  // 96
localparam integer SK_WB_ROW_CW = SK_WB_ROW_DW + 8;  // 104
localparam integer SK_WB_DW = 2 * SK_WB_ROW_DW;  // 192
localparam integer SK_WB_CW = 2 * SK_WB_ROW_CW;  // 208
localparam integer SK_BL_AW = 6;  // block list entries per array
localparam integer SK_BL_DW = 12;  // guest, kb_local, cb
localparam integer SK_BL_CW = SK_BL_DW + 6;  // 18
localparam integer SK_BLK_MAX = 64;  // blocks per array per k-group
localparam integer SK_BLKCNT_W = 7;  // 0 to 64
localparam integer SK_CHUNK_W = 5;  // chunk index, 0 to 31

// ===========================================================================
// Pipeline latencies shared between units
// ===========================================================================
localparam integer SK_WX_LAT = 4;  // weight transform: decoded row in to shadow row out
localparam integer SK_VF_WR_LAT = 9;  // V fill taken to its first V write
localparam integer SK_VF_NEAR = 4;  // vf_near to the last V write of its fill

// A V fill or drain command taken, or a drain command waiting, for this many
// cycles has lost its answer. The longest legal wait is a 1x1 drain, 64
// items of 8 cycles and the staging check, about 800 cycles.
localparam integer SK_DONE_BOUND = 1024;
localparam integer SK_DONE_BOUND_W = 10;

// ===========================================================================
// Descriptor
// ===========================================================================
localparam integer SK_DESC_W = 512;

localparam [1:0] SK_OP_CONV3_PAD0 = 2'd0;
localparam [1:0] SK_OP_CONV3_PAD1 = 2'd1;
localparam [1:0] SK_OP_CONV1 = 2'd2;

localparam [1:0] SK_WFMT_DENSE = 2'd0;
localparam [1:0] SK_WFMT_SPARSE = 2'd1;

// ===========================================================================
// Job status codes
// ===========================================================================
localparam [7:0] SK_RES_OK = 8'h00;
localparam [7:0] SK_RES_BAD_OP = 8'h01;
localparam [7:0] SK_RES_BAD_FORMAT = 8'h02;
localparam [7:0] SK_RES_BAD_SIZE = 8'h03;
localparam [7:0] SK_RES_BAD_ALIGN = 8'h04;
localparam [7:0] SK_RES_BAD_STRIDE = 8'h05;
localparam [7:0] SK_RES_UNSUPPORTED = 8'h06;
localparam [7:0] SK_RES_BAD_WEIGHTS = 8'h07;
localparam [7:0] SK_RES_DESC_BUS = 8'h10;
localparam [7:0] SK_RES_SLVERR = 8'h11;
localparam [7:0] SK_RES_DECERR = 8'h12;
localparam [7:0] SK_RES_TIMEOUT = 8'h13;
localparam [7:0] SK_RES_ABORTED = 8'h14;
localparam [7:0] SK_RES_FAULT = 8'h20;

// ===========================================================================
// Fault sources and kinds (error log)
// ===========================================================================
localparam integer SK_SRC_W = 5;
localparam [4:0] SK_SRC_ACT_RAM = 5'd16;
localparam [4:0] SK_SRC_V_RAM = 5'd17;
localparam [4:0] SK_SRC_WT_RAM = 5'd18;
localparam [4:0] SK_SRC_ACC_RAM = 5'd19;
localparam [4:0] SK_SRC_STG_RAM = 5'd20;
localparam [4:0] SK_SRC_PAR_RAM = 5'd21;
localparam [4:0] SK_SRC_IN_XFORM = 5'd22;
localparam [4:0] SK_SRC_OUT_XFORM = 5'd23;
localparam [4:0] SK_SRC_BUS = 5'd24;
localparam [4:0] SK_SRC_ACC_TAG = 5'd25;  // accumulate address and tags
localparam [4:0] SK_SRC_SEQ = 5'd26;  // sequencer progress check
localparam [4:0] SK_SRC_LIST_RAM = 5'd27;  // sparse block lists

localparam integer SK_KIND_W = 3;
localparam [2:0] SK_KIND_LANE = 3'd0;
localparam [2:0] SK_KIND_VPAR = 3'd1;
localparam [2:0] SK_KIND_IN_SUM = 3'd2;
localparam [2:0] SK_KIND_OUT_SUM = 3'd3;
localparam [2:0] SK_KIND_COUNT = 3'd4;
localparam [2:0] SK_KIND_RAM_DBE = 3'd5;
localparam [2:0] SK_KIND_BUS = 3'd6;
localparam [2:0] SK_KIND_ADDR = 3'd7;  // address or tag parity, progress

// ===========================================================================
// Region shapes (tiles wide x tiles high)
// ===========================================================================
localparam integer SK_SHAPE_W = 3;
localparam [2:0] SK_SHAPE_8X8 = 3'd0;  // 3x3: 18 x 18 pixels, CB <= 40; 1x1: 32 x 32, CB <= 16
localparam [2:0] SK_SHAPE_8X4 = 3'd1;  // 3x3: 18 x 10, CB <= 68; 1x1: 32 x 16, CB <= 32
localparam [2:0] SK_SHAPE_4X4 = 3'd2;  // 3x3: 10 x 10, CB <= 113; 1x1: 16 x 16, CB <= 64
localparam [2:0] SK_SHAPE_4X2 = 3'd3;  // 3x3: 10 x 6, CB <= 170; 1x1: 16 x 8, CB <= 128
localparam [2:0] SK_SHAPE_2X2 = 3'd4;  // 3x3: 6 x 6, CB <= 256; 1x1: 8 x 8, CB <= 256

// ===========================================================================
// Descriptor fields: bit positions in the 512-bit descriptor (word w, bit b
// is bit 32 x w + b)
// ===========================================================================
localparam integer SK_DF_OP = 0;  // [1:0]
localparam integer SK_DF_WFMT = 4;  // [5:4]
localparam integer SK_DF_RELU = 8;
localparam integer SK_DF_IRQ = 9;
localparam integer SK_DF_H = 32;  // [12:0]
localparam integer SK_DF_W = 48;  // [28:16]
localparam integer SK_DF_C = 64;  // [11:0]
localparam integer SK_DF_K = 80;  // [28:16]
localparam integer SK_DF_IN_LO = 96;
localparam integer SK_DF_OUT_LO = 128;
localparam integer SK_DF_WT_LO = 160;
localparam integer SK_DF_PAR_LO = 192;
localparam integer SK_DF_IN_HI = 224;
localparam integer SK_DF_OUT_HI = 232;
localparam integer SK_DF_WT_HI = 240;
localparam integer SK_DF_PAR_HI = 248;
localparam integer SK_DF_IN_PS = 256;
localparam integer SK_DF_IN_RS = 288;
localparam integer SK_DF_OUT_PS = 320;
localparam integer SK_DF_OUT_RS = 352;
