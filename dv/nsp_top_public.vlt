`verilator_config

// Let the benches read every signal of nsp_top and drive its inputs
public_flat_rd -module "*" -var "*"
public_flat_rw -module "nsp_top" -var "*_i"
public_flat_rw -module "nsp_top" -var "*_ni"

// Let the fault benches plant bit errors in RAM models. Logic that reads a writable signal is
// evaluated again on every call into the model, so keep this list to the arrays they change.
public_flat_rw -module "fakeram*" -var "mem"
public_flat_rw -module "fakeregfile*" -var "mem"
public_flat_rw -module "nsp_ram_1rw" -var "mem_q"
public_flat_rw -module "nsp_ram_1r1w" -var "mem_q"
