# EXTENDED INTEGRATION
INTEG_FILES := rtl/integ/integ.f rtl/sim_macros.f dv/tb/integ/tb_yf_ext_integ.sv
# The testbench's model mixes int and longint arithmetic with narrow fields.
INTEG_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

# random dumps, flips, drops, load reports, raw records with backpressure, and the 128-dump burst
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

# BIT-TRANSITION SEARCH
# Data channels of M blocks with transitions at block edges, pilots alongside.
TESTS += integ_bts_m1
integ_bts_m1_TOP := tb_yf_ext_integ
integ_bts_m1_FILES := $(INTEG_FILES)
integ_bts_m1_ARGS := -GACC_WIDTH=24 -GMAX_M=1 +scenario=vectors +seed=21
integ_bts_m1_GEN := $(INTEG_MODEL_GEN) --scenario bts --m 1 --seed 21 --acc-width 24 --max-m 1 --dumps 6000
integ_bts_m1_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_m2
integ_bts_m2_TOP := tb_yf_ext_integ
integ_bts_m2_FILES := $(INTEG_FILES)
integ_bts_m2_ARGS := -GACC_WIDTH=32 -GMAX_M=2 +scenario=vectors +seed=22
integ_bts_m2_GEN := $(INTEG_MODEL_GEN) --scenario bts --m 2 --seed 22 --acc-width 32 --max-m 2 --dumps 6000
integ_bts_m2_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_m3
integ_bts_m3_TOP := tb_yf_ext_integ
integ_bts_m3_FILES := $(INTEG_FILES)
integ_bts_m3_ARGS := -GACC_WIDTH=20 -GMAX_M=3 +scenario=vectors +seed=23
integ_bts_m3_GEN := $(INTEG_MODEL_GEN) --scenario bts --m 3 --seed 23 --acc-width 20 --max-m 3 --dumps 8000
integ_bts_m3_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_m4
integ_bts_m4_TOP := tb_yf_ext_integ
integ_bts_m4_FILES := $(INTEG_FILES)
integ_bts_m4_ARGS := -GACC_WIDTH=24 -GMAX_M=4 +scenario=vectors +seed=24
integ_bts_m4_GEN := $(INTEG_MODEL_GEN) --scenario bts --m 4 --seed 24 --acc-width 24 --max-m 4 --dumps 10000
integ_bts_m4_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_m5
integ_bts_m5_TOP := tb_yf_ext_integ
integ_bts_m5_FILES := $(INTEG_FILES)
integ_bts_m5_ARGS := -GACC_WIDTH=32 -GMAX_M=5 +scenario=vectors +seed=25
integ_bts_m5_GEN := $(INTEG_MODEL_GEN) --scenario bts --m 5 --seed 25 --acc-width 32 --max-m 5 --dumps 12000
integ_bts_m5_VERILATOR := $(INTEG_VERILATOR)

# every bit edge one code period ahead of the block edge, M = 5
TESTS += integ_bts_last_ms
integ_bts_last_ms_TOP := tb_yf_ext_integ
integ_bts_last_ms_FILES := $(INTEG_FILES)
integ_bts_last_ms_ARGS := -GACC_WIDTH=20 -GMAX_M=5 +scenario=vectors +seed=26
integ_bts_last_ms_GEN := $(INTEG_MODEL_GEN) --scenario last_ms --seed 26 --acc-width 20 --max-m 5 --dumps 12000
integ_bts_last_ms_VERILATOR := $(INTEG_VERILATOR)

# equal powers, and the sign rule at zero and at the most negative sum
TESTS += integ_bts_ties
integ_bts_ties_TOP := tb_yf_ext_integ
integ_bts_ties_FILES := $(INTEG_FILES)
integ_bts_ties_ARGS := -GACC_WIDTH=24 -GMAX_M=5 +scenario=vectors +seed=27
integ_bts_ties_GEN := $(INTEG_MODEL_GEN) --scenario ties --seed 27 --acc-width 24 --max-m 5
integ_bts_ties_VERILATOR := $(INTEG_VERILATOR)

# combined sums clamping in the search, the flag already set by a block sum or an extra block
TESTS += integ_bts_sat_acc20
integ_bts_sat_acc20_TOP := tb_yf_ext_integ
integ_bts_sat_acc20_FILES := $(INTEG_FILES)
integ_bts_sat_acc20_ARGS := -GACC_WIDTH=20 -GMAX_M=5 +scenario=vectors +seed=28
integ_bts_sat_acc20_GEN := $(INTEG_MODEL_GEN) --scenario saturation --seed 28 --acc-width 20 --max-m 5
integ_bts_sat_acc20_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_sat_acc20_m3
integ_bts_sat_acc20_m3_TOP := tb_yf_ext_integ
integ_bts_sat_acc20_m3_FILES := $(INTEG_FILES)
integ_bts_sat_acc20_m3_ARGS := -GACC_WIDTH=20 -GMAX_M=3 +scenario=vectors +seed=29
integ_bts_sat_acc20_m3_GEN := $(INTEG_MODEL_GEN) --scenario saturation --seed 29 --acc-width 20 --max-m 3
integ_bts_sat_acc20_m3_VERILATOR := $(INTEG_VERILATOR)

# combined sums clamping in the search alone, which sets the saturation flag
TESTS += integ_bts_search_clamp_acc20
integ_bts_search_clamp_acc20_TOP := tb_yf_ext_integ
integ_bts_search_clamp_acc20_FILES := $(INTEG_FILES)
integ_bts_search_clamp_acc20_ARGS := -GACC_WIDTH=20 -GMAX_M=5 +scenario=vectors +seed=30
integ_bts_search_clamp_acc20_GEN := $(INTEG_MODEL_GEN) --scenario search_clamp --seed 30 --acc-width 20 --max-m 5
integ_bts_search_clamp_acc20_VERILATOR := $(INTEG_VERILATOR)

# near-full-scale prompts whose hypotheses differ in power by at most 4
TESTS += integ_bts_exact_acc32
integ_bts_exact_acc32_TOP := tb_yf_ext_integ
integ_bts_exact_acc32_FILES := $(INTEG_FILES)
integ_bts_exact_acc32_ARGS := -GACC_WIDTH=32 -GMAX_M=5 +scenario=vectors +seed=31
integ_bts_exact_acc32_GEN := $(INTEG_MODEL_GEN) --scenario exact --seed 31 --acc-width 32 --max-m 5
integ_bts_exact_acc32_VERILATOR := $(INTEG_VERILATOR)

TESTS += integ_bts_exact_acc20_m2
integ_bts_exact_acc20_m2_TOP := tb_yf_ext_integ
integ_bts_exact_acc20_m2_FILES := $(INTEG_FILES)
integ_bts_exact_acc20_m2_ARGS := -GACC_WIDTH=20 -GMAX_M=2 +scenario=vectors +seed=32
integ_bts_exact_acc20_m2_GEN := $(INTEG_MODEL_GEN) --scenario exact --seed 32 --acc-width 20 --max-m 2
integ_bts_exact_acc20_m2_VERILATOR := $(INTEG_VERILATOR)

# FLL pairs of data channels stop at block edges, which carry the bit edges
TESTS += integ_fll_edges
integ_fll_edges_TOP := tb_yf_ext_integ
integ_fll_edges_FILES := $(INTEG_FILES)
integ_fll_edges_ARGS := -GACC_WIDTH=24 +scenario=vectors +seed=31
integ_fll_edges_GEN := $(INTEG_MODEL_GEN) --scenario fll_edges --seed 31 --acc-width 24 --dumps 3000
integ_fll_edges_VERILATOR := $(INTEG_VERILATOR)

# a clearing write of INTEG_DUMPS in the cycle a dump is taken
TESTS += integ_clear
integ_clear_TOP := tb_yf_ext_integ
integ_clear_FILES := $(INTEG_FILES)
integ_clear_ARGS := -GACC_WIDTH=24 +scenario=clear +seed=9
integ_clear_VERILATOR := $(INTEG_VERILATOR)

# a parameter word written in the cycle before a dump of its channel and bank is taken
TESTS += integ_prm_next_cycle
integ_prm_next_cycle_TOP := tb_yf_ext_integ
integ_prm_next_cycle_FILES := $(INTEG_FILES)
integ_prm_next_cycle_ARGS := -GACC_WIDTH=24 +scenario=prm_next_cycle +seed=40
integ_prm_next_cycle_VERILATOR := $(INTEG_VERILATOR)
