// ---------------------------------------------------------------------------
// sk_sparse_layer.svh : layer job with sparse Winograd-domain weights
// ---------------------------------------------------------------------------
import "DPI-C" function int sk_model_transform_dpi(
  input int c,
  input int k,
  input byte unsigned wt[],
  output shortint u[]
);
import "DPI-C" function int sk_model_sparse_mark_dpi(
  input int c,
  input int k,
  input shortint unsigned occ[],
  output shortint unsigned guest[]
);
import "DPI-C" function int sk_model_sparse_pack_dpi(
  input int c,
  input int k,
  input shortint u[],
  input shortint unsigned occ[],
  input shortint unsigned guest[],
  output byte unsigned wt[],
  output int wt_bytes
);
import "DPI-C" function int sk_model_sparse_blocks_dpi(
  input int c,
  input int k,
  input shortint unsigned occ[],
  input shortint unsigned guest[],
  output int counts[]
);

// RAM wrappers found through VPI (sk_vpi_ram.c)
import "DPI-C" function int sk_ram_scan(input string scope);
import "DPI-C" function string sk_ram_path(input int index);
import "DPI-C" function int sk_ram_width(input int index);
import "DPI-C" function int sk_ram_depth(input int index);
import "DPI-C" function int sk_ram_access(
  input  int index,
  output int read,
  output int write,
  output int read_addr,
  output int write_addr
);
import "DPI-C" function int sk_ram_flip(
  input int index,
  input int addr,
  input int bit_index
);

// Fixed-size staging for the model calls, as in the scoreboard
localparam int unsigned SparseWeightCount = 1 << 21;
localparam int unsigned SparseMapCount = 1 << 16;
localparam int unsigned SparseStageBytes = 1 << 23;

shortint sparse_u_stage[SparseWeightCount];
shortint unsigned sparse_occ_stage[SparseMapCount];
shortint unsigned sparse_guest_stage[SparseMapCount];
byte unsigned sparse_byte_stage[SparseStageBytes];
int sparse_count_stage[SparseMapCount];

class sk_sparse_layer extends sk_layer;
  // Weight source: random 12-bit U, or (2G) g (2G)^T of random int8 filters
  bit               from_dense;
  int unsigned      occupancy_pct       = 50;

  // Dense filters only: share of (kb, cb) blocks whose 64 filters are all
  // zero, and whether blocks whose U is all zero are still stored
  int unsigned      zero_block_pct;
  bit               keep_zero_blocks    = 1;

  // Marks from the model's balancer, or every GUEST bit clear
  bit               balance             = 1;

  // Expected values from the dense model on dense_wt (direct convolution)
  bit               expect_direct;

  // Dense int8 weights for a 3x3 layer too, for the dense build
  bit               dense_format;

  shortint          u               [];
  shortint unsigned occ             [];
  shortint unsigned guest           [];
  byte unsigned     dense_wt        [];

  function new(string layer_name = "sparse");
    super.new(layer_name);
  endfunction

  function int unsigned group_kbs_of_layer();
    return group_kbs(cb_count);
  endfunction

  function int unsigned group_count();
    return (kb_count + group_kbs_of_layer() - 1) / group_kbs_of_layer();
  endfunction

  function int unsigned chunk_count();
    return (cb_count + 7) / 8;
  endfunction

  // -------------------------------------------------------------------------
  // Weights
  // -------------------------------------------------------------------------
  virtual function void fill_weights();
    int unsigned maps;

    if (op == 2 || dense_format) begin
      super.fill_weights();
      dense_wt = wt;
      return;
    end
    maps  = kb_count * cb_count;
    u     = new[16 * c * k];
    occ   = new[maps];
    guest = new[maps];

    if (from_dense) begin
      super.fill_weights();
      for (int unsigned block = 0; block < maps; block++) begin
        if ($urandom_range(0, 99) < zero_block_pct) begin
          for (int unsigned b = 0; b < sk_reg::dense3_block_bytes; b++)
          wt[block*sk_reg::dense3_block_bytes+b] = 0;
        end
      end
      dense_wt = wt;
      if (!transform()) return;
    end else begin
      foreach (u[i]) u[i] = shortint'($urandom_range(0, 4095)) - 16'sd2048;
    end

    // occupancy, then blocks left out at random
    foreach (occ[i]) begin
      occ[i] = 16'hffff;
      if (from_dense && !keep_zero_blocks) occ[i] = nonzero_mask(i / cb_count, i % cb_count);
      for (int p = 0; p < 16; p++) if ($urandom_range(0, 99) >= occupancy_pct) occ[i][p] = 1'b0;
    end

    if (balance) void'(mark());
    else foreach (guest[i]) guest[i] = 0;
    void'(pack());
  endfunction

  local function bit transform();
    int status;
    if (dense_wt.size() > SparseStageBytes || u.size() > SparseWeightCount) begin
      sk_report::fail($sformatf("%s: dense weights exceed the staging buffers", name));
      return 0;
    end
    foreach (dense_wt[i]) sparse_byte_stage[i] = dense_wt[i];
    status = sk_model_transform_dpi(c, k, sparse_byte_stage, sparse_u_stage);
    if (status != 0) begin
      sk_report::fail($sformatf("%s: weight transform model returned %0d", name, status));
      return 0;
    end
    foreach (u[i]) u[i] = sparse_u_stage[i];
    return 1;
  endfunction

  // Positions of (kb, cb) whose U is nonzero for some channel pair
  function shortint unsigned nonzero_mask(int unsigned kb, int unsigned cb);
    shortint unsigned mask = 0;
    for (int unsigned kk = 8 * kb; kk < 8 * kb + 8 && kk < k; kk++) begin
      for (int unsigned cc = 8 * cb; cc < 8 * cb + 8 && cc < c; cc++) begin
        for (int p = 0; p < 16; p++) if (u[(kk*c+cc)*16+p] != 0) mask[p] = 1'b1;
      end
    end
    return mask;
  endfunction

  local function void stage_maps();
    foreach (occ[i]) sparse_occ_stage[i] = occ[i];
    foreach (guest[i]) sparse_guest_stage[i] = guest[i];
  endfunction

  function bit mark();
    int status;
    stage_maps();
    status = sk_model_sparse_mark_dpi(c, k, sparse_occ_stage, sparse_guest_stage);
    if (status != 0) begin
      sk_report::fail($sformatf("%s: balancer model returned %0d", name, status));
      return 0;
    end
    foreach (guest[i]) guest[i] = sparse_guest_stage[i];
    return 1;
  endfunction

  // Packs U, OCC and GUEST as they stand, so a test can break the marks
  // first
  function bit pack();
    int status;
    int bytes;
    if (u.size() > SparseWeightCount || occ.size() > SparseMapCount) begin
      sk_report::fail($sformatf("%s: sparse weights exceed the staging buffers", name));
      return 0;
    end
    foreach (u[i]) sparse_u_stage[i] = u[i];
    stage_maps();
    status = sk_model_sparse_pack_dpi(c, k, sparse_u_stage, sparse_occ_stage, sparse_guest_stage,
                                      sparse_byte_stage, bytes);
    if (status != 0) begin
      sk_report::fail($sformatf("%s: stream packer model returned %0d", name, status));
      return 0;
    end
    wt = new[bytes];
    foreach (wt[i]) wt[i] = sparse_byte_stage[i];
    return 1;
  endfunction

  // Blocks computed by each array, [(group x chunks + chunk) x 16 + array]
  function bit array_blocks(output int counts[$]);
    int status;
    int rows = group_count() * chunk_count();
    counts.delete();
    stage_maps();
    status =
        sk_model_sparse_blocks_dpi(c, k, sparse_occ_stage, sparse_guest_stage, sparse_count_stage);
    if (status != 0) begin
      sk_report::fail($sformatf("%s: block count model returned %0d", name, status));
      return 0;
    end
    for (int i = 0; i < rows * 16; i++) counts.push_back(sparse_count_stage[i]);
    return 1;
  endfunction

  // Blocks of every array over one k-group
  function void group_blocks(int unsigned group, output int per_array[16]);
    int counts[$];
    foreach (per_array[r]) per_array[r] = 0;
    if (!array_blocks(counts)) return;
    for (int unsigned chunk = 0; chunk < chunk_count(); chunk++)
    for (int r = 0; r < 16; r++) per_array[r] += counts[(group*chunk_count()+chunk)*16+r];
  endfunction

  // Array cycles of the layer at 4 per block of the busiest array of each
  // chunk, one pass per 2x2 tile square
  function longint unsigned busy_estimate();
    int              counts    [$];
    int              most;
    longint unsigned per_group;
    longint unsigned total = 0;
    longint unsigned passes;

    passes = ((longint'(ho) + 3) / 4) * ((longint'(wo) + 3) / 4);
    if (!array_blocks(counts)) return 0;
    for (int unsigned group = 0; group < group_count(); group++) begin
      per_group = 0;
      for (int unsigned chunk = 0; chunk < chunk_count(); chunk++) begin
        most = 0;
        for (int r = 0; r < 16; r++) begin
          if (counts[(group*chunk_count()+chunk)*16+r] > most)
            most = counts[(group*chunk_count()+chunk)*16+r];
        end
        per_group += 4 * most;
      end
      total += passes * per_group;
    end
    return total;
  endfunction

  function int unsigned stored_blocks();
    int unsigned count = 0;
    foreach (occ[i]) count += $countones(occ[i]);
    return count;
  endfunction

  function string describe();
    if (op == 2 || dense_format) return {super.describe(), " dense 1x1 weights"};
    return $sformatf(
        "%s, %s U, %0d of %0d blocks stored, marks %s",
        super.describe(),
        from_dense ? "transformed dense" : "random 12-bit",
        stored_blocks(),
        16 * occ.size(),
        balance ? "balanced" : "clear"
    );
  endfunction
endclass
