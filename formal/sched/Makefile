# Run from the repository root: make -f formal/sched/Makefile
OUT    ?= build/formal/sched
PYTHON ?= python3
SBY    ?= sby

COMMON  := rtl/common/yf_ram_pkg.sv rtl/common/yf_ram_1r1w.sv rtl/common/yf_fifo.sv
SOURCES := rtl/pkg/yf_pkg.sv rtl/sched/yf_update_sched.sv formal/sched/yf_update_sched_formal.sv

.PHONY: formal-sched FORCE

formal-sched: $(OUT)/status
	@cat $<
	@grep -q '^PASS' $<

$(OUT)/status: FORCE
	rm -rf $(OUT); mkdir -p $(OUT)/src
	$(PYTHON) formal/strip_sva.py $(OUT)/src $(COMMON)
	cp $(SOURCES) formal/sched/yf_update_sched.sby $(OUT)/src/
	mv $(OUT)/src/yf_update_sched.sby $(OUT)/
	cd $(OUT) && $(SBY) -f yf_update_sched.sby bound > sby.log 2>&1 || true
	cp $(OUT)/yf_update_sched_bound/status $@ 2>/dev/null || echo 'FAIL no status' > $@

FORCE:
