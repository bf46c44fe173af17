LANE_FILES := +incdir+dv/tb/corr rtl/corr/corr_lane.f rtl/sim_macros.f dv/tb/corr/tb_corr_model_pkg.sv \
  dv/tb/corr/tb_corr_lane.sv

# DIRECTED, EXPECTED VALUES FROM THE TESTBENCH MODEL
LANE_DIRECTED := gold_ca l5 mem taps_boc sat frame commit stamp load_cycle drop \
  stop_held load_report start_phase

define lane_directed
TESTS            += lane_$(1)
lane_$(1)_TOP    := tb_corr_lane
lane_$(1)_FILES  := $(LANE_FILES)
lane_$(1)_ARGS   := +test=$(1) +seed=1
endef
$(foreach t,$(LANE_DIRECTED),$(eval $(call lane_directed,$(t))))

lane_sat_ARGS := -GACC_WIDTH=20 +test=sat +seed=1

TESTS               += lane_frame_w20
lane_frame_w20_TOP   := tb_corr_lane
lane_frame_w20_FILES := $(LANE_FILES)
lane_frame_w20_ARGS  := -GACC_WIDTH=20 +test=frame +seed=2

TESTS               += lane_frame_w32
lane_frame_w32_TOP   := tb_corr_lane
lane_frame_w32_FILES := $(LANE_FILES)
lane_frame_w32_ARGS  := -GACC_WIDTH=32 +test=frame +seed=3

TESTS             += lane_commit_gaps
lane_commit_gaps_TOP   := tb_corr_lane
lane_commit_gaps_FILES := $(LANE_FILES)
lane_commit_gaps_ARGS  := +test=commit +gaps +seed=4

TESTS                += lane_mem_flip
lane_mem_flip_TOP    := tb_corr_lane
lane_mem_flip_FILES  := $(LANE_FILES)
lane_mem_flip_ARGS   := +test=mem_flip +cm_worst=127 +seed=6

TESTS               += lane_mem_busy
lane_mem_busy_TOP   := tb_corr_lane
lane_mem_busy_FILES := $(LANE_FILES)
lane_mem_busy_ARGS  := +test=mem +cm_busy=60 +seed=5

# REFERENCE MODEL CASES
# lane_cases.py writes stim.txt and expect.txt into the test folder before both simulators run.
LANE_CASES := ca_prn l5 memcode_boc taps sat framing commit_mid gen_discard aid_stamp late \
  stop_restart gaps rate

define lane_case
TESTS                 += lane_model_$(1)_w$(2)
lane_model_$(1)_w$(2)_TOP   := tb_corr_lane
lane_model_$(1)_w$(2)_FILES := $(LANE_FILES)
lane_model_$(1)_w$(2)_ARGS  := -GACC_WIDTH=$(2) +vectors +seed=1
lane_model_$(1)_w$(2)_GEN   := $(PYTHON) dv/model/lane_cases.py --case $(1) --acc-width $(2) \
  --out $$$$TEST_DIR
endef
$(foreach c,$(LANE_CASES),$(eval $(call lane_case,$(c),24)))
$(foreach c,sat framing,$(eval $(call lane_case,$(c),20)))
$(foreach c,framing,$(eval $(call lane_case,$(c),32)))
lane_model_gaps_w24_ARGS := -GACC_WIDTH=24 +vectors +gaps=1 +seed=1

# HAND-OVER, TWO REAL LANES, THE HAND-OVER UNIT AND THE CONTEXT STORE AGAINST THE SLOT MODEL
HANDOVER_FILES := rtl/corr/corr_lane.f rtl/corr/yf_code_mem.sv rtl/corr/yf_dump_collect.sv \
  rtl/corr/yf_corr_handover.sv rtl/corr/yf_corr_latch.sv rtl/corr/yf_corr_array.sv rtl/context/context.f \
  rtl/sim_macros.f \
  dv/tb/corr/tb_corr_model_pkg.sv dv/tb/corr/tb_corr_handover.sv

define handover_test
TESTS                := $(TESTS) handover_$(1)
handover_$(1)_TOP    := tb_corr_handover
handover_$(1)_FILES  := $(HANDOVER_FILES)
handover_$(1)_ARGS   := +test=$(1) +seed=$(2)
endef
$(eval $(call handover_test,transfer,1))
$(eval $(call handover_test,reject,2))
$(eval $(call handover_test,stop,3))
$(eval $(call handover_test,reconfig,4))
$(eval $(call handover_test,e1,5))
$(eval $(call handover_test,now,6))

TESTS                     += handover_transfer_gaps
handover_transfer_gaps_TOP   := tb_corr_handover
handover_transfer_gaps_FILES := $(HANDOVER_FILES)
handover_transfer_gaps_ARGS  := +test=transfer +gaps +seed=7

TESTS                += handover_unit
handover_unit_TOP    := tb_corr_handover_unit
handover_unit_FILES  := rtl/pkg/yf_pkg.sv rtl/corr/yf_corr_pkg.sv rtl/corr/yf_corr_handover.sv \
  rtl/sim_macros.f dv/tb/corr/tb_corr_handover_unit.sv
handover_unit_ARGS   := +seed=8

# MEASUREMENT LATCH SNAPSHOTS, EXPECTED VALUES FROM THE TESTBENCH MODEL
TESTS                  += lane_latch_commit
lane_latch_commit_TOP   := tb_corr_lane
lane_latch_commit_FILES := $(LANE_FILES)
lane_latch_commit_ARGS  := +test=commit +latch=6 +latch_corners +seed=6

TESTS                  += lane_latch_gaps
lane_latch_gaps_TOP     := tb_corr_lane
lane_latch_gaps_FILES   := $(LANE_FILES)
lane_latch_gaps_ARGS    := +test=commit +gaps +latch=5 +latch_corners +seed=7

TESTS                  += lane_latch_gold
lane_latch_gold_TOP     := tb_corr_lane
lane_latch_gold_FILES   := $(LANE_FILES)
lane_latch_gold_ARGS    := +test=gold_ca +latch=50 +latch_corners +seed=8

# MEASUREMENT COLLECTOR, EXPECTED RECORDS FROM THE RECORD TABLE
LATCH_FILES := rtl/corr/corr_lane.f rtl/sim_macros.f rtl/corr/yf_corr_latch.sv dv/tb/corr/tb_corr_latch.sv
# The C++ is compiled without optimization, because the 16-lane build otherwise runs past the
# test time limit on a loaded machine, and the runs are short.
LATCH_VERILATOR := -CFLAGS -O0

TESTS                 += corr_latch_order_l2
corr_latch_order_l2_TOP   := tb_corr_latch
corr_latch_order_l2_FILES := $(LATCH_FILES)
corr_latch_order_l2_ARGS  := -GNUM_LANES=2 +test=order +seed=1
corr_latch_order_l2_VERILATOR := $(LATCH_VERILATOR)

TESTS                 += corr_latch_order_l16
corr_latch_order_l16_TOP   := tb_corr_latch
corr_latch_order_l16_FILES := $(LATCH_FILES)
corr_latch_order_l16_ARGS  := -GNUM_LANES=16 +test=order +seed=2
corr_latch_order_l16_VERILATOR := $(LATCH_VERILATOR)

TESTS                       += corr_latch_backpressure_l4
corr_latch_backpressure_l4_TOP   := tb_corr_latch
corr_latch_backpressure_l4_FILES := $(LATCH_FILES)
corr_latch_backpressure_l4_ARGS  := -GNUM_LANES=4 +test=backpressure +seed=3
corr_latch_backpressure_l4_VERILATOR := $(LATCH_VERILATOR)
