rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_ram_1rw.v
rtl/sk_ram_1r1w.v
rtl/sk_spad_bank.v
rtl/sk_spad_port.v
rtl/sk_spad_sparse.v
rtl/sk_spad.v
rtl/chk/sk_spad_chk.sv
dv/unit/spad_sparse/tb_spad_sparse.sv
