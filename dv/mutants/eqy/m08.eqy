# ---------------------------------------------------------------------------
# m08.eqy : pass tag of a bus-error report, sequencer log and ring
# ---------------------------------------------------------------------------
# The walks, fills, issue and retry are the same modules on both sides and stay
# black boxes. The held reports of the log are left unmatched, so they form
# one sequential partition, which PDR proves from the reset state of the
# held valid bits. The nets between the held pass tag and the log tile
# registers are unmatched too, because they differ while the tile is masked.
[gold]
read_slang +incdir+gold/rtl gold/rtl/sk_seq_cfg.v gold/rtl/sk_seq_walk.v gold/rtl/sk_seq_zwalk.v gold/rtl/sk_seq_fill.v gold/rtl/sk_seq_pass.v gold/rtl/sk_seq_issue.v gold/rtl/sk_seq_chunk.v gold/rtl/sk_seq_log.v gold/rtl/sk_seq_retry.v gold/rtl/sk_seq.v --top sk_seq --blackboxed-module sk_seq_cfg --blackboxed-module sk_seq_walk --blackboxed-module sk_seq_fill --blackboxed-module sk_seq_issue --blackboxed-module sk_seq_chunk --blackboxed-module sk_seq_retry
prep -top sk_seq
memory_map
opt_clean
setattr -set init 6'b000000 w:u_log.held_valid_reg

[gate]
read_slang +incdir+gate/rtl gate/rtl/sk_seq_cfg.v gate/rtl/sk_seq_walk.v gate/rtl/sk_seq_zwalk.v gate/rtl/sk_seq_fill.v gate/rtl/sk_seq_pass.v gate/rtl/sk_seq_issue.v gate/rtl/sk_seq_chunk.v gate/rtl/sk_seq_log.v gate/rtl/sk_seq_retry.v gate/rtl/sk_seq.v --top sk_seq --blackboxed-module sk_seq_cfg --blackboxed-module sk_seq_walk --blackboxed-module sk_seq_fill --blackboxed-module sk_seq_issue --blackboxed-module sk_seq_chunk --blackboxed-module sk_seq_retry
prep -top sk_seq
memory_map
opt_clean
setattr -set init 6'b000000 w:u_log.held_valid_reg

[match *]
gold-nomatch /u_log\.(held_valid_reg|held_has_pass_reg|held_pass_reg|new_pass|sel_pass|sel_has_pass|grant|rd_ptr|rd_ty0|rd_tx0|rd_ly|rd_lx|sel_ly|sel_lx|tile_y|tile_x|commit_pass).*/
gate-nomatch /u_log\.(held_valid_reg|held_has_pass_reg|held_pass_reg|new_pass|sel_pass|sel_has_pass|grant|rd_ptr|rd_ty0|rd_tx0|rd_ly|rd_lx|sel_ly|sel_lx|tile_y|tile_x|commit_pass).*/
gold-nomatch /u_pass\.(log_ptr|log_ty0|log_tx0|log_ly|log_lx|commit_pass).*/
gate-nomatch /u_pass\.(log_ptr|log_ty0|log_tx0|log_ly|log_lx|commit_pass).*/
gold-nomatch /(log_rd_.*|commit_pass.*)/
gate-nomatch /(log_rd_.*|commit_pass.*)/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
