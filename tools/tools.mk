# SIMULATOR
SIM_TAG := poppy
SIM     := poppy

# $(1) flat file list, $(2) top, $(3) compile options, $(4) plusargs, $(5) threads of the run
# A run takes one thread unless the test asks for more, because further threads cost CPU time and
# gain no wall time while make keeps every core busy. Runs keep their compiled designs in a cache
# of the build folder.
SIM_CACHE = $(abspath $(BUILD))/simcache
sim_build = $(SIM) sim --lint-only --timescale $(TEST_TIMESCALE) -f $(1) --top $(2) $(3)
sim_run   = $(SIM) sim --timescale $(TEST_TIMESCALE) -f $(1) --top $(2) $(3) --seed 1 \
  --threads $(or $(5),1) --cache $(SIM_CACHE) $(4)

# Poppy keys its cache by the command line, so a test's own list path compiles the design again.
# The unit tests therefore read one copy per list content (sim_list). The copy is dated a minute
# back and never rewritten, because a design compiled from a list that changed within the last
# second or so is kept in a form that compiles most of it again on every later run. The cached
# form follows the last run that used it, so runs of different tests on one entry can still
# compile much of it again, which is why the top-level runs keep their own lists.
# $(1) flat file list: prints the path of the shared copy
sim_list = $$(list=$(SIM_CACHE)/lists/$$(md5sum < $(1) | cut -c 1-16).f; \
  [ -f $$list ] || { mkdir -p $(SIM_CACHE)/lists && cp $(1) $$list.$$$$ && \
  touch -d '1 minute ago' $$list.$$$$ && ln $$list.$$$$ $$list 2> /dev/null; rm -f $$list.$$$$; }; echo $$list)

# SYNTHESIS
SYN          := gatesyn
SYN_LIB_DIR  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_MACROS   := $(patsubst rtl/macros/%.sv,%,$(wildcard rtl/macros/fake*.sv))
SYN_LIBS     := $(wildcard $(foreach group,AO INVBUF OA SIMPLE,$(SYN_LIB_DIR)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib.gz))
SYN_LIBS     += $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_LIBS     += $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS  ?= $(shell nproc)

# The standard-cell libraries come first because the first one sets the time
# unit (ps); the macros' own libraries are in ns.
# Assertions are dropped by synthesis, so GUESS-109 stays a warning.
SYN_GUESS := --no-guess --allow GUESS-109

# $(1) top, $(2) parameters as -G words, $(3) output folder
syn_elab = $(SYN) $(SYN_GUESS) --run-record $(3)/record.json \
  lint --rules chip --portable --no-latches --clock i_clk --reset i_rst_n \
  --blackbox yf_clk_gate $(foreach model,$(SYN_MACROS),--ours rtl/macros/$(model).sv) \
  --top $(1) $(2) -f $(TOP_FILES)

syn_synth = $(SYN) $(SYN_GUESS) --run-record $(3)/record.json \
  --top $(1) $(2) $(foreach lib,$(SYN_LIBS),--lib $(lib)) \
  $(foreach cell,$(SYN_DONT_USE),--dont-use '$(cell)') --threads $(SYN_THREADS) \
  --reset i_rst_n --sdc syn/yf_top.sdc --same-polarity --stat $(3)/cells.txt -o $(3)/$(1).v -f $(TOP_FILES)

# $(1) output folder: judges the log and the run record
syn_check = $(PYTHON) tools/check_run.py $(1)

# TOOLS PRESENT
tools-check:
	@status=0; \
	for tool in $(SIM) $(SYN); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; status=1; }; \
	done; \
	[ -d "$(SYN_LIB_DIR)" ] || { echo "missing ASAP7 libraries in $(SYN_LIB_DIR)"; status=1; }; \
	exit $$status

.PHONY: tools-check

# LAYOUT
# The router runs the OpenROAD flow scripts in place of openroad. The flow's own synthesis
# step only copies the netlist that SYNTH_NETLIST_FILES names.
PNR         := laypnr
PNR_THREADS ?= 3

# $(1) run folder, $(2) top, $(3) netlist, $(4) flow variables of this run
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) PNR_HOME=$(CURDIR) PNR_TOP=$(2) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_THREADS) $(4)

# $(1) run folder, $(2) top: judges the flow's reports
pnr_check = $(PYTHON) tools/check_pnr.py $(1) $(2)

# GATE-LEVEL SIMULATION
# The platform's cell models without their timing blocks, and the project's macro models.
GATE_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS    := $(wildcard $(GATE_MODEL_DIR)/asap7sc7p5t_*_RVT_TT_*.v) $(GATE_MODEL_DIR)/empty.v

# $(1) netlist, $(2) testbench, $(3) top of the testbench
gate_sim = $(SIM) sim --timescale $(TEST_TIMESCALE) -nospecify $(GATE_MODELS) -f $(SIM_MACROS) \
  $(1) $(2) --top $(3)

# $(1) netlist and wrapper, $(2) flat file list of the testbench with the macro models, $(3) top,
# $(4) compile options, $(5) plusargs, $(6) threads
gate_run = $(SIM) sim --timescale $(TEST_TIMESCALE) -nospecify $(GATE_MODELS) $(1) -f $(2) --top $(3) $(4) \
  --seed 1 --threads $(6) $(5)

# EQUIVALENCE
# eqcheck refuses inputs in its working folder and paths through links, so it runs in the
# real folder with the reference and the netlist one folder below.
EQ := eqcheck

# $(1) folder, $(2) top, $(3) routed netlist, $(4) parameters as -G words
pnr_eq = rm -rf $(1) && mkdir -p $(1)/in && \
  $(SYN) $(SYN_GUESS) ref --top $(2) $(4) $(foreach lib,$(SYN_LIBS),--lib $(lib)) -o $(1)/in/ref.v \
    --findings $(1)/in/findings.txt -f $(TOP_FILES) > $(1)/ref.log 2>&1 && \
  cp $(3) $(1)/in/net.v && \
  $(PYTHON) tools/eq_job.py $(1) $(2) $(SYN_LIBS) && \
  cd $$(realpath $(1)) && $(EQ) --config job.yaml > eq.log 2>&1
