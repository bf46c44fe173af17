# NOTCH FILTERS AGAINST THE BLOCK MODEL
# The generator runs the conditioning model cond.py over each case and writes one
# vector file: register writes, beats with the model's output for each, register
# reads with their expected values, and resets in mid-traffic.
NOTCH_MODEL_FILES := rtl/cond/cond.f dv/tb/notch/tb_cond_vectors.sv
NOTCH_MODEL_GEN   := $(PYTHON) dv/tests/cases/notch_cases.py --out $$TEST_DIR --case

TESTS                    += notch_model_tones
notch_model_tones_TOP    := tb_cond_vectors
notch_model_tones_FILES  := $(NOTCH_MODEL_FILES)
notch_model_tones_ARGS   := +seed=31
notch_model_tones_GEN    := $(NOTCH_MODEL_GEN) tones

TESTS                    += notch_model_moving
notch_model_moving_TOP   := tb_cond_vectors
notch_model_moving_FILES := $(NOTCH_MODEL_FILES)
notch_model_moving_ARGS  := +seed=32
notch_model_moving_GEN   := $(NOTCH_MODEL_GEN) moving

TESTS                    += notch_model_signal
notch_model_signal_TOP   := tb_cond_vectors
notch_model_signal_FILES := $(NOTCH_MODEL_FILES)
notch_model_signal_ARGS  := +seed=33
notch_model_signal_GEN   := $(NOTCH_MODEL_GEN) signal

TESTS                    += notch_model_reset
notch_model_reset_TOP    := tb_cond_vectors
notch_model_reset_FILES  := $(NOTCH_MODEL_FILES)
notch_model_reset_ARGS   := +seed=34
notch_model_reset_GEN    := $(NOTCH_MODEL_GEN) reset
