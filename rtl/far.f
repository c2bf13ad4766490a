rtl/far/nsp_far_pkg.sv
rtl/far/nsp_fdmt_far_row_ram.sv
rtl/far/nsp_fdmt_far_history.sv
rtl/far/nsp_fdmt_far_pair.sv
rtl/far/nsp_fdmt_far_derive.sv
rtl/far/nsp_fdmt_far_errors.sv
rtl/far/nsp_fdmt_far_fetch.sv
rtl/far/nsp_fdmt_far_merge.sv
rtl/far/nsp_fdmt_far_port.sv
rtl/far/nsp_fdmt_far_buffers.sv
rtl/far/nsp_fdmt_far_output.sv
rtl/far/nsp_fdmt_far_route.sv
rtl/far/nsp_fdmt_far_drain.sv
rtl/far/nsp_fdmt_far.sv
rtl/far/nsp_fdmt_far_items.sv
