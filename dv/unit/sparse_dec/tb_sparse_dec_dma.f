+incdir+rtl
rtl/sk_fifo.v
rtl/sk_ram_1r1w.v
rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_dma_mul.v
rtl/sk_dma_seg.v
rtl/sk_dma_rd.v
rtl/sk_dma_act.v
rtl/sk_dma_act_pack.v
rtl/sk_dma_wt.v
rtl/sk_dma_wr.v
rtl/sk_dma_wr_bus.v
rtl/sk_dma.v
rtl/sk_sparse_dec_tab.v
rtl/sk_sparse_dec_blk.v
rtl/sk_sparse_dec_row.v
rtl/sk_sparse_dec_fix.v
rtl/sk_sparse_dec.v
rtl/chk/sk_fifo_chk.sv
rtl/chk/sk_dma_chk.sv
rtl/chk/sk_sparse_dec_chk.sv
dv/unit/sparse_dec/tb_sparse_dec.sv
