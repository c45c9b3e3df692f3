// ---------------------------------------------------------------------------
// sk_layer.svh : constrained-random layer job
// ---------------------------------------------------------------------------
class sk_layer;
  rand bit         [ 1:0] op;
  rand bit                relu;
  rand bit                irq_on_done;

  // Most layers stay at 1 to 20 pixels and 1 to 80 channels, and most
  // tensors are packed. The solver picks these classes and post_randomize
  // draws the sizes inside them, because the solver's own picks crowd at the
  // range limits.
  rand bit                large_h;
  rand bit                large_w;
  rand bit                large_c;
  rand bit                large_k;
  rand bit                packed_in;
  rand bit                packed_out;

  int unsigned            h;
  int unsigned            w;
  int unsigned            c;
  int unsigned            k;
  int unsigned            in_pix_slack;
  int unsigned            in_row_slack;
  int unsigned            out_pix_slack;
  int unsigned            out_row_slack;

  string                  name;
  int unsigned            wfmt;

  // Accumulator spread against dense int8 weights, for the requantization
  real                    spread             = 1.0;
  longint unsigned        max_work           = 2_000_000;

  // Whole-space draws replace the size classes when wide is set, and
  // max_cycles then caps the estimated job length instead of max_work
  bit                     wide;
  longint unsigned        max_cycles         = 60_000;

  // derived geometry
  int unsigned            ho;
  int unsigned            wo;
  int unsigned            cb_count;
  int unsigned            kb_count;
  int unsigned            in_pix_stride;
  int unsigned            in_row_stride;
  int unsigned            out_pix_stride;
  int unsigned            out_row_stride;
  longint unsigned        in_span;
  longint unsigned        out_span;

  // DRAM placement
  bit              [39:0] in_addr;
  bit              [39:0] out_addr;
  bit              [39:0] wt_addr;
  bit              [39:0] par_addr;

  // Byte offset of the output base within its 4 KB page, or -1 for any
  int                     out_page_offset    = -1;

  // payloads
  byte unsigned           in_t           [];
  byte unsigned           wt             [];
  byte unsigned           par            [];

  // write-once bookkeeping
  byte unsigned           write_count    [];

  // size limits a test can narrow before randomizing
  int unsigned            h_min              = 1;
  int unsigned            h_max              = 48;
  int unsigned            w_min              = 1;
  int unsigned            w_max              = 48;
  int unsigned            c_min              = 1;
  int unsigned            c_max              = 160;
  int unsigned            k_min              = 1;
  int unsigned            k_max              = 160;
  int unsigned            op_max             = 1;

  constraint c_op {32'(op) <= op_max;}

  constraint c_class {
    large_h dist {
      0 :/ 85,
      1 :/ 15
    };
    large_w dist {
      0 :/ 85,
      1 :/ 15
    };
    large_c dist {
      0 :/ 90,
      1 :/ 10
    };
    large_k dist {
      0 :/ 90,
      1 :/ 10
    };
    packed_in dist {
      0 :/ 40,
      1 :/ 60
    };
    packed_out dist {
      0 :/ 40,
      1 :/ 60
    };
  }

  function new(string layer_name = "layer");
    name = layer_name;
  endfunction

  // Entry point for random jobs: sizes are redrawn until the layer fits the
  // work cap, then the payloads are filled
  function bit randomize_job();
    if (this.randomize() != 1) return 0;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      if (fits()) begin
        build();
        return 1;
      end
      draw_sizes();
    end
    return 0;
  endfunction

  function longint unsigned work();
    return longint'(h) * w * c * k;
  endfunction

  function bit fits();
    if (wide) return cycles_estimate() <= max_cycles;
    return work() <= max_work;
  endfunction

  function void post_randomize();
    draw_sizes();
  endfunction

  local static function int unsigned draw(int unsigned low, int unsigned high, bit full_range,
                                          int unsigned small_limit);
    int unsigned top = (full_range || high <= small_limit) ? high : small_limit;
    if (top < low) top = high;
    return $urandom_range(low, top);
  endfunction

  function void draw_sizes();
    int unsigned pixel_min = (op == 0) ? 3 : 1;
    if (wide) begin
      draw_wide();
      return;
    end
    h = draw((h_min > pixel_min) ? h_min : pixel_min, h_max, large_h, 20);
    w = draw((w_min > pixel_min) ? w_min : pixel_min, w_max, large_w, 20);
    c = draw(c_min, c_max, large_c, 80);
    k = draw(k_min, k_max, large_k, 80);
    in_pix_slack = packed_in ? 0 : $urandom_range(0, 24);
    in_row_slack = packed_in ? 0 : $urandom_range(0, 100);
    out_pix_slack = packed_out ? 0 : $urandom_range(0, 24);
    out_row_slack = packed_out ? 0 : $urandom_range(0, 100);
  endfunction

  // -------------------------------------------------------------------------
  // Whole-space draws
  // -------------------------------------------------------------------------
  // Each draw favours one dimension: deep C, large K, large H or W, or none.
  // The favoured one is drawn from its large band, the others from small
  // and middle bands, and H, W and K are redrawn until the job fits the
  // cycle cap.
  local static function int unsigned draw_band(int unsigned low, int unsigned high,
                                               int unsigned small_top, int unsigned middle_top,
                                               int unsigned small_pct, int unsigned middle_pct);
    int unsigned pick = $urandom_range(0, 99);
    int unsigned band_low;
    int unsigned band_high;

    if (pick < small_pct) begin
      band_low  = low;
      band_high = small_top;
    end else if (pick < small_pct + middle_pct) begin
      band_low  = small_top + 1;
      band_high = middle_top;
    end else begin
      band_low  = middle_top + 1;
      band_high = high;
    end
    if (band_low < low) band_low = low;
    if (band_high > high) band_high = high;
    if (band_low > band_high) return $urandom_range(low, high);
    return $urandom_range(band_low, band_high);
  endfunction

  function void draw_wide();
    int unsigned pixel_min = (op == 0) ? 3 : 1;
    int unsigned low_h = (h_min > pixel_min) ? h_min : pixel_min;
    int unsigned low_w = (w_min > pixel_min) ? w_min : pixel_min;
    int unsigned focus = $urandom_range(0, 99);
    bit          deep = focus < 30;
    bit          many_outputs = focus >= 30 && focus < 45;
    bit          large_pixels = focus >= 45 && focus < 65;
    int unsigned c_top = (c_max < 512) ? c_max : 512;
    int unsigned k_top = (k_max < 512) ? k_max : 512;
    int unsigned h_top = (h_max < 64) ? h_max : 64;
    int unsigned w_top = (w_max < 64) ? w_max : 64;

    if (deep) c = draw_band(c_min, c_max, 512, 512, 0, 0);
    else c = draw_band(c_min, c_top, 64, 512, 60, 40);
    for (int attempt = 0; attempt < 200; attempt++) begin
      if (many_outputs) k = draw_band(k_min, k_max, 512, 512, 0, 0);
      else k = draw_band(k_min, k_top, 64, 512, 70, 30);
      if (large_pixels) begin
        h = draw_band(low_h, h_max, 16, 64, 20, 20);
        w = draw_band(low_w, w_max, 16, 64, 20, 20);
      end else begin
        h = draw_band(low_h, h_top, 16, 64, 60, 40);
        w = draw_band(low_w, w_top, 16, 64, 60, 40);
      end
      if (cycles_estimate() <= max_cycles && (!large_pixels || h > 64 || w > 64)) break;
    end
    in_pix_slack  = packed_in ? 0 : $urandom_range(0, 40);
    in_row_slack  = packed_in ? 0 : $urandom_range(0, 100);
    out_pix_slack = packed_out ? 0 : $urandom_range(0, 40);
    out_row_slack = packed_out ? 0 : $urandom_range(0, 100);
  endfunction

  // -------------------------------------------------------------------------
  // Work decomposition, from the unit specification
  // -------------------------------------------------------------------------
  // Largest region shape, in tiles, whose patch fits a bank half of 1,024
  // words: ceil(pixel rows / 4) x ceil(pixel columns / 4) x CB words
  static function void region_shape(int unsigned cbs, output int unsigned columns,
                                    output int unsigned rows);
    int unsigned shapes[5][2] = '{'{8, 8}, '{8, 4}, '{4, 4}, '{4, 2}, '{2, 2}};
    columns = 2;
    rows    = 2;
    foreach (shapes[i]) begin
      int unsigned words = ((2 * shapes[i][1] + 5) / 4) * ((2 * shapes[i][0] + 5) / 4) * cbs;
      if (words <= 1024) begin
        columns = shapes[i][0];
        rows    = shapes[i][1];
        return;
      end
    end
  endfunction

  // Largest CB that a region shape takes
  static function int unsigned region_cb_limit(int unsigned columns, int unsigned rows);
    return 1024 / (((2 * rows + 5) / 4) * ((2 * columns + 5) / 4));
  endfunction

  static function int unsigned group_kbs(int unsigned cbs);
    int unsigned kbs = 64 / cbs;
    if (kbs < 1) return 1;
    if (kbs > 8) return 8;
    return kbs;
  endfunction

  // Sub-blocks of a layer: T = 4 in 2x2 regions and 8 otherwise, and only
  // the last sub-block of a region can be partial
  static function longint unsigned sub_block_count(int unsigned tiles_x, int unsigned tiles_y,
                                                   int unsigned cbs);
    int unsigned     columns;
    int unsigned     rows;
    int unsigned     slots;
    longint unsigned full_x;
    longint unsigned full_y;
    longint unsigned rest_x;
    longint unsigned rest_y;
    longint unsigned count;

    region_shape(cbs, columns, rows);
    slots  = (columns == 2) ? 4 : 8;
    full_x = tiles_x / columns;
    full_y = tiles_y / rows;
    rest_x = tiles_x % columns;
    rest_y = tiles_y % rows;
    count  = full_x * full_y * ((columns * rows + slots - 1) / slots);
    count += full_y * ((rest_x * rows + slots - 1) / slots);
    count += full_x * ((columns * rest_y + slots - 1) / slots);
    count += (rest_x * rest_y + slots - 1) / slots;
    return count;
  endfunction

  // Rough upper bound of a job's cycles, with the array work, the DMA beats
  // and one write piece per pixel and k-group added rather than overlapped.
  // Weights stream per pass above 64 cbs, per region with several k-groups
  // and once otherwise. Each region reads its tiles' patches with a 2-pixel
  // halo.
  function longint unsigned cycles_estimate();
    int unsigned     out_h = (op == 0) ? h - 2 : h;
    int unsigned     out_w = (op == 0) ? w - 2 : w;
    int unsigned     cbs = (c + 7) / 8;
    int unsigned     kbs = (k + 7) / 8;
    int unsigned     tiles_x = (out_w + 1) / 2;
    int unsigned     tiles_y = (out_h + 1) / 2;
    int unsigned     columns;
    int unsigned     rows;
    longint unsigned regions_x;
    longint unsigned regions_y;
    longint unsigned sub_blocks;
    longint unsigned groups;
    longint unsigned blocks = longint'(kbs) * cbs;
    longint unsigned weight_beats;
    longint unsigned input_beats;
    longint unsigned pieces;

    region_shape(cbs, columns, rows);
    regions_x  = (tiles_x + columns - 1) / columns;
    regions_y  = (tiles_y + rows - 1) / rows;
    sub_blocks = sub_block_count(tiles_x, tiles_y, cbs);
    groups     = (kbs + group_kbs(cbs) - 1) / group_kbs(cbs);
    if (cbs > 64) weight_beats = sub_blocks * blocks * 18;
    else if (groups == 1) weight_beats = blocks * 18;
    else weight_beats = regions_x * regions_y * blocks * 18;
    input_beats = (2 * tiles_y + 2 * regions_y) * (2 * tiles_x + 2 * regions_x) * ((cbs + 3) / 4);
    pieces = longint'(out_h) * out_w * groups;
    return sub_blocks * ((columns == 2) ? 4 : 8) * blocks + weight_beats + input_beats + 5 * pieces
         + 50 * sub_blocks * groups + 1000;
  endfunction

  // -------------------------------------------------------------------------
  // Geometry and payloads
  // -------------------------------------------------------------------------
  function void build();
    ho = (op == 0) ? h - 2 : h;
    wo = (op == 0) ? w - 2 : w;
    cb_count = (c + 7) / 8;
    kb_count = (k + 7) / 8;
    in_pix_stride = c + in_pix_slack;
    in_row_stride = w * in_pix_stride + in_row_slack;
    out_pix_stride = k + out_pix_slack;
    out_row_stride = wo * out_pix_stride + out_row_slack;
    in_span = (longint'(h) - 1) * longint'(in_row_stride);
    in_span += (longint'(w) - 1) * longint'(in_pix_stride) + longint'(c);
    out_span = (longint'(ho) - 1) * longint'(out_row_stride);
    out_span += (longint'(wo) - 1) * longint'(out_pix_stride) + longint'(k);

    in_t = new[h * w * c];
    foreach (in_t[i]) in_t[i] = 8'($urandom);

    fill_weights();
    fill_params();

    write_count = new[ho * wo * k];
  endfunction

  // [kb][cb][ci][co][r][s], zero outside C and K
  virtual function void fill_weights();
    int unsigned block_bytes = sk_reg::dense3_block_bytes;
    int unsigned taps = 9;

    if (op == 2) begin
      block_bytes = sk_reg::dense1_block_bytes;
      taps = 1;
    end

    wt = new[kb_count * cb_count * block_bytes];
    foreach (wt[i]) wt[i] = 0;
    for (int unsigned kk = 0; kk < k; kk++) begin
      for (int unsigned cc = 0; cc < c; cc++) begin
        int unsigned base = ((kk / 8) * cb_count + cc / 8) * block_bytes
                          + (cc % 8) * (8 * taps) + (kk % 8) * taps;
        for (int unsigned tap = 0; tap < taps; tap++) wt[base+tap] = 8'($urandom);
      end
    end
  endfunction

  // Requantization is scaled to the spread of the accumulators so that most
  // outputs land inside int8. One channel in 16 gets raw random values to
  // reach the saturation and extreme-shift cases.
  function void fill_params();
    real         sigma = spread * 5461.0 * $sqrt(((op == 2) ? 1.0 : 9.0) * c);
    int unsigned stride = sk_reg::param_bytes;

    par = new[k * stride];
    for (int unsigned kk = 0; kk < k; kk++) begin
      int  bias;
      int  mult;
      int  shift;
      real scaled;

      if ($urandom_range(0, 15) == 0) begin
        bias  = $urandom;
        mult  = $urandom;
        shift = $urandom_range(0, 63);
      end else begin
        shift  = $urandom_range(8, 20);
        scaled = real'($urandom_range(20, 90)) / sigma * (2.0 ** shift);
        while (scaled < 64.0 && shift < 40) begin
          shift++;
          scaled = scaled * 2.0;
        end
        mult = int'(scaled);
        if ($urandom_range(0, 7) == 0) mult = -mult;
        bias = int'((real'($urandom_range(0, 2000)) / 1000.0 - 1.0) * sigma * 0.5);
      end

      for (int b = 0; b < 4; b++) begin
        par[kk*stride+b]   = 8'(bias >> (8 * b));
        par[kk*stride+4+b] = 8'(mult >> (8 * b));
      end
      // bits 7:6 of the shift byte and bytes 9 to 15 are ignored by the block
      par[kk*stride+8] = 8'(shift) | 8'($urandom_range(0, 3) << 6);
      for (int b = 9; b < stride; b++) par[kk*stride+b] = 8'($urandom);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Placement and descriptor
  // -------------------------------------------------------------------------
  function void place(sk_mem_map map);
    in_addr  = map.alloc(in_span, 1);
    if (out_page_offset < 0) out_addr = map.alloc(out_span, 1);
    else out_addr = map.alloc(out_span + 40'(out_page_offset), 4096) + 40'(out_page_offset);
    wt_addr  = map.alloc(longint'(wt.size()), 32);
    par_addr = map.alloc(longint'(par.size()), 32);
  endfunction

  function void descriptor(output int unsigned words[16]);
    foreach (words[i]) words[i] = $urandom;
    words[sk_reg::desc_config] = sk_regs_config(32'(op), wfmt, 32'(relu), 32'(irq_on_done));
    words[sk_reg::desc_size_hw] = sk_regs_size_hw(h, w);
    words[sk_reg::desc_size_ck] = sk_regs_size_ck(c, k);
    words[sk_reg::desc_in_addr] = in_addr[31:0];
    words[sk_reg::desc_out_addr] = out_addr[31:0];
    words[sk_reg::desc_wt_addr] = wt_addr[31:0];
    words[sk_reg::desc_par_addr] = par_addr[31:0];
    words[sk_reg::desc_addr_hi] = sk_regs_addr_hi(32'(in_addr[39:32]), 32'(out_addr[39:32]),
                                                  32'(wt_addr[39:32]), 32'(par_addr[39:32]));
    words[sk_reg::desc_in_pix_stride] = in_pix_stride;
    words[sk_reg::desc_in_row_stride] = in_row_stride;
    words[sk_reg::desc_out_pix_stride] = out_pix_stride;
    words[sk_reg::desc_out_row_stride] = out_row_stride;
  endfunction

  function string describe();
    return $sformatf(
        "%s op %0d %0dx%0dx%0d -> %0d relu %0d strides %0d/%0d %0d/%0d",
        name,
        op,
        h,
        w,
        c,
        k,
        relu,
        in_pix_stride,
        in_row_stride,
        out_pix_stride,
        out_row_stride
    );
  endfunction
endclass
