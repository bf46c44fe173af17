# ACQUISITION ENGINE
ACQ_FILES := rtl/acq/acq.f rtl/sim_macros.f
# The testbench models use int arithmetic on narrow fields.
ACQ_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += acq_capture
acq_capture_TOP := tb_acq_capture
acq_capture_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_capture.sv
acq_capture_ARGS := +seed=1 +blocks=2
acq_capture_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_replica
acq_replica_TOP := tb_acq_replica
acq_replica_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_replica.sv
acq_replica_ARGS := +seed=1
acq_replica_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_peak
acq_peak_TOP := tb_acq_peak
acq_peak_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_peak.sv
acq_peak_ARGS := +seed=1
acq_peak_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_peak_gaps
acq_peak_gaps_TOP := tb_acq_peak
acq_peak_gaps_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_peak.sv
acq_peak_gaps_ARGS := +seed=2 +gaps=30 +searches=6
acq_peak_gaps_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_cmd
acq_cmd_TOP := tb_acq_cmd
acq_cmd_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_cmd.sv
acq_cmd_ARGS := +seed=1
acq_cmd_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_freq
acq_freq_TOP := tb_acq_freq
acq_freq_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_freq.sv
acq_freq_ARGS := +seed=1
acq_freq_VERILATOR := $(ACQ_VERILATOR)

# one search of 7 bins and 2 blocks on a planted Gold code, against a float model
TESTS += acq_engine_gold
acq_engine_gold_TOP := tb_acq_engine
acq_engine_gold_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_gold_ARGS := +seed=1
acq_engine_gold_GEN := $(PYTHON) rtl/acq/gen_acq_tables.py --check && \
  $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 1
acq_engine_gold_VERILATOR := $(ACQ_VERILATOR)

# a 4 ms memory code with BOC in quarter 2, four blocks, the four sums at the peak
TESTS += acq_engine_e1
acq_engine_e1_TOP := tb_acq_engine
acq_engine_e1_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_e1_ARGS := +seed=2
acq_engine_e1_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 2 \
  --four-ms --quarter 2 --blocks 4 --bins 5 --first -1000 --doppler 500 --code-start 12345
acq_engine_e1_VERILATOR := $(ACQ_VERILATOR)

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
