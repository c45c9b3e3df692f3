+incdir+rtl
rtl/sk_fifo.v
rtl/sk_dma_mul.v
rtl/sk_sparse_dec_tab.v
rtl/sk_sparse_dec_blk.v
rtl/sk_sparse_dec.v
rtl/chk/sk_fifo_chk.sv
rtl/chk/sk_sparse_dec_chk.sv
dv/unit/sparse_dec/tb_sparse_dec.sv
