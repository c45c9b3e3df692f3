// ---------------------------------------------------------------------------
// sk_mem_map.svh : random non-overlapping DRAM regions
// ---------------------------------------------------------------------------
class sk_mem_map;
  // Regions keep this many bytes apart, so no 32-byte beat holds bytes of two
  // regions and the write checker can charge every beat to one tensor.
  static int unsigned guard = 128;

  local bit [40:0] region_lo[$];
  local bit [40:0] region_hi[$];

  function bit [39:0] alloc(longint unsigned size, int unsigned align);
    for (int attempt = 0; attempt < 10000; attempt++) begin
      bit [40:0] lo;
      bit [40:0] hi;
      bit        clash;

      lo = 41'({$urandom, $urandom}) & 41'h0ff_ffff_ffff;
      lo = lo - (lo % 41'(align));
      hi = lo + 41'(size);
      if (lo < 41'(guard) || hi + 41'(guard) >= 41'h100_0000_0000) continue;

      clash = 0;
      foreach (region_lo[i]) begin
        if (lo < region_hi[i] + 41'(guard) && region_lo[i] < hi + 41'(guard)) clash = 1;
      end
      if (clash) continue;

      region_lo.push_back(lo);
      region_hi.push_back(hi);
      return lo[39:0];
    end
    $fatal(1, "address map: no room for %0d bytes", size);
    return 0;
  endfunction

  function void clear();
    region_lo.delete();
    region_hi.delete();
  endfunction
endclass
