// ---------------------------------------------------------------------------
// sk_sys_if.sv : clock, reset, interrupt and cycle count
// ---------------------------------------------------------------------------
interface sk_sys_if;
  logic            clk;
  logic            rst_n;
  logic            irq;
  longint unsigned cycle;
endinterface
