rtl/cand/nsp_cand_pkg.sv
rtl/cand/nsp_cand_descriptor.sv
rtl/cand/nsp_cand_queue.sv
rtl/cand/nsp_cand_ring.sv
rtl/cand/nsp_cand_trigger.sv
rtl/cand/nsp_cand_counter.sv
rtl/cand/nsp_cand_counters.sv
rtl/cand/nsp_cand_events.sv
rtl/cand/nsp_cand.sv
