// ---------------------------------------------------------------------------
// sk_write_check.svh : write-once check on every AXI write beat
// ---------------------------------------------------------------------------
class sk_write_check;
  local sk_layer jobs[$];
  int unsigned stray_bytes;
  int unsigned repeat_bytes;

  // A job whose control state was flipped may write a byte again; its
  // repeats are counted in write_count and not failed
  sk_layer     tolerated;

  function void add(sk_layer layer);
    foreach (layer.write_count[i]) layer.write_count[i] = 0;
    jobs.push_back(layer);
  endfunction

  function void remove(sk_layer layer);
    foreach (jobs[i]) begin
      if (jobs[i] == layer) begin
        jobs.delete(i);
        return;
      end
    end
  endfunction

  // One accepted W beat at a 32-byte aligned address
  function void beat(bit [39:0] addr, bit [31:0] strb);
    sk_layer owner;

    if (strb == 0) return;
    foreach (jobs[i]) begin
      bit [39:0] offset = addr - jobs[i].out_addr;
      bit [39:0] back = jobs[i].out_addr - addr;
      if (64'(offset) < jobs[i].out_span || back < 32) owner = jobs[i];
    end

    for (int b = 0; b < 32; b++) begin
      if (strb[b]) byte_written(owner, addr + 40'(b));
    end
  endfunction

  local function void byte_written(sk_layer owner, bit [39:0] addr);
    bit              [39:0] offset;
    longint unsigned        y;
    longint unsigned        x;
    longint unsigned        kk;
    longint unsigned        rest;
    longint unsigned        index;

    if (owner != null) begin
      offset = addr - owner.out_addr;
      y      = 64'(offset) / 64'(owner.out_row_stride);
      rest   = 64'(offset) % 64'(owner.out_row_stride);
      x      = rest / 64'(owner.out_pix_stride);
      kk     = rest % 64'(owner.out_pix_stride);
    end
    if (owner == null || 64'(offset) >= owner.out_span || y >= 64'(owner.ho)
        || x >= 64'(owner.wo) || kk >= 64'(owner.k)) begin
      stray_bytes++;
      sk_report::fail($sformatf("write to 0x%010h, outside every output tensor", addr));
      return;
    end

    index = (y * 64'(owner.wo) + x) * 64'(owner.k) + kk;
    if (owner.write_count[index] != 0 && owner != tolerated) begin
      repeat_bytes++;
      sk_report::fail($sformatf(
                      "%s: output (y %0d, x %0d, k %0d) written again", owner.name, y, x, kk));
    end
    if (owner.write_count[index] != 8'hff) owner.write_count[index]++;
  endfunction

  // Every output byte of a completed job written exactly once
  function void finish(sk_layer layer);
    int unsigned missing = 0;
    int unsigned repeated = 0;

    foreach (layer.write_count[i]) begin
      if (layer.write_count[i] == 0) begin
        missing++;
        if (missing <= 4)
          sk_report::note($sformatf(
                          "  %s: (y %0d, x %0d, k %0d) never written",
                          layer.name,
                          i / (layer.wo * layer.k),
                          (i / layer.k) % layer.wo,
                          i % layer.k
                          ));
      end else if (layer.write_count[i] > 1) begin
        repeated++;
      end
    end
    sk_report::check(missing == 0 && repeated == 0, $sformatf(
                     "%s: %0d output bytes never written, %0d written more than once",
                     layer.name,
                     missing,
                     repeated
                     ));
  endfunction
endclass
