# HOST INTERFACE
HOST_FILES := rtl/host/host.f rtl/sim_macros.f dv/tb/host/tb_host_if.sv

HOST_TESTS := regs cmd_exec cmd_read_error code_load ring_full write_error credit coalesce events \
  lock_burst \
  backpressure reset restart ring_restart overflow_episode \
  sizes latency reject_reasons

define host_test
TESTS += host_$(1)
host_$(1)_TOP := tb_host_if
host_$(1)_FILES := $$(HOST_FILES)
host_$(1)_ARGS := +test=$(1) +seed=1
endef

$(foreach test,$(HOST_TESTS),$(eval $(call host_test,$(test))))

# smaller builds: channel range, M range and BUILD register
TESTS += host_cmd_exec_lanes2
host_cmd_exec_lanes2_TOP := tb_host_if
host_cmd_exec_lanes2_FILES := $(HOST_FILES)
host_cmd_exec_lanes2_ARGS := -GNUM_LANES=2 -GMAX_M=1 -GACC_WIDTH=20 +test=cmd_exec +seed=1

TESTS += host_regs_lanes4
host_regs_lanes4_TOP := tb_host_if
host_regs_lanes4_FILES := $(HOST_FILES)
host_regs_lanes4_ARGS := -GNUM_LANES=4 -GMAX_M=3 -GACC_WIDTH=32 +test=regs +seed=1

# clearing writes against same-cycle sets and counts, and both coalescing rules in one cycle,
# on the register file alone
TESTS += host_regs_same_cycle
host_regs_same_cycle_TOP := tb_host_regs
host_regs_same_cycle_FILES := rtl/host/host.f rtl/sim_macros.f dv/tb/host/tb_host_regs.sv
host_regs_same_cycle_ARGS := +seed=1

# the event merge alone: every input full at once against the nine-record bound, then random
TESTS += host_ev_merge_bound
host_ev_merge_bound_TOP := tb_host_ev_merge
host_ev_merge_bound_FILES := rtl/host/host.f rtl/sim_macros.f dv/tb/host/tb_host_ev_merge.sv
host_ev_merge_bound_ARGS := +seed=1

# command timing that no event backlog or code-memory reader moves, each in two runs
TESTS += host_cmd_event_queue
host_cmd_event_queue_TOP := tb_host_if
host_cmd_event_queue_FILES := $(HOST_FILES)
host_cmd_event_queue_ARGS := +test=cmd_event_queue +seed=1

TESTS += host_code_load_pace
host_code_load_pace_TOP := tb_host_if
host_code_load_pace_FILES := $(HOST_FILES)
host_code_load_pace_ARGS := +test=code_load_pace +seed=1

# events against a write path held for thousands of cycles, every one written and none counted in
# RING_OVERFLOW, with the decoder waiting only once 32 of its events wait (host_reject_hold is the
# 16-lane build)
TESTS += host_reject_hold
host_reject_hold_TOP := tb_host_if
host_reject_hold_FILES := $(HOST_FILES)
host_reject_hold_ARGS := +test=event_flood +hold=aw +rejects=12 +loads=0 +hold_cycles=3000 +seed=1

TESTS += host_event_flood_aw
host_event_flood_aw_TOP := tb_host_if
host_event_flood_aw_FILES := $(HOST_FILES)
host_event_flood_aw_ARGS := +test=event_flood +hold=aw +rejects=67 +loads=2 +hold_cycles=6000 +seed=1

TESTS += host_event_flood_w
host_event_flood_w_TOP := tb_host_if
host_event_flood_w_FILES := $(HOST_FILES)
host_event_flood_w_ARGS := +test=event_flood +hold=w +rejects=67 +loads=2 +hold_cycles=6000 +seed=1

TESTS += host_event_flood_b
host_event_flood_b_TOP := tb_host_if
host_event_flood_b_FILES := $(HOST_FILES)
host_event_flood_b_ARGS := +test=event_flood +hold=b +rejects=67 +loads=2 +hold_cycles=6000 +seed=1

TESTS += host_event_flood_lanes2
host_event_flood_lanes2_TOP := tb_host_if
host_event_flood_lanes2_FILES := $(HOST_FILES)
host_event_flood_lanes2_ARGS := -GNUM_LANES=2 -GMAX_M=1 -GACC_WIDTH=20 +test=event_flood +hold=aw \
  +rejects=67 +loads=2 +hold_cycles=6000 +seed=1

TESTS += host_queued_hold
host_queued_hold_TOP := tb_host_if
host_queued_hold_FILES := $(HOST_FILES)
host_queued_hold_ARGS := +test=queued_hold +seed=1
