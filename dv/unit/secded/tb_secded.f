rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
dv/unit/secded/tb_secded_case.sv
dv/unit/secded/tb_secded_word_case.sv
dv/unit/secded/tb_secded.sv
