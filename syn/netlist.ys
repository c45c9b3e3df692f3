# ---------------------------------------------------------------------------
# netlist.ys : word-level netlist of the dense top for simulation
# ---------------------------------------------------------------------------

# The macros stay instances, simulated by their models
read_verilog -lib syn/models/fakeram7_2048x39.v syn/models/fakeram7_256x256.v syn/models/fakeram7_256x34.v
read_verilog -lib syn/models/fakeram7_256x32.v syn/models/fakeram7_128x64.v syn/models/fakeram7_64x256.v
read_verilog -lib syn/models/fakeram7_64x28.v syn/models/fakeram7_64x25.v syn/models/fakeram7_64x21.v
read_verilog -lib syn/models/fakeregfile_128x64.v syn/models/fakeregfile_64x64.v syn/models/fakeregfile_32x46.v

read_slang -f rtl/sk_dense.f --top sk_top -D SYNTHESIS -D SK_ASAP7_MACROS --keep-hierarchy --ignore-assertions
hierarchy -check -top sk_top

# Initial values are dropped, as in the layout flow
setattr -unset init

# Word-level cells, with memories mapped to flops
proc
opt_expr
opt_clean
check -assert
opt -nodffe -nosdff
wreduce
memory
opt_clean -purge
