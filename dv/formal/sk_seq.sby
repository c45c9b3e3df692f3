# ---------------------------------------------------------------------------
# sk_seq.sby : sequencer proofs, write order, retry bound and stop time
# ---------------------------------------------------------------------------
[tasks]
order
once
retry
stop

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv dv/formal/sk_seq_formal.sv
prep -flatten -top sk_seq_formal
order: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_committed %d */u_seq.u_order_chk.p_wait_bound %d
once:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_tile_once %d
retry: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_retry_bound %d */u_seq.u_order_chk.p_last_fail_stops %d
stop:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_stop_time %d

[files]
rtl
dv
