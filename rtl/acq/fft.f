rtl/acq/yf_acq_fft_pkg.sv
rtl/acq/yf_acq_twiddle_pkg.sv
rtl/acq/yf_acq_fft_delay.sv
rtl/acq/yf_acq_fft_stage.sv
rtl/acq/yf_acq_fft_twiddle.sv
rtl/acq/yf_acq_fft_fwd.sv
rtl/acq/yf_acq_fft_inv.sv
