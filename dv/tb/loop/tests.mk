LOOP_FILES := rtl/loop/loop.f rtl/sim_macros.f dv/tb/loop/tb_yf_loop_unit.sv
LOOP_GEN   := $(PYTHON) dv/tb/loop/gen_loop_vectors.py --out $$TEST_DIR --scenario

# DISCRIMINATORS
TESTS           += loop_disc
loop_disc_TOP   := tb_yf_loop_unit
loop_disc_FILES := $(LOOP_FILES)
loop_disc_ARGS  := +seed=1
loop_disc_GEN   := $(LOOP_GEN) disc --seed 1

# FILTERS
TESTS             += loop_filter
loop_filter_TOP   := tb_yf_loop_unit
loop_filter_FILES := $(LOOP_FILES)
loop_filter_ARGS  := +seed=2
loop_filter_GEN   := $(LOOP_GEN) filter --seed 2

# CLOSURE SEQUENCE AND LOCK DETECTORS
TESTS              += loop_closure
loop_closure_TOP   := tb_yf_loop_unit
loop_closure_FILES := $(LOOP_FILES)
loop_closure_ARGS  := +seed=3
loop_closure_GEN   := $(LOOP_GEN) closure --seed 3

# C/N0
TESTS          += loop_cn0
loop_cn0_TOP   := tb_yf_loop_unit
loop_cn0_FILES := $(LOOP_FILES)
loop_cn0_ARGS  := +seed=4
loop_cn0_GEN   := $(LOOP_GEN) cn0 --seed 4

# FALSE LOCK
TESTS                 += loop_false_lock
loop_false_lock_TOP   := tb_yf_loop_unit
loop_false_lock_FILES := $(LOOP_FILES)
loop_false_lock_ARGS  := +seed=5
loop_false_lock_GEN   := $(LOOP_GEN) false_lock --seed 5

# THROUGHPUT
TESTS                 += loop_throughput
loop_throughput_TOP   := tb_yf_loop_unit
loop_throughput_FILES := $(LOOP_FILES)
loop_throughput_ARGS  := +seed=6
loop_throughput_GEN   := $(LOOP_GEN) throughput --seed 6

TESTS                   += loop_backpressure
loop_backpressure_TOP   := tb_yf_loop_unit
loop_backpressure_FILES := $(LOOP_FILES)
loop_backpressure_ARGS  := +seed=7 +stall=60
loop_backpressure_GEN   := $(LOOP_GEN) throughput --seed 7

TESTS                       += loop_throughput_acc32
loop_throughput_acc32_TOP   := tb_yf_loop_unit
loop_throughput_acc32_FILES := $(LOOP_FILES)
loop_throughput_acc32_ARGS  := -GACC_WIDTH=32 +seed=9
loop_throughput_acc32_GEN   := $(LOOP_GEN) throughput --seed 9

# FIRST ITEM SINCE RESET
TESTS                 += loop_first_item
loop_first_item_TOP   := tb_yf_loop_unit
loop_first_item_FILES := $(LOOP_FILES)
loop_first_item_ARGS  := +seed=10
loop_first_item_GEN   := $(LOOP_GEN) first_item --seed 10

# REGISTERS, EVENT ENABLE AND RELOAD
TESTS                += loop_registers
loop_registers_TOP   := tb_yf_loop_unit
loop_registers_FILES := $(LOOP_FILES)
loop_registers_ARGS  := +seed=8
loop_registers_GEN   := $(LOOP_GEN) registers --seed 8

# 25 HZ FALSE LOCK AT T = 20 MS
# Interval items formed from 1 ms prompts with offsets near multiples of 25 Hz.
TESTS                      += loop_false_lock_20ms
loop_false_lock_20ms_TOP   := tb_yf_loop_unit
loop_false_lock_20ms_FILES := $(LOOP_FILES)
loop_false_lock_20ms_ARGS  := +seed=11
loop_false_lock_20ms_GEN   := $(LOOP_GEN) false_lock_20ms --seed 11

# intervals without an FLL pair leave the FLL lock detector alone
TESTS             += loop_no_pair
loop_no_pair_TOP   := tb_yf_loop_unit
loop_no_pair_FILES := $(LOOP_FILES)
loop_no_pair_ARGS  := +seed=9
loop_no_pair_GEN   := $(LOOP_GEN) no_pair --seed 9

# code filter held at zero in Kalman mode
TESTS                  += loop_kalman_code
loop_kalman_code_TOP   := tb_yf_loop_unit
loop_kalman_code_FILES := $(LOOP_FILES)
loop_kalman_code_ARGS  := +seed=12
loop_kalman_code_GEN   := $(LOOP_GEN) kalman_code --seed 12

# DIVIDER
TESTS          += loop_div
loop_div_TOP   := tb_yf_loop_div
loop_div_FILES := rtl/loop/loop.f rtl/sim_macros.f dv/tb/loop/tb_yf_loop_div.sv
loop_div_ARGS  := +seed=13

TESTS                 += loop_div_frac14
loop_div_frac14_TOP   := tb_yf_loop_div
loop_div_frac14_FILES := rtl/loop/loop.f rtl/sim_macros.f dv/tb/loop/tb_yf_loop_div.sv
loop_div_frac14_ARGS  := -GFRAC=14 +seed=14

# A REQUEST IN THE CYCLE AFTER A PARAMETER WRITE
TESTS                      += loop_prm_next_cycle
loop_prm_next_cycle_TOP   := tb_yf_loop_unit
loop_prm_next_cycle_FILES := $(LOOP_FILES)
loop_prm_next_cycle_ARGS  := +seed=15
loop_prm_next_cycle_GEN   := $(LOOP_GEN) prm_next_cycle --seed 15

# FIRST ITEM OF A GENERATION AFTER THE NEXT COMMIT
TESTS                        += loop_reload_generation
loop_reload_generation_TOP   := tb_yf_loop_unit
loop_reload_generation_FILES := $(LOOP_FILES)
loop_reload_generation_ARGS  := +seed=16
loop_reload_generation_GEN   := $(LOOP_GEN) reload_generation --seed 16
