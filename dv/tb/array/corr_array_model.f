rtl/pkg/yf_pkg.sv
-f rtl/common/common.f
-f rtl/sim_macros.f
rtl/corr/yf_corr_pkg.sv
rtl/corr/yf_code_mem.sv
rtl/corr/yf_dump_collect.sv
rtl/corr/yf_corr_handover.sv
rtl/corr/yf_corr_latch.sv
rtl/corr/yf_corr_array.sv
dv/tb/array/tb_array_pkg.sv
dv/tb/array/tb_lane_model.sv
