rtl/near/nsp_fdmt_near_pkg.sv
rtl/near/nsp_fdmt_near_store.sv
rtl/near/nsp_fdmt_near_plan.sv
rtl/near/nsp_fdmt_near.sv
