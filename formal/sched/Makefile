# Run from the repository root: make -f formal/sched/Makefile
OUT    ?= build/formal/sched
PYTHON ?= python3
SBY    ?= sby
TASKS  := bound service order bound_cover filter filter_cover

COMMON  := rtl/common/yf_ram_pkg.sv rtl/common/yf_ram_1r1w.sv rtl/common/yf_fifo.sv
SOURCES := rtl/pkg/yf_pkg.sv rtl/sched/yf_update_sched.sv formal/sched/yf_update_sched_formal.sv \
           formal/sched/yf_sched_filter_formal.sv formal/sched/fakeregfile_64x64.sv

.PHONY: formal-sched FORCE

# Every task must pass, and a task without a status fails.
formal-sched: $(OUT)/status
	@cat $<
	@test "$$(grep -c '^PASS' $<)" = "$(words $(TASKS))"

$(OUT)/status: FORCE
	@rm -rf $(OUT); mkdir -p $(OUT)/src
	@$(PYTHON) formal/strip_sva.py $(OUT)/src $(COMMON)
	@cp $(SOURCES) formal/sched/yf_update_sched.sby $(OUT)/src/
	@mv $(OUT)/src/yf_update_sched.sby $(OUT)/
	@cd $(OUT) && $(SBY) --sequential -f yf_update_sched.sby $(TASKS) > sby.log 2>&1 || true
	@for task in $(TASKS); do \
	  status=$$(cat $(OUT)/yf_update_sched_$$task/status 2>/dev/null || echo 'FAIL no status'); \
	  echo "$$task $$status"; \
	done > $@
	@sed -i 's/^\([a-z_]*\) \(.*\)$$/\2 (\1)/' $@

FORCE:
