# EXTENDED INTEGRATION
INTEG_FILES := rtl/integ/integ.f rtl/sim_macros.f dv/tb/integ/tb_yf_ext_integ.sv
# The testbench's model mixes int and longint arithmetic with narrow fields.
INTEG_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

# random dumps, flips, drops, raw records with backpressure, and the 128-dump burst
TESTS += integ_random
integ_random_TOP := tb_yf_ext_integ
integ_random_FILES := $(INTEG_FILES)
integ_random_ARGS := -GACC_WIDTH=24 +scenario=random +seed=1
integ_random_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_random_acc32
integ_random_acc32_TOP := tb_yf_ext_integ
integ_random_acc32_FILES := $(INTEG_FILES)
integ_random_acc32_ARGS := -GACC_WIDTH=32 +scenario=random +seed=2
integ_random_acc32_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_random_m3
integ_random_m3_TOP := tb_yf_ext_integ
integ_random_m3_FILES := $(INTEG_FILES)
integ_random_m3_ARGS := -GACC_WIDTH=20 -GMAX_M=3 +scenario=random +seed=3
integ_random_m3_VERILATOR := $(INTEG_VERILATOR)

# block, interval and FLL sums driven into saturation
TESTS += integ_sat_acc20
integ_sat_acc20_TOP := tb_yf_ext_integ
integ_sat_acc20_FILES := $(INTEG_FILES)
integ_sat_acc20_ARGS := -GACC_WIDTH=20 +scenario=saturation +seed=4
integ_sat_acc20_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_sat_acc32
integ_sat_acc32_TOP := tb_yf_ext_integ
integ_sat_acc32_FILES := $(INTEG_FILES)
integ_sat_acc32_ARGS := -GACC_WIDTH=32 +scenario=saturation +seed=5
integ_sat_acc32_VERILATOR := $(INTEG_VERILATOR)

# dumps and expected items from the integration model in dv/model
INTEG_MODEL_GEN := $(PYTHON) dv/tb/integ/gen_integ_vectors.py --out $$TEST_DIR

TESTS += integ_model
integ_model_TOP := tb_yf_ext_integ
integ_model_FILES := $(INTEG_FILES)
integ_model_ARGS := -GACC_WIDTH=24 +scenario=vectors +seed=6
integ_model_GEN := $(INTEG_MODEL_GEN) --seed 11 --acc-width 24
integ_model_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_model_acc32
integ_model_acc32_TOP := tb_yf_ext_integ
integ_model_acc32_FILES := $(INTEG_FILES)
integ_model_acc32_ARGS := -GACC_WIDTH=32 +scenario=vectors +seed=7
integ_model_acc32_GEN := $(INTEG_MODEL_GEN) --seed 12 --acc-width 32 --dumps 6000
integ_model_acc32_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_model_acc20_m3
integ_model_acc20_m3_TOP := tb_yf_ext_integ
integ_model_acc20_m3_FILES := $(INTEG_FILES)
integ_model_acc20_m3_ARGS := -GACC_WIDTH=20 -GMAX_M=3 +scenario=vectors +seed=8
integ_model_acc20_m3_GEN := $(INTEG_MODEL_GEN) --seed 13 --acc-width 20 --max-m 3 --dumps 6000
integ_model_acc20_m3_VERILATOR := $(INTEG_VERILATOR)
