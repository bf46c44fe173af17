`verilator_config

// Package constants serve every unit, and one top reads only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/yf_ram_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/kf/yf_kf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/acq/yf_acq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/acq/yf_acq_fft_pkg.sv"
