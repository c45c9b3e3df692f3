// ---------------------------------------------------------------------------
// sk_campaign.vlt : fault campaign registers made public for VPI
// ---------------------------------------------------------------------------
`verilator_config

// Only the registers of the campaign's target units; every public register
// keeps its own storage and scheduling, which costs build and run time
public_flat_rw -module "sk_pe"        -var "*_reg"
public_flat_rw -module "sk_array"     -var "*_reg"
public_flat_rw -module "sk_cluster"   -var "*_reg"
public_flat_rw -module "sk_acc_stage" -var "*_reg"
public_flat_rw -module "sk_xform_in"  -var "*_reg"
public_flat_rw -module "sk_xform_wt"  -var "*_reg"
public_flat_rw -module "sk_out_xform" -var "*_reg"
public_flat_rw -module "sk_out_check" -var "*_reg"
