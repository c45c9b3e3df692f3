# ---------------------------------------------------------------------------
# m02.eqy : reset value of the check-done pulse, registers and job queue
# ---------------------------------------------------------------------------
# The register interface is the same module on both sides and stays a black
# box. The mutant differs only in the reset branch, so the check-done register
# and the job state are left unmatched and start from their reset values,
# and PDR proves their sequential partition.
[gold]
read_slang +incdir+gold/rtl gold/rtl/sk_regs_axil.v gold/rtl/sk_regs_check.v gold/rtl/sk_regs.v --top sk_regs --blackboxed-module sk_regs_axil
prep -top sk_regs
setattr -set init 1'b0 w:u_check.done_reg
setattr -set init 3'b000 w:state_reg

[gate]
read_slang +incdir+gate/rtl gate/rtl/sk_regs_axil.v gate/rtl/sk_regs_check.v gate/rtl/sk_regs.v --top sk_regs --blackboxed-module sk_regs_axil
prep -top sk_regs
setattr -set init 1'b0 w:u_check.done_reg
setattr -set init 3'b000 w:state_reg

[match *]
gold-nomatch /(u_check\.done_reg|u_check\.done|check_done|state_reg)/
gate-nomatch /(u_check\.done_reg|u_check\.done|check_done|state_reg)/

# SAT is cut short on the row stride multipliers, which it does not finish;
# PDR goes through ABC, whose structural hashing merges them
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
