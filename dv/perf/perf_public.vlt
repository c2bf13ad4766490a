`verilator_config

// Ports of the block
public_flat_rw -module "nsp_top" -var "*_i"
public_flat_rw -module "nsp_top" -var "*_ni"
public_flat_rd -module "nsp_top" -var "*_o"

// Far-to-boxcar observation point
public_flat_rd -module "nsp_top" -var "far_to_boxcar_*"
