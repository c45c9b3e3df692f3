+incdir+rtl
rtl/sk_fifo.v
rtl/sk_dma_mul.v
rtl/sk_dma_seg.v
rtl/sk_dma_rd.v
rtl/sk_dma_act.v
rtl/sk_dma_act_pack.v
rtl/sk_dma_wt.v
rtl/sk_dma_wr.v
rtl/sk_dma_wr_bus.v
rtl/sk_dma.v
rtl/chk/sk_fifo_chk.sv
rtl/chk/sk_dma_chk.sv
dv/unit/out/tb_dma_bus.sv
