// ---------------------------------------------------------------------------
// sk_sparse.vlt : RAM wrappers made visible to VPI, sparse testbench
// ---------------------------------------------------------------------------
`verilator_config

// The sparse RAM deposits find their RAMs by shape at run time, so the
// testbench names no sparse scratchpad instance
public_flat_rw -module "sk_ram_1rw"  -var "mem"
public_flat_rd -module "sk_ram_1rw"  -var "en"
public_flat_rd -module "sk_ram_1rw"  -var "we"
public_flat_rd -module "sk_ram_1rw"  -var "addr"
public_flat_rw -module "sk_ram_1r1w" -var "mem"
public_flat_rd -module "sk_ram_1r1w" -var "wen"
public_flat_rd -module "sk_ram_1r1w" -var "waddr"
public_flat_rd -module "sk_ram_1r1w" -var "ren"
public_flat_rd -module "sk_ram_1r1w" -var "raddr"

// Registers of the list walkers and the sparse decoder, for the campaign
public_flat_rw -module "sk_sparse_walk"    -var "*_reg"
public_flat_rw -module "sk_sparse_dec"     -var "*_reg"
public_flat_rw -module "sk_sparse_dec_blk" -var "*_reg"
public_flat_rw -module "sk_sparse_dec_tab" -var "*_reg"
