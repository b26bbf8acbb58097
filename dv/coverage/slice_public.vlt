// =============================================================================
// slice_public.vlt
// Signals of the slice model that cocotb reaches
// =============================================================================
`verilator_config

// Ports of the harness only, see cov_public in coverage.mk
public_flat_rw -module "tb_slice" -var "*_i"
public_flat_rw -module "tb_slice" -var "*_ni"
public_flat_rw -module "tb_slice" -var "apb_p*"
public_flat_rd -module "tb_slice" -var "*_o"
public_flat_rd -module "bgw_fuse_model" -var "protocol_errors"
