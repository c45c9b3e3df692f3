rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
dv/unit/secded/tb_secded_case.sv
dv/unit/secded/tb_secded.sv
