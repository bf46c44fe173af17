rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/kf/yf_kf_pkg.sv
rtl/kf/yf_kf_program_pkg.sv
rtl/kf/yf_kf_fma.sv
rtl/kf/yf_kf_div.sv
rtl/kf/yf_kf_delay.sv
rtl/kf/yf_kf_i2f.sv
rtl/kf/yf_kf_f2i.sv
rtl/kf/yf_kf_misc.sv
rtl/kf/yf_kf_regs.sv
rtl/kf/yf_kf_output.sv
rtl/kf/yf_kf_input.sv
rtl/kf/yf_kf_spaces.sv
rtl/kf/yf_kf_engine.sv
