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

FILTER_FILES := rtl/sched/sched.f rtl/sim_macros.f dv/tb/sched/tb_yf_sched_filter.sv

TESTS                  += sched_filter_mix
sched_filter_mix_TOP   := tb_yf_sched_filter
sched_filter_mix_FILES := $(FILTER_FILES)
sched_filter_mix_ARGS  := +test=mix +seed=11

TESTS                  += sched_filter_gen
sched_filter_gen_TOP   := tb_yf_sched_filter
sched_filter_gen_FILES := $(FILTER_FILES)
sched_filter_gen_ARGS  := +test=gen +seed=12

TESTS                   += sched_filter_full
sched_filter_full_TOP   := tb_yf_sched_filter
sched_filter_full_FILES := $(FILTER_FILES)
sched_filter_full_ARGS  := +test=full +seed=13

TESTS                    += sched_filter_reset
sched_filter_reset_TOP   := tb_yf_sched_filter
sched_filter_reset_FILES := $(FILTER_FILES)
sched_filter_reset_ARGS  := +test=reset +seed=14

TESTS                    += sched_filter_small
sched_filter_small_TOP   := tb_yf_sched_filter
sched_filter_small_FILES := $(FILTER_FILES)
sched_filter_small_ARGS  := -GNUM_LANES=2 +test=mix +seed=15

TESTS             += sched_clear
sched_clear_TOP   := tb_yf_update_sched
sched_clear_FILES := $(SCHED_FILES)
sched_clear_ARGS  := +test=clear +seed=6

# Update items merged into a held item, and the load fields of the channel's next update item
TESTS                   += sched_filter_merge
sched_filter_merge_TOP   := tb_yf_sched_filter
sched_filter_merge_FILES := $(FILTER_FILES)
sched_filter_merge_ARGS  := +test=merge +seed=16
