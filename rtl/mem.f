rtl/mem/nsp_mem_pkg.sv
rtl/mem/nsp_mem_request.sv
rtl/mem/nsp_mem_read_issue.sv
rtl/mem/nsp_mem_reorder.sv
rtl/mem/nsp_mem_write.sv
rtl/mem/nsp_mem_response.sv
rtl/mem/nsp_mem_events.sv
rtl/mem/nsp_mem.sv
