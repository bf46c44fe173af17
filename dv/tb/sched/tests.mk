SCHED_FILES := rtl/sched/sched.f rtl/sim_macros.f dv/tb/sched/tb_yf_update_sched.sv

TESTS             += sched_burst
sched_burst_TOP   := tb_yf_update_sched
sched_burst_FILES := $(SCHED_FILES)
sched_burst_ARGS  := +test=burst +seed=1

TESTS                 += sched_late_drop
sched_late_drop_TOP   := tb_yf_update_sched
sched_late_drop_FILES := $(SCHED_FILES)
sched_late_drop_ARGS  := +test=late_drop +seed=2

TESTS             += sched_stall
sched_stall_TOP   := tb_yf_update_sched
sched_stall_FILES := $(SCHED_FILES)
sched_stall_ARGS  := +test=stall +seed=3

TESTS              += sched_random
sched_random_TOP   := tb_yf_update_sched
sched_random_FILES := $(SCHED_FILES)
sched_random_ARGS  := +test=random +seed=4

TESTS             += sched_reset
sched_reset_TOP   := tb_yf_update_sched
sched_reset_FILES := $(SCHED_FILES)
sched_reset_ARGS  := +test=reset +seed=5

TESTS                 += sched_small
sched_small_TOP   := tb_yf_update_sched
sched_small_FILES := $(SCHED_FILES)
sched_small_ARGS  := -GNUM_LANES=2 +test=random +seed=6
