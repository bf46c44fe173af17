# CHANNEL CONTEXT STORE
CONTEXT_FILES := rtl/context/context.f rtl/sim_macros.f dv/tb/context/tb_yf_context_store.sv
# The testbench's model mixes int and longint arithmetic with narrow fields.
CONTEXT_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += ctx_restart
ctx_restart_TOP := tb_yf_context_store
ctx_restart_FILES := $(CONTEXT_FILES)
ctx_restart_ARGS := -GNUM_LANES=2 +scenario=restart +seed=1
ctx_restart_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_two_commits
ctx_two_commits_TOP := tb_yf_context_store
ctx_two_commits_FILES := $(CONTEXT_FILES)
ctx_two_commits_ARGS := -GNUM_LANES=2 +scenario=two_commits +seed=2
ctx_two_commits_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_busy_cfg
ctx_busy_cfg_TOP := tb_yf_context_store
ctx_busy_cfg_FILES := $(CONTEXT_FILES)
ctx_busy_cfg_ARGS := -GNUM_LANES=2 +scenario=busy_cfg +seed=3
ctx_busy_cfg_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_same_cycle
ctx_same_cycle_TOP := tb_yf_context_store
ctx_same_cycle_FILES := $(CONTEXT_FILES)
ctx_same_cycle_ARGS := -GNUM_LANES=2 +scenario=same_cycle +seed=4
ctx_same_cycle_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_data_m
ctx_data_m_TOP := tb_yf_context_store
ctx_data_m_FILES := $(CONTEXT_FILES)
ctx_data_m_ARGS := -GNUM_LANES=2 +scenario=data_m +seed=5
ctx_data_m_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_reset
ctx_reset_TOP := tb_yf_context_store
ctx_reset_FILES := $(CONTEXT_FILES)
ctx_reset_ARGS := -GNUM_LANES=2 +scenario=reset +seed=6
ctx_reset_VERILATOR := $(CONTEXT_VERILATOR)

TESTS += ctx_random
ctx_random_TOP := tb_yf_context_store
ctx_random_FILES := $(CONTEXT_FILES)
ctx_random_ARGS := -GNUM_LANES=2 +scenario=random +seed=7
ctx_random_VERILATOR := $(CONTEXT_VERILATOR)

# every scenario in the default build, with the event FIFO in RAM
TESTS += ctx_all_l16
ctx_all_l16_TOP := tb_yf_context_store
ctx_all_l16_FILES := $(CONTEXT_FILES)
ctx_all_l16_ARGS := -GNUM_LANES=16 +scenario=all +seed=8
ctx_all_l16_VERILATOR := $(CONTEXT_VERILATOR)

# COMMIT bank checks, one condition at a time against written-out reasons
TESTS += ctx_bank_checks
ctx_bank_checks_TOP := tb_yf_context_store
ctx_bank_checks_FILES := $(CONTEXT_FILES)
ctx_bank_checks_ARGS := -GNUM_LANES=2 +scenario=bank_checks +seed=9
ctx_bank_checks_VERILATOR := $(CONTEXT_VERILATOR)

# every counter's clearing write in the cycle of a count
TESTS += ctx_clear_same_cycle
ctx_clear_same_cycle_TOP := tb_yf_context_store
ctx_clear_same_cycle_FILES := $(CONTEXT_FILES)
ctx_clear_same_cycle_ARGS := -GNUM_LANES=2 +scenario=clear_same_cycle +seed=10
ctx_clear_same_cycle_VERILATOR := $(CONTEXT_VERILATOR)

# binary32 filter words that are not finite, against written-out reasons
TESTS += ctx_nonfinite
ctx_nonfinite_TOP := tb_yf_context_store
ctx_nonfinite_FILES := $(CONTEXT_FILES)
ctx_nonfinite_ARGS := -GNUM_LANES=2 +scenario=nonfinite +seed=11
ctx_nonfinite_VERILATOR := $(CONTEXT_VERILATOR)

# every reload combination into, out of and between Kalman banks
TESTS += ctx_kalman_entry
ctx_kalman_entry_TOP := tb_yf_context_store
ctx_kalman_entry_FILES := $(CONTEXT_FILES)
ctx_kalman_entry_ARGS := -GNUM_LANES=2 +scenario=kalman_entry +seed=12
ctx_kalman_entry_VERILATOR := $(CONTEXT_VERILATOR)

# filter words that must be positive and normal, at both sides of each bound
TESTS += ctx_filter_range
ctx_filter_range_TOP := tb_yf_context_store
ctx_filter_range_FILES := $(CONTEXT_FILES)
ctx_filter_range_ARGS := -GNUM_LANES=2 +scenario=filter_range +seed=13
ctx_filter_range_VERILATOR := $(CONTEXT_VERILATOR)

# the lane's CAR_RATE standing for the composer's in a start, a reconfiguration and a hand-over
TESTS += ctx_car_rate
ctx_car_rate_TOP := tb_yf_context_store
ctx_car_rate_FILES := $(CONTEXT_FILES)
ctx_car_rate_ARGS := -GNUM_LANES=2 +scenario=car_rate +seed=14
ctx_car_rate_VERILATOR := $(CONTEXT_VERILATOR)

# a COMMIT and a hand-over reservation answered alike with the events held and flowing
TESTS += ctx_events_held
ctx_events_held_TOP := tb_yf_context_store
ctx_events_held_FILES := $(CONTEXT_FILES)
ctx_events_held_ARGS := -GNUM_LANES=2 +scenario=events_held +seed=15
ctx_events_held_VERILATOR := $(CONTEXT_VERILATOR)

# two immediate stops among completions in consecutive cycles, with their events in order
TESTS += ctx_stop_in_completions
ctx_stop_in_completions_TOP := tb_yf_context_store
ctx_stop_in_completions_FILES := $(CONTEXT_FILES)
ctx_stop_in_completions_ARGS := -GNUM_LANES=2 +scenario=stop_in_completions +seed=16
ctx_stop_in_completions_VERILATOR := $(CONTEXT_VERILATOR)

# two event places per channel: other channels' events held far past one place each, the probe's
# third COMMIT refused until one of its events is taken, and a hand-over target's places
TESTS += ctx_event_places
ctx_event_places_TOP := tb_yf_context_store
ctx_event_places_FILES := $(CONTEXT_FILES)
ctx_event_places_ARGS := -GNUM_LANES=2 +scenario=event_places +seed=17
ctx_event_places_VERILATOR := $(CONTEXT_VERILATOR)
