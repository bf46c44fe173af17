# NOTCH FILTERS
# Each case comes from the generator's own model of the specification, which
# also checks the case's targets (tone reduction, frequency readback) and
# fails the generation when one is missed. The generator first checks that
# the committed rotation table matches its own generator.
NOTCH_FILES := rtl/cond/cond.f rtl/sim_macros.f dv/tb/cond/tb_cond_notch.sv
NOTCH_GEN := $(PYTHON) rtl/cond/gen_cond_tables.py --check && $(PYTHON) dv/tb/cond/gen_notch_cases.py --out $$TEST_DIR

TESTS += notch_bypass
notch_bypass_TOP := tb_cond_notch
notch_bypass_FILES := $(NOTCH_FILES)
notch_bypass_ARGS := +seed=41
notch_bypass_GEN := $(NOTCH_GEN) --case bypass --seed 41

TESTS += notch_tone
notch_tone_TOP := tb_cond_notch
notch_tone_FILES := $(NOTCH_FILES)
notch_tone_ARGS := +seed=42
notch_tone_GEN := $(NOTCH_GEN) --case tone --seed 42

TESTS += notch_two_tones
notch_two_tones_TOP := tb_cond_notch
notch_two_tones_FILES := $(NOTCH_FILES)
notch_two_tones_ARGS := +seed=43
notch_two_tones_GEN := $(NOTCH_GEN) --case two_tones --seed 43

TESTS += notch_moving
notch_moving_TOP := tb_cond_notch
notch_moving_FILES := $(NOTCH_FILES)
notch_moving_ARGS := +seed=44
notch_moving_GEN := $(NOTCH_GEN) --case moving --seed 44

TESTS += notch_blank_reset
notch_blank_reset_TOP := tb_cond_notch
notch_blank_reset_FILES := $(NOTCH_FILES)
notch_blank_reset_ARGS := +seed=45
notch_blank_reset_GEN := $(NOTCH_GEN) --case blank_reset --seed 45

# ROTATION TABLE
# Every index, reached by rounding down and by rounding up, against the
# formula in real arithmetic.
TESTS += notch_rotation
notch_rotation_TOP := tb_cond_rotation
notch_rotation_FILES := rtl/cond/cond.f rtl/sim_macros.f dv/tb/cond/tb_cond_rotation.sv
notch_rotation_ARGS := +seed=46

TESTS += notch_toggle
notch_toggle_TOP := tb_cond_notch
notch_toggle_FILES := $(NOTCH_FILES)
notch_toggle_ARGS := +seed=47
notch_toggle_GEN := $(NOTCH_GEN) --case toggle --seed 47
