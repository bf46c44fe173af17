rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
-f rtl/acq/fft.f
