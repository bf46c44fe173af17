rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/integ/yf_integ_pkg.sv
rtl/context/yf_context_pkg.sv
rtl/context/yf_context_shadow.sv
rtl/context/yf_context_store.sv
