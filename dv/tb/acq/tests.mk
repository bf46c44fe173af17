# FFT PIPELINES
# Expected values come from numpy.fft, and every output must lie within the error bound of
# doc/acquisition.rst, "Error bound". +idle is the percentage of cycles without an input beat.
FFT_FILES := rtl/common/common.f rtl/acq/acq.f rtl/sim_macros.f dv/tb/acq/tb_yf_acq_fft.sv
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
