KF_DIV_FILES := rtl/kf/yf_kf_pkg.sv rtl/common/yf_delay_check.sv rtl/kf/yf_kf_div.sv dv/tb/kf_div/tb_yf_kf_div.sv
KF_DIV_GEN   := $(PYTHON) dv/tb/kf_div/gen_div_vectors.py --out $$TEST_DIR

# SPECIAL OPERANDS AND BOUNDARIES
TESTS                 += kf_div_directed
kf_div_directed_TOP   := tb_yf_kf_div
kf_div_directed_FILES := $(KF_DIV_FILES)
kf_div_directed_ARGS  := +seed=1
kf_div_directed_GEN   := $(KF_DIV_GEN) --set directed --seed 1

# RANDOM OPERANDS
TESTS               += kf_div_random
kf_div_random_TOP   := tb_yf_kf_div
kf_div_random_FILES := $(KF_DIV_FILES)
kf_div_random_ARGS  := +seed=2
kf_div_random_GEN   := $(KF_DIV_GEN) --set random --count 120000 --seed 2
