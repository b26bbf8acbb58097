// =============================================================================
// slice_public.vlt
// Signals of the slice model that cocotb reaches
// =============================================================================
`verilator_config

public_flat_rw -module "tb_slice" -var "*"
public_flat_rw -module "bgw_fuse_model" -var "protocol_errors"
