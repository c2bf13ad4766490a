`verilator_config

// Let the benches read every port, register and RAM array, and the row stream inside nsp_top. A
// pattern that matched every name would also make genvars visible, and cocotb then no longer
// sees a generate loop's blocks as an array.
public_flat_rd -module "*" -var "*_i"
public_flat_rd -module "*" -var "*_ni"
public_flat_rd -module "*" -var "*_o"
public_flat_rd -module "*" -var "*_q"
public_flat_rd -module "*" -var "*_d"
public_flat_rd -module "fake*" -var "*_in"
public_flat_rd -module "fake*" -var "rd_out"
public_flat_rd -module "nsp_top" -var "far_to_boxcar_*"

// Let the benches drive the inputs of nsp_top
public_flat_rw -module "nsp_top" -var "*_i"
public_flat_rw -module "nsp_top" -var "*_ni"

// Let the fault benches plant bit errors in RAM models. Logic that reads a writable signal is
// evaluated again on every call into the model, so keep this list to the arrays they change.
public_flat_rw -module "fakeram*" -var "mem"
public_flat_rw -module "fakeregfile*" -var "mem"
public_flat_rw -module "nsp_ram_1rw" -var "mem_q"
public_flat_rw -module "nsp_ram_1r1w" -var "mem_q"
