`verilator_config

// Ports of the block
public_flat_rw -module "nsp_top" -var "*_i"
public_flat_rw -module "nsp_top" -var "rst_ni"
public_flat_rd -module "nsp_top" -var "*_o"

// Handshake ports that the throughput run probes
public_flat_rd -module "nsp_ingest" -var "s_axis_tvalid_i"
public_flat_rd -module "nsp_ingest" -var "tile_valid_o"
public_flat_rd -module "nsp_rfi" -var "in_valid_i"
public_flat_rd -module "nsp_rfi" -var "out_valid_o"
public_flat_rd -module "nsp_ladder" -var "in_valid_i"
public_flat_rd -module "nsp_ladder" -var "out_valid_o"
public_flat_rd -module "nsp_fdmt_near" -var "in_valid_i"
public_flat_rd -module "nsp_fdmt_near" -var "out_valid_o"
public_flat_rd -module "nsp_fdmt_far" -var "in_valid_i"
public_flat_rd -module "nsp_fdmt_far" -var "out_valid_o"
public_flat_rd -module "nsp_fdmt_far" -var "req_valid_o"
public_flat_rd -module "nsp_fdmt_far" -var "req_ready_i"
public_flat_rd -module "nsp_fdmt_far" -var "req_o"
public_flat_rd -module "nsp_boxcar" -var "in_valid_i"
public_flat_rd -module "nsp_boxcar" -var "out_valid_o"
public_flat_rd -module "nsp_boxcar" -var "mem_req_valid_o"
public_flat_rd -module "nsp_boxcar" -var "mem_req_ready_i"
public_flat_rd -module "nsp_boxcar" -var "mem_req_o"
public_flat_rd -module "nsp_cand" -var "mem_req_valid_o"
public_flat_rd -module "nsp_cand" -var "mem_req_ready_i"
public_flat_rd -module "nsp_cand" -var "mem_req_o"
public_flat_rd -module "nsp_cluster" -var "hit_valid_i"
public_flat_rd -module "nsp_cluster" -var "cand_valid_o"
public_flat_rd -module "nsp_cluster" -var "trigger_valid_o"
