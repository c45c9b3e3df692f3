# ---------------------------------------------------------------------------
# elab.ys : elaboration checks of the dense and sparse builds
# ---------------------------------------------------------------------------

# ===========================================================================
# Dense build
# ===========================================================================
read_slang -f rtl/sk_dense.f --top sk_top
hierarchy -check -top sk_top
proc

# no latch of any kind
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven, multiply driven and combinational loops
check -assert

# ===========================================================================
# Sparse build
# ===========================================================================
design -reset
read_slang -f rtl/sk_sparse.f --top sk_top -G SPARSE=1
hierarchy -check -top sk_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
