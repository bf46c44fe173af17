# CORRELATOR ARRAY WITH LANE MODELS
# Only one test builds the full 16 lanes, because that build is slow, and it
# runs the worst-case refill, aligned epochs and the load beside refill.
ARRAY_MODEL_FILES := dv/tb/array/corr_array_model.f dv/tb/array/tb_corr_array.sv
# The testbench's bookkeeping mixes int counters with narrow fields. The C++
# is compiled without optimization, because the 16-lane build otherwise takes
# over ten minutes and the runs are short.
ARRAY_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -CFLAGS -O0

TESTS += array_full16
array_full16_TOP := tb_corr_array
array_full16_FILES := $(ARRAY_MODEL_FILES)
array_full16_ARGS := -GNUM_LANES=16 +test=cm_worst,dump_aligned,cm_load_mix +seed=1
array_full16_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_cm_worst_l4
array_cm_worst_l4_TOP := tb_corr_array
array_cm_worst_l4_FILES := $(ARRAY_MODEL_FILES)
array_cm_worst_l4_ARGS := -GNUM_LANES=4 +test=cm_worst +seed=2
array_cm_worst_l4_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_cm_load_mix_l2
array_cm_load_mix_l2_TOP := tb_corr_array
array_cm_load_mix_l2_FILES := $(ARRAY_MODEL_FILES)
array_cm_load_mix_l2_ARGS := -GNUM_LANES=2 +test=cm_load_mix +seed=3
array_cm_load_mix_l2_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_dump_aligned_l4
array_dump_aligned_l4_TOP := tb_corr_array
array_dump_aligned_l4_FILES := $(ARRAY_MODEL_FILES)
array_dump_aligned_l4_ARGS := -GNUM_LANES=4 +test=dump_aligned +seed=4
array_dump_aligned_l4_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_dump_aligned_l2
array_dump_aligned_l2_TOP := tb_corr_array
array_dump_aligned_l2_FILES := $(ARRAY_MODEL_FILES)
array_dump_aligned_l2_ARGS := -GNUM_LANES=2 +test=dump_aligned +seed=5
array_dump_aligned_l2_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_dump_backpressure_l4
array_dump_backpressure_l4_TOP := tb_corr_array
array_dump_backpressure_l4_FILES := $(ARRAY_MODEL_FILES)
array_dump_backpressure_l4_ARGS := -GNUM_LANES=4 +test=dump_backpressure +seed=6
array_dump_backpressure_l4_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_dump_backpressure_l2
array_dump_backpressure_l2_TOP := tb_corr_array
array_dump_backpressure_l2_FILES := $(ARRAY_MODEL_FILES)
array_dump_backpressure_l2_ARGS := -GNUM_LANES=2 +test=dump_backpressure +seed=7
array_dump_backpressure_l2_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_regs_l4
array_regs_l4_TOP := tb_corr_array
array_regs_l4_FILES := $(ARRAY_MODEL_FILES)
array_regs_l4_ARGS := -GNUM_LANES=4 +test=regs +seed=8
array_regs_l4_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_regs_l2
array_regs_l2_TOP := tb_corr_array
array_regs_l2_FILES := $(ARRAY_MODEL_FILES)
array_regs_l2_ARGS := -GNUM_LANES=2 +test=regs +seed=9
array_regs_l2_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_reset_mid_l4
array_reset_mid_l4_TOP := tb_corr_array
array_reset_mid_l4_FILES := $(ARRAY_MODEL_FILES)
array_reset_mid_l4_ARGS := -GNUM_LANES=4 +test=reset_mid +seed=10
array_reset_mid_l4_VERILATOR := $(ARRAY_VERILATOR)

TESTS += array_round_robin_l4
array_round_robin_l4_TOP := tb_corr_array
array_round_robin_l4_FILES := $(ARRAY_MODEL_FILES)
array_round_robin_l4_ARGS := -GNUM_LANES=4 +test=round_robin +seed=25
array_round_robin_l4_VERILATOR := $(ARRAY_VERILATOR)

# CORRELATOR ARRAY WITH THE REAL LANES
TESTS += array_real_lanes_l2
array_real_lanes_l2_TOP := tb_corr_array
array_real_lanes_l2_FILES := dv/tb/array/corr_array_real.f dv/tb/array/tb_corr_array.sv
array_real_lanes_l2_ARGS := -GNUM_LANES=2 -DREAL_LANES +test=real_lanes +seed=11
array_real_lanes_l2_VERILATOR := $(ARRAY_VERILATOR)

# Every slot of all 16 real lanes starts on a memory code in the same windows.
TESTS += array_start_mem_l16
array_start_mem_l16_TOP := tb_corr_array
array_start_mem_l16_FILES := dv/tb/array/corr_array_real.f dv/tb/array/tb_corr_array.sv
array_start_mem_l16_ARGS := -GNUM_LANES=16 -DREAL_LANES +test=start_all_mem +seed=30
array_start_mem_l16_VERILATOR := $(ARRAY_VERILATOR)

# SAMPLE CONDITIONING
ARRAY_COND_FILES := rtl/cond/cond.f dv/tb/array/tb_sample_cond.sv

TESTS += cond_arith
cond_arith_TOP := tb_sample_cond
cond_arith_FILES := $(ARRAY_COND_FILES)
cond_arith_ARGS := +test=cond_arith +seed=11

TESTS += cond_stats
cond_stats_TOP := tb_sample_cond
cond_stats_FILES := $(ARRAY_COND_FILES)
cond_stats_ARGS := +test=cond_stats +seed=12

TESTS += cond_overflow
cond_overflow_TOP := tb_sample_cond
cond_overflow_FILES := $(ARRAY_COND_FILES)
cond_overflow_ARGS := +test=cond_overflow +seed=13

TESTS += cond_reset
cond_reset_TOP := tb_sample_cond
cond_reset_FILES := $(ARRAY_COND_FILES)
cond_reset_ARGS := +test=cond_reset +seed=14

# TIMEBASE
ARRAY_TIMEBASE_FILES := rtl/timebase/timebase.f dv/tb/array/tb_timebase.sv

TESTS += timebase_window
timebase_window_TOP := tb_timebase
timebase_window_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_window_ARGS := +test=tb_window +seed=21

TESTS += timebase_pps
timebase_pps_TOP := tb_timebase
timebase_pps_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_pps_ARGS := +test=tb_pps +seed=22

TESTS += timebase_time_mark
timebase_time_mark_TOP := tb_timebase
timebase_time_mark_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_time_mark_ARGS := +test=tb_time_mark +seed=23

TESTS += timebase_regs_reset
timebase_regs_reset_TOP := tb_timebase
timebase_regs_reset_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_regs_reset_ARGS := +test=tb_regs_reset +seed=24

TESTS += timebase_latch_cmd
timebase_latch_cmd_TOP := tb_timebase
timebase_latch_cmd_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_latch_cmd_ARGS := +test=tb_latch_cmd +seed=26

TESTS += timebase_latch_now_pps
timebase_latch_now_pps_TOP := tb_timebase
timebase_latch_now_pps_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_latch_now_pps_ARGS := +test=tb_latch_now_pps +seed=27

TESTS += timebase_latch_mark
timebase_latch_mark_TOP := tb_timebase
timebase_latch_mark_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_latch_mark_ARGS := +test=tb_latch_mark +seed=28

TESTS += timebase_latch_overrun
timebase_latch_overrun_TOP := tb_timebase
timebase_latch_overrun_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_latch_overrun_ARGS := +test=tb_latch_overrun +seed=29

# each counter's clearing write in the cycle of a count
TESTS += timebase_clear_same_cycle
timebase_clear_same_cycle_TOP := tb_timebase
timebase_clear_same_cycle_FILES := $(ARRAY_TIMEBASE_FILES)
timebase_clear_same_cycle_ARGS := +test=tb_clear_same_cycle +seed=30
