rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
rtl/corr/yf_corr_pkg.sv
rtl/corr/yf_gold_gen.sv
rtl/acq/yf_acq_pkg.sv
rtl/acq/yf_acq_capture.sv
rtl/acq/yf_acq_replica.sv
rtl/acq/yf_acq_peak.sv
rtl/acq/yf_acq_cmd.sv
