KF_FILTER_FILES := rtl/pkg/yf_pkg.sv rtl/common/common.f rtl/sim_macros.f rtl/kf/kf.f dv/tb/kf_filter/tb_kf_filter.sv
KF_FILTER_GEN   := $(PYTHON) dv/tests/cases/kf_filter_cases.py --out $$TEST_DIR --scenario

# ACCURACY AGAINST THE MODEL
# 1 ms with the VCTCXO and 5 cm/s2/rtHz, and beside it 100 ms with the OCXO and 20 cm/s2/rtHz
TESTS                      += kf_filter_accuracy
kf_filter_accuracy_TOP     := tb_kf_filter
kf_filter_accuracy_FILES   := $(KF_FILTER_FILES)
kf_filter_accuracy_ARGS    := +seed=1
kf_filter_accuracy_GEN     := $(KF_FILTER_GEN) accuracy --seed 1

# Same items, with each step bounded by what the stated approximation errors allow
TESTS                      += kf_filter_steps
kf_filter_steps_TOP        := tb_kf_filter
kf_filter_steps_FILES      := $(KF_FILTER_FILES)
kf_filter_steps_ARGS       := +seed=1
kf_filter_steps_GEN        := $(KF_FILTER_GEN) accuracy --seed 1 --step-bound

TESTS                      += kf_filter_intervals
kf_filter_intervals_TOP    := tb_kf_filter
kf_filter_intervals_FILES  := $(KF_FILTER_FILES)
kf_filter_intervals_ARGS   := +seed=2
kf_filter_intervals_GEN    := $(KF_FILTER_GEN) intervals --seed 2

# THREADS, ISOLATION AND RESTARTS
TESTS                      += kf_filter_interleave
kf_filter_interleave_TOP   := tb_kf_filter
kf_filter_interleave_FILES := $(KF_FILTER_FILES)
kf_filter_interleave_ARGS  := -GNUM_LANES=4 +seed=3
kf_filter_interleave_GEN   := $(KF_FILTER_GEN) interleave --seed 3

TESTS                      += kf_filter_isolation
kf_filter_isolation_TOP    := tb_kf_filter
kf_filter_isolation_FILES  := $(KF_FILTER_FILES)
kf_filter_isolation_ARGS   := +seed=4
kf_filter_isolation_GEN    := $(KF_FILTER_GEN) isolation --seed 4

TESTS                      += kf_filter_reload
kf_filter_reload_TOP       := tb_kf_filter
kf_filter_reload_FILES     := $(KF_FILTER_FILES)
kf_filter_reload_ARGS      := +seed=5
kf_filter_reload_GEN       := $(KF_FILTER_GEN) reload --seed 5

# SETS THAT MISS THEIR LOAD EPOCH
TESTS                           += kf_filter_miss_one_period
kf_filter_miss_one_period_TOP   := tb_kf_filter
kf_filter_miss_one_period_FILES := $(KF_FILTER_FILES)
kf_filter_miss_one_period_ARGS  := +seed=7
kf_filter_miss_one_period_GEN   := $(KF_FILTER_GEN) miss_one_period --seed 7

TESTS                           += kf_filter_miss_periods
kf_filter_miss_periods_TOP      := tb_kf_filter
kf_filter_miss_periods_FILES    := $(KF_FILTER_FILES)
kf_filter_miss_periods_ARGS     := +seed=8
kf_filter_miss_periods_GEN      := $(KF_FILTER_GEN) miss_periods --seed 8

TESTS                           += kf_filter_miss_flip
kf_filter_miss_flip_TOP         := tb_kf_filter
kf_filter_miss_flip_FILES       := $(KF_FILTER_FILES)
kf_filter_miss_flip_ARGS        := +seed=9
kf_filter_miss_flip_GEN         := $(KF_FILTER_GEN) miss_flip --seed 9

TESTS                           += kf_filter_miss_twice
kf_filter_miss_twice_TOP        := tb_kf_filter
kf_filter_miss_twice_FILES      := $(KF_FILTER_FILES)
kf_filter_miss_twice_ARGS       := +seed=10
kf_filter_miss_twice_GEN        := $(KF_FILTER_GEN) miss_twice --seed 10

# Load reports of intervals whose first dump was dropped, and of two and three late sets in a row
TESTS                           += kf_filter_drop_first
kf_filter_drop_first_TOP        := tb_kf_filter
kf_filter_drop_first_FILES      := $(KF_FILTER_FILES)
kf_filter_drop_first_ARGS       := +seed=13
kf_filter_drop_first_GEN        := $(KF_FILTER_GEN) drop_first --seed 13

TESTS                           += kf_filter_late_sets
kf_filter_late_sets_TOP         := tb_kf_filter
kf_filter_late_sets_FILES       := $(KF_FILTER_FILES)
kf_filter_late_sets_ARGS        := +seed=14
kf_filter_late_sets_GEN         := $(KF_FILTER_GEN) late_sets --seed 14

# Two or more dumps dropped ahead of the interval end, with the load age above the item's periods
TESTS                           += kf_filter_drop_many
kf_filter_drop_many_TOP         := tb_kf_filter
kf_filter_drop_many_FILES       := $(KF_FILTER_FILES)
kf_filter_drop_many_ARGS        := +seed=16
kf_filter_drop_many_GEN         := $(KF_FILTER_GEN) drop_many --seed 16

# Dropped interval-end dumps at 1, 2, 4 and 100 periods per interval
TESTS                           += kf_filter_drop_end
kf_filter_drop_end_TOP          := tb_kf_filter
kf_filter_drop_end_FILES        := $(KF_FILTER_FILES)
kf_filter_drop_end_ARGS         := +seed=17
kf_filter_drop_end_GEN          := $(KF_FILTER_GEN) drop_end --seed 17

# Update items merged into a held item, with the scheduler's report folded into the next item
TESTS                           += kf_filter_merge
kf_filter_merge_TOP             := tb_kf_filter
kf_filter_merge_FILES           := $(KF_FILTER_FILES)
kf_filter_merge_ARGS            := +seed=18
kf_filter_merge_GEN             := $(KF_FILTER_GEN) merge --seed 18

# Flips that keep the filter and change the code period, K = 1 to 2, 2 to 1, 2 to 4 and back
TESTS                           += kf_filter_period_flip
kf_filter_period_flip_TOP       := tb_kf_filter
kf_filter_period_flip_FILES     := $(KF_FILTER_FILES)
kf_filter_period_flip_ARGS      := +seed=12
kf_filter_period_flip_GEN       := $(KF_FILTER_GEN) period_flip --seed 12

# NaN and infinity planted in P, x and the bank, next to clean channels that are replayed alone
TESTS                           += kf_filter_planted
kf_filter_planted_TOP           := tb_kf_filter
kf_filter_planted_FILES         := $(KF_FILTER_FILES)
kf_filter_planted_ARGS          := +seed=11
kf_filter_planted_GEN           := $(KF_FILTER_GEN) planted --seed 11

# FULL LOAD WITH A STALLED COMPOSER
TESTS                      += kf_filter_load
kf_filter_load_TOP         := tb_kf_filter
kf_filter_load_FILES       := $(KF_FILTER_FILES)
kf_filter_load_ARGS        := -GNUM_LANES=16 +seed=6 +stall=30
kf_filter_load_GEN         := $(KF_FILTER_GEN) load --seed 6

# Every pairing of interval (1 ms, 20 to 100 ms), clock and IMU density, 1,000 updates each on 24
# channels, outside the CI list: make test-kf_accuracy_grid.
LONG_TESTS                      += kf_accuracy_grid
kf_accuracy_grid_TOP            := tb_kf_filter
kf_accuracy_grid_FILES          := $(KF_FILTER_FILES)
kf_accuracy_grid_ARGS           := -GNUM_LANES=4 -GMAX_ITEMS=24576 +seed=15
kf_accuracy_grid_GEN            := $(KF_FILTER_GEN) grid --seed 15
