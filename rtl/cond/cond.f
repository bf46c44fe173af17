rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/cond/yf_sample_cond.sv
