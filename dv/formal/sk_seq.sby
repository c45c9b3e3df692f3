# ---------------------------------------------------------------------------
# sk_seq.sby : sequencer proofs, write order, retry bound and stop time
# ---------------------------------------------------------------------------
[tasks]
order cut_walk cut_fill
fields cut_walk cut_fill
walk cut_issue cut_pass
once cut_walk cut_fill walk_given
retry cut_walk cut_fill
stop cut_walk cut_fill

[options]
mode prove
timeout 2400

[engines]
abc pdr

[script]
~walk_given: read_slang -D FORMAL +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
walk_given: read_slang -D FORMAL -D SK_FORMAL_WALK_GIVEN +incdir+rtl --top sk_seq_formal rtl/sk_seq.v rtl/sk_seq_cfg.v rtl/sk_seq_fill.v rtl/sk_seq_issue.v rtl/sk_seq_log.v rtl/sk_seq_pass.v rtl/sk_seq_walk.v rtl/sk_seq_zwalk.v rtl/chk/sk_seq_order_chk.sv sk_seq_formal.sv
prep -top sk_seq_formal

# The pass walk, the fill commands, the accumulate issue and the pass
# records are free where a property does not depend on them. The write-once
# proof takes the walk's own properties as given, and the walk task proves
# them.
flatten
cut_walk: cutpoint w:u_seq.push_valid w:u_seq.push_ty0 w:u_seq.push_tx0 w:u_seq.push_ntiles w:u_seq.push_ly w:u_seq.push_lx w:u_seq.push_kb0 w:u_seq.push_nkb w:u_seq.push_act_seq w:u_seq.push_wt_seq w:u_seq.push_wt_last w:u_seq.push_act_last w:u_seq.walk_done
cut_fill: cutpoint w:u_seq.act_done_seq w:u_seq.wt_done_seq w:u_seq.regions_done w:u_seq.af_valid w:u_seq.wf_valid
cut_issue: cutpoint w:u_seq.issue_busy w:u_seq.v_rel_seq w:u_seq.wx_pass w:u_seq.cl_pass w:u_seq.cl_in_valid w:u_seq.cl_in_last w:u_seq.cl_in_slot
cut_pass: cutpoint w:u_seq.push_ready w:u_seq.walk_ptr w:u_seq.commit_ptr w:u_seq.retire_ptr w:u_seq.vf_busy w:u_seq.dr_busy w:u_seq.log_pending w:u_seq.quiet w:u_seq.regions_done w:u_seq.act_rel_seq w:u_seq.wt_rel_seq

# Out-of-range part selects read as x; they are free values in the proof
techmap t:$shiftx
setundef -anyseq
opt_clean

order:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_committed %d */u_seq.u_order_chk.p_wait_bound %d
fields: chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_wo_order %d
walk:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_push_once %d */u_seq.u_order_chk.p_push_aligned %d
once:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_tile_once %d
retry:  chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_retry_bound %d */u_seq.u_order_chk.p_last_fail_stops %d
stop:   chformal -assert -remove */u_seq.u_order_chk.p_* */u_seq.u_order_chk.p_stop_time %d

[files]
rtl
dv/formal/sk_seq_formal.sv
