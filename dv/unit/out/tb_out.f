+incdir+rtl
rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_ram_1rw.v
rtl/sk_ram_1r1w.v
rtl/sk_spad_bank.v
rtl/sk_spad_port.v
rtl/sk_requant.v
rtl/sk_out_xform.v
rtl/sk_out_check.v
rtl/sk_out.v
rtl/chk/sk_out_chk.sv
dv/unit/out/tb_out.sv
