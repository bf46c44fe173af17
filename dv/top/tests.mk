# TOP-LEVEL SCENARIOS
# The generator runs the block model over each scenario and writes the sample
# files, the commands and the expected records into the test folder. NUM_LANES
# is 2 in every run, and the spans are a few milliseconds of signal. A span ends
# after the last checked event and the drain ("Spans of the top-level tests" in
# doc/verification.rst). A test whose span was cut draws its noise for the former
# span (--noise-ms), so its samples and expected records are those of the longer run.
TB_TOP_FILES     := rtl/yf_top.f rtl/sim_macros.f dv/top/tb_top.f
TB_TOP_GEN       := $(PYTHON) dv/tests/cases/top_scenarios.py --num-lanes 2 --out $$TEST_DIR --test
TB_TOP_CASES     := $(PYTHON) dv/tests/cases/top_cases.py --num-lanes 2 --out $$TEST_DIR --test
# The testbench's bookkeeping mixes int counters with narrow fields. Its computed delays are
# never zero, and saying so keeps the design's clocked logic out of Verilator's active region,
# where the run took a quarter longer.
# The two-lane tests share one build, so its per-cycle C++ is compiled at -O2. Side by side, 800,000
# cycles of top_one_channel took 46.2 and 46.2 s of CPU time at -O2 against 51.8 and 52.9 s at -O1.
TB_TOP_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --no-sched-zero-delay \
                    -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2"

TESTS                     += top_one_channel
top_one_channel_TOP       := tb_top
top_one_channel_FILES     := $(TB_TOP_FILES)
top_one_channel_ARGS      := -GNUM_LANES=2 +seed=1 +gap=2 +watchdog=6000000
top_one_channel_GEN       := $(TB_TOP_GEN) one_channel --ms 2.1 --noise-ms 2.5
top_one_channel_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_conditioning
top_conditioning_TOP       := tb_top
top_conditioning_FILES     := $(TB_TOP_FILES)
top_conditioning_ARGS      := -GNUM_LANES=2 +seed=8 +watchdog=6000000
top_conditioning_GEN       := $(TB_TOP_GEN) conditioning --ms 2.1 --noise-ms 2.5
top_conditioning_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                 += top_pull_in
top_pull_in_TOP       := tb_top
top_pull_in_FILES     := $(TB_TOP_FILES)
top_pull_in_ARGS      := -GNUM_LANES=2 +seed=2 +watchdog=12000000
top_pull_in_GEN       := $(TB_TOP_GEN) pull_in --ms 5.1 --noise-ms 5.2
top_pull_in_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                  += top_dynamics
top_dynamics_TOP       := tb_top
top_dynamics_FILES     := $(TB_TOP_FILES)
top_dynamics_ARGS      := -GNUM_LANES=2 +seed=3 +watchdog=12000000
top_dynamics_GEN       := $(TB_TOP_GEN) dynamics --ms 2.1 --noise-ms 2.5
top_dynamics_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_all_channels
top_all_channels_TOP       := tb_top
top_all_channels_FILES     := $(TB_TOP_FILES)
top_all_channels_ARGS      := -GNUM_LANES=2 +seed=4 +gap=2 +watchdog=8000000
top_all_channels_GEN       := $(TB_TOP_GEN) all_channels --ms 2.1 --noise-ms 2.5
top_all_channels_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                   += top_isolation
top_isolation_TOP       := tb_top
top_isolation_FILES     := $(TB_TOP_FILES)
top_isolation_ARGS      := -GNUM_LANES=2 +seed=5 +watchdog=10000000
top_isolation_GEN       := $(TB_TOP_GEN) isolation --ms 3.1 --noise-ms 3.2
top_isolation_VERILATOR := $(TB_TOP_VERILATOR)

TESTS               += top_reset
top_reset_TOP       := tb_top
top_reset_FILES     := $(TB_TOP_FILES)
top_reset_ARGS      := -GNUM_LANES=2 +seed=6 +watchdog=12000000
top_reset_GEN       := $(TB_TOP_GEN) reset --ms 2.1 --noise-ms 2.5
top_reset_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                += top_errors
top_errors_TOP       := tb_top
top_errors_FILES     := $(TB_TOP_FILES)
top_errors_ARGS      := -GNUM_LANES=2 +seed=7 +b_stall=30 +watchdog=8000000
top_errors_GEN       := $(TB_TOP_GEN) errors --ms 2.4 --noise-ms 3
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
top_kalman_switch_GEN       := $(TB_TOP_GEN) kalman_switch --ms 7.2 --noise-ms 7.5
top_kalman_switch_VERILATOR := $(TB_TOP_VERILATOR)

# The isolation scenario and the run without channel 0 are separate tests, each one run, so
# that each fits the time limit. The generator of top_kalman_isolation checks that the model
# gives channel 1 the same records in both, and each test compares every record with the model.
TESTS                               += top_kalman_isolation_base
top_kalman_isolation_base_TOP       := tb_top
top_kalman_isolation_base_FILES     := $(TB_TOP_FILES)
top_kalman_isolation_base_ARGS      := -GNUM_LANES=2 +seed=13 +watchdog=14000000
top_kalman_isolation_base_GEN       := $(TB_TOP_GEN) kalman_isolation_base --ms 7.2 --noise-ms 7.5
top_kalman_isolation_base_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_kalman_isolation
top_kalman_isolation_TOP       := tb_top
top_kalman_isolation_FILES     := $(TB_TOP_FILES)
top_kalman_isolation_ARGS      := -GNUM_LANES=2 +seed=13 +watchdog=14000000
top_kalman_isolation_GEN       := $(TB_TOP_GEN) kalman_isolation --ms 7.2 --noise-ms 7.5
top_kalman_isolation_VERILATOR := $(TB_TOP_VERILATOR)

# Channel 0 flips into Kalman mode and channel 1 out of it, both with a second-order DLL behind a
# code bias, and channel 8 starts in Kalman mode on a ramp, all aided, with a latch every 0.25 ms.
# The generator checks each step of the code word against the carrier word's code share and the
# loop code term in the model.
TESTS                            += top_kalman_code_rate
top_kalman_code_rate_TOP         := tb_top
top_kalman_code_rate_FILES       := $(TB_TOP_FILES)
top_kalman_code_rate_ARGS        := -GNUM_LANES=2 +seed=17 +watchdog=10000000
top_kalman_code_rate_GEN         := $(PYTHON) dv/tests/cases/top_code_rate.py --num-lanes 2 --out $$TEST_DIR --test kalman_code_rate --ms 5.2
top_kalman_code_rate_VERILATOR   := $(TB_TOP_VERILATOR)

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

# ACQUISITION AND NOTCHES
# top_acquisition searches for a satellite while channels track. The model gives one record for
# each capture window that the command latency allows, and the block's record must match the one
# of the window it names. The host then starts channel 10 from that record at run time, and the
# testbench loads the model's records of channel 10 for the start the record gives.
TESTS                     += top_acquisition
top_acquisition_TOP       := tb_top
top_acquisition_FILES     := $(TB_TOP_FILES)
top_acquisition_ARGS      := -GNUM_LANES=2 +seed=16 +watchdog=10000000
top_acquisition_GEN       := $(TB_TOP_CASES) acquisition_runtime --ms 3.8
top_acquisition_VERILATOR := $(TB_TOP_VERILATOR)

# top_notch runs two L1 channels through a strong CW tone and a weaker one with
# both notches on, so the records show the notches in the block model.
TESTS                 += top_notch
top_notch_TOP         := tb_top
top_notch_FILES       := $(TB_TOP_FILES)
top_notch_ARGS        := -GNUM_LANES=2 +seed=15 +watchdog=8000000
top_notch_GEN         := $(TB_TOP_GEN) notch --ms 2.5
top_notch_VERILATOR   := $(TB_TOP_VERILATOR)

# AIDING
# Each generator also checks what its test is about in the model (set B at a stamp equal to
# the epoch time, each entry loaded at the first epoch at or after its stamp, the garbage
# rejects, the carrier words against the exact aiding sum), so a failed check fails it.
TB_TOP_AIDING := $(PYTHON) dv/tests/cases/top_aiding.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                      += top_aiding_epoch
top_aiding_epoch_TOP       := tb_top
top_aiding_epoch_FILES     := $(TB_TOP_FILES)
top_aiding_epoch_ARGS      := -GNUM_LANES=2 +seed=21 +watchdog=10000000
top_aiding_epoch_GEN       := $(TB_TOP_AIDING) aiding_epoch --ms 5.2
top_aiding_epoch_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_aiding_ahead
top_aiding_ahead_TOP       := tb_top
top_aiding_ahead_FILES     := $(TB_TOP_FILES)
top_aiding_ahead_ARGS      := -GNUM_LANES=2 +seed=22 +gap=2 +watchdog=20000000
top_aiding_ahead_GEN       := $(TB_TOP_AIDING) aiding_ahead --ms 4.2
top_aiding_ahead_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                        += top_aiding_periods
top_aiding_periods_TOP       := tb_top
top_aiding_periods_FILES     := $(TB_TOP_FILES)
top_aiding_periods_ARGS      := -GNUM_LANES=2 +seed=23 +watchdog=24000000
top_aiding_periods_GEN       := $(TB_TOP_AIDING) aiding_periods --ms 12.2 --noise-ms 12.3
top_aiding_periods_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                        += top_aiding_garbage
top_aiding_garbage_TOP       := tb_top
top_aiding_garbage_FILES     := $(TB_TOP_FILES)
top_aiding_garbage_ARGS      := -GNUM_LANES=2 +seed=24 +watchdog=20000000
top_aiding_garbage_GEN       := $(TB_TOP_AIDING) aiding_garbage --ms 4.2
top_aiding_garbage_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_aiding_accel
top_aiding_accel_TOP       := tb_top
top_aiding_accel_FILES     := $(TB_TOP_FILES)
top_aiding_accel_ARGS      := -GNUM_LANES=2 +seed=25 +watchdog=12000000
top_aiding_accel_GEN       := $(TB_TOP_AIDING) aiding_accel --ms 5.2
top_aiding_accel_VERILATOR := $(TB_TOP_VERILATOR)

# L5 HAND-OVER
# The generator checks the outcomes of the hand-overs and the rejects in the model, and that
# the target's prompt stands out at the code phase it was handed.
TB_TOP_HANDOVER := $(PYTHON) dv/tests/cases/top_handover.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                  += top_handover
top_handover_TOP       := tb_top
top_handover_FILES     := $(TB_TOP_FILES)
top_handover_ARGS      := -GNUM_LANES=2 +seed=31 +watchdog=12000000
top_handover_GEN       := $(TB_TOP_HANDOVER) handover --ms 5.2 --noise-ms 5.3
top_handover_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                       += top_handover_stop
top_handover_stop_TOP       := tb_top
top_handover_stop_FILES     := $(TB_TOP_FILES)
top_handover_stop_ARGS      := -GNUM_LANES=2 +seed=32 +watchdog=12000000
top_handover_stop_GEN       := $(TB_TOP_HANDOVER) handover_stop --ms 6.1
top_handover_stop_VERILATOR := $(TB_TOP_VERILATOR)

# MEASUREMENT LATCH
# The generator checks every measurement record's phase and frequency word against the sum of
# the NCO's increments since its start, and the outcome at an epoch, a start and a stop.
TB_TOP_LATCH := $(PYTHON) dv/tests/cases/top_latch.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                     += top_latch_epoch
top_latch_epoch_TOP       := tb_top
top_latch_epoch_FILES     := $(TB_TOP_FILES)
top_latch_epoch_ARGS      := -GNUM_LANES=2 +seed=41 +watchdog=12000000
top_latch_epoch_GEN       := $(TB_TOP_LATCH) latch_epoch --ms 5.2
top_latch_epoch_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_latch_start_stop
top_latch_start_stop_TOP       := tb_top
top_latch_start_stop_FILES     := $(TB_TOP_FILES)
top_latch_start_stop_ARGS      := -GNUM_LANES=2 +seed=42 +watchdog=12000000
top_latch_start_stop_GEN       := $(TB_TOP_LATCH) latch_start_stop --ms 4.8
top_latch_start_stop_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                     += top_latch_phase
top_latch_phase_TOP       := tb_top
top_latch_phase_FILES     := $(TB_TOP_FILES)
top_latch_phase_ARGS      := -GNUM_LANES=2 +seed=43 +gap=2 +watchdog=20000000
top_latch_phase_GEN       := $(TB_TOP_LATCH) latch_phase --ms 8.2
top_latch_phase_VERILATOR := $(TB_TOP_VERILATOR)

# RINGS, INTERRUPTS AND TIMEBASE
# The scenarios of dv/tests/cases/top_records.py reuse the generator above, and the testbench
# checks their ring, interrupt and timebase rules cycle by cycle beside the records.
TB_TOP_RECORDS := $(PYTHON) dv/tests/cases/top_records.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                   += top_ring_wrap
top_ring_wrap_TOP       := tb_top
top_ring_wrap_FILES     := $(TB_TOP_FILES)
top_ring_wrap_ARGS      := -GNUM_LANES=2 +seed=21 +watchdog=8000000
top_ring_wrap_GEN       := $(TB_TOP_RECORDS) ring_wrap --ms 2.4 --noise-ms 2.5
top_ring_wrap_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                    += top_coalescing
top_coalescing_TOP       := tb_top
top_coalescing_FILES     := $(TB_TOP_FILES)
top_coalescing_ARGS      := -GNUM_LANES=2 +seed=22 +watchdog=8000000
top_coalescing_GEN       := $(TB_TOP_RECORDS) coalescing --ms 2.4 --noise-ms 2.5
top_coalescing_VERILATOR := $(TB_TOP_VERILATOR)

# The streams play without gaps, so every window is eight cycles long and o_pps can be timed
# in cycles.
TESTS                   += top_pps_marks
top_pps_marks_TOP       := tb_top
top_pps_marks_FILES     := $(TB_TOP_FILES)
top_pps_marks_ARGS      := -GNUM_LANES=2 +seed=23 +gap=0 +watchdog=8000000
top_pps_marks_GEN       := $(TB_TOP_RECORDS) pps_marks --ms 2.4 --noise-ms 2.5
top_pps_marks_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                   += top_code_load
top_code_load_TOP       := tb_top
top_code_load_FILES     := $(TB_TOP_FILES)
top_code_load_ARGS      := -GNUM_LANES=2 +seed=24 +watchdog=8000000
top_code_load_GEN       := $(TB_TOP_RECORDS) code_load --ms 4.1 --noise-ms 4.5
top_code_load_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                  += top_overflow
top_overflow_TOP       := tb_top
top_overflow_FILES     := $(TB_TOP_FILES)
top_overflow_ARGS      := -GNUM_LANES=2 +seed=25 +gap=0 +watchdog=8000000
top_overflow_GEN       := $(TB_TOP_RECORDS) overflow --ms 2.1 --noise-ms 2.5
top_overflow_VERILATOR := $(TB_TOP_VERILATOR)

# Write responses are stalled in 97% of cycles, so the record classes queue up behind the writer.
TESTS                 += top_credits
top_credits_TOP       := tb_top
top_credits_FILES     := $(TB_TOP_FILES)
top_credits_ARGS      := -GNUM_LANES=2 +seed=26 +b_stall=97 +watchdog=8000000
top_credits_GEN       := $(TB_TOP_RECORDS) credits --ms 2.4 --noise-ms 2.5
top_credits_VERILATOR := $(TB_TOP_VERILATOR)

# FULL LOAD
# Every channel of the default build in Kalman mode and aided at 1 ms, on L1 C/A, a BOC(1,1) code
# from code memory and L5, with searches back to back, a latch, a PPS latch and 30% of write
# responses stalled. The testbench times every tracking record against its channel's next dump.
# The 2.3 ms span holds two epochs of all 128 channels and the records of the second.
TB_TOP_FULL := $(PYTHON) dv/tests/cases/top_full_load.py --num-lanes 16 --out $$TEST_DIR --test

# The 16-lane model's C++ is compiled at -O1. Built from one tree, -O1 took 398 s of CPU time
# against 968 s at -O2, and the run of top_full_load 364 s against 362 s.
TB_TOP_FULL_VERILATOR := $(TB_TOP_VERILATOR) -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O2"

TESTS                    += top_full_load
top_full_load_TOP        := tb_top
top_full_load_FILES      := $(TB_TOP_FILES)
top_full_load_ARGS       := -GNUM_LANES=16 +seed=51 +b_stall=30 +watchdog=4000000
top_full_load_GEN        := $(TB_TOP_FULL) full_load --ms 2.3
top_full_load_VERILATOR  := $(TB_TOP_FULL_VERILATOR)

# The simulator's run takes four threads. On one it needed 581 s of CPU time against the 600 s
# limit of a test; on four it passed in 81 s of wall time and 408 s of CPU time.
top_full_load_THREADS    := 4

# The same test over 9.5 ms (nine epochs), outside the CI list:
# make test-top_full_load_long.
LONG_TESTS                    += top_full_load_long
top_full_load_long_TOP        := tb_top
top_full_load_long_FILES      := $(TB_TOP_FILES)
top_full_load_long_ARGS       := -GNUM_LANES=16 +seed=51 +b_stall=30 +watchdog=12000000
top_full_load_long_GEN        := $(TB_TOP_FULL) full_load --ms 9.5
top_full_load_long_VERILATOR  := $(TB_TOP_FULL_VERILATOR)
top_full_load_long_THREADS    := 4
$(BUILD)/test/top_full_load_long/%: TEST_TIMEOUT := 3600

# REMAINING TOP-LEVEL CASES
# The generator of dv/tests/cases/top_cases.py checks in the model what each case is about, so
# a failed check fails it.

# A data channel at N = 2 and M = 5 on a 128-chip code, whose bits give the search a transition
# into the last block, an interval of negated bits with none, and three transitions.
TESTS                     += top_data_search
top_data_search_TOP       := tb_top
top_data_search_FILES     := $(TB_TOP_FILES)
top_data_search_ARGS      := -GNUM_LANES=2 +seed=51 +watchdog=10000000
top_data_search_GEN       := $(TB_TOP_CASES) data_search --ms 4.0
top_data_search_VERILATOR := $(TB_TOP_VERILATOR)

# Two L5 channels, one on each lane, through two CW tones with both L5 notches on. The testbench
# reads the L5 notch registers at the end and compares them with the model's.
TESTS                  += top_notch_l5
top_notch_l5_TOP       := tb_top
top_notch_l5_FILES     := $(TB_TOP_FILES)
top_notch_l5_ARGS      := -GNUM_LANES=2 +seed=52 +watchdog=8000000
top_notch_l5_GEN       := $(TB_TOP_CASES) notch_l5 --ms 2.5
top_notch_l5_VERILATOR := $(TB_TOP_VERILATOR)

# Streams without gaps, as in top_pps_marks, so the marks' windows follow from their cycles.
TESTS                     += top_mark_missed
top_mark_missed_TOP       := tb_top
top_mark_missed_FILES     := $(TB_TOP_FILES)
top_mark_missed_ARGS      := -GNUM_LANES=2 +seed=53 +gap=0 +watchdog=8000000
top_mark_missed_GEN       := $(TB_TOP_CASES) mark_missed --ms 2.4 --noise-ms 2.5
top_mark_missed_VERILATOR := $(TB_TOP_VERILATOR)

# Command rejects beside a running channel, in tests of their own so that top_errors keeps
# passing while the rules they need reach the block and the model. Each generator checks the
# model's reject events.
TESTS                      += top_errors_param
top_errors_param_TOP       := tb_top
top_errors_param_FILES     := $(TB_TOP_FILES)
top_errors_param_ARGS      := -GNUM_LANES=2 +seed=54 +watchdog=8000000
top_errors_param_GEN       := $(TB_TOP_CASES) errors_param --ms 2.1 --noise-ms 2.5
top_errors_param_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                       += top_errors_commit
top_errors_commit_TOP       := tb_top
top_errors_commit_FILES     := $(TB_TOP_FILES)
top_errors_commit_ARGS      := -GNUM_LANES=2 +seed=55 +watchdog=8000000
top_errors_commit_GEN       := $(TB_TOP_CASES) errors_commit --ms 2.1 --noise-ms 2.5
top_errors_commit_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                    += top_errors_acq
top_errors_acq_TOP       := tb_top
top_errors_acq_FILES     := $(TB_TOP_FILES)
top_errors_acq_ARGS      := -GNUM_LANES=2 +seed=56 +watchdog=8000000
top_errors_acq_GEN       := $(TB_TOP_CASES) errors_acq --ms 2.1 --noise-ms 2.6
top_errors_acq_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                         += top_errors_handover
top_errors_handover_TOP       := tb_top
top_errors_handover_FILES     := $(TB_TOP_FILES)
top_errors_handover_ARGS      := -GNUM_LANES=2 +seed=63 +watchdog=8000000
top_errors_handover_GEN       := $(TB_TOP_CASES) errors_handover --ms 2.6
top_errors_handover_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_errors_nonfinite
top_errors_nonfinite_TOP       := tb_top
top_errors_nonfinite_FILES     := $(TB_TOP_FILES)
top_errors_nonfinite_ARGS      := -GNUM_LANES=2 +seed=64 +watchdog=8000000
top_errors_nonfinite_GEN       := $(TB_TOP_CASES) errors_nonfinite --ms 2.1 --noise-ms 2.5
top_errors_nonfinite_VERILATOR := $(TB_TOP_VERILATOR)

# Reset under traffic. The first run is cut by a reset in a record burst, a command read, an
# acquisition search or a Kalman update, and the second runs from that reset, with a register
# write and a stream beat in its first cycle, against the model's run from reset.
TESTS                     += top_reset_burst
top_reset_burst_TOP       := tb_top
top_reset_burst_FILES     := $(TB_TOP_FILES)
top_reset_burst_ARGS      := -GNUM_LANES=2 +seed=57 +watchdog=8000000
top_reset_burst_GEN       := $(TB_TOP_CASES) reset_burst --ms 2.1 --noise-ms 2.6
top_reset_burst_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                     += top_reset_fetch
top_reset_fetch_TOP       := tb_top
top_reset_fetch_FILES     := $(TB_TOP_FILES)
top_reset_fetch_ARGS      := -GNUM_LANES=2 +seed=58 +watchdog=8000000
top_reset_fetch_GEN       := $(TB_TOP_CASES) reset_fetch --ms 2.1 --noise-ms 2.6
top_reset_fetch_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                   += top_reset_acq
top_reset_acq_TOP       := tb_top
top_reset_acq_FILES     := $(TB_TOP_FILES)
top_reset_acq_ARGS      := -GNUM_LANES=2 +seed=59 +watchdog=8000000
top_reset_acq_GEN       := $(TB_TOP_CASES) reset_acq --ms 2.1 --noise-ms 2.6
top_reset_acq_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                      += top_reset_filter
top_reset_filter_TOP       := tb_top
top_reset_filter_FILES     := $(TB_TOP_FILES)
top_reset_filter_ARGS      := -GNUM_LANES=2 +seed=60 +watchdog=8000000
top_reset_filter_GEN       := $(TB_TOP_CASES) reset_filter --ms 2.1 --noise-ms 2.6
top_reset_filter_VERILATOR := $(TB_TOP_VERILATOR)

# Kalman phase steps: a reconfiguration with reload NCO that keeps the filter, and an update held
# at the composer's ready past its load epoch (N = 2), which the model sees as a set loaded late.
TESTS                     += top_kalman_keep
top_kalman_keep_TOP       := tb_top
top_kalman_keep_FILES     := $(TB_TOP_FILES)
top_kalman_keep_ARGS      := -GNUM_LANES=2 +seed=61 +watchdog=12000000
top_kalman_keep_GEN       := $(TB_TOP_CASES) kalman_keep --ms 5.2
top_kalman_keep_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                     += top_kalman_late
top_kalman_late_TOP       := tb_top
top_kalman_late_FILES     := $(TB_TOP_FILES)
top_kalman_late_ARGS      := -GNUM_LANES=2 +seed=62 +watchdog=12000000
top_kalman_late_GEN       := $(TB_TOP_CASES) kalman_late --ms 6.2
top_kalman_late_VERILATOR := $(TB_TOP_VERILATOR)

# Dropped dumps: lane 0's dump output is held over two spans of two epochs, so that the slot's
# buffer drops an interval's first dump and an interval end, and the buffered dumps' sets come
# too late for their epochs.
TESTS                     += top_kalman_drop
top_kalman_drop_TOP       := tb_top
top_kalman_drop_FILES     := $(TB_TOP_FILES)
top_kalman_drop_ARGS      := -GNUM_LANES=2 +seed=66 +watchdog=6000000
top_kalman_drop_GEN       := $(TB_TOP_CASES) kalman_drop --ms 3.4
top_kalman_drop_VERILATOR := $(TB_TOP_VERILATOR)

# COMMIT AND AIDING RULES
# Three rules of the interface specification in short spans, on codes cut to 64 chips so that a
# code period lasts 2,048 or 4,096 windows. Each generator checks in the model that the records
# tell the rule apart from the behaviour the block was seen to have.

# Channels 0 and 2 start, and channel 9 is accepted as a hand-over target, from banks whose
# composer CAR_RATE came through the lane's CAR_RATE alone.
TESTS                     += top_commit_rate
top_commit_rate_TOP       := tb_top
top_commit_rate_FILES     := $(TB_TOP_FILES)
top_commit_rate_ARGS      := -GNUM_LANES=2 +seed=71 +watchdog=1500000
top_commit_rate_GEN       := $(PYTHON) dv/tests/cases/top_commit.py --num-lanes 2 --out $$TEST_DIR --test commit_rate --ms 0.12
top_commit_rate_VERILATOR := $(TB_TOP_VERILATOR)

# Two scalar and two Kalman channels at N = 4, each reconfigured and then stopped by a commit
# taken after the reconfiguration completed, with opposite reload flags. The first update item
# of the reconfiguration's generation must follow its own commit's flags.
TESTS                           += top_reload_generation
top_reload_generation_TOP       := tb_top
top_reload_generation_FILES     := $(TB_TOP_FILES)
top_reload_generation_ARGS      := -GNUM_LANES=2 +seed=72 +watchdog=2500000
top_reload_generation_GEN       := $(PYTHON) dv/tests/cases/top_commit.py --num-lanes 2 --out $$TEST_DIR --test reload_generation --ms 0.4
top_reload_generation_VERILATOR := $(TB_TOP_VERILATOR)

# Channel 0 takes four entries after E1, and a fifth 800 windows after E2 finds the queue full,
# alone and beside 15 channels whose items come just before its own, with write responses held
# for 4,000 cycles. The testbench compares channel 0's records of the two runs, and each run with
# the model.
TESTS                     += top_aiding_drop
top_aiding_drop_TOP       := tb_top
top_aiding_drop_FILES     := $(TB_TOP_FILES)
top_aiding_drop_ARGS      := -GNUM_LANES=2 +seed=73 +b_delay=4000 +watchdog=4000000
top_aiding_drop_GEN       := $(TB_TOP_AIDING) aiding_drop --ms 0.29
top_aiding_drop_VERILATOR := $(TB_TOP_VERILATOR)

# The same two runs, with channel 0's commands placed where the composer of the loaded run has
# not yet reached its item: after its start and after its final epoch, under a drop that would
# remove the entry of a waiting item, and in random streams at three seeds (three pairs of runs).
# The generator checks channel 0's answers, counters and records against composition at any
# delay up to the next epoch, and the testbench reads AID_RECOMPOSED of the loaded run as a span
# that leaves out the count of the run alone. Every failed check is printed, because a run of
# these tests on a composer that keeps the former rules fails on many.
TESTS                         += top_aiding_activity
top_aiding_activity_TOP       := tb_top
top_aiding_activity_FILES     := $(TB_TOP_FILES)
top_aiding_activity_ARGS      := -GNUM_LANES=2 +seed=74 +b_delay=4000 +watchdog=4000000 \
                            +max_reported=200
top_aiding_activity_GEN       := $(TB_TOP_AIDING) aiding_activity --ms 0.29
top_aiding_activity_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_aiding_wait_drop
top_aiding_wait_drop_TOP       := tb_top
top_aiding_wait_drop_FILES     := $(TB_TOP_FILES)
top_aiding_wait_drop_ARGS      := -GNUM_LANES=2 +seed=75 +b_delay=4000 +watchdog=4000000 \
                             +max_reported=200
top_aiding_wait_drop_GEN       := $(TB_TOP_AIDING) aiding_wait_drop --ms 0.29
top_aiding_wait_drop_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                            += top_aiding_random_load
top_aiding_random_load_TOP       := tb_top
top_aiding_random_load_FILES     := $(TB_TOP_FILES)
top_aiding_random_load_ARGS      := -GNUM_LANES=2 +seed=76 +b_delay=4000 +watchdog=12000000 \
                               +max_reported=200
top_aiding_random_load_GEN       := $(TB_TOP_AIDING) aiding_random_load --ms 0.55
top_aiding_random_load_VERILATOR := $(TB_TOP_VERILATOR)

# Commands behind an AIDING command or a rejected command, alone and beside channels whose records
# and events back up the event path, with write responses held for exactly 4,000 cycles and no
# other stall. The model presents each command after the answer of the one before, and channel
# 0's answers, rejects (with their time) and records must be the same in both runs and equal to
# the model's. The host keeps its drains clear of each post, so that every doorbell falls in the
# same cycle of its window in both runs.
TB_TOP_COMMANDS := $(PYTHON) dv/tests/cases/top_command_time.py --num-lanes 2 --out $$TEST_DIR --test
TB_TOP_STEADY   := +b_delay=4000 +stall=0 +b_stall=0 +watchdog=4000000 +max_reported=200

TESTS                          += top_cmd_after_aiding
top_cmd_after_aiding_TOP       := tb_top
top_cmd_after_aiding_FILES     := $(TB_TOP_FILES)
top_cmd_after_aiding_ARGS      := -GNUM_LANES=2 +seed=77 $(TB_TOP_STEADY)
top_cmd_after_aiding_GEN       := $(TB_TOP_COMMANDS) cmd_after_aiding --ms 0.29
top_cmd_after_aiding_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                             += top_commit_after_aiding
top_commit_after_aiding_TOP       := tb_top
top_commit_after_aiding_FILES     := $(TB_TOP_FILES)
top_commit_after_aiding_ARGS      := -GNUM_LANES=2 +seed=78 $(TB_TOP_STEADY)
top_commit_after_aiding_GEN       := $(TB_TOP_COMMANDS) commit_after_aiding --ms 0.29
top_commit_after_aiding_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_cmd_after_reject
top_cmd_after_reject_TOP       := tb_top
top_cmd_after_reject_FILES     := $(TB_TOP_FILES)
top_cmd_after_reject_ARGS      := -GNUM_LANES=2 +seed=79 $(TB_TOP_STEADY)
top_cmd_after_reject_GEN       := $(TB_TOP_COMMANDS) cmd_after_reject --ms 0.29
top_cmd_after_reject_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                            += top_aiding_answer_time
top_aiding_answer_time_TOP       := tb_top
top_aiding_answer_time_FILES     := $(TB_TOP_FILES)
top_aiding_answer_time_ARGS      := -GNUM_LANES=2 +seed=80 $(TB_TOP_STEADY)
top_aiding_answer_time_GEN       := $(TB_TOP_COMMANDS) aiding_answer_time --ms 0.29
top_aiding_answer_time_VERILATOR := $(TB_TOP_VERILATOR)

# COMMAND TIMING UNDER LOAD
# Each test runs its commands twice, the second time beside other channels or with write
# responses held, and the probe channel's records and events must match between the runs. Where
# the probe starts from an untimed COMMIT, its records are compared between the runs and not with
# the model, the read and write channels run without random stalls and AXI4-Lite address and data
# go out together, so that the command's doorbell comes in the same cycle in both runs.
TB_TOP_TIMING := $(PYTHON) dv/tests/cases/top_cmd_timing.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                          += top_code_load_timing
top_code_load_timing_TOP       := tb_top
top_code_load_timing_FILES     := $(TB_TOP_FILES)
top_code_load_timing_ARGS      := -GNUM_LANES=2 +seed=81 +stall=0 +watchdog=3000000
top_code_load_timing_GEN       := $(TB_TOP_TIMING) code_load_timing --ms 1.1947
top_code_load_timing_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                        += top_ctx_event_room
top_ctx_event_room_TOP       := tb_top
top_ctx_event_room_FILES     := $(TB_TOP_FILES)
top_ctx_event_room_ARGS      := -GNUM_LANES=2 +seed=82 +b_delay=20000 +watchdog=2000000
top_ctx_event_room_GEN       := $(TB_TOP_TIMING) ctx_event_room --ms 0.643
top_ctx_event_room_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                         += top_cmd_event_flood
top_cmd_event_flood_TOP       := tb_top
top_cmd_event_flood_FILES     := $(TB_TOP_FILES)
top_cmd_event_flood_ARGS      := -GNUM_LANES=2 +seed=83 +stall=0 +watchdog=1000000
top_cmd_event_flood_GEN       := $(TB_TOP_TIMING) cmd_event_flood --ms 0.2827
top_cmd_event_flood_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                             += top_handover_event_wait
top_handover_event_wait_TOP       := tb_top
top_handover_event_wait_FILES     := $(TB_TOP_FILES)
top_handover_event_wait_ARGS      := -GNUM_LANES=2 +seed=84 +watchdog=4000000
top_handover_event_wait_GEN       := $(TB_TOP_TIMING) handover_event_wait --ms 2.2
top_handover_event_wait_VERILATOR := $(TB_TOP_VERILATOR)

# 45 immediate stops of 15 channels that were never started, made 150 windows before the first
# epoch of channel 0 of top_aiding_drop, with write responses held 4,000 cycles in both runs.
# Every stop must give its STOP_DONE or a BUSY reject, and channel 0's START_DONE, LOCK and
# STOP_DONE must be written in both runs.
TESTS                          += top_stop_flood_start
top_stop_flood_start_TOP       := tb_top
top_stop_flood_start_FILES     := $(TB_TOP_FILES)
top_stop_flood_start_ARGS      := -GNUM_LANES=2 +seed=85 $(TB_TOP_STEADY)
top_stop_flood_start_GEN       := $(TB_TOP_COMMANDS) stop_flood_start --ms 0.23
top_stop_flood_start_VERILATOR := $(TB_TOP_VERILATOR)

# Sixty-four rejects, twice the command event queue, with write responses held 20,000 cycles in
# the second run, so the decoder waits. The probe behind them starts from an untimed COMMIT and
# is compared with neither the model nor the other run, and channel 8 starts behind it at a
# not-before time that no such wait reaches.
TESTS                        += top_cmd_event_wait
top_cmd_event_wait_TOP       := tb_top
top_cmd_event_wait_FILES     := $(TB_TOP_FILES)
top_cmd_event_wait_ARGS      := -GNUM_LANES=2 +seed=86 +stall=0 +watchdog=1200000
top_cmd_event_wait_GEN       := $(TB_TOP_TIMING) cmd_event_wait --ms 0.33
top_cmd_event_wait_VERILATOR := $(TB_TOP_VERILATOR)

# TIME LIMITS
# Runs that took more than half of TEST_TIMEOUT in CI ("Running tests" in doc/verification.rst).
top_aiding_periods_TIMEOUT        := 1200
top_aiding_garbage_TIMEOUT        := 1000
top_latch_phase_TIMEOUT           := 1000
top_aiding_ahead_TIMEOUT          := 1000
top_kalman_pull_in_TIMEOUT        := 900
top_kalman_isolation_base_TIMEOUT := 900
top_kalman_switch_TIMEOUT         := 900
top_kalman_isolation_TIMEOUT      := 900
top_full_load_TIMEOUT             := 800
top_isolation_TIMEOUT             := 800
top_kalman_late_TIMEOUT           := 800
top_handover_stop_TIMEOUT         := 700
top_handover_TIMEOUT              := 700

# EVENTS UNDER A HELD WRITE CHANNEL
# Floods of rejected commands and immediate stops while awready or wready is held, and the
# records of top_commit_rate under periodic awready holds. Every event of the model must be written
# and every RING_OVERFLOW must read 0 ("Top-level testbench" in doc/verification.rst).
TB_TOP_HOLD := $(PYTHON) dv/tests/cases/top_event_hold.py --num-lanes 2 --out $$TEST_DIR --test

TESTS                    += top_hold_stops
top_hold_stops_TOP       := tb_top
top_hold_stops_FILES     := $(TB_TOP_FILES)
top_hold_stops_ARGS      := -GNUM_LANES=2 +seed=91 +watchdog=600000
top_hold_stops_GEN       := $(TB_TOP_HOLD) hold_stops --ms 0.03
top_hold_stops_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                    += top_hold_mixed
top_hold_mixed_TOP       := tb_top
top_hold_mixed_FILES     := $(TB_TOP_FILES)
top_hold_mixed_ARGS      := -GNUM_LANES=2 +seed=92 +watchdog=600000
top_hold_mixed_GEN       := $(TB_TOP_HOLD) hold_mixed --ms 0.034
top_hold_mixed_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                     += top_hold_wready
top_hold_wready_TOP       := tb_top
top_hold_wready_FILES     := $(TB_TOP_FILES)
top_hold_wready_ARGS      := -GNUM_LANES=2 +seed=93 +watchdog=600000
top_hold_wready_GEN       := $(TB_TOP_HOLD) hold_wready --ms 0.034
top_hold_wready_VERILATOR := $(TB_TOP_VERILATOR)

TESTS                          += top_hold_commit_rate
top_hold_commit_rate_TOP       := tb_top
top_hold_commit_rate_FILES     := $(TB_TOP_FILES)
top_hold_commit_rate_ARGS      := -GNUM_LANES=2 +seed=94 +watchdog=1500000
top_hold_commit_rate_GEN       := $(TB_TOP_HOLD) hold_commit_rate --ms 0.12
top_hold_commit_rate_VERILATOR := $(TB_TOP_VERILATOR)
