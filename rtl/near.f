rtl/near/nsp_fdmt_near_pkg.sv
rtl/near/nsp_fdmt_near_plan.sv
rtl/near/nsp_fdmt_near_rows.sv
rtl/near/nsp_fdmt_near_locate.sv
rtl/near/nsp_fdmt_near_history.sv
rtl/near/nsp_fdmt_near_merge.sv
rtl/near/nsp_fdmt_near_errors.sv
rtl/near/nsp_fdmt_near_output.sv
rtl/near/nsp_fdmt_near.sv
