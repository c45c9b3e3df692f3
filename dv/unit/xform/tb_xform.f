+incdir+rtl
rtl/sk_secded_enc.v
rtl/sk_secded_dec.v
rtl/sk_secded_word.v
rtl/sk_xform_in.v
rtl/sk_xform_wt.v
rtl/sk_xform.v
rtl/chk/sk_xform_chk.sv
dv/unit/xform/tb_xform.sv
