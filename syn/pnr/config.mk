# LAYOUT SETTINGS
# The netlist comes from synthesis (SYNTH_NETLIST_FILES, set by the make target), so these
# settings start at the floorplan.
export PLATFORM    = asap7
export DESIGN_NAME = $(PNR_TOP)
export SDC_FILE    = $(PNR_HOME)/syn/yf_top.sdc

# CORNERS
# Setup and hold are both checked at the slow and the fast corner.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The macros have a single liberty view, which serves both corners.
PNR_MACROS            = fakeram7_128x64 fakeram7_256x32 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The router left thousands of violations on M4 beside the macros' pins with a 2 um halo, so
# the halo keeps standard cells 5 um away and leaves those tracks to the macros' nets.
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export CORE_MARGIN       = 2

# The reset reaches every register without buffers until placement, so no timing repair
# runs before placement. Synthesis leaves no buffers to remove.
export REMOVE_ABC_BUFFERS = 1

# TIMING REPAIR
export HOLD_SLACK_MARGIN  ?= 10
export SETUP_SLACK_MARGIN ?= 0

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/syn/pnr/corner_report.tcl
