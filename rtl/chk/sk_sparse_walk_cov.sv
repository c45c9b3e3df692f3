// ---------------------------------------------------------------------------
// sk_sparse_walk_cov.sv : block walker cover points of the test plan
// ---------------------------------------------------------------------------
module sk_sparse_walk_cov (
    clk,
    rst,
    start,
    len,
    svb_rd_en,
    svb_rd_guest,
    waddr_fail,
    vaddr_fail
);
  `include "sk_defs.vh"

  input logic clk;
  input logic rst;
  input logic start;
  input logic [SK_BLKCNT_W-1:0] len;
  input logic svb_rd_en;
  input logic svb_rd_guest;
  input logic waddr_fail;
  input logic vaddr_fail;

  c_empty_list :
  cover property (@(posedge clk) disable iff (rst) start && len == '0);

  c_guest_block :
  cover property (@(posedge clk) disable iff (rst) svb_rd_en && svb_rd_guest);

  c_walk_addr_fail :
  cover property (@(posedge clk) disable iff (rst) waddr_fail || vaddr_fail);

endmodule

bind sk_sparse_walk sk_sparse_walk_cov u_walk_cov (.*);
