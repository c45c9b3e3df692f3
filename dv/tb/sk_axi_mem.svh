// ---------------------------------------------------------------------------
// sk_axi_mem.svh : AXI4 memory model with backpressure and fault hooks
// ---------------------------------------------------------------------------
typedef struct {
  bit [39:0]       addr;
  int unsigned     len;
  longint unsigned due;
  longint unsigned cycle;
  longint unsigned offered;
  longint unsigned index;
  bit [1:0]        resp;
  bit              drop;
} sk_axi_burst_t;

// One AR, AW or W handshake. A W beat carries the offer cycle of its
// burst's address.
typedef enum int unsigned {
  SK_AXI_AR,
  SK_AXI_AW,
  SK_AXI_W
} sk_axi_channel_t;

typedef struct {
  sk_axi_channel_t channel;
  bit [39:0]       addr;
  longint unsigned offered;
  longint unsigned accepted;
  longint unsigned burst_offered;
  bit              first;
} sk_axi_handshake_t;

class sk_axi_mem;
  virtual sk_axi_if            vif;
  sk_write_check               write_check;

  // latency and backpressure
  int unsigned                 read_latency                   = 20;
  int unsigned                 write_latency                  = 20;
  int unsigned                 arready_pct                    = 100;
  int unsigned                 rvalid_pct                     = 100;
  int unsigned                 awready_pct                    = 100;
  int unsigned                 wready_pct                     = 100;
  int unsigned                 bvalid_pct                     = 100;

  // Chance per cycle of presenting a read beat, on top of rvalid_pct
  real                         rvalid_rate                    = 1.0;

  // fault hooks
  bit                          error_on;
  bit                          error_reads;
  bit                          error_writes;
  bit                  [ 39:0] error_lo;
  bit                  [ 39:0] error_hi;
  bit                  [  1:0] error_resp;
  longint                      drop_read                      = -1;
  bit                          hold_awready_low;
  bit                          hold_wready_low;

  // Responses of write bursts from this AW count on are held, -1 for none;
  // no channel moves before cycle silent_until
  longint                      hold_b_from                    = -1;
  longint unsigned             silent_until;

  // traffic log
  sk_axi_burst_t               ar_log           [$];
  sk_axi_burst_t               aw_log           [$];
  longint unsigned             cycle;
  longint unsigned             ar_count;
  longint unsigned             aw_count;
  longint unsigned             w_beats;
  longint unsigned             r_beats;
  longint unsigned             b_count;

  // AR, AW and W handshakes with their cycles, while log_handshakes is set
  bit                          log_handshakes;
  sk_axi_handshake_t           handshakes       [$];

  local bit            [255:0] lines[bit             [34:0]];
  local sk_axi_burst_t         read_q           [$];
  local sk_axi_burst_t         write_q          [$];
  local sk_axi_burst_t         resp_q           [$];
  local int unsigned           r_beat;
  local int unsigned           w_beat;
  local longint unsigned       offer_since      [3];
  local bit                    offer_open       [3];

  function new(virtual sk_axi_if bus);
    vif = bus;
  endfunction

  // -------------------------------------------------------------------------
  // Configuration
  // -------------------------------------------------------------------------
  function void set_backpressure(int unsigned low_pct, int unsigned high_pct);
    arready_pct = $urandom_range(low_pct, high_pct);
    rvalid_pct  = $urandom_range(low_pct, high_pct);
    awready_pct = $urandom_range(low_pct, high_pct);
    wready_pct  = $urandom_range(low_pct, high_pct);
    bvalid_pct  = $urandom_range(low_pct, high_pct);
  endfunction

  function void set_error_range(bit [39:0] lo, bit [39:0] hi, bit [1:0] resp, bit reads,
                                bit writes);
    error_on     = 1;
    error_lo     = lo;
    error_hi     = hi;
    error_resp   = resp;
    error_reads  = reads;
    error_writes = writes;
  endfunction

  function void clear_faults();
    error_on         = 0;
    drop_read        = -1;
    hold_awready_low = 0;
    hold_wready_low  = 0;
    hold_b_from      = -1;
    silent_until     = 0;
  endfunction

  function void clear_log();
    ar_log.delete();
    aw_log.delete();
    handshakes.delete();
  endfunction

  // No handshake, read beat or write response for the next length cycles
  function void silence(longint unsigned length);
    silent_until = cycle + length;
  endfunction

  function bit silent();
    return cycle < silent_until;
  endfunction

  function string describe();
    return $sformatf(
        "read latency %0d, write latency %0d, ready/valid %%: AR %0d R %0d AW %0d W %0d B %0d",
        read_latency,
        write_latency,
        arready_pct,
        rvalid_pct,
        awready_pct,
        wready_pct,
        bvalid_pct
    );
  endfunction

  // -------------------------------------------------------------------------
  // Backdoor access
  // -------------------------------------------------------------------------
  // Lines never written read as a fixed hash of their address, so that
  // neighbouring bytes fetched with a tensor are never silently zero.
  static function bit [255:0] blank_line(bit [34:0] index);
    bit [255:0] line;
    bit [ 31:0] x = index[31:0] * 32'h9e37_79b1 ^ {29'h0, index[34:32]} ^ 32'h2545_f491;
    for (int i = 0; i < 8; i++) begin
      x ^= x << 13;
      x ^= x >> 17;
      x ^= x << 5;
      line[i*32+:32] = x;
    end
    return line;
  endfunction

  function bit [255:0] read_line(bit [34:0] index);
    if (lines.exists(index)) return lines[index];
    return blank_line(index);
  endfunction

  function void write_line(bit [34:0] index, bit [255:0] data, bit [31:0] strb);
    bit [255:0] line = read_line(index);
    for (int b = 0; b < 32; b++) begin
      if (strb[b]) line[b*8+:8] = data[b*8+:8];
    end
    lines[index] = line;
  endfunction

  function byte unsigned read_byte(bit [39:0] addr);
    bit [255:0] line = read_line(addr[39:5]);
    return line[addr[4:0]*8+:8];
  endfunction

  function void write_byte(bit [39:0] addr, byte unsigned value);
    bit [255:0] line = read_line(addr[39:5]);
    line[addr[4:0]*8+:8] = value;
    lines[addr[39:5]] = line;
  endfunction

  function void write_word(bit [39:0] addr, int unsigned value);
    for (int b = 0; b < 4; b++) write_byte(addr + 40'(b), 8'(value >> (8 * b)));
  endfunction

  function void write_bytes(bit [39:0] addr, const ref byte unsigned data[]);
    foreach (data[i]) write_byte(addr + 40'(i), data[i]);
  endfunction

  // -------------------------------------------------------------------------
  // Bus side
  // -------------------------------------------------------------------------
  local function bit chance(int unsigned pct);
    return pct >= 100 || $urandom_range(0, 99) < pct;
  endfunction

  local function bit chance_rate(real rate);
    return rate >= 1.0 || real'($urandom_range(0, 999_999)) < rate * 1_000_000.0;
  endfunction

  local function bit [1:0] response(bit [39:0] addr, int unsigned len, bit is_write);
    bit [40:0] last = {1'b0, addr} + 41'((longint'(len) + 1) * 32);
    if (!error_on || (is_write ? !error_writes : !error_reads)) return 2'b00;
    if ({1'b0, addr} < {1'b0, error_hi} && last > {1'b0, error_lo}) return error_resp;
    return 2'b00;
  endfunction

  local function void drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rlast   <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.rid     <= 1'b0;
    vif.bid     <= 1'b0;
    vif.rresp   <= 2'b00;
    vif.bresp   <= 2'b00;
    vif.rdata   <= '0;
  endfunction

  // Pending transactions die with the reset, memory contents stay
  local function void flush();
    read_q.delete();
    write_q.delete();
    resp_q.delete();
    r_beat = 0;
    w_beat = 0;
    offer_open = '{0, 0, 0};
  endfunction

  // Offer and handshake log of one address or data channel
  local function void note_offer(sk_axi_channel_t channel, bit valid, bit ready, bit [39:0] addr,
                                 longint unsigned burst_offered, bit first);
    sk_axi_handshake_t entry;

    if (!valid) return;
    if (!offer_open[channel]) begin
      offer_open[channel]  = 1;
      offer_since[channel] = cycle;
    end
    if (!ready) return;
    offer_open[channel] = 0;
    if (!log_handshakes) return;
    entry.channel       = channel;
    entry.addr          = addr;
    entry.offered       = offer_since[channel];
    entry.accepted      = cycle;
    entry.burst_offered = (channel == SK_AXI_W) ? burst_offered : offer_since[channel];
    entry.first         = first;
    handshakes.push_back(entry);
  endfunction

  local function void accept_w();
    bit [39:0] addr;

    if (write_q.size() == 0) begin
      sk_report::fail("memory: W beat with no write address before it");
      return;
    end

    addr = write_q[0].addr + 40'(w_beat * 32);
    w_beats++;
    if (write_q[0].resp == 2'b00) begin
      write_line(addr[39:5], vif.wdata, vif.wstrb);
      if (write_check != null) write_check.beat({addr[39:5], 5'd0}, vif.wstrb);
    end
    if (vif.wlast != (w_beat == write_q[0].len))
      sk_report::fail(
          $sformatf(
          "memory: WLAST %0d on beat %0d of a %0d-beat burst", vif.wlast, w_beat, write_q[0].len + 1
          ));

    if (w_beat == write_q[0].len) begin
      sk_axi_burst_t done = write_q.pop_front();
      done.due = cycle + 64'(write_latency);
      resp_q.push_back(done);
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endfunction

  local function void sample ();
    sk_axi_burst_t burst;

    // offers and handshakes, before the queues move
    note_offer(SK_AXI_AR, vif.arvalid, vif.arready, vif.araddr, 0, 1);
    note_offer(SK_AXI_AW, vif.awvalid, vif.awready, vif.awaddr, 0, 1);
    if (write_q.size() != 0)
      note_offer(SK_AXI_W, vif.wvalid, vif.wready, write_q[0].addr + 40'(w_beat * 32),
                 write_q[0].offered, w_beat == 0);
    else if (vif.awvalid && vif.awready)
      note_offer(SK_AXI_W, vif.wvalid, vif.wready, vif.awaddr, offer_since[SK_AXI_AW], 1);
    else note_offer(SK_AXI_W, vif.wvalid, vif.wready, 0, cycle, 1);

    if (vif.awvalid && vif.awready) begin
      burst.addr    = vif.awaddr;
      burst.len     = 32'(vif.awlen);
      burst.cycle   = cycle;
      burst.offered = offer_since[SK_AXI_AW];
      burst.index   = aw_count;
      burst.resp  = response(vif.awaddr, 32'(vif.awlen), 1);
      burst.drop  = 0;
      write_q.push_back(burst);
      aw_log.push_back(burst);
      aw_count++;
    end

    if (vif.wvalid && vif.wready) accept_w();

    if (vif.bvalid && vif.bready) begin
      void'(resp_q.pop_front());
      b_count++;
    end

    if (vif.arvalid && vif.arready) begin
      burst.addr  = vif.araddr;
      burst.len   = 32'(vif.arlen);
      burst.cycle = cycle;
      burst.due     = cycle + 64'(read_latency);
      burst.offered = offer_since[SK_AXI_AR];
      burst.resp  = response(vif.araddr, 32'(vif.arlen), 0);
      burst.drop  = drop_read >= 0 && ar_count == longint'(drop_read);
      read_q.push_back(burst);
      ar_log.push_back(burst);
      ar_count++;
    end

    if (vif.rvalid && vif.rready) begin
      r_beats++;
      if (r_beat == read_q[0].len) begin
        void'(read_q.pop_front());
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
  endfunction

  local function void drive();
    bit quiet = silent();
    bit held;

    vif.arready <= !quiet && chance(arready_pct);
    vif.awready <= !quiet && !hold_awready_low && chance(awready_pct);
    vif.wready  <= !quiet && !hold_wready_low && chance(wready_pct);

    // A dropped burst is never answered and blocks every later read, as IDs
    // are all 0.
    if (!(vif.rvalid && !vif.rready)) begin
      if (!quiet && read_q.size() != 0 && read_q[0].due <= cycle && !read_q[0].drop
          && chance(rvalid_pct) && chance_rate(rvalid_rate)) begin
        bit [39:0] addr = read_q[0].addr + 40'(r_beat * 32);
        vif.rvalid <= 1'b1;
        vif.rdata  <= read_line(addr[39:5]);
        vif.rresp  <= read_q[0].resp;
        vif.rlast  <= r_beat == read_q[0].len;
      end else begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
      end
    end

    if (!(vif.bvalid && !vif.bready)) begin
      held = resp_q.size() != 0 && hold_b_from >= 0 && resp_q[0].index >= longint'(hold_b_from);
      if (!quiet && !held && resp_q.size() != 0 && resp_q[0].due <= cycle && chance(bvalid_pct))
      begin
        vif.bvalid <= 1'b1;
        vif.bresp  <= resp_q[0].resp;
      end else begin
        vif.bvalid <= 1'b0;
      end
    end
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk or negedge vif.rst_n);
      if (!vif.rst_n) begin
        flush();
        drive_idle();
      end else begin
        cycle++;
        sample ();
        drive();
      end
    end
  endtask

  function int unsigned outstanding_reads();
    return read_q.size();
  endfunction

  function int unsigned outstanding_writes();
    return write_q.size() + resp_q.size();
  endfunction

  // Answers the manager is still owed for addresses offered up to cycle
  // last, with an address or data VALID offered and not yet accepted
  function int unsigned owed(longint unsigned last = 64'hffff_ffff_ffff_ffff);
    int unsigned count = 0;
    foreach (read_q[i]) if (read_q[i].offered <= last) count++;
    foreach (write_q[i]) if (write_q[i].offered <= last) count++;
    foreach (resp_q[i]) if (resp_q[i].offered <= last) count++;
    if (vif.arvalid === 1'b1 && offered_by(SK_AXI_AR, last)) count++;
    if (vif.awvalid === 1'b1 && offered_by(SK_AXI_AW, last)) count++;
    if (vif.wvalid === 1'b1 && write_q.size() == 0 && offered_by(SK_AXI_W, last)) count++;
    return count;
  endfunction

  local function bit offered_by(sk_axi_channel_t channel, longint unsigned last);
    return (offer_open[channel] ? offer_since[channel] : cycle) <= last;
  endfunction
endclass
