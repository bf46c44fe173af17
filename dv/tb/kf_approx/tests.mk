# FILTER PROGRAM APPROXIMATIONS
# The generator runs the program's sin, cos, sinc and sinc slope on arrays in
# binary32 and fails the test when a largest error plus 5e-8, the allowance for
# the inputs that the sweep skips, exceeds the error the specification states.
TESTS             += kf_approx
kf_approx_TOP     := tb_model_selfcheck
kf_approx_FILES   := dv/tb/model/tb_model_selfcheck.sv
kf_approx_ARGS    := +seed=1
kf_approx_GEN     := $(PYTHON) dv/tb/kf_approx/check_approx.py --out $$TEST_DIR --seed 1
