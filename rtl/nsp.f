+incdir+rtl/common
rtl/pkg/nsp_pkg.sv
rtl/pkg/nsp_reg_pkg.sv
-f rtl/common.f
-f rtl/ctrl.f
-f rtl/ingest.f
-f rtl/rfi.f
-f rtl/ladder.f
-f rtl/near.f
-f rtl/far.f
-f rtl/mem.f
-f rtl/boxcar.f
-f rtl/cluster.f
-f rtl/cand.f
rtl/top/nsp_plan_arbiter.sv
rtl/top/nsp_error_merge.sv
rtl/top/nsp_top.sv
