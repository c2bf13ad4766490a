rtl/cluster/nsp_cluster_pkg.sv
rtl/cluster/nsp_cluster_convert.sv
rtl/cluster/nsp_cluster_match.sv
rtl/cluster/nsp_cluster_table.sv
rtl/cluster/nsp_cluster_store.sv
rtl/cluster/nsp_cluster_queue.sv
rtl/cluster/nsp_cluster.sv
