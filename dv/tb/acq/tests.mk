# ACQUISITION ENGINE
ACQ_FILES := rtl/pkg/yf_pkg.sv rtl/common/common.f rtl/acq/acq.f rtl/sim_macros.f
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

# two searches of 7 bins and 2 blocks on a planted Gold code, against a bit-exact model
TESTS += acq_engine_gold
acq_engine_gold_TOP := tb_acq_engine
acq_engine_gold_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_gold_ARGS := +seed=1
acq_engine_gold_GEN := $(PYTHON) rtl/acq/gen_acq_tables.py --check && \
  $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 1 --second-lead 180000
acq_engine_gold_VERILATOR := $(ACQ_VERILATOR)

# one search of the gold case with a capture shift written and a block count refused while it
# captures, then capture reads at indices past the RAM
TESTS += acq_engine_capture_regs
acq_engine_capture_regs_TOP := tb_acq_engine
acq_engine_capture_regs_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_capture_regs_ARGS := +seed=1 +capture_regs
acq_engine_capture_regs_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 1
acq_engine_capture_regs_VERILATOR := $(ACQ_VERILATOR)
# a 4 ms memory code with BOC in quarter 2, four blocks, the four sums at the peak
TESTS += acq_engine_e1
acq_engine_e1_TOP := tb_acq_engine
acq_engine_e1_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_e1_ARGS := +seed=2
acq_engine_e1_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 2 \
  --four-ms --quarter 2 --blocks 4 --bins 5 --first -1000 --doppler 500 --code-start 12345
acq_engine_e1_VERILATOR := $(ACQ_VERILATOR)

# a strong signal with small shifts, so requantizations and sums saturate
TESTS += acq_engine_sat
acq_engine_sat_TOP := tb_acq_engine
acq_engine_sat_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_sat_ARGS := +seed=3
acq_engine_sat_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 3 \
  --snr-db -6 --blocks 3 --bins 3 --first -500 --doppler 0 --code-start 777 --scale 0x05080301
acq_engine_sat_VERILATOR := $(ACQ_VERILATOR)

# FFT PIPELINES
# Expected values come from numpy.fft, and every output must lie within the error bound of
# doc/acquisition.rst, "Error bound". +idle is the percentage of cycles without an input beat.
FFT_FILES := rtl/common/common.f rtl/acq/fft.f rtl/sim_macros.f dv/tb/acq/tb_yf_acq_fft.sv
FFT_GEN   := $(PYTHON) dv/tb/acq/gen_fft_vectors.py --out $$TEST_DIR

# forward: random frames back to back
TESTS                += fft_fwd_random
fft_fwd_random_TOP   := tb_yf_acq_fft
fft_fwd_random_FILES := $(FFT_FILES)
fft_fwd_random_ARGS  := -GMODE=0 -GIN_W=8 +seed=1
fft_fwd_random_GEN   := $(FFT_GEN) --direction fwd --set random --width 8 --frames 4 --seed 1

# forward: random frames with gaps in i_valid
TESTS              += fft_fwd_gaps
fft_fwd_gaps_TOP   := tb_yf_acq_fft
fft_fwd_gaps_FILES := $(FFT_FILES)
fft_fwd_gaps_ARGS  := -GMODE=0 -GIN_W=8 +seed=3 +idle=30
fft_fwd_gaps_GEN   := $(FFT_GEN) --direction fwd --set random --width 8 --frames 3 --seed 3

# forward: impulses, tones on and between bins, zeros
TESTS                += fft_fwd_shapes
fft_fwd_shapes_TOP   := tb_yf_acq_fft
fft_fwd_shapes_FILES := $(FFT_FILES)
fft_fwd_shapes_ARGS  := -GMODE=0 -GIN_W=8 +seed=4 +idle=10
fft_fwd_shapes_GEN   := $(FFT_GEN) --direction fwd --set shapes --width 8 --seed 4

# forward: full-scale corners and the largest coherent sum, at the widths of the range
TESTS                 += fft_fwd_extreme
fft_fwd_extreme_TOP   := tb_yf_acq_fft
fft_fwd_extreme_FILES := $(FFT_FILES)
fft_fwd_extreme_ARGS  := -GMODE=0 -GIN_W=8 +seed=5
fft_fwd_extreme_GEN   := $(FFT_GEN) --direction fwd --set extreme --width 8 --seed 5

TESTS              += fft_fwd_wide
fft_fwd_wide_TOP   := tb_yf_acq_fft
fft_fwd_wide_FILES := $(FFT_FILES)
fft_fwd_wide_ARGS  := -GMODE=0 -GIN_W=19 +seed=6 +idle=10
fft_fwd_wide_GEN   := $(FFT_GEN) --direction fwd --set extreme --width 19 --seed 6

TESTS                += fft_fwd_narrow
fft_fwd_narrow_TOP   := tb_yf_acq_fft
fft_fwd_narrow_FILES := $(FFT_FILES)
fft_fwd_narrow_ARGS  := -GMODE=0 -GIN_W=2 +seed=7 +idle=10
fft_fwd_narrow_GEN   := $(FFT_GEN) --direction fwd --set extreme --width 2 --seed 7

# forward: reset in the second frame, then clean frames
TESTS               += fft_fwd_reset
fft_fwd_reset_TOP   := tb_yf_acq_fft
fft_fwd_reset_FILES := $(FFT_FILES)
fft_fwd_reset_ARGS  := -GMODE=0 -GIN_W=8 +seed=8 +idle=10 +reset_after=5596
fft_fwd_reset_GEN   := $(FFT_GEN) --direction fwd --set reset --width 8 --frames 2 --seed 8 --reset-after 5596

# forward: reset in the first frame, before any output
TESTS                     += fft_fwd_reset_early
fft_fwd_reset_early_TOP   := tb_yf_acq_fft
fft_fwd_reset_early_FILES := $(FFT_FILES)
fft_fwd_reset_early_ARGS  := -GMODE=0 -GIN_W=8 +seed=9 +reset_after=1000
fft_fwd_reset_early_GEN   := $(FFT_GEN) --direction fwd --set reset --width 8 --frames 2 --seed 9 --reset-after 1000

# forward: reset in the second frame with i_valid high and random samples during the reset
TESTS                    += fft_fwd_reset_busy
fft_fwd_reset_busy_TOP   := tb_yf_acq_fft
fft_fwd_reset_busy_FILES := $(FFT_FILES)
fft_fwd_reset_busy_ARGS  := -GMODE=0 -GIN_W=8 +seed=10 +reset_after=7000 +busy_reset=1
fft_fwd_reset_busy_GEN   := $(FFT_GEN) --direction fwd --set reset --width 8 --frames 2 --seed 10 --reset-after 7000

# inverse: bit-reversed spectra in, the same kinds of frames
TESTS                += fft_inv_random
fft_inv_random_TOP   := tb_yf_acq_fft
fft_inv_random_FILES := $(FFT_FILES)
fft_inv_random_ARGS  := -GMODE=1 -GIN_W=8 +seed=2
fft_inv_random_GEN   := $(FFT_GEN) --direction inv --set random --width 8 --frames 4 --seed 2

TESTS              += fft_inv_gaps
fft_inv_gaps_TOP   := tb_yf_acq_fft
fft_inv_gaps_FILES := $(FFT_FILES)
fft_inv_gaps_ARGS  := -GMODE=1 -GIN_W=8 +seed=13 +idle=30
fft_inv_gaps_GEN   := $(FFT_GEN) --direction inv --set random --width 8 --frames 3 --seed 13

TESTS                += fft_inv_shapes
fft_inv_shapes_TOP   := tb_yf_acq_fft
fft_inv_shapes_FILES := $(FFT_FILES)
fft_inv_shapes_ARGS  := -GMODE=1 -GIN_W=8 +seed=14 +idle=10
fft_inv_shapes_GEN   := $(FFT_GEN) --direction inv --set shapes --width 8 --seed 14

TESTS                 += fft_inv_extreme
fft_inv_extreme_TOP   := tb_yf_acq_fft
fft_inv_extreme_FILES := $(FFT_FILES)
fft_inv_extreme_ARGS  := -GMODE=1 -GIN_W=8 +seed=15
fft_inv_extreme_GEN   := $(FFT_GEN) --direction inv --set extreme --width 8 --seed 15

TESTS              += fft_inv_wide
fft_inv_wide_TOP   := tb_yf_acq_fft
fft_inv_wide_FILES := $(FFT_FILES)
fft_inv_wide_ARGS  := -GMODE=1 -GIN_W=19 +seed=16 +idle=10
fft_inv_wide_GEN   := $(FFT_GEN) --direction inv --set extreme --width 19 --seed 16

TESTS                += fft_inv_narrow
fft_inv_narrow_TOP   := tb_yf_acq_fft
fft_inv_narrow_FILES := $(FFT_FILES)
fft_inv_narrow_ARGS  := -GMODE=1 -GIN_W=2 +seed=17 +idle=10
fft_inv_narrow_GEN   := $(FFT_GEN) --direction inv --set extreme --width 2 --seed 17

TESTS               += fft_inv_reset
fft_inv_reset_TOP   := tb_yf_acq_fft
fft_inv_reset_FILES := $(FFT_FILES)
fft_inv_reset_ARGS  := -GMODE=1 -GIN_W=8 +seed=18 +idle=10 +reset_after=5596
fft_inv_reset_GEN   := $(FFT_GEN) --direction inv --set reset --width 8 --frames 2 --seed 18 --reset-after 5596

TESTS                    += fft_inv_reset_busy
fft_inv_reset_busy_TOP   := tb_yf_acq_fft
fft_inv_reset_busy_FILES := $(FFT_FILES)
fft_inv_reset_busy_ARGS  := -GMODE=1 -GIN_W=8 +seed=19 +reset_after=7000 +busy_reset=1
fft_inv_reset_busy_GEN   := $(FFT_GEN) --direction inv --set reset --width 8 --frames 2 --seed 19 --reset-after 7000

# the widths the acquisition engine builds: 10 bits forward, 16 bits inverse
TESTS                  += fft_fwd_width10
fft_fwd_width10_TOP     := tb_yf_acq_fft
fft_fwd_width10_FILES   := $(FFT_FILES)
fft_fwd_width10_ARGS    := -GMODE=0 -GIN_W=10 +seed=11 +idle=10
fft_fwd_width10_GEN     := $(FFT_GEN) --direction fwd --set extreme --width 10 --seed 11

TESTS                  += fft_inv_width16
fft_inv_width16_TOP     := tb_yf_acq_fft
fft_inv_width16_FILES   := $(FFT_FILES)
fft_inv_width16_ARGS    := -GMODE=1 -GIN_W=16 +seed=22 +idle=10
fft_inv_width16_GEN     := $(FFT_GEN) --direction inv --set extreme --width 16 --seed 22

# forward then inverse: 4096 times the input, within the bound of the two passes
TESTS                += fft_round_trip
fft_round_trip_TOP   := tb_yf_acq_fft
fft_round_trip_FILES := $(FFT_FILES)
fft_round_trip_ARGS  := -GMODE=2 -GIN_W=6 +seed=20 +idle=10
fft_round_trip_GEN   := $(FFT_GEN) --direction round --set random --width 6 --frames 3 --seed 20

TESTS                        += fft_round_trip_extreme
fft_round_trip_extreme_TOP   := tb_yf_acq_fft
fft_round_trip_extreme_FILES := $(FFT_FILES)
fft_round_trip_extreme_ARGS  := -GMODE=2 -GIN_W=6 +seed=21
fft_round_trip_extreme_GEN   := $(FFT_GEN) --direction round --set extreme --width 6 --seed 21

# aborts with no windows, in the capture and in the search, between two searches that must
# match the model, and a search with the band disabled
TESTS += acq_engine_abort
acq_engine_abort_TOP := tb_acq_engine
acq_engine_abort_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_abort_ARGS := +seed=3 +abort
acq_engine_abort_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 3 \
  --blocks 1 --bins 3 --first 0 --second-lead 200000
acq_engine_abort_VERILATOR := $(ACQ_VERILATOR)

# an abort in the cycle of the record's first beat, one cycle before it and one after it
TESTS += acq_engine_abort_record
acq_engine_abort_record_TOP := tb_acq_engine
acq_engine_abort_record_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_abort_record_ARGS := +seed=4 +first_beat_abort
acq_engine_abort_record_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 4 \
  --blocks 1 --bins 1 --first 0 --doppler 0
acq_engine_abort_record_VERILATOR := $(ACQ_VERILATOR)

# replicas loaded under the worst lane reads that the code memory's grant rule allows, first a
# 4 ms memory code in a search against the model, then memory and Gold codes with an abort in the
# first cycle of the capture, each drained by its figure in "Drain after an abort in the capture"
# of doc/acquisition.rst
TESTS += acq_engine_abort_mem
acq_engine_abort_mem_TOP := tb_acq_engine
acq_engine_abort_mem_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_abort_mem_ARGS := +seed=5 +replica_abort +code_worst
acq_engine_abort_mem_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 5 \
  --four-ms --quarter 3 --blocks 1 --bins 1 --first 0 --doppler 0 --code-start 75100
acq_engine_abort_mem_VERILATOR := $(ACQ_VERILATOR)

# aborts in the cycle of the acceptance and of the feed start, one cycle before each and one after
TESTS += acq_engine_abort_capture
acq_engine_abort_capture_TOP := tb_acq_engine
acq_engine_abort_capture_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_engine.sv
acq_engine_abort_capture_ARGS := +seed=4 +capture_abort
acq_engine_abort_capture_GEN := $(PYTHON) dv/tb/acq/gen_acq_engine_case.py --out $$TEST_DIR --seed 4 \
  --blocks 1 --bins 1 --first 0 --doppler 0
acq_engine_abort_capture_VERILATOR := $(ACQ_VERILATOR)
