rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/cond/yf_cond_trig_pkg.sv
rtl/cond/yf_cond_rotation.sv
rtl/cond/yf_cond_notch.sv
rtl/cond/yf_sample_cond.sv
