# ---------------------------------------------------------------------------
# m15.eqy : weight double-error codeword pick, scratchpad glue logic
# ---------------------------------------------------------------------------
# The banks and read ports are the same modules on both sides and stay black
# boxes, so the partitions cover the scratchpad's own logic.
# Buffer insertion is off because the wide bank buses make the partitioner
# run for tens of minutes with it.
[options]
insbuf off

[gold]
read_slang +incdir+gold/rtl gold/rtl/sk_secded_enc.v gold/rtl/sk_secded_dec.v gold/rtl/sk_secded_word.v gold/rtl/sk_ram_1rw.v gold/rtl/sk_ram_1r1w.v gold/rtl/sk_spad_bank.v gold/rtl/sk_spad_port.v gold/rtl/sk_spad.v --top sk_spad --blackboxed-module sk_spad_bank --blackboxed-module sk_spad_port
prep -top sk_spad

[gate]
read_slang +incdir+gate/rtl gate/rtl/sk_secded_enc.v gate/rtl/sk_secded_dec.v gate/rtl/sk_secded_word.v gate/rtl/sk_ram_1rw.v gate/rtl/sk_ram_1r1w.v gate/rtl/sk_spad_bank.v gate/rtl/sk_spad_port.v gate/rtl/sk_spad.v --top sk_spad --blackboxed-module sk_spad_bank --blackboxed-module sk_spad_port
prep -top sk_spad

# The port flags, the grant and the address words stay inside the partitions,
# because a weight address is taken only in a cycle with a weight double error
# and a cut there would lose that.
[match *]
gold-nomatch /(port_dbe|err_ready|err_grant|held_load|held_sent|new_sent|port_addr|wt_first).*/
gate-nomatch /(port_dbe|err_ready|err_grant|held_load|held_sent|new_sent|port_addr|wt_first).*/

[strategy sat]
use sat
depth 5
