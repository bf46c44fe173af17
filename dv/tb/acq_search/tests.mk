# ACQUISITION SEARCH
# The generator plays each trial through the acquisition model and writes the
# window samples, the expected capture words and the model's record. The
# testbench reports the share of trials whose peak code phase and Doppler bin
# match the float64 numpy.fft model, and fails below the 95% target. Each trial
# captures 1 ms, and the Doppler window is 21 bins of 500 Hz, so the capture
# rather than the search sets the run time.
ACQ_SEARCH_FILES := rtl/pkg/yf_pkg.sv rtl/common/common.f rtl/acq/acq.f rtl/sim_macros.f \
                    dv/tb/acq_search/tb_acq_search.sv
ACQ_SEARCH_GEN   := $(PYTHON) dv/tests/cases/acq_cases.py --out $$TEST_DIR --case

TESTS                  += acq_search
acq_search_TOP         := tb_acq_search
acq_search_FILES       := $(ACQ_SEARCH_FILES)
acq_search_ARGS        := +seed=41 +target=95
acq_search_GEN         := $(ACQ_SEARCH_GEN) search --trials 40 --bins 21 --blocks 1

TESTS                  += acq_e1_quarter
acq_e1_quarter_TOP     := tb_acq_search
acq_e1_quarter_FILES   := $(ACQ_SEARCH_FILES)
acq_e1_quarter_ARGS    := +seed=42 +target=100
acq_e1_quarter_GEN     := $(ACQ_SEARCH_GEN) e1_quarter

# ACQ_STATUS busy must clear once the record's last beat is taken. The other
# tests wait for it before they read the capture back.
TESTS                  += acq_busy
acq_busy_TOP           := tb_acq_search
acq_busy_FILES         := $(ACQ_SEARCH_FILES)
acq_busy_ARGS          := +seed=43 +target=100 +idle_check=1
acq_busy_GEN           := $(ACQ_SEARCH_GEN) busy

# Each capture word is read in the cycle after its index write and again from the word the
# engine holds. An index written during the search reads zero while busy and its word once idle,
# and an index past the end reads zero.
TESTS                  += acq_capture_next
acq_capture_next_TOP   := tb_acq_search
acq_capture_next_FILES := $(ACQ_SEARCH_FILES)
acq_capture_next_ARGS  := +seed=43 +target=100 +back_to_back=1
acq_capture_next_GEN   := $(ACQ_SEARCH_GEN) busy
