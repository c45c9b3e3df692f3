+incdir+rtl
rtl/sk_reset_sync.v
rtl/sk_ram_1rw.v
rtl/sk_ram_1r1w.v
rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_fifo.v
rtl/sk_acc_stage.v
rtl/sk_array.v
rtl/sk_sparse_walk.v
rtl/sk_cluster.v
rtl/sk_dma.v
rtl/sk_dma_act.v
rtl/sk_dma_act_pack.v
rtl/sk_dma_mul.v
rtl/sk_dma_rd.v
rtl/sk_dma_seg.v
rtl/sk_dma_wr.v
rtl/sk_dma_wr_bus.v
rtl/sk_dma_wt.v
rtl/sk_out.v
rtl/sk_out_check.v
rtl/sk_out_xform.v
rtl/sk_pe.v
rtl/sk_regs.v
rtl/sk_regs_axil.v
rtl/sk_regs_check.v
rtl/sk_requant.v
rtl/sk_seq.v
rtl/sk_seq_cfg.v
rtl/sk_seq_chunk.v
rtl/sk_seq_fill.v
rtl/sk_seq_issue.v
rtl/sk_seq_log.v
rtl/sk_seq_pass.v
rtl/sk_seq_retry.v
rtl/sk_seq_walk.v
rtl/sk_seq_zwalk.v
rtl/sk_spad.v
rtl/sk_spad_bank.v
rtl/sk_spad_port.v
rtl/sk_spad_sparse.v
rtl/sk_xform.v
rtl/sk_xform_in.v
rtl/sk_xform_wt.v
rtl/sk_sparse_dec.v
rtl/sk_sparse_dec_blk.v
rtl/sk_sparse_dec_row.v
rtl/sk_sparse_dec_fix.v
rtl/sk_sparse_dec_tab.v
rtl/sk_top.v
