rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/sched/yf_update_sched.sv
