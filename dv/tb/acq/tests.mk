# FFT PIPELINES
FFT_FILES := rtl/common/common.f rtl/acq/acq.f rtl/sim_macros.f dv/tb/acq/tb_yf_acq_fft.sv
FFT_GEN   := $(PYTHON) dv/tb/acq/gen_fft_vectors.py --out $$TEST_DIR

# random frames back to back
TESTS              += fft_fwd_random
fft_fwd_random_TOP   := tb_yf_acq_fft
fft_fwd_random_FILES := $(FFT_FILES)
fft_fwd_random_ARGS  := -GMODE=0 -GIN_W=8 +seed=1
fft_fwd_random_GEN   := $(FFT_GEN) --direction fwd --set random --width 8 --frames 4 --seed 1

TESTS              += fft_inv_random
fft_inv_random_TOP   := tb_yf_acq_fft
fft_inv_random_FILES := $(FFT_FILES)
fft_inv_random_ARGS  := -GMODE=1 -GIN_W=8 +seed=2
fft_inv_random_GEN   := $(FFT_GEN) --direction inv --set random --width 8 --frames 4 --seed 2
