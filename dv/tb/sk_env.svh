// ---------------------------------------------------------------------------
// sk_env.svh : testbench environment and descriptor ring helpers
// ---------------------------------------------------------------------------
class sk_env;
  virtual sk_sys_if        sys;
  sk_axi_mem               mem;
  sk_axil_drv              regs;
  sk_scoreboard            scoreboard;
  sk_write_check           write_check;
  sk_mem_map               map;
  bit                      sparse;

  bit               [39:0] ring_base;
  int unsigned             ring_entries;
  int unsigned             ring_tail;

  function new(virtual sk_sys_if system, virtual sk_axi_if axi, virtual sk_axil_if axil,
               bit sparse_build);
    sys             = system;
    sparse          = sparse_build;
    mem             = new(axi);
    regs            = new(axil);
    scoreboard      = new(mem);
    write_check     = new();
    map             = new();
    mem.write_check = write_check;
  endfunction

  task start();
    regs.idle();
    fork
      mem.run();
    join_none
  endtask

  task cycles(int unsigned count);
    repeat (count) @(posedge sys.clk);
  endtask

  // rst_n falls and rises half a cycle away from the rising edge
  task reset(int unsigned low_cycles);
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    repeat (low_cycles) @(negedge sys.clk);
    sys.rst_n = 1'b1;
  endtask

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  task write(int unsigned addr, int unsigned data, bit [3:0] strb = 4'hf);
    regs.write(addr, data, strb);
  endtask

  task read(int unsigned addr, output int unsigned data);
    regs.read(addr, data);
  endtask

  task expect_reg(int unsigned addr, int unsigned expected, string what,
                  int unsigned mask = 32'hffff_ffff);
    int unsigned data;
    regs.read(addr, data);
    sk_report::check((data & mask) == (expected & mask), $sformatf(
                     "%s: register 0x%03h read 0x%08h, expected 0x%08h (mask 0x%08h)",
                     what,
                     addr,
                     data,
                     expected,
                     mask
                     ));
  endtask

  // BUILD as given by the register fields: formats (the sparse build runs
  // dense 1x1 layers too), operations 0, 1 and 2,
  // 2^10 activation words, 2^9 weight rows, 16 arrays
  function int unsigned expected_build();
    bit [3:0] formats = sparse ? 4'h3 : 4'h1;
    return {8'd16, 8'd9, 8'd10, 4'h7, formats};
  endfunction

  // -------------------------------------------------------------------------
  // Layers in memory
  // -------------------------------------------------------------------------
  function void load(sk_layer layer);
    layer.wfmt = (sparse && layer.op != 2) ? sk_reg::wfmt_sparse : sk_reg::wfmt_dense;
    layer.place(map);

    // input tensor, with junk in the stride slack
    for (int unsigned y = 0; y < layer.h; y++) begin
      bit [39:0] row = layer.in_addr + 40'(longint'(y) * layer.in_row_stride);
      for (int unsigned x = 0; x < layer.w; x++) begin
        bit [39:0] pixel = row + 40'(longint'(x) * layer.in_pix_stride);
        bit last = y == layer.h - 1 && x == layer.w - 1;
        for (int unsigned cc = 0; cc < layer.c; cc++)
        mem.write_byte(pixel + 40'(cc), layer.in_t[(y*layer.w+x)*layer.c+cc]);
        for (int unsigned cc = layer.c; cc < layer.in_pix_stride && !last; cc++)
        mem.write_byte(pixel + 40'(cc), 8'($urandom));
      end
      for (
          int unsigned b = layer.w * layer.in_pix_stride;
          b < layer.in_row_stride && y != layer.h - 1;
          b++
      )
      mem.write_byte(row + 40'(b), 8'($urandom));
    end

    mem.write_bytes(layer.wt_addr, layer.wt);
    mem.write_bytes(layer.par_addr, layer.par);
    write_check.add(layer);
  endfunction

  function void check_job(sk_layer layer);
    scoreboard.check(layer);
    write_check.finish(layer);
  endfunction

  // -------------------------------------------------------------------------
  // Descriptor ring
  // -------------------------------------------------------------------------
  task ring_setup(int unsigned entries);
    ring_base    = map.alloc(entries * sk_reg::desc_bytes, 64);
    ring_entries = entries;
    ring_tail    = 0;
    write(sk_reg::ring_base_lo, ring_base[31:0]);
    write(sk_reg::ring_base_hi, 32'(ring_base[39:32]));
    write(sk_reg::ring_size, entries);
  endtask

  function bit [39:0] slot_addr(int unsigned index);
    return ring_base + 40'(index * sk_reg::desc_bytes);
  endfunction

  task ring_push_words(int unsigned words[16]);
    foreach (words[i]) mem.write_word(slot_addr(ring_tail) + 40'(4 * i), words[i]);
    ring_tail = (ring_tail + 1) % ring_entries;
    write(sk_reg::ring_tail, ring_tail);
  endtask

  task ring_push(sk_layer layer);
    int unsigned words[16];
    layer.descriptor(words);
    ring_push_words(words);
  endtask

  // Clears HALTED so that the queue takes the next job, dropping the halted
  // job from the write check unless told to keep it
  task restart_halted(sk_layer layer, bit drop = 1);
    if (drop) write_check.remove(layer);
    write(sk_reg::ctrl, sk_reg::ctrl_run | sk_reg::ctrl_restart);
  endtask

  // Polls RING_HEAD until it reads target; 0 when the bound runs out
  task wait_head(int unsigned target, longint unsigned limit, output bit reached);
    longint unsigned begun = sys.cycle;
    int unsigned     head;

    reached = 0;
    while (sys.cycle - begun < limit) begin
      read(sk_reg::ring_head, head);
      if (head == target) begin
        reached = 1;
        return;
      end
      cycles($urandom_range(4, 24));
    end
    sk_report::fail(
        $sformatf(
        "job did not end within %0d cycles (head %0d, waiting for %0d)", limit, head, target));
  endtask

  task wait_irq(longint unsigned limit, output bit raised);
    longint unsigned begun = sys.cycle;
    raised = 0;
    while (sys.cycle - begun < limit) begin
      if (sys.irq) begin
        raised = 1;
        return;
      end
      cycles(1);
    end
  endtask
endclass
