+incdir+rtl/common
rtl/pkg/nsp_pkg.sv
rtl/pkg/nsp_reg_pkg.sv
-f rtl/common.f
-f rtl/ctrl.f
rtl/top/nsp_top.sv
