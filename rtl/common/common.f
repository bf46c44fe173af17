rtl/common/yf_ram_pkg.sv
rtl/common/yf_sync.sv
rtl/common/yf_clk_gate.sv
rtl/common/yf_ram_sp.sv
rtl/common/yf_ram_1r1w.sv
rtl/common/yf_fifo.sv
rtl/common/yf_gap_check.sv
rtl/common/yf_delay_check.sv
