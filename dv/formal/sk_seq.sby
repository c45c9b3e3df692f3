# ---------------------------------------------------------------------------
# sk_seq.sby : sequencer proofs, write order, retry bound and stop time
# ---------------------------------------------------------------------------
[tasks]
pipeline ci cut_walk cut_fill cut_log invariants pipe_induction
once ci cut_walk cut_fill cut_log once_invariants once_induction
third ci cut_walk cut_fill cut_log plain induction
reach_third ci cut_walk cut_fill cut_log cut_quiet cover
walk ci cut_state walk_only bounded bounded_22
walk_end ci cut_state walk_cover cover_22
order cut_walk cut_fill cut_log plain bounded bounded_40
fields cut_walk cut_fill cut_log plain bounded bounded_48
retry cut_walk cut_fill cut_log cut_quiet bounded bounded_32
stop cut_walk cut_fill plain reach
walk_pdr cut_state walk_only reach

[options]
~bounded: mode prove
bounded: mode bmc
cover: mode cover
cover_22: mode cover
bounded_22: depth 22
bounded_32: depth 32
bounded_40: depth 40
bounded_48: depth 48
cover: depth 32
cover_22: depth 22
induction: depth 8
pipe_induction: depth 4
once_induction: depth 2
ci: timeout 600
~ci: timeout 2400

[engines]
reach: abc pdr
induction: smtbmc yices
pipe_induction: smtbmc bitwuzla
once_induction: smtbmc bitwuzla
bounded: abc bmc3
cover: smtbmc yices
cover_22: smtbmc yices

[script]
plain: read_slang -D FORMAL +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
walk_only: read_slang -D FORMAL -D WALK_ONLY +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
once_invariants: read_slang -D FORMAL -D INDUCTION -D INVARIANTS_GIVEN -D ONCE_INDUCTION -D SK_FORMAL_WALK_GIVEN +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
invariants: read_slang -D FORMAL -D INDUCTION +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
walk_cover: read_slang -D FORMAL -D WALK_ONLY -D WALK_COVER +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
cut_quiet: read_slang -D FORMAL -D QUIET_CUT +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_chunk.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_retry.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
prep -top sk_seq_formal

# The pass walk, the fill commands and the log queue are free where a
# property does not depend on them. The walk tasks keep the walk and cut
# the next job state free instead.
flatten
cut_walk: cutpoint w:u_seq.push_valid w:u_seq.push_ty0 w:u_seq.push_tx0 w:u_seq.push_ntiles w:u_seq.push_ly w:u_seq.push_lx w:u_seq.push_kb0 w:u_seq.push_nkb w:u_seq.push_act_seq w:u_seq.push_wt_seq w:u_seq.push_wt_last w:u_seq.push_act_last w:u_seq.walk_done
cut_fill: cutpoint w:u_seq.act_done_seq w:u_seq.wt_done_seq w:u_seq.regions_done w:u_seq.af_valid w:u_seq.wf_valid
cut_log: cutpoint w:u_seq.log_pending
cut_quiet: cutpoint w:u_seq.quiet
cut_state: cutpoint w:u_seq.state_next

# Out-of-range part selects read as x; they are free values in the proof
techmap t:$shiftx
setundef -anyseq
opt_clean

order:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_committed %d */u_seq.u_order_chk.p_wait_bound %d */u_seq.u_order_chk.p_commit_clean %d
fields: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_order %d
once:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_tile_once %d
retry:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_retry_bound %d
retry:  chformal -cover -remove
reach_third: chformal -assert -remove
walk_pdr: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_push_once %d */u_seq.u_order_chk.p_push_aligned %d
walk:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_push_once %d */u_seq.u_order_chk.p_push_aligned %d
walk_end: chformal -assert -remove
third:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_third_stops %d
pipeline: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_committed %d */u_seq.u_order_chk.p_wait_bound %d */u_seq.u_order_chk.p_commit_clean %d */u_seq.u_order_chk.p_wo_order %d */u_seq.u_order_chk.p_no_rerun %d */u_seq.u_order_chk.p_retry_bound %d
stop:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_stop_time %d

[files]
rtl
dv/formal/sk_seq_formal.sv
