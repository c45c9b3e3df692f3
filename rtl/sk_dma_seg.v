// ---------------------------------------------------------------------------
// sk_dma_seg.v : splits a beat run into AXI read bursts
// ---------------------------------------------------------------------------
module sk_dma_seg (
    clk,
    rst,
    flush,
    load,
    load_addr,
    load_beats,
    free,
    req_valid,
    req_ready,
    req_addr,
    req_len
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, most not used here
  `include "sk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEATS_W = 16;

  input wire clk;
  input wire rst;
  input wire flush;
  input wire load;
  input wire [SK_ADDR_W-1:0] load_addr;
  input wire [BEATS_W-1:0] load_beats;
  output wire free;
  output wire req_valid;
  input wire req_ready;
  output wire [SK_ADDR_W-1:0] req_addr;
  output wire [3:0] req_len;

  reg active_reg;
  reg [SK_ADDR_W-1:0] addr_reg;
  reg [BEATS_W-1:0] left_reg;

  // Burst length: at most 16 beats, the beats left, and the room to 4 KB
  wire [7:0] page_room = 8'd128 - {1'b0, addr_reg[11:5]};
  wire [  BEATS_W-1:0] page_cap = (page_room < 8'd16) ? {{(BEATS_W - 8) {1'b0}}, page_room} :
      SK_MAX_BURST[BEATS_W-1:0];
  wire [BEATS_W-1:0] burst = (left_reg < page_cap) ? left_reg : page_cap;
  wire granted = active_reg && req_ready;
  wire last_burst = left_reg == burst;

  always @(posedge clk) begin
    if (rst || flush) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= load_beats != {BEATS_W{1'b0}};
    end else if (granted && last_burst) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      addr_reg <= load_addr;
      left_reg <= load_beats;
    end else if (granted) begin
      addr_reg <= addr_reg + {{(SK_ADDR_W - BEATS_W - 5) {1'b0}}, burst, 5'd0};
      left_reg <= left_reg - burst;
    end
  end

  assign free      = !active_reg || (req_ready && last_burst);
  assign req_valid = active_reg;
  assign req_addr  = addr_reg;
  assign req_len   = burst[3:0] - 4'd1;

endmodule
