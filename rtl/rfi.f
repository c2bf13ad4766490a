rtl/rfi/nsp_rfi_pkg.sv
rtl/rfi/nsp_rfi_lane.sv
rtl/rfi/nsp_rfi_collect.sv
rtl/rfi/nsp_rfi_zero_dm.sv
rtl/rfi/nsp_rfi_drain.sv
rtl/rfi/nsp_rfi_events.sv
rtl/rfi/nsp_rfi.sv
