# ---------------------------------------------------------------------------
# m39.eqy : decoder state default, sparse weight decoder
# ---------------------------------------------------------------------------
# The FIFOs, the multiplier and the decoder's submodules are the same modules
# on both sides and stay black boxes, so the partitions cover the decoder's
# own logic.
[gold]
read_slang +incdir+gold/rtl gold/rtl/sk_fifo.v gold/rtl/sk_dma_mul.v gold/rtl/sk_ram_1rw.v gold/rtl/sk_ram_1r1w.v gold/rtl/sk_secded_enc.v gold/rtl/sk_secded_dec.v gold/rtl/sk_secded_word.v gold/rtl/sk_sparse_dec_row.v gold/rtl/sk_sparse_dec_tab.v gold/rtl/sk_sparse_dec_blk.v gold/rtl/sk_sparse_dec_fix.v gold/rtl/sk_sparse_dec.v --top sk_sparse_dec --blackboxed-module sk_fifo --blackboxed-module sk_dma_mul --blackboxed-module sk_sparse_dec_row --blackboxed-module sk_sparse_dec_tab --blackboxed-module sk_sparse_dec_blk --blackboxed-module sk_sparse_dec_fix
prep -top sk_sparse_dec

[gate]
read_slang +incdir+gate/rtl gate/rtl/sk_fifo.v gate/rtl/sk_dma_mul.v gate/rtl/sk_ram_1rw.v gate/rtl/sk_ram_1r1w.v gate/rtl/sk_secded_enc.v gate/rtl/sk_secded_dec.v gate/rtl/sk_secded_word.v gate/rtl/sk_sparse_dec_row.v gate/rtl/sk_sparse_dec_tab.v gate/rtl/sk_sparse_dec_blk.v gate/rtl/sk_sparse_dec_fix.v gate/rtl/sk_sparse_dec.v --top sk_sparse_dec --blackboxed-module sk_fifo --blackboxed-module sk_dma_mul --blackboxed-module sk_sparse_dec_row --blackboxed-module sk_sparse_dec_tab --blackboxed-module sk_sparse_dec_blk --blackboxed-module sk_sparse_dec_fix
prep -top sk_sparse_dec

[strategy sat]
use sat
depth 5
