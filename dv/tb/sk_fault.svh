// ---------------------------------------------------------------------------
// sk_fault.svh : bit-flip deposits into RAM words and registers
// ---------------------------------------------------------------------------
typedef enum int {
  SK_SITE_ACT,
  SK_SITE_V,
  SK_SITE_WT,
  SK_SITE_ACC,
  SK_SITE_STG,
  SK_SITE_PAR,
  SK_SITE_PE_PSUM,
  SK_SITE_PE_V,
  SK_SITE_PE_W_ACTIVE,
  SK_SITE_PE_W_SHADOW
} sk_site_kind_e;

// One deposit: a RAM word (unit is the bank or array, half -1 until a
// trigger names it) or a PE register (unit is the array)
class sk_fault_site;
  string         name;
  sk_site_kind_e kind;
  int            unit;
  int            half;
  int            addr;
  int            row;
  int            col;
  int            bits    [$];

  function bit is_ram();
    return kind <= SK_SITE_PAR;
  endfunction

  function string describe();
    string text = is_ram() ? $sformatf(
        "%s half %0d word 0x%0h", name, half, addr) : $sformatf(
        "%s row %0d col %0d", name, row, col);
    text = {text, " bits"};
    foreach (bits[i]) text = {text, $sformatf(" %0d", bits[i])};
    return text;
  endfunction
endclass

// ---------------------------------------------------------------------------
// Hierarchical paths
// ---------------------------------------------------------------------------
// A generate index must be a constant, so every RAM half and every PE gets
// its own case item. The PE items expand one array per line to stay under
// the preprocessor's token limit for a line.
`define SK_FAULT_SPAD sk_tb_top.u_dut.u_spad
`define SK_FAULT_PE(p, i, j) sk_tb_top.u_dut.u_cluster.g_array[p].u_array.g_row[i].g_col[j].u_pe

// the accumulator banks are the two-port ones
`define SK_FAULT_PORTS(g) `SK_FAULT_PORTS_``g
`define SK_FAULT_PORTS_g_act g_one_port
`define SK_FAULT_PORTS_g_vb g_one_port
`define SK_FAULT_PORTS_g_acc g_two_port

`define SK_FAULT_EACH_BANK(M, g) \
  `M(g, 0) `M(g, 1) `M(g, 2) `M(g, 3) `M(g, 4) `M(g, 5) `M(g, 6) `M(g, 7) \
  `M(g, 8) `M(g, 9) `M(g, 10) `M(g, 11) `M(g, 12) `M(g, 13) `M(g, 14) `M(g, 15)

// Registers are reachable in three PEs of every array: the first PE of row 0,
// one in the middle and the last PE of the checksum column. Every register
// that takes a deposit gets its own scheduling code in this simulator, which
// costs about a second of build time per 16 registers, so the list is kept
// short.
`define SK_FAULT_PE_ARRAY(M, p) `M(p, 0, 0) `M(p, 3, 4) `M(p, 7, 8)

`define SK_FAULT_BANK_RAM(g, b, h) `SK_FAULT_SPAD.g[b].u_bank.`SK_FAULT_PORTS(g).g_half[h].u_ram
`define SK_FAULT_ONE_RAM(inst, h) `SK_FAULT_SPAD.inst.g_one_port.g_half[h].u_ram

// case items on one RAM half
`define SK_FAULT_RAM_FLIP(key, ram) key: ram.mem[addr][index] = ~ram.mem[addr][index];

`define SK_FAULT_RAM_1RW(key, ram) \
  key: begin \
    rd = ram.en && !ram.we; \
    wr = ram.en && ram.we; \
    raddr = int'(ram.addr); \
    waddr = raddr; \
  end

`define SK_FAULT_RAM_1R1W(key, ram) \
  key: begin \
    rd = ram.ren; \
    wr = ram.wen; \
    raddr = int'(ram.raddr); \
    waddr = int'(ram.waddr); \
  end

// both halves of bank b, key = 2 x bank + half
`define SK_FAULT_BANK_FLIP(g, b) \
  `SK_FAULT_RAM_FLIP((2 * b), `SK_FAULT_BANK_RAM(g, b, 0)) \
  `SK_FAULT_RAM_FLIP((2 * b + 1), `SK_FAULT_BANK_RAM(g, b, 1))

`define SK_FAULT_BANK_1RW(g, b) \
  `SK_FAULT_RAM_1RW((2 * b), `SK_FAULT_BANK_RAM(g, b, 0)) \
  `SK_FAULT_RAM_1RW((2 * b + 1), `SK_FAULT_BANK_RAM(g, b, 1))

`define SK_FAULT_BANK_1R1W(g, b) \
  `SK_FAULT_RAM_1R1W((2 * b), `SK_FAULT_BANK_RAM(g, b, 0)) \
  `SK_FAULT_RAM_1R1W((2 * b + 1), `SK_FAULT_BANK_RAM(g, b, 1))

// PE registers, key = 72 x array + 9 x row + column
`define SK_FAULT_PE_REG(r, p, i, j) `SK_FAULT_PE(p, i, j).r <= `SK_FAULT_PE(p, i, j).r ^ (1 << index);

`define SK_FAULT_PE_FLIP(p, i, j) \
  (p * 72 + i * 9 + j): \
  case (kind) \
    SK_SITE_PE_PSUM:     `SK_FAULT_PE_REG(psum_reg, p, i, j) \
    SK_SITE_PE_V:        `SK_FAULT_PE_REG(v_reg, p, i, j) \
    SK_SITE_PE_W_ACTIVE: `SK_FAULT_PE_REG(w_active_reg, p, i, j) \
    SK_SITE_PE_W_SHADOW: `SK_FAULT_PE_REG(w_shadow_reg, p, i, j) \
    default: ; \
  endcase

`define SK_FAULT_PE_VALID(p, i, j) (p * 72 + i * 9 + j): valid = `SK_FAULT_PE(p, i, j).v_valid_reg;

// ---------------------------------------------------------------------------
// Injector
// ---------------------------------------------------------------------------
class sk_fault;
  virtual sk_sys_if sys;

  // Watch loops run while armed; clearing it ends them at the next edge
  bit               armed;
  longint unsigned  flip_cycle;

  function new(virtual sk_sys_if system);
    sys = system;
  endfunction

  // -------------------------------------------------------------------------
  // Site list
  // -------------------------------------------------------------------------
  static function sk_fault_site ram_word(sk_site_kind_e kind, int unit, int half, int addr,
                                         int bits[$]);
    string        names[6] = '{"act", "v", "wt", "acc", "stg", "par"};
    sk_fault_site site = new();
    site.kind = kind;
    site.unit = unit;
    site.half = half;
    site.addr = addr;
    site.bits = bits;
    site.name = (kind == SK_SITE_WT || kind == SK_SITE_STG || kind == SK_SITE_PAR)
              ? names[int'(kind)] : $sformatf("%s[%0d]", names[int'(kind)], unit);
    return site;
  endfunction

  static function bit pe_reachable(int row, int col);
    return (row == 0 && col == 0) || (row == 3 && col == 4) || (row == 7 && col == 8);
  endfunction

  // null for a PE outside the reachable list
  static function sk_fault_site pe_reg(sk_site_kind_e kind, int array, int row, int col,
                                       int bits[$]);
    string        names[4] = '{"psum_reg", "v_reg", "w_active_reg", "w_shadow_reg"};
    sk_fault_site site;
    if (!pe_reachable(row, col)) return null;
    site      = new();
    site.kind = kind;
    site.unit = array;
    site.half = -1;
    site.row  = row;
    site.col  = col;
    site.bits = bits;
    site.name = $sformatf("pe[%0d] %s", array, names[int'(kind)-int'(SK_SITE_PE_PSUM)]);
    return site;
  endfunction

  // -------------------------------------------------------------------------
  // Deposits
  // -------------------------------------------------------------------------
  local function void flip_ram_bit(sk_site_kind_e kind, int unit, int half, int addr, int index);
    case (kind)
      SK_SITE_ACT:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_FLIP, g_act)
        default: ;
      endcase
      SK_SITE_V:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_FLIP, g_vb)
        default: ;
      endcase
      SK_SITE_ACC:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_FLIP, g_acc)
        default: ;
      endcase
      SK_SITE_WT:
      case (half)
        `SK_FAULT_RAM_FLIP(0, `SK_FAULT_ONE_RAM(u_wt, 0))
        `SK_FAULT_RAM_FLIP(1, `SK_FAULT_ONE_RAM(u_wt, 1))
        default: ;
      endcase
      SK_SITE_PAR:
      case (half)
        `SK_FAULT_RAM_FLIP(0, `SK_FAULT_ONE_RAM(u_par, 0))
        `SK_FAULT_RAM_FLIP(1, `SK_FAULT_ONE_RAM(u_par, 1))
        default: ;
      endcase
      SK_SITE_STG:
      case (half)
        `SK_FAULT_RAM_FLIP(0, `SK_FAULT_ONE_RAM(u_stg, 0))
        `SK_FAULT_RAM_FLIP(1, `SK_FAULT_ONE_RAM(u_stg, 1))
        default: ;
      endcase
      default: ;
    endcase
  endfunction

  // Registers take a nonblocking deposit, because this simulator refuses a
  // blocking one on a register that its module assigns on every edge
  local task flip_pe_bit(sk_site_kind_e kind, int array, int row, int col, int index);
    case (72 * array + 9 * row + col)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 0)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 1)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 2)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 3)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 4)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 5)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 6)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 7)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 8)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 9)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 10)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 11)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 12)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 13)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 14)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_FLIP, 15)
      default: ;
    endcase
  endtask

  // Flips every bit of the site at once; call between clock edges
  task flip(sk_fault_site site);
    foreach (site.bits[i]) begin
      if (site.is_ram())
        flip_ram_bit(site.kind, site.unit, site.half, site.addr, site.bits[i]);
      else flip_pe_bit(site.kind, site.unit, site.row, site.col, site.bits[i]);
    end
    flip_cycle = sys.cycle;
    sk_report::note($sformatf("fault: flipped %s at cycle %0d", site.describe(), flip_cycle));
  endtask

  task deposit(sk_fault_site site);
    @(negedge sys.clk);
    flip(site);
  endtask

  // -------------------------------------------------------------------------
  // Observation
  // -------------------------------------------------------------------------
  // Request presented to one RAM half for the next rising edge
  function void ram_access(sk_site_kind_e kind, int unit, int half, output bit rd,
                           output bit wr, output int raddr, output int waddr);
    rd = 0;
    wr = 0;
    raddr = -1;
    waddr = -1;
    case (kind)
      SK_SITE_ACT:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_1RW, g_act)
        default: ;
      endcase
      SK_SITE_V:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_1RW, g_vb)
        default: ;
      endcase
      SK_SITE_ACC:
      case (2 * unit + half)
        `SK_FAULT_EACH_BANK(SK_FAULT_BANK_1R1W, g_acc)
        default: ;
      endcase
      SK_SITE_WT:
      case (half)
        `SK_FAULT_RAM_1RW(0, `SK_FAULT_ONE_RAM(u_wt, 0))
        `SK_FAULT_RAM_1RW(1, `SK_FAULT_ONE_RAM(u_wt, 1))
        default: ;
      endcase
      SK_SITE_PAR:
      case (half)
        `SK_FAULT_RAM_1RW(0, `SK_FAULT_ONE_RAM(u_par, 0))
        `SK_FAULT_RAM_1RW(1, `SK_FAULT_ONE_RAM(u_par, 1))
        default: ;
      endcase
      SK_SITE_STG:
      case (half)
        `SK_FAULT_RAM_1RW(0, `SK_FAULT_ONE_RAM(u_stg, 0))
        `SK_FAULT_RAM_1RW(1, `SK_FAULT_ONE_RAM(u_stg, 1))
        default: ;
      endcase
      default: ;
    endcase
  endfunction

  function bit pe_valid(int array, int row, int col);
    bit valid = 0;
    case (72 * array + 9 * row + col)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 0)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 1)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 2)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 3)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 4)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 5)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 6)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 7)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 8)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 9)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 10)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 11)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 12)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 13)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 14)
      `SK_FAULT_PE_ARRAY(SK_FAULT_PE_VALID, 15)
      default: ;
    endcase
    return valid;
  endfunction

  // -------------------------------------------------------------------------
  // Triggers
  // -------------------------------------------------------------------------
  // Waits for the count-th write (or read) of the site's word, in its half or
  // in either half when it names none, and flips the word on the falling
  // edge after that access has been performed
  task deposit_after(sk_fault_site site, bit on_write, int unsigned count,
                     longint unsigned limit, output bit done);
    longint unsigned begun = sys.cycle;
    int unsigned     seen = 0;

    done = 0;
    while (armed && sys.cycle - begun < limit) begin
      @(negedge sys.clk);
      for (int half = 0; half < 2; half++) begin
        bit rd;
        bit wr;
        int raddr;
        int waddr;

        if (site.half >= 0 && half != site.half) continue;
        ram_access(site.kind, site.unit, half, rd, wr, raddr, waddr);
        if (on_write ? (wr && waddr == site.addr) : (rd && raddr == site.addr)) begin
          seen++;
          if (seen == count) begin
            site.half = half;
            @(negedge sys.clk);
            flip(site);
            done = 1;
            return;
          end
        end
      end
    end
  endtask

  // 1 when the flipped word is read before it is written again, 2 when it is
  // overwritten first, 0 when neither happens while armed
  task watch_read(sk_fault_site site, longint unsigned limit, output int outcome);
    longint unsigned begun = sys.cycle;

    outcome = 0;
    while (armed && sys.cycle - begun < limit) begin
      bit rd;
      bit wr;
      int raddr;
      int waddr;

      ram_access(site.kind, site.unit, site.half, rd, wr, raddr, waddr);
      if (rd && raddr == site.addr) begin
        outcome = 1;
        return;
      end
      if (wr && waddr == site.addr) begin
        outcome = 2;
        return;
      end
      @(negedge sys.clk);
    end
  endtask

  // Flips a PE register once the PE has carried valid V on run falling edges
  // in a row, so that the register holds a live partial sum or operand
  task deposit_when_busy(sk_fault_site site, int unsigned run, longint unsigned limit,
                         output bit done);
    longint unsigned begun = sys.cycle;
    int unsigned     streak = 0;

    done = 0;
    while (armed && sys.cycle - begun < limit) begin
      @(negedge sys.clk);
      streak = pe_valid(site.unit, site.row, site.col) ? streak + 1 : 0;
      if (streak >= run) begin
        flip(site);
        done = 1;
        return;
      end
    end
  endtask

  // Counts accumulate-stage pass completions (cl_pass_done)
  task wait_passes(int unsigned count, longint unsigned limit, output bit done);
    longint unsigned begun = sys.cycle;
    int unsigned     seen = 0;

    done = count == 0;
    while (!done && armed && sys.cycle - begun < limit) begin
      @(negedge sys.clk);
      if (sk_tb_top.u_dut.cl_pass_done === 1'b1) seen++;
      done = seen >= count;
    end
  endtask
endclass

`undef SK_FAULT_RAM_FLIP
`undef SK_FAULT_RAM_1RW
`undef SK_FAULT_RAM_1R1W
`undef SK_FAULT_BANK_FLIP
`undef SK_FAULT_BANK_1RW
`undef SK_FAULT_BANK_1R1W
`undef SK_FAULT_PE_REG
`undef SK_FAULT_PE_FLIP
`undef SK_FAULT_PE_VALID
