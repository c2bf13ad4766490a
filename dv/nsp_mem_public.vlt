`verilator_config

// Let the memory port benches drive and read the ports of nsp_mem, which is all that they reach
public_flat_rw -module "nsp_mem" -var "*_i"
public_flat_rw -module "nsp_mem" -var "*_ni"
public_flat_rd -module "nsp_mem" -var "*_o"
