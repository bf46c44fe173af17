# BINARY32 FUSED MULTIPLY-ADD
KF_FMA_FILES := rtl/kf/yf_kf_pkg.sv rtl/common/yf_delay_check.sv rtl/kf/yf_kf_fma.sv rtl/sim_macros.f dv/tb/kf_fma/tb_yf_kf_fma.sv
KF_FMA_GEN   := $(PYTHON) dv/tb/kf_fma/gen_fma_vectors.py --out $$TEST_DIR

# special classes and boundaries
TESTS                 += kf_fma_directed
kf_fma_directed_TOP   := tb_yf_kf_fma
kf_fma_directed_FILES := $(KF_FMA_FILES)
kf_fma_directed_ARGS  := +seed=1
kf_fma_directed_GEN   := $(KF_FMA_GEN) --set directed --seed 1

# random bit patterns, cancellation and products near the addend
TESTS               += kf_fma_random
kf_fma_random_TOP   := tb_yf_kf_fma
kf_fma_random_FILES := $(KF_FMA_FILES)
kf_fma_random_ARGS  := +seed=2
kf_fma_random_GEN   := $(KF_FMA_GEN) --set random --seed 2 --count 120000
