rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/integ/yf_integ_pkg.sv
rtl/integ/yf_integ_search.sv
rtl/integ/yf_integ_prm.sv
rtl/integ/yf_integ_raw.sv
rtl/integ/yf_integ_regs.sv
rtl/integ/yf_ext_integ.sv
