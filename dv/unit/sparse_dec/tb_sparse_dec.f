+incdir+rtl
rtl/sk_fifo.v
rtl/sk_ram_1r1w.v
rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_dma_mul.v
rtl/sk_sparse_dec_tab.v
rtl/sk_sparse_dec_blk.v
rtl/sk_sparse_dec_row.v
rtl/sk_sparse_dec_fix.v
rtl/sk_sparse_dec.v
rtl/chk/sk_fifo_chk.sv
rtl/chk/sk_sparse_dec_chk.sv
dv/unit/sparse_dec/tb_sparse_dec.sv
