# REFERENCE MODEL SELF-CHECK
# The generator runs the check and fails the test on any failed item. The
# testbench then reports every item of the result file.
TESTS                 += model_selfcheck
model_selfcheck_TOP   := tb_model_selfcheck
model_selfcheck_FILES := dv/tb/model/tb_model_selfcheck.sv
model_selfcheck_ARGS  := +seed=1
model_selfcheck_GEN   := $(PYTHON) dv/model/selfcheck.py --out $$TEST_DIR
