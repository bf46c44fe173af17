rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/timebase/yf_timebase.sv
