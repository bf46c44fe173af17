# TOP-LEVEL SCENARIOS
# The generator runs the block model over each scenario and writes the sample
# files, the commands and the expected records into the test folder. NUM_LANES
# is 2 in every run, and the spans are a few milliseconds of signal.
TB_TOP_FILES     := rtl/yf_top.f rtl/sim_macros.f dv/top/tb_top.f
TB_TOP_GEN       := $(PYTHON) dv/tests/cases/top_scenarios.py --num-lanes 2 --out $$TEST_DIR --test
# The testbench's bookkeeping mixes int counters with narrow fields.
TB_TOP_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS                     += top_one_channel
top_one_channel_TOP       := tb_top
top_one_channel_FILES     := $(TB_TOP_FILES)
top_one_channel_ARGS      := -GNUM_LANES=2 +seed=1 +gap=2 +watchdog=6000000
top_one_channel_GEN       := $(TB_TOP_GEN) one_channel --ms 2.5
top_one_channel_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_conditioning
top_conditioning_TOP       := tb_top
top_conditioning_FILES     := $(TB_TOP_FILES)
top_conditioning_ARGS      := -GNUM_LANES=2 +seed=8 +watchdog=6000000
top_conditioning_GEN       := $(TB_TOP_GEN) conditioning --ms 2.5
top_conditioning_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                 += top_pull_in
top_pull_in_TOP       := tb_top
top_pull_in_FILES     := $(TB_TOP_FILES)
top_pull_in_ARGS      := -GNUM_LANES=2 +seed=2 +watchdog=12000000
top_pull_in_GEN       := $(TB_TOP_GEN) pull_in --ms 5.2
top_pull_in_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                  += top_dynamics
top_dynamics_TOP       := tb_top
top_dynamics_FILES     := $(TB_TOP_FILES)
top_dynamics_ARGS      := -GNUM_LANES=2 +seed=3 +watchdog=12000000
top_dynamics_GEN       := $(TB_TOP_GEN) dynamics --ms 2.5
top_dynamics_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_all_channels
top_all_channels_TOP       := tb_top
top_all_channels_FILES     := $(TB_TOP_FILES)
top_all_channels_ARGS      := -GNUM_LANES=2 +seed=4 +gap=2 +watchdog=8000000
top_all_channels_GEN       := $(TB_TOP_GEN) all_channels --ms 2.5
top_all_channels_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                   += top_isolation
top_isolation_TOP       := tb_top
top_isolation_FILES     := $(TB_TOP_FILES)
top_isolation_ARGS      := -GNUM_LANES=2 +seed=5 +watchdog=10000000
top_isolation_GEN       := $(TB_TOP_GEN) isolation --ms 3.2
top_isolation_VERILATOR := $(TB_TOP_VERILATOR)

TESTS               += top_reset
top_reset_TOP       := tb_top
top_reset_FILES     := $(TB_TOP_FILES)
top_reset_ARGS      := -GNUM_LANES=2 +seed=6 +watchdog=12000000
top_reset_GEN       := $(TB_TOP_GEN) reset --ms 2.5
top_reset_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                += top_errors
top_errors_TOP       := tb_top
top_errors_FILES     := $(TB_TOP_FILES)
top_errors_ARGS      := -GNUM_LANES=2 +seed=7 +b_stall=30 +watchdog=8000000
top_errors_GEN       := $(TB_TOP_GEN) errors --ms 3
top_errors_VERILATOR := $(TB_TOP_VERILATOR)

# LONG SPANS IN THE BLOCK MODEL
# Pull-in and closure take longer than an RTL run can, so the block model runs
# them alone and the generator writes one result line per check.
TB_TOP_LONG := $(PYTHON) dv/tests/cases/top_long.py --out $$TEST_DIR --check

TESTS                         += top_long_one_channel
top_long_one_channel_TOP      := tb_model_selfcheck
top_long_one_channel_FILES    := dv/tb/model/tb_model_selfcheck.sv
top_long_one_channel_ARGS     := +seed=1
top_long_one_channel_GEN      := $(TB_TOP_LONG) one_channel --ms 600

TESTS                    += top_long_pull_in
top_long_pull_in_TOP     := tb_model_selfcheck
top_long_pull_in_FILES   := dv/tb/model/tb_model_selfcheck.sv
top_long_pull_in_ARGS    := +seed=1
top_long_pull_in_GEN     := $(TB_TOP_LONG) pull_in --ms 800

TESTS                     += top_long_dynamics
top_long_dynamics_TOP     := tb_model_selfcheck
top_long_dynamics_FILES   := dv/tb/model/tb_model_selfcheck.sv
top_long_dynamics_ARGS    := +seed=1
top_long_dynamics_GEN     := $(TB_TOP_LONG) dynamics --ms 800

# KALMAN MODE
# The generator also runs the float64 filter model beside the engine's model and
# checks each test's behaviour (pull-in, carrier word at the switches, isolation
# and restart), so a failed check there fails the generator.
TESTS                        += top_kalman_pull_in
top_kalman_pull_in_TOP       := tb_top
top_kalman_pull_in_FILES     := $(TB_TOP_FILES)
top_kalman_pull_in_ARGS      := -GNUM_LANES=2 +seed=11 +watchdog=14000000
top_kalman_pull_in_GEN       := $(TB_TOP_GEN) kalman_pull_in --ms 8.2
top_kalman_pull_in_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                       += top_kalman_switch
top_kalman_switch_TOP       := tb_top
top_kalman_switch_FILES     := $(TB_TOP_FILES)
top_kalman_switch_ARGS      := -GNUM_LANES=2 +seed=12 +watchdog=14000000
top_kalman_switch_GEN       := $(TB_TOP_GEN) kalman_switch --ms 7.5
top_kalman_switch_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_kalman_isolation
top_kalman_isolation_TOP       := tb_top
top_kalman_isolation_FILES     := $(TB_TOP_FILES)
top_kalman_isolation_ARGS      := -GNUM_LANES=2 +seed=13 +watchdog=28000000
top_kalman_isolation_GEN       := $(TB_TOP_GEN) kalman_isolation --ms 7.5
top_kalman_isolation_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_kalman_mixed
top_kalman_mixed_TOP       := tb_top
top_kalman_mixed_FILES     := $(TB_TOP_FILES)
top_kalman_mixed_ARGS      := -GNUM_LANES=2 +seed=14 +gap=2 +watchdog=10000000
top_kalman_mixed_GEN       := $(TB_TOP_GEN) kalman_mixed --ms 5.2
top_kalman_mixed_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                 += top_long_latch
top_long_latch_TOP    := tb_model_selfcheck
top_long_latch_FILES  := dv/tb/model/tb_model_selfcheck.sv
top_long_latch_ARGS   := +seed=1
top_long_latch_GEN    := $(TB_TOP_LONG) latch --ms 300

TESTS                  += top_long_aiding
top_long_aiding_TOP    := tb_model_selfcheck
top_long_aiding_FILES  := dv/tb/model/tb_model_selfcheck.sv
top_long_aiding_ARGS   := +seed=1
top_long_aiding_GEN    := $(TB_TOP_LONG) aiding --ms 400
