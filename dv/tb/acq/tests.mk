# ACQUISITION ENGINE
ACQ_FILES := rtl/acq/acq.f rtl/sim_macros.f
# The testbench models use int arithmetic on narrow fields.
ACQ_VERILATOR := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC

TESTS += acq_capture
acq_capture_TOP := tb_acq_capture
acq_capture_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_capture.sv
acq_capture_ARGS := +seed=1 +blocks=2
acq_capture_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_replica
acq_replica_TOP := tb_acq_replica
acq_replica_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_replica.sv
acq_replica_ARGS := +seed=1
acq_replica_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_peak
acq_peak_TOP := tb_acq_peak
acq_peak_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_peak.sv
acq_peak_ARGS := +seed=1
acq_peak_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_peak_gaps
acq_peak_gaps_TOP := tb_acq_peak
acq_peak_gaps_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_peak.sv
acq_peak_gaps_ARGS := +seed=2 +gaps=30 +searches=6
acq_peak_gaps_VERILATOR := $(ACQ_VERILATOR)

TESTS += acq_cmd
acq_cmd_TOP := tb_acq_cmd
acq_cmd_FILES := $(ACQ_FILES) dv/tb/acq/tb_acq_cmd.sv
acq_cmd_ARGS := +seed=1
acq_cmd_VERILATOR := $(ACQ_VERILATOR)
