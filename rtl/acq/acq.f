rtl/corr/yf_corr_pkg.sv
rtl/corr/yf_gold_gen.sv
rtl/acq/yf_acq_pkg.sv
rtl/acq/yf_acq_tables_pkg.sv
rtl/acq/yf_acq_capture.sv
rtl/acq/yf_acq_replica.sv
rtl/acq/yf_acq_peak.sv
rtl/acq/yf_acq_cmd.sv
-f rtl/acq/fft.f
rtl/acq/yf_acq_freq.sv
rtl/acq/yf_acq_requant.sv
rtl/acq/yf_acq_feed.sv
rtl/acq/yf_acq_xmul.sv
rtl/acq/yf_acq_accum.sv
rtl/acq/yf_acq_engine.sv
