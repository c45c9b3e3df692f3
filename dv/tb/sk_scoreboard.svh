// ---------------------------------------------------------------------------
// sk_scoreboard.svh : output tensor compare against the reference model
// ---------------------------------------------------------------------------
import "DPI-C" function int sk_model_layer_dpi(
  input int op,
  input int relu,
  input int h,
  input int w,
  input int c,
  input int k,
  input byte unsigned in_t[],
  input byte unsigned wt[],
  input byte unsigned par[],
  output byte unsigned out_t[]
);
import "DPI-C" function int sk_model_sparse_layer_dpi(
  input int op,
  input int relu,
  input int h,
  input int w,
  input int c,
  input int k,
  input longint wt_addr,
  input byte unsigned in_t[],
  input byte unsigned wt[],
  input int wt_bytes,
  input byte unsigned par[],
  output byte unsigned out_t[]
);

// DPI open arrays in this simulator take only fixed-size arrays, so the model
// operands are staged in these buffers and the model reads a prefix of each.
localparam int unsigned ModelTensorBytes = 1 << 22;
localparam int unsigned ModelWeightBytes = 1 << 23;
localparam int unsigned ModelParamBytes = 1 << 16;

byte unsigned model_in[ModelTensorBytes];
byte unsigned model_wt[ModelWeightBytes];
byte unsigned model_par[ModelParamBytes];
byte unsigned model_out[ModelTensorBytes];

class sk_scoreboard;
  sk_axi_mem   mem;
  int unsigned report_limit = 8;

  function new(sk_axi_mem memory);
    mem = memory;
  endfunction

  // Runs the model on the layer's operands into model_out, for output
  // channels 0 to k_count - 1. A sparse 3x3 layer takes the sparse model on
  // its stream, unless it asks for the direct convolution of its dense
  // filters.
  function int run_model(sk_layer layer, int unsigned k_count);
    sk_sparse_layer sparse_layer;
    bit             sparse_stream = 0;

    if ($cast(sparse_layer, layer))
      sparse_stream = layer.op != 2 && !sparse_layer.expect_direct && !sparse_layer.dense_format;
    if (layer.in_t.size() > ModelTensorBytes || layer.wt.size() > ModelWeightBytes
        || layer.par.size() > ModelParamBytes || layer.ho * layer.wo * layer.k > ModelTensorBytes)
    begin
      sk_report::fail($sformatf("%s: operands exceed the model buffers", layer.name));
      return -1;
    end

    foreach (layer.in_t[i]) model_in[i] = layer.in_t[i];
    foreach (layer.par[i]) model_par[i] = layer.par[i];
    if (sparse_stream) begin
      foreach (layer.wt[i]) model_wt[i] = layer.wt[i];
      return sk_model_sparse_layer_dpi(
          32'(layer.op),
          32'(layer.relu),
          layer.h,
          layer.w,
          layer.c,
          k_count,
          longint'(layer.wt_addr),
          model_in,
          model_wt,
          layer.wt.size(),
          model_par,
          model_out
      );
    end
    if (sparse_layer != null && layer.op != 2) begin
      foreach (sparse_layer.dense_wt[i]) model_wt[i] = sparse_layer.dense_wt[i];
    end else begin
      foreach (layer.wt[i]) model_wt[i] = layer.wt[i];
    end
    return sk_model_layer_dpi(
        32'(layer.op),
        32'(layer.relu),
        layer.h,
        layer.w,
        layer.c,
        k_count,
        model_in,
        model_wt,
        model_par,
        model_out
    );
  endfunction

  function void check(sk_layer layer);
    int          status;
    int unsigned mismatches = 0;

    status = run_model(layer, layer.k);
    if (status < 0) return;
    if (status != 0) begin
      sk_report::fail($sformatf("%s: reference model returned %0d", layer.name, status));
      return;
    end

    for (int unsigned y = 0; y < layer.ho; y++) begin
      for (int unsigned x = 0; x < layer.wo; x++) begin
        bit [39:0] pixel = layer.out_addr + 40'(longint'(y) * layer.out_row_stride)
                         + 40'(longint'(x) * layer.out_pix_stride);
        for (int unsigned kk = 0; kk < layer.k; kk++) begin
          byte seen = mem.read_byte(pixel + 40'(kk));
          byte expected = model_out[(y*layer.wo+x)*layer.k+kk];
          if (seen != expected) begin
            mismatches++;
            if (mismatches <= report_limit)
              sk_report::note($sformatf(
                              "  %s: (y %0d, x %0d, k %0d) expected %0d seen %0d",
                              layer.name,
                              y,
                              x,
                              kk,
                              expected,
                              seen
                              ));
          end
        end
      end
    end
    sk_report::check(mismatches == 0, $sformatf(
                     "%s: %0d of %0d output bytes differ from the model",
                     layer.name,
                     mismatches,
                     layer.ho * layer.wo * layer.k
                     ));
  endfunction
endclass
