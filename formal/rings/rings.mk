# Record-ring pointer proof. Run from the repository root with make -f formal/rings/rings.mk,
# or include it in another makefile.
BUILD       ?= build
PYTHON      ?= python3
SBY         ?= sby
RINGS_OUT   := $(BUILD)/formal/rings
RINGS_TASKS ?= prove_tiny prove bound_full cover_tiny
RINGS_SRC   := rtl/pkg/yf_pkg.sv rtl/host/yf_host_pkg.sv formal/rings/yf_rings_formal.sv

.PHONY: formal-rings

# The proof front end takes no concurrent assertions, so the ring writer is
# read from a copy without them. A task passes only on a PASS status.
formal-rings:
	@rm -rf $(RINGS_OUT); mkdir -p $(RINGS_OUT)/src
	@$(PYTHON) formal/strip_sva.py $(RINGS_OUT)/src rtl/host/yf_host_rec_wr.sv
	@! grep -q 'assert property' $(RINGS_OUT)/src/yf_host_rec_wr.sv
	@cp $(RINGS_SRC) $(RINGS_OUT)/src/
	@cp formal/rings/rings.sby $(RINGS_OUT)/
	@status=0; \
	for task in $(RINGS_TASKS); do \
	  (cd $(RINGS_OUT) && TMPDIR=/tmp $(SBY) -f rings.sby $$task > $$task.log 2>&1); \
	  result=$$(cat $(RINGS_OUT)/rings_$$task/status 2>/dev/null || echo "ERROR no status"); \
	  echo "rings $$task: $$result"; \
	  [ "$${result%% *}" = PASS ] || status=1; \
	done; \
	exit $$status
