# Equivalence proofs of the mutants that survive every test. Run from the
# repository root with make -f formal/equiv/equiv.mk, or include it.
BUILD         ?= build
PYTHON        ?= python3
EQY           ?= eqy
EQUIV_OUT     := $(BUILD)/formal/equiv
EQUIV_MUTANTS ?= m012 m014
EQUIV_TIMEOUT ?= 1800

.PHONY: formal-equiv

# Each proof runs alone and passes only on eqy's PASS with every partition
# proved. A proof past EQUIV_TIMEOUT seconds is stopped and fails.
formal-equiv:
	@rm -rf $(EQUIV_OUT); mkdir -p $(EQUIV_OUT)
	@status=0; \
	for id in $(EQUIV_MUTANTS); do \
	  start=$$(date +%s); \
	  TMPDIR=/tmp $(PYTHON) formal/equiv/run_equiv.py $$id --out $(EQUIV_OUT) --eqy $(EQY) --timeout $(EQUIV_TIMEOUT) > $(EQUIV_OUT)/$$id.log 2>&1 || status=1; \
	  result=$$(cat $(EQUIV_OUT)/$$id/status 2>/dev/null || echo ERROR); \
	  echo "equiv $$id: $$result ($$(( $$(date +%s) - start )) s)"; \
	done; \
	exit $$status
