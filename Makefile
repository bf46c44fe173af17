SHELL          := bash
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_COLUMNS := 100
BUILD          := build
TOP_FILES      := rtl/yf_top.f
SIM_MACROS     := rtl/sim_macros.f
LINT_WAIVERS   := rtl/lint_waivers.vlt
LINT_TOPS      ?= yf_top
LINT_BUILDS    ?= NUM_LANES=2 NUM_LANES=4 NUM_LANES=16 NUM_LANES=2,MAX_M=1,ACC_WIDTH=20 NUM_LANES=4,MAX_M=3,ACC_WIDTH=32
LINT_UNITS     ?= $(foreach top,yf_acq_fft_fwd yf_acq_fft_inv,$(foreach width,2 8 19,$(top):rtl/acq/fft.f:IN_W=$(width)))
LINT_UNIT_FILES := rtl/pkg/yf_pkg.sv rtl/common/common.f
ELAB_TOP       ?= yf_top
ELAB_PARAMS    ?=
SYNTH_TOP      ?= yf_top
SYNTH_PARAMS   ?=
PNR_TOP        ?= yf_timebase
PNR_PARAMS     ?=
PNR_SETTINGS   ?=
GATE_TOP       ?= yf_timebase
TEST_TIMEOUT   ?= 600
MUTANT_TIMEOUT ?= 300
VERILATOR_JOBS ?= 2
VERILATOR_TOP_JOBS ?= $(VERILATOR_JOBS)
VERILATOR_OPT  ?= -O3 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2"
VERILATOR_UNIT_OPT  ?= -MAKEFLAGS VM_PARALLEL_BUILDS=0 -MAKEFLAGS OPT_FAST=-Og
VERILATOR_SPEED_OPT ?= -MAKEFLAGS OPT_FAST=-O1
VERILATOR_QUICK_OPT ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"
TEST_TIMESCALE := 1ns/1ps
COVERAGE       ?=
COVER_CONFIG   := dv/coverage.vlt
COVER_BUILD    := $(if $(COVERAGE),--coverage-line --coverage-user $(COVER_CONFIG))
COVER_RUN      := $(if $(COVERAGE),+verilator+coverage+file+coverage.dat)
# A coverage run that passes but leaves no coverage file fails.
COVER_CHECK     = $(if $(COVERAGE),if [ "$$(cat $@)" = PASS ] && [ ! -s $(@D)/coverage.dat ]; then \
                    echo "FAIL no coverage file" > $@; echo "$*: FAIL no coverage file" >&2; fi)

include tools/tools.mk
include dv/tests.mk
include formal/formal.mk

.PHONY: all lint test coverage elab synth pnr pnr-eq gate-reset mutants times clean FORCE
.SECONDARY:
.DEFAULT_GOAL := all

all: lint test elab

# LINT
# A build is a comma-separated list of top parameters, or the word default.
# A unit entry of LINT_UNITS is top:file list:build, for units and widths that the yf_top builds
# do not reach. The list is linted after the block package and the common units, each file once.
# The generated filter program and the acquisition and notch tables must match their generators,
# and every RTL file must be in the formatter's form at 100 columns.
lint:
	@mkdir -p $(BUILD)/lint; { time { ( status=0; \
	$(PYTHON) rtl/kf/kf_asm.py rtl/kf/filter.kasm --check rtl/kf/yf_kf_program_pkg.sv || status=1; \
	$(PYTHON) rtl/acq/gen_twiddle.py --check || status=1; \
	$(PYTHON) rtl/cond/gen_cond_tables.py --check || status=1; \
	$(PYTHON) rtl/acq/gen_acq_tables.py --check || status=1; \
	$(PYTHON) sw/check_header.py || status=1; \
	for file in $$(find rtl -name '*.sv' | sort); do \
	  $(VERIBLE_FORMAT) --column_limit=$(FORMAT_COLUMNS) --failsafe_success=false $$file \
	    > $(BUILD)/lint/form.sv 2> /dev/null && cmp -s $(BUILD)/lint/form.sv $$file \
	    || { echo "not in the formatter's form: $$file"; status=1; }; \
	done; \
	for top in $(LINT_TOPS); do \
	  for build in $(LINT_BUILDS); do \
	    params=""; \
	    [ "$$build" = default ] || params=$$(echo "$$build" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	    echo "lint $$top $$build"; \
	    $(VERILATOR) --lint-only --quiet -Wall --top-module $$top $$params \
	      $(LINT_WAIVERS) -f $(TOP_FILES) -f $(SIM_MACROS) || status=1; \
	    $(SLANG) -q -Werror --top $$top $$params -f $(TOP_FILES) -f $(SIM_MACROS) || status=1; \
	  done; \
	done; \
	mkdir -p $(BUILD)/lint; \
	for unit in $(LINT_UNITS); do \
	  IFS=: read -r top list build <<< "$$unit"; \
	  params=$$(echo "$$build" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' '); \
	  echo "lint $$top $$build"; \
	  files=$(BUILD)/lint/$$top.f; \
	  if ! $(PYTHON) dv/flist.py $(LINT_UNIT_FILES) $$list $(SIM_MACROS) > $$files; then status=1; continue; fi; \
	  $(VERILATOR) --lint-only --quiet -Wall --top-module $$top $$params $(LINT_WAIVERS) -f $$files || status=1; \
	  $(SLANG) -q -Werror --top $$top $$params -f $$files || status=1; \
	done; \
	[ $$status = 0 ] && echo "lint passed" || echo "lint failed"; \
	exit $$status ) 2>&3; }; } 3>&2 2> $(BUILD)/lint/lint.time

# ELABORATION AND SYNTHESIS
elab:
	@rm -rf $(BUILD)/elab; mkdir -p $(BUILD)/elab
	@{ time $(call syn_elab,$(ELAB_TOP),$(addprefix -G ,$(ELAB_PARAMS)),$(BUILD)/elab) \
	  > $(BUILD)/elab/run.log 2>&1; } 2> $(BUILD)/elab/elab.time; echo $$? > $(BUILD)/elab/rc
	@$(call syn_check,$(BUILD)/elab)

synth:
	@rm -rf $(BUILD)/synth; mkdir -p $(BUILD)/synth
	@$(call syn_synth,$(SYNTH_TOP),$(addprefix -G ,$(SYNTH_PARAMS)),$(BUILD)/synth) \
	  > $(BUILD)/synth/run.log 2>&1; echo $$? > $(BUILD)/synth/rc
	@$(call syn_check,$(BUILD)/synth)

# LAYOUT
# Synthesis of one unit, then placement and routing at both corners. The run is outside
# make test because it takes minutes for a small unit. PNR_SETTINGS holds flow variables
# for one run, such as CORE_UTILIZATION=30.
PNR_DIR = $(BUILD)/pnr/$(PNR_TOP)

pnr:
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)/synth $(PNR_DIR)/flow
	@$(call syn_synth,$(PNR_TOP),$(addprefix -G ,$(PNR_PARAMS)),$(PNR_DIR)/synth) \
	  > $(PNR_DIR)/synth/run.log 2>&1; echo $$? > $(PNR_DIR)/synth/rc
	@$(call syn_check,$(PNR_DIR)/synth)
	@$(call pnr_flow,$(PNR_DIR)/flow,$(PNR_TOP),$(PNR_DIR)/synth/$(PNR_TOP).v,$(PNR_SETTINGS)) \
	  > $(PNR_DIR)/flow/run.log 2>&1; echo $$? > $(PNR_DIR)/flow/rc
	@$(call pnr_check,$(PNR_DIR)/flow,$(PNR_TOP))

# EQUIVALENCE OF THE ROUTED NETLIST
# The routed netlist of the last make pnr of PNR_TOP against the RTL, with the same
# PNR_PARAMS.
EQ_DIR = $(BUILD)/eq/$(PNR_TOP)

pnr-eq:
	@if [ ! -f $(PNR_DIR)/flow/results/asap7/$(PNR_TOP)/base/6_final.v ]; then \
	  echo "FAIL no routed netlist, run make pnr PNR_TOP=$(PNR_TOP)"; exit 1; fi
	@$(call pnr_eq,$(EQ_DIR),$(PNR_TOP),$(PNR_DIR)/flow/results/asap7/$(PNR_TOP)/base/6_final.v,$(addprefix -G ,$(PNR_PARAMS))); \
	rc=$$?; echo "pnr-eq $(PNR_TOP): $$([ $$rc = 0 ] && echo PASS || echo FAIL exit $$rc)"; exit $$rc

# GATE-LEVEL RESET
# A netlist of GATE_TOP starts from unknown values, and every control output must be known after
# reset. The netlist is that of the last make pnr of GATE_TOP unless GATE_NETLIST names another,
# such as $(BUILD)/synth/yf_top.v from make synth.
GATE_DIR      = $(BUILD)/gate/$(GATE_TOP)
GATE_NETLIST ?= $(BUILD)/pnr/$(GATE_TOP)/synth/$(GATE_TOP).v

gate-reset:
	@rm -rf $(GATE_DIR); mkdir -p $(GATE_DIR)
	@if [ ! -f $(GATE_NETLIST) ]; then \
	  echo "FAIL no netlist $(GATE_NETLIST), run make pnr PNR_TOP=$(GATE_TOP) or make synth"; exit 1; fi
	@$(PYTHON) dv/gate/gen_reset_tb.py $(GATE_NETLIST) $(GATE_TOP) $(GATE_DIR)/tb_reset_x.sv
	@{ time $(call gate_sim,$(GATE_NETLIST),$(GATE_DIR)/tb_reset_x.sv,tb_reset_x) > $(GATE_DIR)/run.log 2>&1; } \
	  2> $(GATE_DIR)/run.time; \
	rc=$$?; \
	if [ $$rc != 0 ]; then echo "FAIL exit $$rc"; \
	elif grep -q '^YF_TB PASS' $(GATE_DIR)/run.log; then echo "PASS"; \
	else echo "FAIL checks"; fi > $(GATE_DIR)/status
	@grep -h "^data outputs" $(GATE_DIR)/run.log || true
	@echo "time: $$(cat $(GATE_DIR)/run.time)"
	@echo "gate-reset $(GATE_TOP): $$(cat $(GATE_DIR)/status)"; [ "$$(cat $(GATE_DIR)/status)" = PASS ]

# GATE-LEVEL TEST
# One top-level test against the netlist of make synth of yf_top, outside make test. The netlist
# stands under a wrapper with the RTL's name and parameters (dv/gate/gen_gate_top.py). It is flat,
# so a test that holds the update or dump handshake inside the block cannot run on it and fails.
# The run prints its cycle count every 10,000 cycles, and run.time holds its wall, user and
# system seconds.
GATE_TEST          ?= top_one_channel
GATE_TEST_NETLIST  ?= $(BUILD)/synth/yf_top.v
GATE_TEST_PARAMS   ?= NUM_LANES=2
GATE_TEST_TIMEOUT  ?= 2400
GATE_TEST_THREADS  ?= 1
GATE_TEST_DIR       = $(BUILD)/gate_test/$(GATE_TEST)
GATE_TEST_PLUSARGS  = $(filter +%,$($(GATE_TEST)_ARGS)) +test_dir=$(abspath $(GATE_TEST_DIR))

.PHONY: gate-test
gate-test:
	@rm -rf $(GATE_TEST_DIR); mkdir -p $(GATE_TEST_DIR)
	@if [ "$($(GATE_TEST)_TOP)" != tb_top ]; then echo "FAIL $(GATE_TEST) is not a top-level test"; exit 1; fi
	@if [ ! -f $(GATE_TEST_NETLIST) ]; then \
	  echo "FAIL no netlist $(GATE_TEST_NETLIST), run make synth SYNTH_PARAMS=$(GATE_TEST_PARAMS)"; exit 1; fi
	@$(PYTHON) dv/flist.py +incdir+dv/tb/common $(filter-out $(TOP_FILES),$($(GATE_TEST)_FILES)) \
	  > $(GATE_TEST_DIR)/files.f
	@(export TEST_DIR=$(abspath $(GATE_TEST_DIR)); $($(GATE_TEST)_GEN)) > $(GATE_TEST_DIR)/prep.log 2>&1 || \
	  { echo "gate-test $(GATE_TEST): FAIL generator"; exit 1; }
	@if grep -Eq '^(hold_update|hold_dumps|reset_on 3) ' $(GATE_TEST_DIR)/config_*.txt; then \
	  echo "gate-test $(GATE_TEST): FAIL the test reaches inside the block"; exit 1; fi
	@$(PYTHON) dv/gate/gen_gate_top.py $(GATE_TEST_NETLIST) rtl/yf_top.sv $(GATE_TEST_DIR) $(GATE_TEST_PARAMS)
	@cd $(GATE_TEST_DIR) && { time timeout -k 10 $(GATE_TEST_TIMEOUT) $(call gate_run,netlist.v yf_top.sv,files.f,\
	  $($(GATE_TEST)_TOP),$(filter-out +%,$($(GATE_TEST)_ARGS)),$(GATE_TEST_PLUSARGS),$(GATE_TEST_THREADS)) \
	  > run.log 2>&1; } 2> run.time; \
	rc=$$?; \
	$(call judge_log,run.log) > status
	@grep -h "^gate cycles" $(GATE_TEST_DIR)/run.log | tail -1 || true
	@echo "time: $$(cat $(GATE_TEST_DIR)/run.time)"
	@echo "gate-test $(GATE_TEST): $$(cat $(GATE_TEST_DIR)/status)"; [ "$$(cat $(GATE_TEST_DIR)/status)" = PASS ]

# TESTS
# Each test runs in the simulator and in Verilator, from its own folder.
# A status file holds PASS or FAIL with the reason. Every build and run leaves
# a .time file beside its log with its wall, user and system seconds, which
# make times lists.
TEST_SIMS := $(SIM_TAG) verilator
TEST_DIR   = $(BUILD)/test/$*
COMPILE    = $(filter-out +%,$($*_ARGS))
PLUSARGS   = $(filter +%,$($*_ARGS)) +test_dir=$(abspath $(TEST_DIR))
FLAT_LIST  = $(abspath $(TEST_DIR))/files.f
export TIMEFORMAT := %R %U %S

define judge_build
if [ $$rc = 124 ] || [ $$rc = 137 ]; then echo "FAIL timeout"; else echo "FAIL build"; fi > $@
endef

# The verdict of a run from its exit code and the log named by the argument. A testbench that
# counted a failed check prints YF_TB FAIL and ends with $fatal, so its exit code is 1.
define judge_log
if [ $$rc = 124 ] || [ $$rc = 137 ]; then echo "FAIL timeout"; \
elif grep -q WATCHDOG $(1); then echo "FAIL watchdog"; \
elif [ $$rc = 1 ] && grep -q '^YF_TB FAIL' $(1); then echo "FAIL checks"; \
elif [ $$rc != 0 ]; then echo "FAIL exit $$rc"; \
elif grep -q '^YF_TB FAIL' $(1); then echo "FAIL checks"; \
elif grep -q '^YF_TB PASS' $(1); then echo "PASS"; \
else echo "FAIL no result line"; fi
endef

judge_run = $(call judge_log,$(@D)/run.log) > $@

# The wall-clock limit of a test's runs in seconds: its own TIMEOUT setting (dv/tests.mk) where
# that is larger than TEST_TIMEOUT, so a longer TEST_TIMEOUT on the command line raises them all.
# Builds keep TEST_TIMEOUT, because tests share them.
run_limit = $$(( $(or $($(1)_TIMEOUT),0) > $(TEST_TIMEOUT) ? $(or $($(1)_TIMEOUT),0) : $(TEST_TIMEOUT) ))
strip_digits = $(foreach digit,0 1 2 3 4 5 6 7 8 9,$(eval stripped := $(subst $(digit),,$(stripped))))
not_number = $(eval stripped := $(1))$(strip $(call strip_digits)$(stripped))
bad_limits := $(strip $(foreach test,$(TESTS) $(LONG_TESTS),$(if $(call not_number,$($(test)_TIMEOUT)),$(test))))
$(if $(bad_limits),$(error TIMEOUT is not a whole number of seconds: $(bad_limits)))

$(BUILD)/test/%/prep.status: FORCE
	@rm -rf $(TEST_DIR); mkdir -p $(TEST_DIR)
	@if [ -z "$($*_TOP)" ]; then echo "FAIL not registered" > $@; \
	elif ! $(PYTHON) dv/flist.py +incdir+dv/tb/common $($*_FILES) > $(TEST_DIR)/files.f 2> $(TEST_DIR)/prep.log; then \
	  echo "FAIL file list" > $@; \
	else \
	  { time { (export TEST_DIR=$(abspath $(TEST_DIR)); $(or $($*_GEN),true)) >> $(TEST_DIR)/prep.log 2>&1; }; } \
	    2> $(TEST_DIR)/prep.time; \
	  if [ $$? = 0 ]; then echo PASS; else echo "FAIL generator"; fi > $@; fi

# Unit tests read the simulator's shared copy of their file list (sim_list, tools/tools.mk), so
# tests of one unit design reuse its compiled form. The top-level tests keep their own list.
SIM_LIST = $(if $(call top_build,$*),$(FLAT_LIST),$(call sim_list,$(FLAT_LIST)))

$(BUILD)/test/%/$(SIM_TAG)/status: $(BUILD)/test/%/prep.status FORCE
	@mkdir -p $(@D); echo "$*: $(SIM_TAG)"
	@if [ "$$(cat $<)" != PASS ]; then cp $< $@; exit 0; fi; \
	{ time timeout -k 10 $(TEST_TIMEOUT) $(call sim_build,$(SIM_LIST),$($*_TOP),$(COMPILE)) \
	  > $(@D)/build.log 2>&1; } 2> $(@D)/build.time; rc=$$?; \
	if [ $$rc != 0 ]; then $(judge_build); exit 0; fi; \
	cd $(@D) && { time timeout -k 10 $(call run_limit,$*) \
	  $(call sim_run,$(SIM_LIST),$($*_TOP),$(COMPILE),$(PLUSARGS),$($*_THREADS)) > run.log 2>&1; } 2> run.time; \
	rc=$$?; cd $(CURDIR); \
	$(judge_run)

# Tests with the same top, build options and files share one Verilator build, named
# after the first of them, and each test runs the shared binary in its own folder.
# The signature of a build is made fit for a variable name.
empty :=
space := $(empty) $(empty)
vsig = $(subst $(space),|,$(subst =,~,$(subst :,^,$(strip \
  $($(1)_TOP) $(filter-out +%,$($(1)_ARGS)) / $($(1)_VERILATOR) / $($(1)_FILES)))))
$(foreach test,$(TESTS) $(LONG_TESTS),$(eval $(call vsig,$(test))_VTEST ?= $(test)))
$(foreach test,$(TESTS) $(LONG_TESTS),$(eval $(test)_VBUILD := $($(call vsig,$(test))_VTEST)))

# The C++ of the Verilator runtime is the same in every build, so ccache, where it is
# installed, compiles it once in a run. Verilator takes job slots from make's jobserver and
# loses them when the time limit kills it, which left a parallel run with three of eight
# slots, so it runs without the jobserver and with VERILATOR_JOBS jobs of its own.
VERILATOR_CCACHE ?= $(if $(shell command -v ccache),ccache)
VBUILD = $(BUILD)/vbuild/$*

# A unit model is compiled as one C++ file (VM_PARALLEL_BUILDS=0). Split into parts, each part
# and the two precompiled headers parse the runtime's headers again, which took up to half of the
# CPU time of a unit build. Unit models are compiled at -Og, the builds in VERILATOR_SPEED_BUILDS
# (dv/tests.mk) at -O1 and those in VERILATOR_QUICK_BUILDS without optimization. The top-level
# builds keep their parts and take VERILATOR_TOP_JOBS jobs, because the longest runs wait for them.
top_build = $(filter tb_top,$($(1)_TOP))
vjobs = $(if $(call top_build,$(1)),$(VERILATOR_TOP_JOBS),$(VERILATOR_JOBS))
vopt  = $(VERILATOR_OPT) $(if $(call top_build,$(1)),,$(VERILATOR_UNIT_OPT) \
  $(if $(filter $(1),$(VERILATOR_SPEED_BUILDS)),$(VERILATOR_SPEED_OPT)) \
  $(if $(filter $(1),$(VERILATOR_QUICK_BUILDS)),$(VERILATOR_QUICK_OPT)))
speed_unknown := $(filter-out $(foreach test,$(TESTS) $(LONG_TESTS),$($(test)_VBUILD)),$(VERILATOR_SPEED_BUILDS))
$(if $(speed_unknown),$(error VERILATOR_SPEED_BUILDS names no build: $(speed_unknown)))
$(if $(filter $(VERILATOR_QUICK_BUILDS),$(VERILATOR_SPEED_BUILDS)),\
  $(error builds both quick and speed: $(filter $(VERILATOR_QUICK_BUILDS),$(VERILATOR_SPEED_BUILDS))))
quick_unknown := $(filter-out $(foreach test,$(TESTS) $(LONG_TESTS),$($(test)_VBUILD)),$(VERILATOR_QUICK_BUILDS))
$(if $(quick_unknown),$(error VERILATOR_QUICK_BUILDS names no build: $(quick_unknown)))

# $(1) build, $(2) further options
verilate = env -u MAKEFLAGS -u MFLAGS CCACHE_DIR=$(abspath $(BUILD))/ccache timeout -k 10 $(TEST_TIMEOUT) \
  $(VERILATOR) --binary --timing --assert -j $(call vjobs,$(1)) \
  $(call vopt,$(1)) $(if $(VERILATOR_CCACHE),-MAKEFLAGS OBJCACHE=$(VERILATOR_CCACHE)) \
  --x-assign unique --x-initial unique --timescale $(TEST_TIMESCALE) $(COVER_BUILD) $($(1)_VERILATOR) \
  --Mdir $(abspath $(VBUILD))/obj -o sim --top-module $($(1)_TOP) \
  $(filter-out +%,$($(1)_ARGS)) -f $(abspath $(VBUILD))/files.f $(2) >> $(VBUILD)/build.log 2>&1

# A build in VERILATOR_PROFILE_BUILDS (dv/tests.mk) is compiled twice. The first model counts its
# branches and calls while it runs the build's first test for VERILATOR_PROFILE_CYCLES cycles,
# from its own generator output in the build folder, and the C++ is then compiled again with those
# counts. The profile run ends on the watchdog. A profile run that neither reaches its cycle count
# nor passes leaves a model without the profile, which is slower but the same, and says so.
PROFILE_DIR   = $(abspath $(VBUILD))/profile
profile_args  = $(filter-out +watchdog=%,$(filter +%,$($(1)_ARGS))) +watchdog=$(VERILATOR_PROFILE_CYCLES)
define profile_build
mkdir -p $(PROFILE_DIR) && \
$(call verilate,$*,-MAKEFLAGS USER_CPPFLAGS=-fprofile-generate -MAKEFLAGS USER_LDFLAGS=-fprofile-generate) && \
(export TEST_DIR=$(PROFILE_DIR); $(or $($*_GEN),true)) > $(PROFILE_DIR)/prep.log 2>&1 && \
{ (cd $(PROFILE_DIR) && timeout -k 10 $(TEST_TIMEOUT) $(abspath $(VBUILD))/obj/sim +verilator+rand+reset+2 \
    +verilator+seed+1 $(call profile_args,$*) +test_dir=$(PROFILE_DIR) > run.log 2>&1); \
  if grep -Eq 'WATCHDOG|^YF_TB PASS' $(PROFILE_DIR)/run.log && ls $(VBUILD)/obj/*.gcda > /dev/null 2>&1; then \
    profile='USER_CPPFLAGS=-fprofile-use\ -fprofile-partial-training\ -Wno-missing-profile'; \
  else \
    profile=; echo "verilator build for $*: the profile run ended early, the model is built without it" \
      | tee -a $(VBUILD)/build.log; \
  fi; \
  rm -f $(VBUILD)/obj/*.o $(VBUILD)/obj/*.a $(VBUILD)/obj/*.gch $(VBUILD)/obj/sim; \
  $(call verilate,$*,$${profile:+-MAKEFLAGS "$$profile"}); }
endef
profile_unknown := $(filter-out $(foreach test,$(TESTS) $(LONG_TESTS),$($(test)_VBUILD)),$(VERILATOR_PROFILE_BUILDS))
$(if $(profile_unknown),$(error VERILATOR_PROFILE_BUILDS names no build: $(profile_unknown)))

$(BUILD)/vbuild/%/status: FORCE
	@rm -rf $(VBUILD); mkdir -p $(VBUILD); echo "verilator build for $*"
	@if ! $(PYTHON) dv/flist.py +incdir+dv/tb/common $($*_FILES) > $(VBUILD)/files.f 2> $(VBUILD)/build.log; then \
	  echo "FAIL file list" > $@; exit 0; fi; \
	{ time { $(if $(filter $*,$(VERILATOR_PROFILE_BUILDS)),$(profile_build),$(call verilate,$*)); }; } \
	  2> $(VBUILD)/build.time; rc=$$?; \
	if [ $$rc != 0 ]; then $(judge_build); exit 0; fi; \
	echo PASS > $@

# Verilator starts every register at a random value, to find state that
# escapes reset; the other simulator starts it at x.
$(BUILD)/test/%/verilator/status: $(BUILD)/test/%/prep.status FORCE
	@mkdir -p $(@D); echo "$*: verilator"
	@if [ "$$(cat $<)" != PASS ]; then cp $< $@; exit 0; fi; \
	build=$(BUILD)/vbuild/$($*_VBUILD); \
	if [ "$$(cat $$build/status)" != PASS ]; then cp $$build/status $@; cp $$build/build.log $(@D)/; exit 0; fi; \
	cd $(@D) && { time timeout -k 10 $(call run_limit,$*) $(abspath $(BUILD))/vbuild/$($*_VBUILD)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+1 $(COVER_RUN) $(PLUSARGS) > run.log 2>&1; } 2> run.time; \
	rc=$$?; cd $(CURDIR); \
	$(judge_run); $(COVER_CHECK)

# Each test's run needs its build. The rules are written out per test, because a
# pattern prerequisite of second expansion made make start every build ahead of
# every test.
$(foreach test,$(TESTS) $(LONG_TESTS),\
  $(eval $(BUILD)/test/$(test)/verilator/status: $(BUILD)/vbuild/$($(test)_VBUILD)/status))

# The summary prints a verdict per test and ends with "N passed, N failed". A test listed under
# "Failing tests" in doc/known_issues.rst whose runs failed only on the checks that its entry names
# is KNOWN, counted in neither figure and named on a line of its own. Every other failure fails.
SUMMARY = $(PYTHON) dv/test_summary.py --build $(BUILD)/test --known doc/known_issues.rst

# RUN ORDER
# The top-level builds start first. The 16-lane runs follow, then one two-lane run in the
# simulator, which fills the simulator's cache of the two-lane design, then the other top-level
# runs, longest first by their span (--ms of the generator) with a Verilator millisecond counted
# as VERILATOR_WEIGHT of the simulator's. The unit tests come last, where their short runs fill
# the cores at the end of a parallel run.
VERILATOR_WEIGHT := 3
SIM_FIRST  := top_one_channel
FULL_TESTS := $(filter top_full_load%,$(TESTS))
TOP_TESTS  := $(filter-out $(FULL_TESTS),$(filter top_%,$(TESTS)))
TOP_SPANS  := printf '%s\n' $(foreach test,$(TOP_TESTS),'$(test) $($(test)_GEN)') | \
                awk '{ms = 0; for (i = 2; i < NF; i++) if ($$i == "--ms") ms = $$(i + 1); print ms, $$1}'
TOP_ORDER  := $(shell $(TOP_SPANS) | sort -s -k1,1 -rn | cut -d ' ' -f 2)
TOP_RUNS   := $(shell $(TOP_SPANS) | \
                awk '{print $$1 * $(VERILATOR_WEIGHT), $$2, "verilator"; print $$1, $$2, "$(SIM_TAG)"}' | \
                sort -s -k1,1 -rn | awk '{print "$(BUILD)/test/" $$2 "/" $$3 "/status"}')
UNIT_TESTS := $(filter-out top_%,$(TESTS))
TEST_ORDER := $(FULL_TESTS) $(SIM_FIRST) $(filter-out $(SIM_FIRST),$(TOP_ORDER)) $(UNIT_TESTS)
$(if $(filter-out $(TEST_ORDER),$(TESTS)),$(error tests missing from the run order: $(filter-out $(TEST_ORDER),$(TESTS))))
$(if $(filter $(SIM_FIRST),$(TOP_TESTS)),,$(error SIM_FIRST is not a top-level test: $(SIM_FIRST)))
TOP_BUILDS := $(sort $(foreach test,$(filter top_%,$(TESTS)),$(BUILD)/vbuild/$($(test)_VBUILD)/status))
SIM_FIRST_RUN := $(BUILD)/test/$(SIM_FIRST)/$(SIM_TAG)/status
test: $(TOP_BUILDS) $(foreach test,$(FULL_TESTS),$(foreach sim,$(TEST_SIMS),$(BUILD)/test/$(test)/$(sim)/status)) \
  $(SIM_FIRST_RUN) $(filter-out $(SIM_FIRST_RUN),$(TOP_RUNS)) \
  $(foreach test,$(UNIT_TESTS),$(foreach sim,$(TEST_SIMS),$(BUILD)/test/$(test)/$(sim)/status))

	@$(SUMMARY) --sims "$(TEST_SIMS)" $(TESTS)

# Under -j, make starts every job whose prerequisites are done as it walks the list, and comes
# back to a waiting run only after the whole walk, so every test's generator and every build
# would start ahead of the first run. In make test the generator of each test therefore waits for
# that of the test PREP_WINDOW places earlier, and a unit's Verilator build for the generator of
# its first test, which keeps the runs flowing in the order of the list.
# For the same reason, the other two-lane runs in the simulator and the unit tests' generators
# wait for the two-lane Verilator build, so that make reaches the long top-level runs in the
# order of the list once that build is done. A two-lane run in the simulator that starts before
# the cache is filled compiles the design again, at about 30 CPU-s more, so those runs also wait
# for the first.
PREP_WINDOW := 8
ifneq ($(filter test,$(MAKECMDGOALS)),)
prep_pad   := $(wordlist 1,$(PREP_WINDOW),- - - - - - - - - - - - - - - -)
prep_pairs := $(join $(addsuffix /,$(TEST_ORDER)),$(wordlist 1,$(words $(TEST_ORDER)),$(prep_pad) $(TEST_ORDER)))
$(foreach pair,$(filter-out %/-,$(prep_pairs)),$(eval \
  $(BUILD)/test/$(firstword $(subst /, ,$(pair)))/prep.status: | $(BUILD)/test/$(lastword $(subst /, ,$(pair)))/prep.status))
$(foreach build,$(sort $(foreach test,$(TESTS),$($(test)_VBUILD))),\
  $(if $(filter $(BUILD)/vbuild/$(build)/status,$(TOP_BUILDS)),,\
    $(eval $(BUILD)/vbuild/$(build)/status: | $(BUILD)/test/$(build)/prep.status)))
TWO_LANE_BUILD := $(BUILD)/vbuild/$($(SIM_FIRST)_VBUILD)/status
$(foreach test,$(filter-out $(SIM_FIRST),$(TOP_TESTS)),\
  $(if $(filter $($(SIM_FIRST)_VBUILD),$($(test)_VBUILD)),\
    $(eval $(BUILD)/test/$(test)/$(SIM_TAG)/status: | $(SIM_FIRST_RUN) $(TWO_LANE_BUILD))))
$(foreach test,$(UNIT_TESTS),$(eval $(BUILD)/test/$(test)/prep.status: | $(TWO_LANE_BUILD)))
endif

test-%: $(foreach sim,$(TEST_SIMS),$(BUILD)/test/%/$(sim)/status)
	@$(SUMMARY) --sims "$(TEST_SIMS)" $*

sim-%: $(BUILD)/test/%/$(SIM_TAG)/status
	@$(SUMMARY) --sims "$(SIM_TAG)" $*

verilator-%: $(BUILD)/test/%/verilator/status
	@$(SUMMARY) --sims verilator $*

# Wall and CPU time of every build and run in $(BUILD), the longest first.
times:
	@$(PYTHON) dv/time_table.py $(BUILD) --limit $(TEST_TIMEOUT) \
	  --limits "$(foreach test,$(TESTS) $(LONG_TESTS),$(if $($(test)_TIMEOUT),$(test)=$($(test)_TIMEOUT)))"

# COVERAGE
# Line and branch coverage of rtl/ from the Verilator runs of a make test with COVERAGE=1,
# which writes a coverage file into every test's folder. Exclusions, each with its reason, are
# in dv/coverage_exclusions.txt, and every point of COVER_POINTS must be hit.
# With COVERAGE set, make coverage waits for the Verilator run of every test of its list, so it can
# share one make call with make test under -j. Without it, the report reads the files as they are.
COVERAGE_TESTS ?= $(TESTS)
COVER_RUNS     := $(foreach test,$(filter $(COVERAGE_TESTS),$(TEST_ORDER)) \
                    $(filter-out $(TEST_ORDER),$(COVERAGE_TESTS)),$(BUILD)/test/$(test)/verilator/status)
COVER_POINTS   := c_integ_last_period_bit c_loop_false_lock_25hz_20ms c_lane_late_update \
                  c_lane_dropped_dump c_lane_aid_stamp_at_epoch c_ring_full \
                  c_lane_commit_at_dump c_lane_latch_at_epoch \
                  c_b_stall_tracking c_b_stall_raw_dump c_b_stall_measurement \
                  c_b_stall_acquisition c_b_stall_event c_r_stall_command \
                  c_reject_opcode c_reject_channel c_reject_busy c_reject_param c_reject_range \
                  c_reject_aid_order c_reject_aid_full c_reject_ho_armed c_reject_ho_source \
                  c_reject_ho_target c_reject_not_running c_reject_acq_busy c_reject_incomplete \
                  c_reject_short_code c_reject_mode c_reject_nonfinite

coverage: $(if $(COVERAGE),$(COVER_RUNS))
	@$(PYTHON) dv/coverage_report.py --build $(BUILD) --exclude dv/coverage_exclusions.txt \
	  --points "$(COVER_POINTS)" $(COVERAGE_TESTS)

# MUTANTS
mutants:
	@$(PYTHON) dv/mutants/run.py --units dv/mutants/units.txt --build $(BUILD)/mutants \
	  --timeout $(MUTANT_TIMEOUT)

clean:
	rm -rf $(BUILD)

FORCE:
