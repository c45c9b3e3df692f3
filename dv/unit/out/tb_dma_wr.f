+incdir+rtl
rtl/sk_dma_mul.v
rtl/sk_dma_wr.v
dv/unit/out/tb_dma_wr.sv
