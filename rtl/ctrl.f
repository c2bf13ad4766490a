rtl/ctrl/nsp_ctrl_apb.sv
rtl/ctrl/nsp_ctrl_shadow_regs.sv
rtl/ctrl/nsp_ctrl_host_regs.sv
rtl/ctrl/nsp_ctrl_regs.sv
rtl/ctrl/nsp_ctrl_epoch.sv
rtl/ctrl/nsp_ctrl_beam.sv
rtl/ctrl/nsp_ctrl_fault.sv
rtl/ctrl/nsp_ctrl_scrub.sv
rtl/ctrl/nsp_ctrl_plan.sv
rtl/ctrl/nsp_ctrl_mask.sv
rtl/ctrl/nsp_ctrl_init.sv
rtl/ctrl/nsp_ctrl_retire.sv
rtl/ctrl/nsp_ctrl_log_store.sv
rtl/ctrl/nsp_ctrl_log_queue.sv
rtl/ctrl/nsp_ctrl_log.sv
rtl/ctrl/nsp_ctrl.sv
