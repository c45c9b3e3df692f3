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
  longint unsigned        max_work           = 2_000_000;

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
      if (work() <= max_work) begin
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
  function void fill_weights();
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
    real         sigma = 5461.0 * $sqrt(((op == 2) ? 1.0 : 9.0) * c);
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
    out_addr = map.alloc(out_span, 1);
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
