-f rtl/corr/corr_lane.f
-f rtl/sim_macros.f
rtl/corr/yf_code_mem.sv
rtl/corr/yf_dump_collect.sv
rtl/corr/yf_corr_handover.sv
rtl/corr/yf_corr_latch.sv
rtl/corr/yf_corr_array.sv
dv/tb/array/tb_array_pkg.sv
